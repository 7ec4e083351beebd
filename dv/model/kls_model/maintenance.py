# Line deletion, suspect table, maintenance responses and event counters

from collections import Counter
from dataclasses import dataclass

from .build import CoreOp, DirMode, Err, EventKind, ReqOp

SUSPECT_ENTRIES = 16
SUSPECT_TICK_SHIFT = 16
WINDOW_TICKS = 16
WINDOW_MIN = WINDOW_TICKS << SUSPECT_TICK_SHIFT
WINDOW_MAX = (WINDOW_TICKS + 1) << SUSPECT_TICK_SHIFT
SUSPECT_ERRORS = (Err.TAG_CORRECTED, Err.DATA_CORRECTED, Err.POOL_CORRECTED)
MAINT_QUEUE = 4

# Cycles after an EvDeleted in which a report of the entry may still leave the error queue:
# six pipeline stages and eight queued reports, with some margin
REPORT_LATENCY = 16

OP_DELETE = 0
OP_READ_TAG = 1
OP_READ_MAP = 2
OP_RESTORE = 3

RSP_NOT_SERVED = 1 << 63
RSP_DONE = 1 << 62
COMMAND_BITS = (1 << 26) - 1

TAG_VALID = 0
TAG_DIRTY = 1
TAG_STASH = 2
TAG_POISON = 3
TAG_PART = 7
TAG_DIR_MODE = 11
TAG_DIR = 13
TAG_TAG = 23
TAG_UNCORRECTABLE = 54
TAG_DELETED = 55
MAP_UNCORRECTABLE = 16

READS = (CoreOp.READ_SHARED, CoreOp.READ_UNIQUE, CoreOp.CLEAN_UNIQUE)
COUNTERS = ("hits", "misses", "stashes", "stash_memory")


def command_word(op, set_index, way):
    """Bits 25:0 of a maintenance command, in the layout of MAINT_CMD."""
    return (set_index & 0x3FF) | ((way & 0xF) << 16) | ((op & 0x3) << 24)


def tag_word(valid, dirty=False, stash=False, poison=0, part=0, dir_mode=0, dir_payload=0,
             line=0, uncorrectable=False, deleted=False):
    """Response word of a tag entry read (DONE set)."""
    word = RSP_DONE
    word |= int(valid) << TAG_VALID
    word |= int(dirty) << TAG_DIRTY
    word |= int(stash) << TAG_STASH
    word |= (poison & 0xF) << TAG_POISON
    word |= (part & 0xF) << TAG_PART
    word |= (dir_mode & 0x3) << TAG_DIR_MODE
    word |= (dir_payload & 0x3FF) << TAG_DIR
    word |= ((line >> 10) & ((1 << 31) - 1)) << TAG_TAG
    word |= int(uncorrectable) << TAG_UNCORRECTABLE
    word |= int(deleted) << TAG_DELETED
    return word


def decode_tag(word):
    """Fields of a tag read response, by name."""
    return {
        "not_served": (word >> 63) & 1,
        "done": (word >> 62) & 1,
        "valid": (word >> TAG_VALID) & 1,
        "dirty": (word >> TAG_DIRTY) & 1,
        "stash": (word >> TAG_STASH) & 1,
        "poison": (word >> TAG_POISON) & 0xF,
        "part": (word >> TAG_PART) & 0xF,
        "dir_mode": (word >> TAG_DIR_MODE) & 0x3,
        "dir": (word >> TAG_DIR) & 0x3FF,
        "tag": (word >> TAG_TAG) & ((1 << 31) - 1),
        "uncorrectable": (word >> TAG_UNCORRECTABLE) & 1,
        "deleted": (word >> TAG_DELETED) & 1,
    }


def map_word(ways, uncorrectable=False):
    return RSP_DONE | (ways & 0xFFFF) | (int(uncorrectable) << MAP_UNCORRECTABLE)


def background_victim(entries, set_index, part, way_mask, ways, busy=()):
    """Way that the background eviction at the maximum takes, or None.

    That is the lowest-numbered way of the set holding a valid line of the
    partition outside its way mask, among the ways no request uses (``busy``).
    ``entries`` maps (set, way) to the shadow entries of one slice.
    """
    for way in range(ways):
        entry = entries.get((set_index, way))
        if (entry is not None and entry.valid and entry.part == part
                and not (way_mask >> way) & 1 and way not in busy):
            return way
    return None


