"""Reads and writes of a line under writeback"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import DataResp, DirMode, Env, MODIFIED, CoreOp, line_in  # noqa: E402
from env.build import LINE_SHIFT  # noqa: E402
from env.port import value  # noqa: E402

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
WB = CoreOp.WRITE_BACK

# Cores 0 to 3 share one way of every set, 4 and 5 are at their maximum, 6 and 7 use every way
PARTS = [0, 0, 0, 0, 1, 1, 2, 2]
VICTIM_WAY = 5
HOLD_CYCLES = 600

WINDOW_NAMES = {"aw": "AWREADY held", "w": "WREADY held", "b": "BVALID held"}


class MemoryWatch:
    """Handshakes on the memory port of every slice, by line."""

    def __init__(self, env):
        self.env = env
        self.reads = []
        self.writes = []
        self.responses = []
        self.last_beats = []
        self.offered = {}
        self.open = [{} for _ in env.ports]
        env.cycle_hooks.append(self.step)

    def step(self):
        cycle = self.env.cycle
        for index, port in enumerate(self.env.ports):
            h, axi = port.h, port.axi
            if value(h["axi_arvalid"]) == 1 and value(h["axi_arready"]) == 1:
                self.reads.append((cycle, index, value(axi["araddr"]) >> LINE_SHIFT))
            if value(h["axi_awvalid"]) == 1:
                line = value(axi["awaddr"]) >> LINE_SHIFT
                self.offered.setdefault((index, line), cycle)
                if value(h["axi_awready"]) == 1:
                    self.writes.append((cycle, index, line))
                    self.open[index][value(axi["awid"])] = line
            if value(h["axi_wvalid"]) == 1 and value(h["axi_wready"]) == 1 and value(axi["wlast"]) == 1:
                self.last_beats.append((cycle, index))
            if value(h["axi_bvalid"]) == 1 and value(h["axi_bready"]) == 1:
                line = self.open[index].pop(value(axi["bid"]), None)
                self.responses.append((cycle, index, line))

    def reads_of(self, line, since=0, until=None):
        return [cycle for cycle, _, read in self.reads
                if read == line and cycle >= since and (until is None or cycle <= until)]

    def writes_of(self, line, since=0):
        return [cycle for cycle, _, written in self.writes if written == line and cycle >= since]

    def responses_of(self, line, since=0):
        return [cycle for cycle, _, answered in self.responses if answered == line and cycle >= since]

    def last_beat_after(self, slice_index, since):
        return [cycle for cycle, index in self.last_beats if index == slice_index and cycle >= since]

    def offered_since(self, slice_index, line, since):
        cycle = self.offered.get((slice_index, line))
        return cycle is not None and cycle >= since


async def settle(env):
    """Wait until every CompAck and ack has reached the slices, so no line is in use."""
    await env.until(lambda: not env.busy() and not any(port.by_tracker for port in env.ports), 1000,
                    "every CompAck reaching the slices")


async def start(dut, seed, name):
    env = Env(dut, seed=seed, name=name)
    env.directed()
    env.core_part = PARTS

    async def configure():
        await env.regs.set_partition(0, way_mask=1 << VICTIM_WAY)
        await env.regs.set_partition(1, max_lines=1)

    await env.bring_up(configure)

    # Fill partition 1 to its maximum in every slice, away from the sets under test
    for slice_index in range(2):
        own = line_in(slice_index, 100, 0)
        env.prefill([own])
        await env.run(4, RS, own)
    await settle(env)
    return env, MemoryWatch(env)


async def dirty_victim(env, slice_index, set_index):
    """Leave a line dirty in the one way of partition 0, held by no core, and return it."""
    line, other = line_in(slice_index, set_index, 0), line_in(slice_index, set_index, 1)
    env.prefill([line, other])
    await env.run(0, RU, line)
    env.check(env.cores[0].state(line) == MODIFIED, "core 0 does not hold the line modified")
    await env.run(0, WB, line)
    await settle(env)
    state = env.model.model.dir_state(line)
    env.check(state.present and state.mode == DirMode.NONE,
              f"line {line:#x} is {state} after core 0's WriteBack, present with no holder expected")
    env.raise_errors()
    return line, other, env.golden.value(line)


async def open_window(env, watch, slice_index, line, other, window):
    """Hold one memory channel and let a miss evict the dirty line into it."""
    memory = env.memories[slice_index]
    memory.hold(window)
    start = env.cycle
    miss = env.request(1, RS, other, delay=1)
    if window == "aw":
        await env.until(lambda: watch.offered_since(slice_index, line, start), 1000,
                        f"AWVALID of the evicted line {line:#x}")
    else:
        await env.until(lambda: watch.writes_of(line, start), 1000, f"the AW transfer of the evicted line {line:#x}")
    if window == "b":
        accepted = watch.writes_of(line, start)[0]
        await env.until(lambda: watch.last_beat_after(slice_index, accepted), 1000,
                        f"the last W beat of the evicted line {line:#x}")
    env.log.info("line %#x evicted by core 1's miss, its write waits with %s at cycle %d", line,
                 WINDOW_NAMES[window], env.cycle)
    return miss, start


async def hold_until(env, slice_index, window, accepted, done):
    """Release the held channel once the request is done or HOLD_CYCLES after its acceptance."""
    await env.until(lambda: done() or env.cycle - accepted >= HOLD_CYCLES, HOLD_CYCLES + 10,
                    "the end of the hold")
    env.memories[slice_index].hold(window, False)
    return env.cycle


def check_no_stale_read(env, watch, line, start, label):
    """No AR of the line while a write of its dirty data is outstanding."""
    writes = watch.writes_of(line, start)
    responses = watch.responses_of(line, start)
    windows = [(start, responses[0] if responses else env.cycle)]
    for number, accepted in enumerate(writes[1:], start=1):
        windows.append((accepted, responses[number] if number < len(responses) else env.cycle))
    for low, high in windows:
        stale = watch.reads_of(line, low, high)
        env.check(not stale, f"{label}: AR of line {line:#x} at cycles {stale}, while a write of the line "
                             f"was outstanding from cycle {low} to its B at cycle {high}")


def check_write_order(env, watch, line, start, label):
    """Every AW of the line after the first comes after the B of the one before it."""
    writes = watch.writes_of(line, start)
    responses = watch.responses_of(line, start)
    env.log.info("%s: AW of line %#x at cycles %s, B at cycles %s", label, line, writes, responses)
    env.check(len(responses) == len(writes),
              f"{label}: {len(writes)} AW and {len(responses)} B responses of line {line:#x}")
    for number in range(1, len(writes)):
        previous = responses[number - 1] if number - 1 < len(responses) else None
        env.check(previous is not None and writes[number] > previous,
                  f"{label}: AW of line {line:#x} at cycle {writes[number]} before the B of the write "
                  f"ahead of it (B at cycle {previous})")


def check_from_entry(env, watch, line, txn, released, label, findings):
    """The read took the line from the writeback entry: no AR of it, and no wait for the held channel."""
    reads = watch.reads_of(line, txn.accepted, txn.answered_at_port)
    if reads:
        findings.append(f"{label}: line {line:#x} read from memory (AR at cycles {reads}) although its "
                        f"writeback entry held it")
    if txn.answered_at_port is None or txn.answered_at_port >= released:
        findings.append(f"{label}: data response at cycle {txn.answered_at_port}, not before the held "
                        f"channel was released at cycle {released}")


def report(env, findings):
    for finding in findings:
        env.log.info("finding: %s", finding)
    for finding in findings:
        env.check(False, finding)


async def read_in_window(dut, window, seed, entry):
    """Read a dirty victim while its write waits in one memory window, in two rounds.

    Round 0 reads from partition 2, which allocates an invalid way. Round 1
    reads from partition 0, whose miss replaces the line of the evicting miss.
    With entry set, the rounds also require the data to come from the
    writeback entry: no AR of the line, and the answer before the release.
    """
    name = ("read_entry_" if entry else "read_") + window
    env, watch = await start(dut, seed, name)
    findings = []
    for number, (slice_index, reader_core) in enumerate(((0, 6), (1, 2))):
        set_index = 300 + 10 * number + list(WINDOW_NAMES).index(window)
        line, other, written = await dirty_victim(env, slice_index, set_index)
        miss, start_cycle = await open_window(env, watch, slice_index, line, other, window)

        # Read the line while the channel is held
        reader = env.request(reader_core, RS, line, delay=1)
        await env.until(lambda: reader.accepted is not None, 200, "acceptance of the read")
        released = await hold_until(env, slice_index, window, reader.accepted, reader.done.is_set)
        await env.wait([miss, reader], limit=5000)
        await settle(env)

        # Let the writes of the line finish, because a read from the entry can end before its B
        await env.until(lambda: len(watch.responses_of(line, start_cycle)) == len(watch.writes_of(line, start_cycle)),
                        2000, f"the B of every write of {line:#x}")

        label = f"round {number} ({WINDOW_NAMES[window]}, reader core {reader_core})"
        env.log.info("%s: read accepted at cycle %d, answered at cycle %s, channel released at cycle %d, "
                     "AR of the line at cycles %s", label, reader.accepted, reader.answered_at_port, released,
                     watch.reads_of(line, start_cycle))
        env.check(reader.data == written, f"{label}: the read did not return the written-back data")
        env.check(reader.resp in (DataResp.SHARED, DataResp.EXCLUSIVE), f"{label}: read answered {reader.resp}")
        check_write_order(env, watch, line, start_cycle, label)
        check_no_stale_read(env, watch, line, start_cycle, label)
        writes = watch.writes_of(line, start_cycle)
        env.check(len(writes) == 1, f"{label}: {len(writes)} AW of line {line:#x}, one expected")
        if window == "b":
            responses = watch.responses_of(line, start_cycle)
            after = watch.reads_of(line, responses[0] + 1 if responses else env.cycle)
            env.check(responses and reader.answered_at_port > responses[0],
                      f"{label}: read answered at cycle {reader.answered_at_port}, before the B of the line")
            env.check(bool(after) and after[0] < reader.answered_at_port,
                      f"{label}: no AR of line {line:#x} after its B and before the read's answer")
        if entry:
            check_from_entry(env, watch, line, reader, released, label, findings)
        env.raise_errors()
    report(env, findings)
    await env.finish()


async def write_in_window(dut, window, seed, entry):
    """Write a dirty victim again while its first write waits in one memory window.

    In round 0, core 2 reads the line for a write, writes it, writes it back,
    and core 3's miss evicts it a second time. In round 1, core 4, whose
    partition is at its maximum, gets the line with no_alloc and returns it
    with CompAckData. The steps run as fast as the slice allows while the
    channel is held, so a slice that forwards the line meets the second write
    while the first still waits.
    """
    name = ("write_entry_" if entry else "write_") + window
    env, watch = await start(dut, seed, name)
    findings = []
    for number, (slice_index, writer_core) in enumerate(((0, 2), (1, 4))):
        set_index = 400 + 10 * number + list(WINDOW_NAMES).index(window)
        line, other, written = await dirty_victim(env, slice_index, set_index)
        third = line_in(slice_index, set_index, 2)
        env.prefill([third])
        miss, start_cycle = await open_window(env, watch, slice_index, line, other, window)
        steps = {}

        # Write the line a second time, step by step
        async def second_write():
            steps["unique"] = env.request(writer_core, RU, line, delay=1)
            await env.wait(steps["unique"], limit=5000)
            if writer_core == 2:
                env.check(env.cores[2].state(line) == MODIFIED, "core 2 does not hold the line modified")
                steps["writeback"] = await env.run(2, WB, line, limit=5000)
                steps["evict"] = await env.run(3, RS, third, limit=5000)

        task = cocotb.start_soon(second_write())
        await env.until(lambda: "unique" in steps and steps["unique"].accepted is not None, 200,
                        "acceptance of the ReadUnique")
        unique = steps["unique"]
        released = await hold_until(env, slice_index, window, unique.accepted, task.done)
        await env.until(task.done, 10000, "the second write of the line")
        await env.wait(miss, limit=5000)
        await settle(env)
        newest = env.golden.value(line)
        await env.until(lambda: len(watch.responses_of(line, start_cycle)) == len(watch.writes_of(line, start_cycle))
                        and env.memory_line(line) == newest, 2000, f"memory holding the newest value of {line:#x}")

        label = f"round {number} ({WINDOW_NAMES[window]}, writer core {writer_core})"
        env.log.info("%s: ReadUnique accepted at cycle %d, answered at cycle %s (no_alloc %s), channel released "
                     "at cycle %d, AR of the line at cycles %s", label, unique.accepted, unique.answered_at_port,
                     unique.no_alloc, released, watch.reads_of(line, start_cycle))
        env.check(unique.data == written, f"{label}: the ReadUnique did not return the written-back data")
        env.check(unique.no_alloc == (writer_core == 4),
                  f"{label}: ReadUnique of core {writer_core} answered no_alloc {unique.no_alloc}")
        env.check(env.golden.writers.get(line) == writer_core and newest != written,
                  f"{label}: core {writer_core} did not write the line")
        if writer_core == 2:
            env.check(steps["evict"].no_alloc is False, f"{label}: core 3's miss was answered no_alloc")
            env.check(not env.model.model.dir_state(line).present,
                      f"{label}: line {line:#x} is still in the slice after core 3's miss")
        check_write_order(env, watch, line, start_cycle, label)
        check_no_stale_read(env, watch, line, start_cycle, label)
        late = watch.writes_of(line, unique.answered or env.cycle)
        env.check(bool(late), f"{label}: no AW of line {line:#x} after core {writer_core} wrote it")
        if window == "b":
            responses = watch.responses_of(line, start_cycle)
            env.check(responses and unique.answered_at_port > responses[0],
                      f"{label}: ReadUnique answered at cycle {unique.answered_at_port}, before the B of the line")
        if entry:
            check_from_entry(env, watch, line, unique, released, label, findings)
        env.raise_errors()
    report(env, findings)
    await env.finish()


@cocotb.test()
async def read_waiting_for_aw(dut):
    """A read of a line whose writeback waits for AWREADY gets the written-back data."""
    await read_in_window(dut, "aw", 81, entry=False)


@cocotb.test()
async def read_waiting_for_w(dut):
    """A read of a line whose writeback waits for WREADY gets the written-back data."""
    await read_in_window(dut, "w", 82, entry=False)


@cocotb.test()
async def read_waiting_for_b(dut):
    """A read of a line whose write waits only for its B response waits for B and then reads memory."""
    await read_in_window(dut, "b", 83, entry=False)


@cocotb.test()
async def write_waiting_for_aw(dut):
    """A second write of a line whose first write waits for AWREADY follows the first's B."""
    await write_in_window(dut, "aw", 84, entry=False)


