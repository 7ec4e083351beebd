"""Data buffer review cases at the ports"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import CORES, SHARED, Ack, CoreOp, DirMode, Env, Err, Rsp, Traffic, line_in, slice_of  # noqa: E402
from env.build import BEATS, LINE_BITS, beat_of  # noqa: E402
from env.inject import flip_data  # noqa: E402
from env.port import value  # noqa: E402
from env.streams import Stream, make_dirty, prepare_shared  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from kls_model.maintenance import OP_DELETE, OP_READ_TAG, decode_tag  # noqa: E402
from test_dbuf import (PARTS, AxiLog, IoReadFlood, check_memory_holds_newest, one_way_partition,  # noqa: E402
                       settle, shortest_ring, start)
from test_deletion import inject  # noqa: E402
from test_random import pool, run_random  # noqa: E402

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
WB = CoreOp.WRITE_BACK
EV = CoreOp.EVICT


def clean_beats_equal(data, expected, poison):
    return all(beat_of(data, beat) == beat_of(expected, beat) for beat in range(BEATS) if not (poison >> beat) & 1)


async def tag_poison(env, line):
    """Poison bits of a line's tag entry, read through a maintenance tag read."""
    set_index, way = env.model.model.slices[slice_of(line)].where[line]
    await env.regs.send_maintenance(slice_of(line), OP_READ_TAG, set_index, way)
    return decode_tag(await env.regs.collect_maintenance(slice_of(line)))["poison"]


async def drop_copies(env, line, cores=range(CORES)):
    """Evict every clean private copy of a line."""
    evicts = [env.request(core, EV, line) for core in cores if env.cores[core].can_issue(EV, line)]
    await env.wait(evicts)


