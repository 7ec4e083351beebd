# I/O requests and stashing

from collections import Counter
from dataclasses import dataclass, field

from .build import (BEATS_PER_LINE, CoreOp, DirMode, Err, IoOp, IoRsp, ReqOp, SnpOp,
                    line_from_beats, line_of)
from .checks import StimulusError
from .checks import checked as _checked
from .golden import same_line

CORE_READS = (ReqOp.READ_SHARED, ReqOp.READ_UNIQUE, ReqOp.CLEAN_UNIQUE)


@dataclass
class IoRequest:
    """One I/O request as the ports show it."""

    seq: int
    txn_id: int
    opcode: int
    source: int
    target: int
    target_core: int
    hint_wanted: bool
    line: int
    arrived: int
    version: int
    tracker: int = None
    beats: dict = field(default_factory=dict)
    data_complete: bool = False
    dropped: bool = False
    prior: object = None
    decided: str = None
    no_way_seen: bool = False
    quota_full_seen: bool = False
    comp: bool = False
    hint_sent: bool = False
    hint_waiting: set = field(default_factory=set)
    read_beats: list = field(default_factory=list)
    released: bool = False

    @property
    def name(self):
        return "IoWrite" if self.opcode == IoOp.IO_WRITE else "IoRead"

    def __str__(self):
        return (f"{self.name} txn {self.txn_id} source {self.source} target {self.target} "
                f"line {self.line:#x}")


@dataclass
class Fill:
    """A stash that may hold a way of its set before its fill shows on the event port."""

    line: int
    part: int


class IoSlice:
    def __init__(self):
        self.by_txn = {}
        self.lingering = []
        self.by_tracker = {}
        self.hints = {}
        self.reading = None
        self.stashes = Counter()
        self.to_memory = Counter()