@cocotb.test()
async def write_waiting_for_w(dut):
    """A second write of a line whose first write waits for WREADY follows the first's B."""
    await write_in_window(dut, "w", 85, entry=False)


@cocotb.test()
async def write_waiting_for_b(dut):
    """A second write of a line whose first write waits for its B response follows that B."""
    await write_in_window(dut, "b", 86, entry=False)


@cocotb.test()
async def read_from_entry_waiting_for_aw(dut):
    """A read of a line whose writeback waits for AWREADY takes it from the entry, without an AR."""
    await read_in_window(dut, "aw", 87, entry=True)


@cocotb.test()
async def read_from_entry_waiting_for_w(dut):
    """A read of a line whose writeback waits for WREADY takes it from the entry, without an AR."""
    await read_in_window(dut, "w", 88, entry=True)


@cocotb.test()
async def write_from_entry_waiting_for_aw(dut):
    """A ReadUnique of a line whose writeback waits for AWREADY takes it from the entry, without an AR."""
    await write_in_window(dut, "aw", 89, entry=True)


@cocotb.test()
async def write_from_entry_waiting_for_w(dut):
    """A ReadUnique of a line whose writeback waits for WREADY takes it from the entry, without an AR."""
    await write_in_window(dut, "w", 90, entry=True)


