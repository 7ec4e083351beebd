"""Line moves through the slice's data buffer"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import MODIFIED, CoreOp, Env, Err, SnpOp, line_in  # noqa: E402
from env.build import BEATS, LINE_SHIFT  # noqa: E402
from env.port import value  # noqa: E402
from env.streams import Stream, WriteBackFlood, make_dirty, prepare_shared  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from kls_model.maintenance import OP_DELETE, OP_READ_TAG, decode_tag  # noqa: E402

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
WB = CoreOp.WRITE_BACK
EV = CoreOp.EVICT

# Partition 0 (cores 0 and 1) owns one way of every set, the others every other way
PARTS = [0, 0, 1, 1, 2, 2, 3, 3]
ONE_WAY = 5
OTHER_WAYS = 0xFF & ~(1 << ONE_WAY)


class AxiLog:
    """AR, AW and last W transfers of every slice, by line."""

    def __init__(self, env):
        self.env = env
        self.reads = []
        self.writes = []
        self.last_beats = []
        env.cycle_hooks.append(self.step)

    def step(self):
        cycle = self.env.cycle
        for index, port in enumerate(self.env.ports):
            h, axi = port.h, port.axi
            if value(h["axi_arvalid"]) == 1 and value(h["axi_arready"]) == 1:
                self.reads.append((cycle, index, value(axi["araddr"]) >> LINE_SHIFT))
            if value(h["axi_awvalid"]) == 1 and value(h["axi_awready"]) == 1:
                self.writes.append((cycle, index, value(axi["awaddr"]) >> LINE_SHIFT))
            if value(h["axi_wvalid"]) == 1 and value(h["axi_wready"]) == 1 and value(axi["wlast"]) == 1:
                self.last_beats.append((cycle, index))

    def reads_of(self, line, since=0, until=None):
        return [cycle for cycle, _, read in self.reads
                if read == line and cycle >= since and (until is None or cycle <= until)]

    def writes_of(self, line, since=0):
        return [cycle for cycle, _, written in self.writes if written == line and cycle >= since]

    def last_beats_since(self, slice_index, since):
        return [cycle for cycle, index in self.last_beats if index == slice_index and cycle >= since]


def quiet(env):
    return (not any(core.txns for core in env.cores) and not env.ring and not env.io.busy()
            and all(port.idle() and not port.by_tracker for port in env.ports))


async def settle(env, limit=5000):
    await env.until(lambda: quiet(env), limit, "every request and ack reaching the slices")
    await env.until(lambda: not any(state.writes for state in env.model.model.slices), limit,
                    "a B response to every memory write")
    await env.cycles(10)


def shortest_ring(env):
    env.delays = {"request": (1, 1), "ack": (1, 1), "data": (1, 1), "rsp": (1, 1), "snoop": (1, 1)}
    for core in env.cores:
        core.ack_delay = (1, 1)
    for port in env.ports:
        port.prefer_ready = 1.0


async def start(dut, seed, name, core_part=None, configure=None, io=False):
    env = Env(dut, seed=seed, name=name)
    env.directed()
    if io:
        env.io.enable()
    if core_part is not None:
        env.core_part = list(core_part)

    async def setup():
        await env.regs.open_configuration()
        if configure is not None:
            await configure(env)

    await env.bring_up(setup)
    if io:
        await env.io.wait_open()
    return env


async def one_way_partition(env):
    await env.regs.set_partition(0, way_mask=1 << ONE_WAY)
    for part in (1, 2, 3):
        await env.regs.set_partition(part, way_mask=OTHER_WAYS)


def check_memory_holds_newest(env, lines, label):
    """Every line no longer in any cache holds its newest value in flat memory."""
    checked = 0
    for line in lines:
        if env.model.model.dir_state(line).present:
            continue
        if any(core.state(line) == MODIFIED for core in env.cores):
            continue
        checked += 1
        newest = env.golden.value(line)
        env.check(env.memory_line(line) == newest,
                  f"{label}: memory holds a stale value of line {line:#x}, written by {env.golden.writers.get(line)}")
    env.log.info("%s: %d lines out of the cache compared with flat memory", label, checked)
    return checked


class IoReadFlood:
    """Keeps I/O reads of resident lines in flight on one slice, run from the cycle loop."""

    def __init__(self, env, lines, source, outstanding=6):
        self.env = env
        self.lines = list(lines)
        self.source = source
        self.outstanding = outstanding
        self.active = False
        self.open = []
        self.done = 0
        self.cursor = 0
        env.cycle_hooks.append(self.step)

    def step(self):
        if self.env.in_reset:
            return
        finished = [txn for txn in self.open if txn.done.is_set()]
        self.done += len(finished)
        self.open = [txn for txn in self.open if not txn.done.is_set()]
        while self.active and len(self.open) < self.outstanding:
            self.open.append(self.env.io.read(self.lines[self.cursor % len(self.lines)], self.source))
            self.cursor += 1


@cocotb.test()
async def dirty_ack_behind_full_line_queue(dut):
    """A dirty victim whose owner acks with data on the shortest ring, while other S5 lines crowd the buffer.

    Partition 0 owns one way, so each of its misses replaces a line that core 0
    holds modified. Core 0 answers the back-invalidation one cycle after the
    snoop. Beside it, misses of partition 2 replace written-back dirty lines and
    I/O reads of partition 3 read resident lines, so that victim lines and I/O
    read lines leave S5 in most cycles. The written line must be the ack data.
    """
    env = await start(dut, 171, "dirty_ack_queue", PARTS, one_way_partition, io=True)
    log = AxiLog(env)

    # Make the victims, the dirty sets and the I/O lines
    victims = [line_in(0, set_index, 0) for set_index in range(0, 96, 4)]
    dirty_sets = list(range(512, 768, 4))
    dirty = [line_in(0, set_index, number) for set_index in dirty_sets for number in range(7)]
    resident = [line_in(0, set_index, 0) for set_index in range(256, 384, 2)]
    env.prefill(victims + dirty + resident)
    env.log.info("core 0 takes %d victims modified, partition 2 writes back %d lines", len(victims), len(dirty))
    await make_dirty(env, victims, [0], keep=True)
    await make_dirty(env, dirty, [4, 5])
    await env.wait([env.request(6, RS, line) for line in resident])
    for start_index in range(0, len(resident), 32):
        await env.wait([env.request(6, EV, line) for line in resident[start_index:start_index + 32]])
    await settle(env)
    stale = {line: env.memory_line(line) for line in victims}
    for line in victims:
        env.check(env.cores[0].state(line) == MODIFIED, f"core 0 holds victim {line:#x} in {env.cores[0].state(line)}")
    env.raise_errors()

    # Crowd S5 with victim lines and I/O read lines
    shortest_ring(env)
    fresh = (line_in(0, dirty_sets[number % len(dirty_sets)], 8 + number // len(dirty_sets)) for number in range(100000))
    stream = Stream(env, cores=[4, 5], outstanding=16, fresh=fresh)
    flood = IoReadFlood(env, resident, source=3, outstanding=8)
    stream.start()
    flood.active = True
    await env.cycles(300)

    # Replace each victim, four at a time
    writes_before = env.memories[0].write_lines
    io_before = flood.done
    start_cycle = env.cycle
    misses = []
    for number, victim in enumerate(victims):
        miss_line = line_in(0, victim & 0x3FF, 1)
        env.prefill([miss_line])
        misses.append(env.request(1, RS, miss_line, delay=1))
        if number % 4 == 3:
            await env.wait(misses[-4:], limit=3000)
            env.log.info("victims %d to %d replaced by cycle %d", number - 3, number, env.cycle)
    window = env.cycle - start_cycle
    crowd_writes = env.memories[0].write_lines - writes_before - len(victims)
    crowd_reads = flood.done - io_before
    stream.stop()
    flood.active = False
    await settle(env)

    # Compare the victims in memory with core 0's data
    env.log.info("during %d cycles: %d other victims written, %d I/O reads answered", window, crowd_writes, crowd_reads)
    env.check(crowd_writes > window // 16 and crowd_reads > window // 16,
              f"too few other S5 lines: {crowd_writes} victims, {crowd_reads} I/O reads in {window} cycles")
    for victim in victims:
        snoops = [snoop for snoop in env.snoops(victim) if snoop.cycle >= start_cycle]
        env.check(any(snoop.opcode == SnpOp.INVALIDATE and 0 in snoop.targets for snoop in snoops),
                  f"victim {victim:#x} replaced without a SnpInvalidate to core 0 ({snoops})")
        writes = log.writes_of(victim, start_cycle)
        env.check(len(writes) == 1, f"victim {victim:#x} written {len(writes)} times, once expected")
        newest = env.golden.value(victim)
        env.check(newest != stale[victim], f"core 0's data of {victim:#x} equals the old memory value")
        env.check(env.memory_line(victim) == newest,
                  f"memory holds {'the old value' if env.memory_line(victim) == stale[victim] else 'a wrong value'} "
                  f"of victim {victim:#x}, not core 0's ack data")
    env.raise_errors()
    check_memory_holds_newest(env, victims + dirty, "after the run")
    await env.finish()


@cocotb.test()
async def forward_at_last_write_beat(dut):
    """A read takes a line from its writeback entry around the cycle the entry's last W beat is accepted.

    In each round a miss evicts dirty line X into a writeback entry behind a
    held W channel. Once a read of X is accepted, W is released after a delay,
    and a miss that evicts another dirty line Y is sent in the same cycle, so
    the entry frees around the read's lookup and Y can take it next. Hits of
    other partitions keep the pipeline reading in every cycle meanwhile. With
    every other entry free, X and Y both take the lowest free entry if the
    buffer allocates that way.

    The lookup is not visible at the ports, so the delay is searched: 0 and 80
    cycles first, then halving the interval between the longest delay whose
    read went to memory and the shortest that took the entry. The last rounds
    alternate between the two delays one cycle apart, where the last W beat
    meets the read's lookup. The read waits for the evicting miss, whose
    tracker keeps X as its victim until the fill, so the boundary lies about
    120 cycles after the read's acceptance.
    """
    env = await start(dut, 181, "forward_last_beat", PARTS, one_way_partition)
    log = AxiLog(env)
    memory = env.memories[0]
    rounds = 14
    memory_delay, entry_delay = None, None

    # Two dirty lines in partition 0's way for each round, one set each
    sets = [8 + 2 * number for number in range(2 * rounds)]
    dirty = [line_in(0, set_index, 0) for set_index in sets]
    env.prefill(dirty)
    env.log.info("writing back %d dirty lines of partition 0", len(dirty))
    await make_dirty(env, dirty, [0, 1])

    # Hot lines of the other partitions, away from those sets
    hot = [line_in(0, set_index, 1) for set_index in range(801, 1024, 4)]
    env.prefill(hot)
    await prepare_shared(env, hot, first=2, second=6)
    await settle(env)
    shortest_ring(env)
    stream = Stream(env, cores=[2, 3, 6, 7], outstanding=8, lines=hot)

    outcomes = []
    for number in range(rounds):
        if number < 2:
            delay = (0, 80)[number]
        elif memory_delay is None or entry_delay is None:
            delay = 80 + 20 * number
        elif entry_delay - memory_delay > 1:
            delay = (memory_delay + entry_delay) // 2
        else:
            delay = (memory_delay, entry_delay)[number % 2]
        line, other = dirty[2 * number], dirty[2 * number + 1]
        written = env.golden.value(line)
        begin = env.cycle

        # Evict X behind a held W channel
        memory.hold("w")
        evicting = line_in(0, line & 0x3FF, 2)
        env.prefill([evicting])
        first_miss = env.request(1, RS, evicting, delay=1)
        await env.until(lambda: log.writes_of(line, begin), 1000, f"the AW of line {line:#x}")

        # Read X, then release W and evict Y a set number of cycles after the read's acceptance
        stream.start()
        await env.cycles(30)
        reader = env.request(4, RS, line, delay=1)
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
        stream.stop()
        await env.wait([first_miss, second_miss], limit=5000)
        await settle(env)

        beats = log.last_beats_since(0, released)
        from_entry = not log.reads_of(line, reader.accepted, reader.answered_at_port)
        outcomes.append((delay, from_entry))
        if from_entry:
            entry_delay = delay if entry_delay is None else min(entry_delay, delay)
        else:
            memory_delay = delay if memory_delay is None else max(memory_delay, delay)
        commits = [event.cycle for event in env.commit_log.get(line, []) if event.cycle >= reader.accepted]
        env.log.info("round %d, delay %d: read accepted at cycle %d, W released at %d, first last beat at %s, AW of Y at %s, "
                     "EvCommit of the read at %s, answered at %s, %s, %.2f requests accepted a cycle", number,
                     delay, reader.accepted, released, beats[0] if beats else None, log.writes_of(other, begin)[:1],
                     commits[:1], reader.answered_at_port, "from the entry" if from_entry else "from memory",
                     busy_share)
        env.check(reader.data == written, f"round {number}: the read of {line:#x} did not return its written-back data")
        env.check(env.memory_line(line) == written, f"round {number}: memory holds a wrong value of {line:#x}")
        env.check(len(log.writes_of(other, begin)) == 1, f"round {number}: line Y {other:#x} was not written once")
        env.check(env.memory_line(other) == env.golden.value(other),
                  f"round {number}: memory holds a wrong value of Y {other:#x}, which took the entry next")
        env.check(busy_share >= 0.5, f"round {number}: only {busy_share:.2f} requests accepted a cycle around the read")
        env.raise_errors()
    env.log.info("delays and paths: %s", ", ".join(f"{delay} {'entry' if item else 'memory'}"
                                                    for delay, item in outcomes))
    env.check(memory_delay is not None and entry_delay is not None,
              "the delays did not cross the cycle in which the entry frees (every read took the same path)")
    env.check(memory_delay is None or entry_delay is None or entry_delay - memory_delay == 1,
              f"the search ended {memory_delay} and {entry_delay} cycles apart, not one")
    check_memory_holds_newest(env, dirty, "after the rounds")
    await env.finish()


@cocotb.test()
async def poisoned_memory_beat_stays_poisoned(dut):
    """An R error on one beat poisons that beat in the fill, the tag entry and every later hit."""
    env = await start(dut, 201, "poisoned_beat")
    for beat in range(BEATS):
        line = line_in(0, 700 + beat, 0)
        env.prefill([line])
        env.memories[0].inject_read_error(line, {beat})
        env.expected_poison[line] = 1 << beat
        errors_before = len(env.errors_seen(Err.AXI_READ))
        miss = await env.run(0, RS, line)
        env.check(miss.poison == 1 << beat, f"beat {beat}: miss returned poison {miss.poison:#x}")
        await env.until(lambda: len(env.errors_seen(Err.AXI_READ)) > errors_before, 300,
                        f"ErrAxiRead for beat {beat}")
        await env.run(0, EV, line)
        await settle(env)
        set_index, way = env.model.model.slices[0].where[line]
        await env.regs.send_maintenance(0, OP_READ_TAG, set_index, way)
        tag = decode_tag(await env.regs.collect_maintenance(0))
        env.check(tag["poison"] == 1 << beat, f"beat {beat}: tag entry poison {tag['poison']:#x}")
        for core in (1, 2, 5, 6):
            reads = env.memories[0].read_lines
            hit = await env.run(core, RS, line)
            env.log.info("beat %d: hit by core %d returned poison %#x", beat, core, hit.poison)
            env.check(hit.poison == 1 << beat, f"beat {beat}: hit by core {core} returned poison {hit.poison:#x}")
            env.check(env.memories[0].read_lines == reads, f"beat {beat}: the read of core {core} went to memory")
            await env.run(core, EV, line)
        env.raise_errors()
    await env.finish()


async def stash_to_memory(env, log, label, line, **kwargs):
    """Send an IoWrite that must go to memory, then read the line back from memory."""
    before = env.memory_line(line)
    txn = await env.io.run_write(line, **kwargs)
    await settle(env)
    env.log.info("%s: %s", label, txn)
    env.check(txn.outcome == "memory", f"{label}: the IoWrite was not sent to memory ({txn})")
    env.check(txn.data != before, f"{label}: the IoWrite data equals the old memory value")
    env.check(env.memory_line(line) == txn.data, f"{label}: memory does not hold the IoWrite data of {line:#x}"
                                                 f"{' (it holds the old value)' if env.memory_line(line) == before else ''}")
    env.check(not env.model.model.dir_state(line).present, f"{label}: the slice kept line {line:#x}")
    since = env.cycle
    read = await env.run(6, RS, line)
    env.check(bool(log.reads_of(line, since)), f"{label}: the read of {line:#x} was not served from memory")
    env.check(read.data == txn.data, f"{label}: the read from memory did not return the IoWrite data")
    await env.run(6, EV, line)
    env.raise_errors()


async def dirty_evictions(env, set_index, count=4):
    """Pass written-back lines of partition 1 through the writeback entries."""
    lines = [line_in(0, set_index, number) for number in range(4 + count)]
    env.prefill(lines)
    await make_dirty(env, lines[:4], [4])
    await env.wait([env.request(5, RS, line) for line in lines[4:]])
    await settle(env)


@cocotb.test()
async def stash_lines_reach_memory(dut):
    """A denied, an over-quota and a no-room stash each write the I/O line, read back from memory."""
    async def configure(env):
        await env.regs.set_partition(0, way_mask=0x0F, stash_quota=1)
        await env.regs.set_partition(1, way_mask=0xF0, stash_quota=2)

    env = await start(dut, 211, "stash_memory", [0, 0, 0, 0, 1, 1, 1, 1], configure, io=True)
    log = AxiLog(env)

    # Denied: partition 0 may not stash into partition 1
    await dirty_evictions(env, 60)
    absent, present = line_in(0, 61, 0), line_in(0, 61, 1)
    env.prefill([absent, present])
    await env.run(5, RS, present)
    await settle(env)
    await stash_to_memory(env, log, "denied stash", absent, source=0, target=1)
    await dirty_evictions(env, 62)
    await stash_to_memory(env, log, "denied stash over a slice copy", present, source=0, target=1)

    # Over quota: the second stashed line of a set
    await dirty_evictions(env, 64)
    first, second = line_in(0, 65, 0), line_in(0, 65, 1)
    env.prefill([first, second])
    one = await env.io.run_write(first, source=0)
    env.check(one.outcome == "stash", f"the first stash into set 65 went to {one.outcome}")
    await stash_to_memory(env, log, "over-quota stash", second, source=0)

    # No eligible way: the target's ways of the set are deleted
    for way in range(4):
        await env.regs.send_maintenance(0, OP_DELETE, 67, way)
        env.check(env.regs.served(await env.regs.collect_maintenance(0)), f"deletion of set 67 way {way} not served")
    await dirty_evictions(env, 66)
    await stash_to_memory(env, log, "stash with no eligible way", line_in(0, 67, 0), source=0)
    await env.finish()


@cocotb.test()
async def streams_with_victims_flood_and_acks(dut):
    """Misses over dirty and owned victims, a WriteBack flood and snoop-ack data at once, against flat memory."""
    env = await start(dut, 221, "mixed_moves")
    written_back = [line_in(0, set_index, number) for set_index in range(0, 256, 8) for number in range(8)]
    owned = [line_in(0, set_index, number) for set_index in range(4, 260, 8) for number in range(8)]
    flooded = [line_in(0, set_index, 0) for set_index in range(600, 664, 2)]
    env.prefill(written_back + owned + flooded)
    env.log.info("preparing %d written-back, %d owned and %d flooded lines", len(written_back), len(owned), len(flooded))
    await make_dirty(env, written_back, range(8))
    await make_dirty(env, owned, [2, 3], keep=True)
    await env.wait([env.request(6, RU, line) for line in flooded])
    await settle(env)
    shortest_ring(env)

    # Run every stream at once
    back_sets = list(range(0, 256, 8))
    owned_sets = list(range(4, 260, 8))
    misses = Stream(env, cores=[0, 1], outstanding=12,
                    fresh=(line_in(0, back_sets[n % 32], 8 + n // 32) for n in range(100000)))
    owned_misses = Stream(env, cores=[4, 5], outstanding=12,
                          fresh=(line_in(0, owned_sets[n % 32], 8 + n // 32) for n in range(100000)))
    flood = WriteBackFlood(env, {6: flooded}, outstanding=12)
    readers = Stream(env, cores=[7], outstanding=6, lines=flooded)
    snoops_before = len(env.snoops())
    for item in (misses, owned_misses, flood, readers):
        item.start()
    for step in range(6):
        await env.cycles(500)
        env.log.info("cycle %d: %d lines written to memory, %d WriteBacks, %d flooded lines read by core 7",
                     env.cycle, env.memories[0].write_lines, flood.write_backs, len(readers.txns))
    for item in (misses, owned_misses, flood, readers):
        item.stop()
    await env.drain()
    await settle(env)

    # Check what each stream did, then memory
    acks = [snoop for snoop in env.snoops()[snoops_before:] if snoop.line in set(flooded)]
    shared = [snoop for snoop in acks if snoop.opcode == SnpOp.SHARED]
    env.log.info("%d WriteBacks, %d SnpShared of flooded lines, %d misses", flood.write_backs, len(shared),
                 len(misses.txns) + len(owned_misses.txns))
    env.check(flood.write_backs >= 200, f"only {flood.write_backs} WriteBacks in the flood")
    env.check(len(shared) >= 50, f"only {len(shared)} SnpShared of flooded lines, the acks carried little data")
    checked = check_memory_holds_newest(env, written_back + owned, "dirty and owned victims")
    env.check(checked >= 200, f"only {checked} victims left the cache")
    await env.finish()