class IoRules:
    """I/O requests, stashing and the stash counters of the reference model.

    Mixed into CacheModel, whose shadow, golden store and checks it shares.
    """

    # State and configuration

    def _io_reset(self):
        self.io_slices = [IoSlice() for _ in range(self.build.slices)]
        self.io_seq = 0

    def _io_config_reset(self):
        own = [1 << part for part in range(self.build.partitions)]
        self.stash_permits = [[mask] for mask in own]

    def _io_settle(self):
        for part in range(self.build.partitions):
            del self.stash_permits[part][1:]

    def set_stash_permit(self, part, targets):
        """Record PART_STASH_PERMIT of a partition (bit t lets it stash into partition t)."""
        if not hasattr(self, "stash_permits"):
            self._io_config_reset()
        self.stash_permits[part].insert(0, targets)

    def _permitted(self, source, target):
        """(under some recent setting, under every recent setting)."""
        bits = [(mask >> target) & 1 for mask in self.stash_permits[source]]
        return any(bits), all(bits)

    def stash_quota(self, part):
        """Stash quotas of a partition still in use; the reset value is 0."""
        return [0 if cfg.stash_quota is None else cfg.stash_quota for cfg in self.part_cfgs[part]]

    def _stashed_in_set(self, slice_index, set_index, part, skip_way=None):
        state = self.slices[slice_index]
        return sum(1 for (other_set, way), entry in state.entries.items()
                   if other_set == set_index and way != skip_way and entry.valid
                   and entry.stash and entry.part == part)

    # Queries

    def stashes(self, slice_index, part):
        """I/O writes that left a stashed line of the partition, as STASHES counts them."""
        return self.io_slices[slice_index].stashes[part]

    def stash_memory(self, slice_index, part):
        """I/O writes that named the partition as target and went to memory (STASH_MEMORY)."""
        return self.io_slices[slice_index].to_memory[part]

    def open_io(self, slice_index=None):
        indices = range(self.build.slices) if slice_index is None else [slice_index]
        return [request for index in indices
                for request in list(self.io_slices[index].by_txn.values())
                + self.io_slices[index].lingering]

    # I/O request channel

    @_checked
    def io_req(self, slice_index, payload):
        """An I/O request transferred on io_req."""
        request = self._payload("io_req", payload)
        state = self.slices[slice_index]
        io = self.io_slices[slice_index]
        line = line_of(request["addr"])
        self._check("reset", state.init_done, slice_index, line,
                    "I/O request accepted before EvInitDone")
        if request["opcode"] > IoOp.IO_READ:
            self.expected_errors[Err.BAD_OPCODE] += 1
            return
        if self.slice_of is not None and self.slice_of(line) != slice_index:
            raise StimulusError(f"I/O line {line:#x} sent to slice {slice_index}")
        if request["txn_id"] in io.by_txn:
            raise StimulusError(f"I/O txn_id {request['txn_id']} reused while outstanding")
        self.io_seq += 1
        io.by_txn[request["txn_id"]] = IoRequest(
            self.io_seq, request["txn_id"], IoOp(request["opcode"]), request["source_part"],
            request["target_part"], request["target_core"], bool(request["target_core_valid"]),
            line, self.now, self.golden.version(line))

    @_checked
    def io_wdata(self, slice_index, payload):
        """A beat of I/O write data transferred on io_wdata."""
        beat = self._payload("io_wdata", payload)
        io = self.io_slices[slice_index]
        request = io.by_tracker.get(beat["tracker"])
        if (request is None or request.opcode != IoOp.IO_WRITE or request.data_complete
                or request.released):
            self.expected_errors[Err.BAD_WRITE_DATA] += 1
            return
        # A beat out of its place is kept at its place, poisoned, and logged
        position = len(request.beats)
        poison = beat["poison"]
        if beat["beat"] != position or beat["last"] != (position == BEATS_PER_LINE - 1):
            self.expected_errors[Err.BAD_WRITE_DATA] += 1
            poison = 1
        request.beats[position] = (beat["data"], poison)
        if len(request.beats) == BEATS_PER_LINE:
            request.data_complete = True
            self._io_update_no_way(slice_index)

    def _new_data(self, request):
        data = line_from_beats([request.beats[beat][0] for beat in range(BEATS_PER_LINE)])
        poison = sum(request.beats[beat][1] << beat for beat in range(BEATS_PER_LINE))
        return data, poison

    # I/O response channel

    @_checked
    def io_rsp(self, slice_index, payload):
        """An I/O response (IoRspPull, IoRspComp or a beat of IoRspData) transferred on io_rsp."""
        rsp = self._payload("io_rsp", payload)
        io = self.io_slices[slice_index]
        kind = rsp["rsp"]
        request = io.by_txn.get(rsp["txn_id"])
        line = request.line if request is not None else None
        if not self._check("protocol", request is not None, slice_index, None,
                           f"I/O response {kind} to txn {rsp['txn_id']} matches no I/O request"):
            return
        if not self._check("protocol", kind <= IoRsp.IO_RSP_DATA, slice_index, line,
                           f"unknown I/O response code {kind}"):
            return
        if io.reading is not None and io.reading is not request:
            self._flag("protocol", slice_index, io.reading.line,
                       f"IoRspData beats of {io.reading} interrupted by a response to {request}")
            io.reading = None
        if kind != IoRsp.IO_RSP_DATA:
            self._check("payload", not (rsp["data"] or rsp["beat"] or rsp["last"] or rsp["poison"]),
                        slice_index, line,
                        f"{IoRsp(kind).name} carries data {rsp['data'] != 0}, beat {rsp['beat']}, "
                        f"last {rsp['last']}, poison {rsp['poison']}")
        if kind == IoRsp.IO_RSP_PULL:
            self._io_pull(slice_index, request, rsp["tracker"])
        elif kind == IoRsp.IO_RSP_COMP:
            self._io_comp(slice_index, request, rsp["tracker"])
        else:
            self._io_read_beat(slice_index, request, rsp)

    def _io_bind(self, slice_index, request, tracker):
        io = self.io_slices[slice_index]
        state = self.slices[slice_index]
        if request.tracker is not None:
            self._check("protocol", request.tracker == tracker, slice_index, request.line,
                        f"{request} changed tracker from {request.tracker} to {tracker}")
            return
        self._tracker_reused(slice_index, tracker)
        other = io.by_tracker.get(tracker)
        self._check("protocol", other is None, slice_index, request.line,
                    f"tracker {tracker} given to {request} while {other} holds it")
        core = state.bound.get(tracker)
        self._check("protocol", core is None, slice_index, request.line,
                    f"tracker {tracker} given to {request} while {core.opcode.name if core else ''} "
                    f"of core {core.core if core else 0} holds it")
        request.tracker = tracker
        io.by_tracker[tracker] = request

    def _io_pull(self, slice_index, request, tracker):
        if not self._check("protocol", request.opcode == IoOp.IO_WRITE and request.tracker is None,
                           slice_index, request.line,
                           f"IoRspPull to {request}" + (" twice" if request.tracker is not None
                                                         else "")):
            return
        self._io_bind(slice_index, request, tracker)

    def _io_comp(self, slice_index, request, tracker):
        line = request.line
        if not self._check("protocol", request.opcode == IoOp.IO_WRITE and not request.comp,
                           slice_index, line,
                           f"IoRspComp to {request}" + (" twice" if request.comp else "")):
            return
        self._check("protocol", tracker == request.tracker, slice_index, line,
                    f"IoRspComp of {request} carries tracker {tracker}, pulled with "
                    f"{request.tracker}")
        self._check("order", request.data_complete, slice_index, line,
                    f"IoRspComp of {request} before its four write data beats arrived")
        self._check("outcome", request.decided is not None, slice_index, line,
                    f"IoRspComp of {request} before its line was stashed or went to memory")
        request.comp = True
        self._io_try_close(slice_index, request)

    def _io_read_beat(self, slice_index, request, rsp):
        io = self.io_slices[slice_index]
        line = request.line
        if not self._check("protocol", request.opcode == IoOp.IO_READ, slice_index, line,
                           f"IoRspData to {request}"):
            return
        expected = len(request.read_beats)
        self._check("protocol", rsp["beat"] == expected and rsp["last"] == (expected == 3),
                    slice_index, line,
                    f"IoRspData beat {rsp['beat']} (last {rsp['last']}) where beat {expected} of "
                    f"{request} was due")
        if request.tracker is None:
            self._io_bind(slice_index, request, rsp["tracker"])
        else:
            self._check("protocol", rsp["tracker"] == request.tracker, slice_index, line,
                        f"IoRspData beats of {request} carry trackers {request.tracker} and "
                        f"{rsp['tracker']}")
        request.read_beats.append((rsp["data"], rsp["poison"]))
        io.reading = request
        if len(request.read_beats) < BEATS_PER_LINE:
            return
        io.reading = None

        # Compare the line with every value it had since the request arrived
        data = line_from_beats([beat[0] for beat in request.read_beats])
        poison = sum(beat[1] << index for index, beat in enumerate(request.read_beats))
        history = self.golden._history(line)
        fits = [index for index in range(request.version, len(history))
                if same_line(data, poison, *history[index])]
        self._check("golden", bool(fits), slice_index, line,
                    f"{request} returned a value the line did not have since the request arrived "
                    f"(versions {request.version} to {len(history) - 1}, poison {poison:#x})")

        # Snoops of the read: SnpShared to the owner only
        state = self.slices[slice_index]
        for snoop in state.tracker_snoops.get(request.tracker, []):
            if snoop.line == line and snoop.sent > request.arrived and not snoop.victim:
                self._check("snoop", snoop.opcode == SnpOp.SNP_SHARED and len(snoop.targets) == 1,
                            slice_index, line,
                            f"{request} sent {SnpOp(snoop.opcode).name} to cores "
                            f"{sorted(snoop.targets)}, expected SnpShared to the owner")
        request.comp = True
        self._io_try_close(slice_index, request)

    # Retirement

    def _io_try_close(self, slice_index, request):
        """Forget a request that has sent all its responses and whose hint is acked.

        The sender may reuse the txn_id from the last response on, so a write that still
        waits for the ack of its StashHint is kept apart until then.
        """
        io = self.io_slices[slice_index]
        if not request.comp:
            return
        if io.by_txn.get(request.txn_id) is request:
            del io.by_txn[request.txn_id]
        hint_due = (request.opcode == IoOp.IO_WRITE and request.decided == "stash"
                    and request.hint_wanted and not request.hint_sent)
        if request.hint_waiting or hint_due:
            if request not in io.lingering:
                io.lingering.append(request)
            return
        if request in io.lingering:
            io.lingering.remove(request)
        self._io_release(slice_index, request)

    def _io_release(self, slice_index, request):
        """Free the tracker of an I/O request, as _retire does for a core request."""
        if request.released:
            return
        request.released = True
        if request.tracker is None:
            return
        io = self.io_slices[slice_index]
        tracker = request.tracker
        if io.by_tracker.get(tracker) is request:
            del io.by_tracker[tracker]
        self._release_tracker(slice_index, tracker, request.line)

    def _io_tracker_reused(self, slice_index, tracker):
        """Another request takes a tracker: the I/O request on it must have retired."""
        io = self.io_slices[slice_index]
        request = io.by_tracker.get(tracker)
        if request is None:
            return
        line = request.line
        if request.opcode == IoOp.IO_WRITE:
            self._check("order", request.decided is not None, slice_index, line,
                        f"tracker {tracker} reused while {request} was not decided")
            if request.decided == "stash" and request.hint_wanted:
                self._check("snoop", request.hint_sent and not request.hint_waiting, slice_index,
                            line, f"tracker {tracker} reused before the StashHint of {request} "
                            f"was sent and acked")
                request.hint_sent = True
                request.hint_waiting = set()
        self._io_release(slice_index, request)

    # Stash hints

    def _io_hint(self, slice_index, snp, line, targets):
        """A StashHint transferred on snp."""
        io = self.io_slices[slice_index]
        request = io.by_tracker.get(snp["snoop_id"])
        if not self._check("snoop", request is not None and request.line == line, slice_index,
                           line, f"StashHint from tracker {snp['snoop_id']}, which holds no I/O "
                           f"write of the line"):
            return
        wanted = request.decided == "stash" and request.hint_wanted
        self._check("snoop", wanted and not request.hint_sent, slice_index, line,
                    f"StashHint for {request} ("
                    + ("a second one" if request.hint_sent else
                       f"target_core_valid {int(request.hint_wanted)}, outcome "
                       f"{request.decided or 'not yet decided'}") + ")")
        self._check("snoop", targets == frozenset([request.target_core]), slice_index, line,
                    f"StashHint of {request} to cores {sorted(targets)}, target core "
                    f"{request.target_core}")
        request.hint_sent = True
        request.hint_waiting = set(targets)
        io.hints[snp["snoop_id"]] = request

    def _io_hint_ack(self, slice_index, ack):
        """Take an ack of a StashHint; False when the ack belongs to another snoop."""
        io = self.io_slices[slice_index]
        request = io.hints.get(ack["id"])
        if request is None or ack["core"] not in request.hint_waiting:
            return False
        request.hint_waiting.discard(ack["core"])
        if not request.hint_waiting:
            del io.hints[ack["id"]]
            self._io_try_close(slice_index, request)
        return True

    # Event port

    def _io_commit(self, slice_index, event, old, new):
        """Check a commit against the stash rules, after the shadow took it."""
        opcode = event["opcode"]
        same = old.valid and new.valid and old.line == new.line
        line = new.line if new.valid else old.line

        # Stash bit: set by I/O writes, cleared by core reads, kept by the rest
        if opcode in CORE_READS and same and old.stash:
            self._check("outcome", not new.stash, slice_index, line,
                        f"{ReqOp(opcode).name} of a stashed line left its stash bit set")
        elif opcode != ReqOp.IO_WRITE and new.valid and new.stash:
            self._check("outcome", same and old.stash, slice_index, line,
                        f"{ReqOp(opcode).name if opcode < 8 else opcode} set the stash bit")
        if opcode == ReqOp.IO_READ:
            self._check("outcome", same and (old.mode, old.payload, old.part, old.stash)
                        == (new.mode, new.payload, new.part, new.stash), slice_index, line,
                        "IoRead changed the tag entry beyond its dirty bit "
                        f"({self.slices[slice_index].dir_of(old)} to "
                        f"{self.slices[slice_index].dir_of(new)})")
            return
        if opcode != ReqOp.IO_WRITE:
            return

        io = self.io_slices[slice_index]
        request = io.by_tracker.get(event["tracker"])
        if not self._check("outcome", request is not None and request.opcode == IoOp.IO_WRITE
                           and not request.released, slice_index, line,
                           f"IoWrite commit from tracker {event['tracker']}, which holds no "
                           f"I/O write"):
            return
        if request.prior is None:
            request.prior = old if old.valid and old.line == request.line else None
        set_index = event["set"]
        target = request.target
        some, every = self._permitted(request.source, target)

        # Drop of the line's old copy
        if old.valid and old.line == request.line and not new.valid:
            self._check("outcome", request.decided is None and request.data_complete,
                        slice_index, line, f"{request} dropped the line "
                        + ("after its outcome" if request.decided else "before its data arrived"))
            request.dropped = True
            in_mask = all((cfg.way_mask >> event["way"]) & 1 for cfg in self.part_cfgs[target])
            count = (self._stashed_in_set(slice_index, set_index, target)
                     + len(self._io_fills(slice_index, request.line, set_index, target)))
            room = count < min(self.stash_quota(target))
            self._check("outcome", not (every and old.part == target and in_mask and room),
                        slice_index, line,
                        f"{request} dropped a line of partition {target} in way {event['way']} "
                        f"that it may update in place")
            return

        # Victim of an allocation, invalidated before the fill
        if not new.valid or new.line != request.line:
            self._check("outcome", not new.valid, slice_index, line,
                        f"{request} committed line {new.line:#x}")
            return

        # Stash, in place or allocated
        self._check("outcome", request.decided is None and request.data_complete, slice_index,
                    line, f"{request} stashed " + ("a second time" if request.decided else
                                                   "before its data arrived"))
        self._check("outcome", some, slice_index, line,
                    f"{request} stashed although partition {request.source} may not stash into "
                    f"partition {target}")
        self._check("outcome", new.stash and new.dirty and new.mode == DirMode.NONE
                    and new.part == target, slice_index, line,
                    f"stashed entry has stash {int(new.stash)}, dirty {int(new.dirty)}, "
                    f"{self.slices[slice_index].dir_of(new)}, partition {new.part}; expected "
                    f"stash, dirty, none, partition {target}")
        if same:
            self._check("outcome", not request.dropped and old.part == target, slice_index, line,
                        f"{request} updated in place a line of partition {old.part}")
            self._check("outcome", any((cfg.way_mask >> event["way"]) & 1
                                       for cfg in self.part_cfgs[target]), slice_index, line,
                        f"{request} updated in place way {event['way']} outside the mask of "
                        f"partition {target}")
        count = self._stashed_in_set(slice_index, set_index, target)
        quota = max(self.stash_quota(target))
        self._check("occupancy", count <= quota, slice_index, line,
                    f"partition {target} holds {count} stashed lines in set {set_index}, stash "
                    f"quota {quota}")
        self._io_decide(slice_index, request, "stash")

    def _io_alloc_part(self, slice_index, event):
        """Partition whose rules an allocation follows: the target of an I/O write."""
        if event["opcode"] != ReqOp.IO_WRITE:
            return event["req_part"]
        request = self.io_slices[slice_index].by_tracker.get(event["tracker"])
        return request.target if request is not None else event["line_part"]

    def _io_no_alloc(self, slice_index, event):
        """An EvNoAlloc: an I/O write that went to memory (core reads are checked elsewhere)."""
        opcode = event["opcode"]
        line = event["line_addr"]
        self._check("outcome", opcode != ReqOp.IO_READ, slice_index, line, "EvNoAlloc for an IoRead")
        if opcode != ReqOp.IO_WRITE:
            return
        io = self.io_slices[slice_index]
        state = self.slices[slice_index]
        request = io.by_tracker.get(event["tracker"])
        if not self._check("outcome", request is not None and request.opcode == IoOp.IO_WRITE
                           and request.line == line and not request.released, slice_index, line,
                           f"EvNoAlloc of an IoWrite from tracker {event['tracker']}, which holds "
                           f"no I/O write of the line"):
            return
        self._check("payload", event["set"] == self.build.set_of(line)
                    and event["line_part"] == request.target and event["req_part"] == request.source,
                    slice_index, line,
                    f"EvNoAlloc of {request} names set {event['set']}, partition "
                    f"{event['line_part']} charged, queue {event['req_part']}")
        self._check("outcome", request.decided is None and request.data_complete, slice_index,
                    line, f"{request} went to memory " + ("after its outcome" if request.decided
                                                          else "before its data arrived"))
        self._check("outcome", line not in state.where, slice_index, line,
                    f"{request} went to memory while the slice keeps the line")
        _, every = self._permitted(request.source, request.target)
        if every and not request.quota_full_seen and not request.no_way_seen:
            self._io_update_no_way(slice_index)
        self._check("outcome", not every or request.quota_full_seen or request.no_way_seen,
                    slice_index, line,
                    f"{request} went to memory although the stash was permitted, the set held "
                    f"fewer stashed lines of partition {request.target} than its quota and an "
                    f"invalid way of its mask stood free throughout")
        self._io_decide(slice_index, request, "memory")

    def _io_decide(self, slice_index, request, outcome):
        io = self.io_slices[slice_index]
        request.decided = outcome
        data, poison = self._new_data(request)
        self.golden.store(request.line, data, poison)
        if outcome == "stash":
            io.stashes[request.target] += 1
        else:
            io.to_memory[request.target] += 1

    def _io_update_no_way(self, slice_index):
        """Note, for every undecided I/O write, whether a stash could be placed now."""
        state = self.slices[slice_index]
        for request in self.io_slices[slice_index].by_tracker.values():
            if (request.opcode != IoOp.IO_WRITE or not request.data_complete
                    or request.decided is not None):
                continue
            set_index = self.build.set_of(request.line)
            count = (self._stashed_in_set(slice_index, set_index, request.target)
                     + len(self._io_fills(slice_index, request.line, set_index, request.target)))
            if count >= min(self.stash_quota(request.target)):
                request.quota_full_seen = True
            if request.line not in state.where and self._no_way(slice_index, request.line,
                                                                request.target):
                request.no_way_seen = True

    def _io_fills(self, slice_index, line, set_index=None, target=None):
        """Undecided stashes of other lines, which may hold a way already.

        With ``set_index`` and ``target``, only those of that set and target partition, which
        count against the target's stash quota from their allocation decision on.
        """
        state = self.slices[slice_index]
        fills = []
        for request in self.io_slices[slice_index].by_tracker.values():
            if (request.opcode == IoOp.IO_WRITE and request.decided is None
                    and request.data_complete and request.line != line
                    and request.line not in state.where
                    and self._permitted(request.source, request.target)[0]
                    and set_index in (None, self.build.set_of(request.line))
                    and target in (None, request.target)):
                fills.append(Fill(request.line, request.target))
        return fills

    # Core reads

    def _io_core_read(self, slice_index, request):
        """A core read was answered: a stashed line must have lost its stash bit."""
        state = self.slices[slice_index]
        place = state.where.get(request.line)
        if place is None:
            return
        self._check("outcome", not state.entries[place].stash, slice_index, request.line,
                    f"{CoreOp(request.opcode).name} of core {request.core} answered while the "
                    f"line still shows its stash bit")

    # End of test

    def _io_finish(self):
        for index, io in enumerate(self.io_slices):
            for request in list(io.by_txn.values()) + io.lingering:
                if request.opcode == IoOp.IO_WRITE and request.comp:
                    text = "StashHint never sent or acked"
                else:
                    text = "never completed"
                self._flag("quiescence", index, request.line, f"{request} {text}")