@cocotb.test()
async def hit_on_forwarded_line_waiting_for_b(dut):
    """A hit on a line taken from a writeback entry does not wait for that entry's B response."""
    env, watch = await start(dut, 91, "hit_b")
    slice_index, set_index = 0, 350
    memory = env.memories[slice_index]
    line, other, written = await dirty_victim(env, slice_index, set_index)
    miss, start_cycle = await open_window(env, watch, slice_index, line, other, "aw")

    # Take the line from the entry while AWREADY is held
    first = env.request(6, RS, line, delay=1)
    await env.wait(first, limit=HOLD_CYCLES)
    env.check(not watch.writes_of(line, start_cycle), f"line {line:#x} written before AWREADY was released")

    # Hold its B response, then let the write go
    memory.hold("b")
    memory.hold("aw", False)
    await env.until(lambda: watch.writes_of(line, start_cycle), 1000, f"the AW transfer of line {line:#x}")
    accepted = watch.writes_of(line, start_cycle)[0]
    await env.until(lambda: watch.last_beat_after(slice_index, accepted), 1000, f"the last W beat of {line:#x}")
    await env.wait(miss, limit=5000)

    # Read the line again: it hits and needs no memory
    second = env.request(7, RS, line, delay=1)
    released = await hold_until(env, slice_index, "b", env.cycle, second.done.is_set)
    await env.wait(second, limit=5000)
    await settle(env)
    await env.until(lambda: len(watch.responses_of(line, start_cycle)) == len(watch.writes_of(line, start_cycle)),
                    2000, f"the B of every write of {line:#x}")

    env.log.info("second read accepted at cycle %s, answered at cycle %s, BVALID released at cycle %d",
                 second.accepted, second.answered_at_port, released)
    env.check(first.data == written and second.data == written, "a read did not return the written-back data")
    env.check(second.answered_at_port is not None and second.answered_at_port < released,
              f"the hit was answered at cycle {second.answered_at_port}, not before BVALID was released at "
              f"cycle {released}")
    env.check(not watch.reads_of(line, start_cycle), f"line {line:#x} was read from memory")
    check_write_order(env, watch, line, start_cycle, "hit during B")
    env.raise_errors()
    await env.finish()