@dataclass
class SuspectEntry:
    set_index: int
    way: int
    first: int
    count: int = 1


class SuspectTable:
    """Suspect table of one slice.

    The window of an entry ends between 16 and 17 ticks of 2^tick_shift cycles after
    its first error (WINDOW_MIN and WINDOW_MAX in the shipped builds), at a point the
    slice chooses. An error inside that band is ambiguous: ``error`` then returns
    "either" and the table keeps both readings apart by refusing to predict until the
    entry is gone.
    """

    def __init__(self, entries=SUSPECT_ENTRIES, tick_shift=SUSPECT_TICK_SHIFT):
        self.size = entries
        self.window_min = WINDOW_TICKS << tick_shift
        self.window_max = (WINDOW_TICKS + 1) << tick_shift
        self.entries = []
        self.overflow = 0
        self.deletions = 0
        self.ambiguous = 0

    def _expire(self, cycle):
        self.entries = [entry for entry in self.entries if cycle - entry.first < self.window_max]

    def _sure_live(self, entry, cycle):
        return cycle - entry.first < self.window_min

    def error(self, cycle, set_index, way):
        """A correctable error on an entry: "count", "delete", "overflow" or "either"."""
        self._expire(cycle)
        for entry in self.entries:
            if (entry.set_index, entry.way) != (set_index, way):
                continue
            if not self._sure_live(entry, cycle):
                self.ambiguous += 1
                self.entries.remove(entry)
                return "either"
            entry.count += 1
            if entry.count >= 3:
                self.entries.remove(entry)
                self.deletions += 1
                return "delete"
            return "count"
        if len(self.entries) >= self.size:
            if all(self._sure_live(entry, cycle) for entry in self.entries):
                self.overflow += 1
                return "overflow"
            self.ambiguous += 1
            return "either"
        self.entries.append(SuspectEntry(set_index, way, cycle))
        return "count"

    def live(self, cycle):
        """Entries that are surely live, as (set, way, count), or None when any is in doubt."""
        self._expire(cycle)
        if any(not self._sure_live(entry, cycle) for entry in self.entries):
            return None
        return sorted((entry.set_index, entry.way, entry.count) for entry in self.entries)


class DeletionMap:
    """Deletion-map rows of one slice, with the rows that hold an uncorrectable error."""

    def __init__(self, ways):
        self.ways = ways
        self.all_ways = (1 << ways) - 1
        self.rows = {}
        self.bad = set()

    def row(self, set_index):
        if set_index in self.bad:
            return self.all_ways
        return self.rows.get(set_index, 0)

    def deleted(self, set_index, way):
        return bool((self.row(set_index) >> way) & 1)

    def delete(self, set_index, way):
        if set_index in self.bad:
            self.bad.discard(set_index)
            self.rows[set_index] = self.all_ways
        else:
            self.rows[set_index] = self.rows.get(set_index, 0) | (1 << way)

    def restore(self, set_index, way):
        if set_index in self.bad:
            self.bad.discard(set_index)
            self.rows[set_index] = self.all_ways & ~(1 << way)
        else:
            self.rows[set_index] = self.rows.get(set_index, 0) & ~(1 << way)

    def fatal(self, set_index):
        self.bad.add(set_index)

    def read(self, set_index):
        """Expected map read word, and the mask of bits that the specification fixes."""
        if set_index in self.bad:
            return map_word(self.all_ways, True), (
                RSP_NOT_SERVED | RSP_DONE | (1 << MAP_UNCORRECTABLE) | self.all_ways)
        return map_word(self.rows.get(set_index, 0)), (
            RSP_NOT_SERVED | RSP_DONE | (1 << MAP_UNCORRECTABLE) | 0xFFFF)


@dataclass
class Command:
    op: int
    set_index: int
    way: int
    sent: int
    deleted_seen: bool = False
    repeat: bool = False


class SliceMaintenance:
    def __init__(self, build):
        self.build = build
        self.map = DeletionMap(build.ways)
        self.suspect = SuspectTable(tick_shift=build.suspect_tick_shift)
        self.commands = []
        self.waiting = 0
        self.fatal_pending = set()
        self.lost = set()
        self.lost_deleted = set()
        self.suspect_pending = set()
        self.expected_deletions = Counter()
        self.optional_deletions = Counter()
        self.suspect_deletions = 0
        self.deleted_at = {}
        self.declared = Counter()
        self.counters = Counter()