@cocotb.test()
async def forward_replayed_at_last_write_beat(dut):
    """A read forwards from a writeback entry at its last W beat while other S5 lines crowd the line queue.

    Partition 0 owns one way. In each round a miss of partition 0 evicts dirty
    line X into entry E behind a held W channel, and a read of X by core 3 is
    then sent. A set number of cycles after the read's acceptance W is
    released, so E's burst goes first, and a miss that evicts dirty line Y is
    sent. Meanwhile ReadUnique misses of partition 2 over dirty victims sleep
    on the full writeback buffer and wake as W drains, I/O reads of partition
    3 read resident lines, and hits of partition 1 keep the pipeline busy, so
    S5 lines leave in most cycles around the read's lookup. E is taken again
    by Y or by one of those victims.

    The delay is searched as in the forwarding test of the data buffer: 0 and
    80 cycles first, then halving between the longest delay whose read went to
    memory and the shortest that took the entry, then alternating at the two
    delays. The read must return X's written-back data in every round.
    """
    env = await start(dut, 301, "forward_replay", PARTS, one_way_partition, io=True)
    log = AxiLog(env)
    memory = env.memories[0]
    rounds = 12
    memory_delay, entry_delay = None, None

    # Dirty lines X and Y of partition 0, one set each
    sets = [8 + 2 * number for number in range(2 * rounds)]
    dirty = [line_in(0, set_index, 0) for set_index in sets]
    env.prefill(dirty)
    env.log.info("writing back %d dirty lines of partition 0", len(dirty))
    await make_dirty(env, dirty, [0, 1])

    # Written-back lines of partition 2, resident lines for I/O reads and hot lines of partition 1
    crowd_sets = list(range(512, 640, 4))
    crowd_dirty = [line_in(0, set_index, number) for set_index in crowd_sets for number in range(7)]
    resident = [line_in(0, set_index, 0) for set_index in range(256, 384, 2)]
    hot = [line_in(0, set_index, 1) for set_index in range(801, 1024, 4)]
    env.prefill(crowd_dirty + resident + hot)
    env.log.info("partition 2 writes back %d lines, %d lines for I/O reads, %d hot lines", len(crowd_dirty),
                 len(resident), len(hot))
    await make_dirty(env, crowd_dirty, [4, 5])
    await env.wait([env.request(6, RS, line) for line in resident])
    for first in range(0, len(resident), 32):
        await env.wait([env.request(6, EV, line) for line in resident[first:first + 32]])
    await prepare_shared(env, hot, first=2, second=7)
    await settle(env)
    shortest_ring(env)

    fresh = (line_in(0, crowd_sets[number % len(crowd_sets)], 8 + number // len(crowd_sets))
             for number in range(100000))
    # Owned victims keep the writes and ack lines going once the written-back ones are used up
    misses = Stream(env, cores=[4, 5], outstanding=12, fresh=fresh, op=RU)
    hits = Stream(env, cores=[2, 6, 7], outstanding=8, lines=hot)
    flood = IoReadFlood(env, resident, source=3, outstanding=8)

    outcomes = []
    for number in range(rounds):
        if number < 2:
            delay = (0, 80)[number]
        elif memory_delay is None or entry_delay is None:
            delay = 80 + 20 * number
        elif entry_delay - memory_delay > 1:
            delay = (memory_delay + entry_delay) // 2
        else:
            delay = (min(memory_delay, entry_delay), max(memory_delay, entry_delay))[number % 2]
        line, other = dirty[2 * number], dirty[2 * number + 1]
        written = env.golden.value(line)
        begin = env.cycle

        # Evict X behind a held W channel, then start the crowd
        memory.hold("w")
        evicting = line_in(0, line & 0x3FF, 2)
        env.prefill([evicting])
        first_miss = env.request(1, RS, evicting, delay=1)
        await env.until(lambda: log.writes_of(line, begin), 1000, f"the AW of line {line:#x}")
        writes_before = memory.write_lines
        reads_before = flood.done
        for item in (misses, hits):
            item.start()
        flood.active = True
        await env.cycles(30)

        # Read X, then release W and evict Y a set number of cycles after the read's acceptance
        reader = env.request(3, RS, line, delay=1)
        accepted_before = env.ports[0].accepted_count()
        await env.until(lambda: reader.accepted is not None, 500, "acceptance of the read")
        await env.cycles(delay)
        memory.hold("w", False)
        released = env.cycle
        second_fill = line_in(0, other & 0x3FF, 2)
        env.prefill([second_fill])
        second_miss = env.request(0, RS, second_fill, delay=1)
        await env.wait([reader], limit=3000)
        await env.cycles(20)
        busy_share = (env.ports[0].accepted_count() - accepted_before) / max(1, env.cycle - reader.accepted)
        crowd_writes = memory.write_lines - writes_before
        crowd_reads = flood.done - reads_before
        for item in (misses, hits):
            item.stop()
        flood.active = False
        await env.wait([first_miss, second_miss], limit=5000)
        await settle(env)
        if env.cores[3].state(line) is not None:
            await env.run(3, EV, line)

        # Check the read against the written-back value
        beats = log.last_beats_since(0, released)
        from_entry = not log.reads_of(line, reader.accepted, reader.answered_at_port)
        outcomes.append((delay, from_entry))
        if from_entry:
            entry_delay = delay if entry_delay is None else min(entry_delay, delay)
        else:
            memory_delay = delay if memory_delay is None else max(memory_delay, delay)
        env.log.info("round %d, delay %d: read accepted at %d, W released at %d, first last beat at %s, answered "
                     "at %s, %s; %.2f requests accepted a cycle, %d lines written and %d I/O reads answered "
                     "meanwhile", number, delay, reader.accepted, released, beats[0] if beats else None,
                     reader.answered_at_port, "from the entry" if from_entry else "from memory", busy_share,
                     crowd_writes, crowd_reads)
        env.check(reader.data == written and reader.poison == 0,
                  f"round {number}: the read of {line:#x} did not return its written-back data"
                  f"{' (it returned the value of Y)' if reader.data == env.golden.value(other) else ''}")
        env.check(env.memory_line(line) == written, f"round {number}: memory holds a wrong value of {line:#x}")
        env.check(env.memory_line(other) == env.golden.value(other),
                  f"round {number}: memory holds a wrong value of Y {other:#x}")
        env.check(busy_share >= 0.5, f"round {number}: only {busy_share:.2f} requests accepted a cycle around the read")
        env.check(crowd_writes >= 8 and crowd_reads >= 16,
                  f"round {number}: too few other S5 lines ({crowd_writes} lines written, {crowd_reads} I/O reads)")
        env.raise_errors()

    # The search must have crossed the cycle in which E frees
    env.log.info("delays and paths: %s", ", ".join(f"{delay} {'entry' if item else 'memory'}"
                                                    for delay, item in outcomes))
    env.check(memory_delay is not None and entry_delay is not None,
              "the delays did not cross the cycle in which the entry frees (every read took the same path)")
    env.check(memory_delay is None or entry_delay is None or abs(entry_delay - memory_delay) <= 1,
              f"the search ended {memory_delay} and {entry_delay} cycles apart, not at most one")
    check_memory_holds_newest(env, dirty + crowd_dirty, "after the rounds")
    await env.finish()


@cocotb.test()
async def poisoned_line_written_back(dut):
    """A poisoned line is read with ReadUnique, written back with one beat poisoned and read again.

    The line is poisoned by R errors, or in the last case by an uncorrectable
    word in the data array of a resident line. The core writes new data into
    the clean beats and keeps one beat poisoned, so the WriteBack replaces
    the line's poison bits with exactly that beat.
    Every later read, from the slice and from memory after the line is
    deleted with writeback, returns that beat poisoned and the written data in
    the others.
    """
    env = await start(dut, 311, "poisoned_write_back", io=True)
    memory = env.memories[0]
    writer = env.cores[0]
    writer.store_after_unique = 0.0
    cases = [({beat}, beat, "R error") for beat in range(BEATS)]
    cases += [({0, 1}, 1, "R error"), ({2, 3}, 2, "R error"), ({1}, 1, "array error")]
    for number, (errors, kept, cause) in enumerate(cases):
        line = line_in(0, 720 + number, 0)
        label = f"{cause} on beats {sorted(errors)}, beat {kept} kept poisoned"
        env.prefill([line])
        read_poison = sum(1 << beat for beat in errors)
        if cause == "R error":
            memory.inject_read_error(line, errors)
        else:
            # Make the line resident and clean, then break one word of the beat in its way
            await env.run(4, RS, line)
            await env.run(4, EV, line)
            await settle(env)
            set_index, way = env.model.model.slices[0].where[line]
            env.model.model.expect_error(Err.DATA_POISONED, 2)
            await inject(env, flip_data, 0, set_index, way, kept, 0, bits=2)
            env.model.model.golden.poison(line, read_poison)
        env.expected_poison[line] = read_poison

        # Read exclusively, then write every beat but keep one poisoned
        unique = await env.run(0, RU, line)
        env.check(unique.poison == read_poison, f"{label}: ReadUnique returned poison {unique.poison:#x}")
        written = env.rng.getrandbits(LINE_BITS)
        poison = 1 << kept
        writer.lines[line] = ("M", written, poison)
        env.holders.set(line, 0, "M")
        env.golden.values[line] = written
        env.golden.writers[line] = 0
        env.model.call("store", line, written, poison)
        env.expected_poison[line] = poison
        await env.run(0, WB, line)
        await settle(env)
        tag = await tag_poison(env, line)
        env.check(tag == poison, f"{label}: tag entry poison {tag:#x} after the WriteBack, {poison:#x} expected")

        # Read it again from cores and I/O
        for core in (1, 2):
            reread = await env.run(core, RS, line)
            env.log.info("%s: core %d reads poison %#x", label, core, reread.poison)
            env.check(reread.poison == poison and clean_beats_equal(reread.data, written, poison),
                      f"{label}: core {core} read poison {reread.poison:#x}, {poison:#x} and the written data "
                      f"expected")
        io_read = await env.io.run_read(line, source=0)
        env.check(io_read.poison == poison and clean_beats_equal(io_read.data, written, poison),
                  f"{label}: IoRead returned poison {io_read.poison:#x}")
        await drop_copies(env, line)
        await settle(env)

        # Delete the way, so the line goes to memory with WUSER, and read it from memory
        set_index, way = env.model.model.slices[0].where[line]
        await env.regs.send_maintenance(0, OP_DELETE, set_index, way)
        env.check(env.regs.served(await env.regs.collect_maintenance(0)), f"{label}: deletion not served")
        await settle(env)
        stored = memory.stored_poison.get(line, 0)
        env.check(stored == poison and clean_beats_equal(env.memory_line(line), written, poison),
                  f"{label}: memory holds poison {stored:#x}, {poison:#x} and the "
                  f"written data expected")
        from_memory = await env.run(3, RS, line)
        env.check(from_memory.poison == poison and clean_beats_equal(from_memory.data, written, poison),
                  f"{label}: the read from memory returned poison {from_memory.poison:#x}")
        await drop_copies(env, line)
        env.raise_errors()
    await env.finish()


class AckWatch:
    """Cycles of the last I/O write beat of one write and of one core's AckData, on slice 0."""

    def __init__(self, env, core):
        self.env = env
        self.core = core
        self.txn = None
        self.last_beat = None
        self.ack_data = []
        env.cycle_hooks.append(self.step)

    def arm(self, txn):
        self.txn = txn
        self.last_beat = None
        self.ack_data = []

    def step(self):
        h = self.env.ports[0].h
        if self.txn is not None and self.last_beat is None and self.txn.beats_sent == BEATS:
            self.last_beat = self.env.cycle
        if value(h["snp_ack_valid"]) == 1 and value(h["snp_ack_ack"]) == Ack.DATA and \
                value(h["snp_ack_core"]) == self.core:
            self.ack_data.append(self.env.cycle)


def which(data, dirty):
    return "core 2's dirty data" if data == dirty else "a wrong value"


@cocotb.test()
async def stash_over_late_dirty_ack(dut):
    """A permitted and a denied stash over a line a core owns modified, whose AckData comes after the I/O beats.

    Core 2 owns each line modified and answers the invalidation after a set
    delay. The line afterwards, read by core 3 and for the denied stash also
    in memory, must hold the I/O data and never core 2's dirty data.
    """
    async def configure(env):
        await env.regs.set_partition(0, stash_quota=2)

    env = await start(dut, 321, "stash_late_ack", configure=configure, io=True)
    owner = env.cores[2]
    watch = AckWatch(env, 2)
    number = 0
    for target, expected in ((0, "stash"), (1, "memory")):
        for ack_delay in (1, 6, 20, 60):
            label = f"{'permitted' if target == 0 else 'denied'} stash, ack after {ack_delay} cycles"
            line = line_in(0, 740 + number, 0)
            number += 1
            env.prefill([line])
            owner.ack_delay = None
            await env.run(2, RU, line)
            await settle(env)
            dirty = env.golden.value(line)
            env.check(owner.state(line) == "M" and dirty != env.memory_line(line),
                      f"{label}: core 2 does not hold line {line:#x} modified")

            # Stash while core 2 answers late
            owner.ack_delay = (ack_delay, ack_delay)
            txn = env.io.write(line, source=0, target=target)
            watch.arm(txn)
            await env.io.wait(txn)
            await settle(env)
            env.log.info("%s: %s, last I/O beat at %s, AckData of core 2 at %s", label, txn, watch.last_beat,
                         watch.ack_data)
            env.check(txn.outcome == expected, f"{label}: outcome {txn.outcome}, {expected} expected")
            env.check(len(watch.ack_data) == 1, f"{label}: core 2 sent {len(watch.ack_data)} AckData, one expected")
            if ack_delay >= 20:
                env.check(watch.ack_data and watch.last_beat is not None and watch.ack_data[0] > watch.last_beat,
                          f"{label}: the AckData did not come after the last I/O beat")
            env.check(txn.data != dirty, f"{label}: the I/O data equals core 2's data")
            if expected == "memory":
                env.check(env.memory_line(line) == txn.data,
                          f"{label}: memory holds {which(env.memory_line(line), dirty)}, not the I/O data")

            # Read the line back
            owner.ack_delay = None
            reader = await env.run(3, RS, line)
            env.check(reader.data == txn.data, f"{label}: core 3 read {which(reader.data, dirty)}, not the I/O data")
            await drop_copies(env, line)
            env.raise_errors()
    await env.finish()


class PooledEvicts:
    """Sends back-to-back Evicts from every holder of a line under a pool pointer, run from the cycle loop.

    It picks a line whose tracked pool vector has two or more cores, every one
    of which holds the line shared with no request open on it, and sends their
    Evicts in consecutive cycles, so the last one empties the vector. It also
    keeps the dataless response channel ready a quarter of the time.
    """

    def __init__(self, env, lines, gap=(10, 30), rsp_ready=0.25):
        self.env = env
        self.lines = list(lines)
        self.gap = gap
        self.rsp_ready = rsp_ready
        self.next_cycle = 0
        self.groups = []
        self.wb_comps = {}
        env.cycle_hooks.append(self.step)

    def step(self):
        env = self.env
        if env.in_reset:
            return
        for port in env.ports:
            h = port.h
            if value(h["core_rsp_valid"]) == 1 and port.ready["rsp"] and value(h["core_rsp_rsp"]) == Rsp.WB_COMP:
                key = (value(h["core_rsp_core"]), value(h["core_rsp_txn_id"]))
                self.wb_comps.setdefault(key, []).append(env.cycle)
        if env.traffic is None or env.cycle < self.next_cycle:
            return

        # Slow the dataless responses further, so RspWbComps wait while the last Evict commits
        for port in env.ports:
            port.ready_probability["rsp"] = self.rsp_ready
        for line in env.rng.sample(self.lines, len(self.lines)):
            state = env.model.model.slices[slice_of(line)].state(line)
            if not state.present or state.mode != DirMode.POOL or state.vector is None or len(state.vector) < 2:
                continue
            if state.leaving or any(core.busy(line) for core in env.cores):
                continue
            if not all(env.cores[core].state(line) == SHARED for core in state.vector):
                continue
            cores = sorted(state.vector)
            env.rng.shuffle(cores)
            evicts = [env.request(core, EV, line, delay=1) for core in cores]
            self.groups.append((env.cycle, line, evicts))
            break
        self.next_cycle = env.cycle + env.rng.randint(*self.gap)

    def emptied(self):
        """Groups whose vector an Evict emptied, and those emptied before the RspWbComp of an earlier Evict.

        The last Evict to be accepted empties the vector. In the second kind the
        commit meets two or more Evicts of the group whose RspWbComp is still due.
        """
        emptied, early = 0, 0
        for cycle, line, evicts in self.groups:
            commits = [event.cycle for event in self.env.commit_log.get(line, [])
                       if event.cycle > cycle and event.opcode == EV and event.line_valid
                       and event.dir_mode == DirMode.NONE]
            if not commits:
                continue
            emptied += 1
            earlier = sorted(evicts, key=lambda txn: txn.accepted or 0)[:-1]
            # Transaction ids are reused, so take the first RspWbComp after the group was sent
            answered = [min((at for at in self.wb_comps.get((txn.core, txn.txn_id), []) if at > cycle), default=None)
                        for txn in earlier]
            if any(at is None or commits[0] < at for at in answered):
                early += 1
        return emptied, early


@cocotb.test()
async def random_backpressure_pooled_evicts(dut):
    """Random traffic under backpressure with every holder of a pooled line evicting it back to back."""
    env = Env(dut, seed=331, name="random_pool_evicts")
    lines = pool((9, 500), 6)
    evicts = PooledEvicts(env, lines)
    await run_random(env, lines, 20000, Traffic(lines, activity=0.2, unique=0.15, upgrade=0.05), backpressure=0.5)
    emptied, early = evicts.emptied()
    env.log.info("%d groups of Evicts sent to pooled lines, %d emptied the vector, %d of them before the RspWbComp "
                 "of an earlier Evict of the group", len(evicts.groups), emptied, early)
    env.check(len(evicts.groups) >= 20, f"only {len(evicts.groups)} groups of Evicts to pooled lines")
    env.check(early >= 5, f"only {early} pool vectors emptied before the RspWbComp of an earlier Evict")
    env.raise_errors()


class OwnerCycle:
    """Cores take lines of a set as owner with ReadShared and give them up with Evict, run from the cycle loop.

    The lines are left in state none, so each ReadShared hits and makes its
    core the owner and each Evict clears the owner, and both write the tag row.
    """

    def __init__(self, env, cores, lines):
        self.env = env
        self.cores = list(cores)
        self.lines = list(lines)
        self.active = False
        self.txns = []
        env.cycle_hooks.append(self.step)

    def step(self):
        env = self.env
        if env.in_reset or not self.active:
            return
        for core in self.cores:
            model = env.cores[core]
            if model.outstanding() >= 2:
                continue
            held = [line for line in self.lines if model.can_issue(EV, line)]
            if held:
                self.txns.append(model.issue(EV, held[0]))
                continue
            free = [line for line in self.lines if model.can_issue(RS, line)
                    and not any(other.busy(line) or other.holds(line) for other in env.cores)]
            if free:
                self.txns.append(model.issue(RS, env.rng.choice(free)))


def set_commits_near(env, set_index, line, cycle, window=4):
    """Distances from a commit of a line to the commits of other lines of its set within a window after it."""
    return sorted(event.cycle - cycle for events in env.commit_log.values() for event in events
                  if event.slice == slice_of(line) and event.set == set_index and event.line_addr != line
                  and 0 <= event.cycle - cycle <= window)


@cocotb.test()
async def poisoned_fill_beside_set_traffic(dut):
    """A fill with one beat poisoned by an R error while other lines of its set are read and written in every cycle.

    Four of the seven other lines of the set are under a cluster vector and
    read by a hit stream of five cores, and the other three are taken as
    owner and evicted again by two cores, so operations that read and write
    the tag row pass the pipeline in the cycles around the fill. Reads of the
    line by three of the stream's cores wait behind the miss and pass right
    after it, and the stream then reads the line too. The model checks every data response of the line for exactly
    that beat poisoned.
    """
    env = await start(dut, 341, "poisoned_fill_set")
    shortest_ring(env)
    memory = env.memories[0]
    close = 0
    for number in range(2 * BEATS):
        beat = number % BEATS
        set_index = 900 + number
        others = [line_in(0, set_index, tag) for tag in range(7)]
        line = line_in(0, set_index, 7)
        label = f"set {set_index}, beat {beat}"
        env.prefill(others + [line])
        await prepare_shared(env, others[:4], first=4, second=0)
        await env.wait([env.request(6, RS, other) for other in others[4:]])
        await env.wait([env.request(6, EV, other) for other in others[4:]])
        await settle(env)
        memory.inject_read_error(line, {beat})
        env.expected_poison[line] = 1 << beat

        # Miss while the set is read and written in every cycle, with readers of the line waiting behind it
        stream = Stream(env, cores=[1, 2, 3, 4, 5], outstanding=8, lines=others[:4])
        owners = OwnerCycle(env, [6, 7], others[4:])
        stream.start()
        owners.active = True
        # Shift the miss by three cycles a round, so the owner changes meet the fill at other distances
        await env.cycles(40 + 3 * number)
        hits_before = len(stream.txns)
        owned_before = len(owners.txns)
        miss = env.request(0, RS, line, delay=1)
        waiting = [env.request(core, RS, line, delay=2) for core in (1, 2, 3)]
        await env.wait([miss] + waiting, limit=3000)
        stream.lines.append(line)
        await env.cycles(60)
        stream.stop()
        owners.active = False
        await env.drain()

        # Check every read of the line and the tag entry
        hits = len(stream.txns) - hits_before
        owned = len(owners.txns) - owned_before
        fill = min(event.cycle for event in env.commit_log.get(line, []) if event.cycle >= miss.issued)
        near = set_commits_near(env, set_index, line, fill)
        close += bool(near)
        reads = [txn for txn in stream.txns if txn.line == line] + [miss] + waiting
        env.log.info("%s: %d reads by the stream, %d ReadShared and Evict of owned lines, fill committed at %d with "
                     "commits of other lines of the set %s cycles after it, line read %d times, poison %s", label,
                     hits, owned, fill, near, len(reads), sorted({txn.poison for txn in reads}))
        for txn in reads:
            env.check(txn.poison == 1 << beat and clean_beats_equal(txn.data, env.golden.value(line), 1 << beat),
                      f"{label}: read of core {txn.core} answered at {txn.answered} returned poison {txn.poison:#x}")
        env.check(hits + owned >= 100 and owned >= 20,
                  f"{label}: only {hits} reads and {owned} owner changes in the set")
        tag = await tag_poison(env, line)
        env.check(tag == 1 << beat, f"{label}: tag entry poison {tag:#x}")
        await drop_copies(env, line)
        env.cycle_hooks.remove(stream.step)
        env.cycle_hooks.remove(owners.step)
        env.raise_errors()
    env.log.info("%d of %d fills had a commit of another line of the set within four cycles", close, 2 * BEATS)
    env.check(close >= BEATS, f"only {close} fills had a commit of another line of the set within four cycles")
    await env.finish()