class Maintenance:
    """The deletion, suspect and counter rules of every slice, beside the cache model.

    The cache model calls ``event`` and ``finish``. Tests
    call ``command`` when they write a maintenance command, ``response`` with every
    response that they read, and ``counter_written`` when they load a counter.
    ``flag(check, ok, slice, line, text)`` reports a finding.
    """

    def __init__(self, build, flag):
        self.build = build
        self.flag = flag
        self.slices = [SliceMaintenance(build) for _ in range(build.slices)]

    # Event port

    def event(self, model, slice_index, event):
        state = self.slices[slice_index]
        err = event["err"]
        cycle = model.cycle if model.cycle is not None else model.now
        place = (event["err_set"], event["err_way"])
        marked = place[0] not in state.map.bad and state.map.deleted(*place)
        late = cycle - state.deleted_at.get(place, cycle) > REPORT_LATENCY
        if err in (Err.TAG_CORRECTED, Err.DATA_CORRECTED, Err.TAG_FATAL, Err.DATA_POISONED):
            self.flag("error-log", not (marked and late) or place in state.fatal_pending,
                      slice_index, None, f"{Err(err).name} reported for deleted set {place[0]} "
                      f"way {place[1]}")
        if err in SUSPECT_ERRORS:
            if state.declared[place] > 0:
                state.declared[place] -= 1
            else:
                self._suspect_error(model, state, place, cycle)
        elif err == Err.TAG_FATAL and place not in state.fatal_pending and not marked:
            state.fatal_pending.add(place)
            state.lost.add(place)
            state.expected_deletions[place] += 1
        elif err == Err.MAP_FATAL:
            state.map.fatal(event["err_set"])
        kind = event["kind"]
        if kind == EventKind.DELETED:
            self._deleted(model, slice_index, (event["set"], event["way"]))
        elif kind == EventKind.NO_ALLOC:
            self._no_alloc_event(slice_index, event)
        elif kind == EventKind.COMMIT:
            self._count_commit(slice_index, event)
            # A request that held the bad entry writes it again, so its deletion is an ordinary one
            state.lost.discard((event["set"], event["way"]))
        self.sync_deleted(model, slice_index)

    def _suspect_error(self, model, state, place, cycle):
        outcome = state.suspect.error(cycle, *place)
        if outcome == "delete":
            state.expected_deletions[place] += 1
            state.suspect_pending.add(place)
            model.injected[Err.SUSPECT_DELETE] += 1
        elif outcome == "overflow":
            model.injected[Err.SUSPECT_FULL] += 1
        elif outcome == "either":
            state.optional_deletions[place] += 1
            model.injected[Err.SUSPECT_FULL] += 1
            model.injected[Err.SUSPECT_DELETE] += 1

    def declare_corrected(self, model, slice_index, set_index, way):
        """A corrected error that the testbench caused, counted in the suspect table now.

        Every corrected error reaches the table, also one whose report the full error
        queue drops, so a test that floods the queue declares each error it injects.
        The report of a declared error, when it arrives, is not counted again.
        """
        state = self.slices[slice_index]
        cycle = model.cycle if model.cycle is not None else model.now
        state.declared[(set_index, way)] += 1
        self._suspect_error(model, state, (set_index, way), cycle)

    def _deleted(self, model, slice_index, place):
        state = self.slices[slice_index]
        state.deleted_at[place] = model.cycle if model.cycle is not None else model.now
        for command in state.commands:
            if (command.op == OP_DELETE and (command.set_index, command.way) == place
                    and not command.deleted_seen and not command.repeat):
                command.deleted_seen = True
                state.map.delete(*place)
                return
        if state.expected_deletions[place] > 0:
            state.expected_deletions[place] -= 1
            state.map.delete(*place)
            if place in state.fatal_pending:
                state.fatal_pending.discard(place)
                if place in state.lost:
                    state.lost.discard(place)
                    state.lost_deleted.add(place)
            if place in state.suspect_pending:
                state.suspect_pending.discard(place)
                state.suspect_deletions += 1
            return
        if state.optional_deletions[place] > 0:
            state.optional_deletions[place] -= 1
            state.map.delete(*place)
            return
        self.flag("deleted", False, slice_index, None,
                  f"EvDeleted for set {place[0]} way {place[1]} that no command, suspect "
                  f"entry or uncorrectable tag asked for")

    def sync_deleted(self, model, slice_index):
        """Give the cache model every entry that may not be allocated now."""
        state = self.slices[slice_index]
        deleted = set()
        for set_index, row in state.map.rows.items():
            for way in range(self.build.ways):
                if (row >> way) & 1:
                    deleted.add((set_index, way))
        for set_index in state.map.bad:
            for way in range(self.build.ways):
                deleted.add((set_index, way))
        model.slices[slice_index].deleted |= deleted

    def _restored(self, model, slice_index, set_index, way):
        state = self.slices[slice_index]
        state.lost_deleted.discard((set_index, way))
        if not state.map.deleted(set_index, way):
            model.slices[slice_index].deleted.discard((set_index, way))

    def is_fatal(self, slice_index, place):
        """True when a deleted entry's line was lost with an uncorrectable tag."""
        return place in self.slices[slice_index].lost_deleted

    # Counters

    def _no_alloc_event(self, slice_index, event):
        state = self.slices[slice_index]
        opcode = event["opcode"]
        if opcode in READS:
            state.counters[(event["req_part"], "misses")] += 1
        elif opcode == ReqOp.IO_WRITE:
            state.counters[(event["line_part"], "stash_memory")] += 1

    def _count_commit(self, slice_index, event):
        state = self.slices[slice_index]
        opcode = event["opcode"]
        if opcode in READS:
            if event["hit"]:
                state.counters[(event["req_part"], "hits")] += 1
            elif event["alloc"]:
                state.counters[(event["req_part"], "misses")] += 1
        elif (opcode == ReqOp.IO_WRITE and not event["alloc"] and event["line_valid"]
              and event["line_stash"]):
            state.counters[(event["line_part"], "stashes")] += 1

    def counter(self, slice_index, part, name):
        return self.slices[slice_index].counters[(part, name)] & 0xFFFFFFFF

    def counter_written(self, slice_index, part, name, value):
        self.slices[slice_index].counters[(part, name)] = value

    # Maintenance commands

    def command(self, model, slice_index, op, set_index, way):
        """A command that the register port accepted for a slice."""
        state = self.slices[slice_index]
        command = Command(op, set_index, way, model.now)
        if op == OP_DELETE and way < self.build.ways:
            command.repeat = self._deleted_when_run(state, set_index, way)
        state.commands.append(command)
        state.waiting += 1

    @staticmethod
    def _deleted_when_run(state, set_index, way):
        """True when the entry will already be deleted when a new command runs.

        Commands run in order, so the map bit then follows the last delete or restore
        of the entry queued before. A bad map row is rewritten by the command, so its
        entries do not count as deleted here.
        """
        deleted = set_index not in state.map.bad and state.map.deleted(set_index, way)
        for command in state.commands:
            if (command.set_index, command.way) == (set_index, way) and command.op in (OP_DELETE, OP_RESTORE):
                deleted = command.op == OP_DELETE
        return deleted

    def outstanding(self, slice_index):
        """Commands not yet answered plus responses not yet removed."""
        return self.slices[slice_index].waiting

    def refuses(self, slice_index):
        """True when a command with GO must complete with PSLVERR."""
        if slice_index >= self.build.slices:
            return True
        return self.outstanding(slice_index) >= MAINT_QUEUE

    def response(self, model, slice_index, word):
        """The oldest response of a slice, read and removed. Returns the command."""
        state = self.slices[slice_index]
        if not state.commands:
            self.flag("maintenance", False, slice_index, None,
                      f"maintenance response {word:#018x} with no command waiting")
            return None
        command = state.commands.pop(0)
        state.waiting -= 1
        name = ("delete", "tag read", "map read", "restore")[command.op]
        where = f"{name} of set {command.set_index} way {command.way}"
        if command.way >= self.build.ways:
            expected = RSP_NOT_SERVED | command_word(command.op, command.set_index, command.way)
            self.flag("maintenance", word == expected, slice_index, None,
                      f"{where} beyond the {self.build.ways} ways answered {word:#018x}, "
                      f"expected {expected:#018x}")
            return command
        if not self.flag("maintenance", not word & RSP_NOT_SERVED, slice_index, None,
                         f"{where} answered NOT_SERVED ({word:#018x})"):
            return command
        if not self.flag("maintenance", bool(word & RSP_DONE), slice_index, None,
                         f"{where} answered without DONE ({word:#018x})"):
            return command
        if command.op in (OP_DELETE, OP_RESTORE):
            expected = RSP_DONE | command_word(command.op, command.set_index, command.way)
            self.flag("maintenance", word == expected, slice_index, None,
                      f"{where} answered {word:#018x}, expected {expected:#018x}")
            if command.op == OP_DELETE:
                self.flag("maintenance", command.deleted_seen or command.repeat, slice_index, None,
                          f"{where} answered before its EvDeleted")
                if not command.deleted_seen:
                    state.map.delete(command.set_index, command.way)
            else:
                state.map.restore(command.set_index, command.way)
                self._restored(model, slice_index, command.set_index, command.way)
            self.sync_deleted(model, slice_index)
        elif command.op == OP_READ_MAP:
            expected, mask = state.map.read(command.set_index)
            self.flag("maintenance", word & mask == expected & mask, slice_index, None,
                      f"{where} answered {word:#018x}, expected {expected:#018x} "
                      f"under mask {mask:#018x}")
        else:
            expected, mask = self.expected_tag(model, slice_index, command.set_index,
                                               command.way)
            self.flag("maintenance", word & mask == expected & mask, slice_index, None,
                      f"{where} answered {word:#018x} ({decode_tag(word)}), expected "
                      f"{expected:#018x} under mask {mask:#018x}")
        return command

    def expected_tag(self, model, slice_index, set_index, way):
        """Expected tag read word and the mask of the bits that the shadow fixes.

        An invalid entry fixes VALID and DELETED only. The POISON field is fixed
        unless a core owns the line, whose writes the slice copy may lack.
        """
        state = self.slices[slice_index]
        place = (set_index, way)
        deleted = state.map.deleted(set_index, way)
        if place in state.fatal_pending:
            return (tag_word(False, uncorrectable=True),
                    RSP_NOT_SERVED | RSP_DONE | (1 << TAG_UNCORRECTABLE))
        if place in state.lost_deleted:
            # The deletion may leave the bad codeword in place, since a deleted way is not checked
            return (tag_word(False, deleted=deleted),
                    RSP_NOT_SERVED | RSP_DONE | (1 << TAG_DELETED))
        entry = model.slices[slice_index].entry(set_index, way)
        fixed = RSP_NOT_SERVED | RSP_DONE | (1 << TAG_VALID) | (1 << TAG_UNCORRECTABLE)
        if set_index not in state.map.bad:
            fixed |= 1 << TAG_DELETED
        if not entry.valid:
            return tag_word(False, deleted=deleted), fixed
        fixed |= ((1 << 54) - 1) & ~(0xF << TAG_POISON)
        poison = 0
        if entry.mode != DirMode.OWNER:
            poison = model.golden.current(entry.line)[1]
            fixed |= 0xF << TAG_POISON
        word = tag_word(True, entry.dirty, entry.stash, poison, entry.part, entry.mode,
                        entry.payload, entry.line, deleted=deleted)
        return word, fixed

    # End of test

    def finish(self, model):
        for index, state in enumerate(self.slices):
            for place, count in state.expected_deletions.items():
                self.flag("deleted", count == 0, index, None,
                          f"set {place[0]} way {place[1]} was never deleted ({count} deletions "
                          f"due)")
            for command in state.commands:
                if command.op == OP_DELETE and not command.repeat:
                    self.flag("maintenance", command.deleted_seen, index, None,
                              f"deletion of set {command.set_index} way {command.way} never "
                              f"reported EvDeleted")
        if not any(state.suspect.ambiguous for state in self.slices):
            seen = model.seen_errors[Err.SUSPECT_FULL]
            overflow = sum(state.suspect.overflow for state in self.slices)
            self.flag("error-log", seen == overflow, None, None,
                      f"ErrSuspectFull reported {seen} times, the suspect tables overflowed "
                      f"{overflow} times")
            seen = model.seen_errors[Err.SUSPECT_DELETE]
            deletions = sum(state.suspect_deletions for state in self.slices)
            self.flag("error-log", seen == deletions, None, None,
                      f"ErrSuspectDelete reported {seen} times for {deletions} deletions by the "
                      f"suspect tables")
