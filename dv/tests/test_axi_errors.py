"""AXI read and write errors that meet on the event port"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import PARTITIONS, CoreOp, Env, Err, line_in  # noqa: E402
from env.port import Message, value  # noqa: E402

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
SLICE = 0
ERROR_BEAT = 1


class MemoryMonitor:
    """Notes every R beat and B response of one slice with its cycle."""

    def __init__(self, env, slice_index):
        self.env = env
        self.prefix = f"s{slice_index}_axi_"
        self.r_beats = []
        self.b_responses = []
        env.cycle_hooks.append(self.sample)

    def signal(self, name):
        return value(getattr(self.env.dut, self.prefix + name))

    def sample(self):
        if self.env.in_reset:
            return
        if self.signal("rvalid") and self.signal("rready"):
            self.r_beats.append(Message(cycle=self.env.cycle, id=self.signal("rid"), resp=self.signal("rresp"),
                                        last=self.signal("rlast")))
        if self.signal("bvalid") and self.signal("bready"):
            self.b_responses.append(Message(cycle=self.env.cycle, id=self.signal("bid"),
                                            resp=self.signal("bresp")))


async def error_trial(env, monitor, trial, delay):
    """Two failed reads with interleaved beats, and a failed write whose B is let go delay cycles after R.

    Return the B response's cycle less the cycle of the first read's last beat,
    or None when the trial did not run as planned.
    """
    memory = env.memories[SLICE]
    set_index = 910 + trial
    written, first, second = (line_in(SLICE, set_index, number) for number in range(3))
    env.prefill([written, first, second])
    memory.hold("b")

    # Leave a failed write waiting for its B response
    memory.inject_write_error(written)
    pending = len(memory.write_if.pending)
    unique = await env.run(1, RU, written)
    env.check(unique.no_alloc, f"trial {trial}: the ReadUnique of {written:#x} was not served with no_alloc")
    await env.until(lambda: len(memory.write_if.pending) > pending, 500, f"trial {trial}: the CompAckData write")

    # Let both reads fall due behind the held R channel
    memory.hold("r")
    # Keep the beat bad in memory, because a read served with no_alloc leaves the line's newest value poisoned
    for line in (first, second):
        memory.inject_read_error(line, {ERROR_BEAT}, keep=True)
        env.expected_poison[line] = 1 << ERROR_BEAT
    arrived = len(memory.arrived)
    reads = [env.request(2, RS, first), env.request(3, RS, second)]
    await env.until(lambda: len(memory.arrived) >= arrived + 2, 500, f"trial {trial}: both ARs")
    await env.cycles(memory.read_latency + 5)

    # Release R, then B after the delay
    reads_before = len(env.errors_seen(Err.AXI_READ))
    writes_before = len(env.errors_seen(Err.AXI_WRITE))
    dropped_before = await env.regs.read(env.regs.addr("KLS_SLICE_ERR_DROPPED", SLICE))
    beats_before = len(monitor.r_beats)
    b_before = len(monitor.b_responses)
    start = env.cycle + 5
    released = []

    def release():
        for channel, cycle in (("r", start), ("b", start + delay)):
            if env.cycle == cycle:
                memory.hold(channel, False)
                released.append(channel)

    env.cycle_hooks.append(release)
    await env.until(lambda: len(released) == 2, 100, f"trial {trial}: release of R and B")
    env.cycle_hooks.remove(release)
    await env.wait(reads)
    await env.cycles(60)
    env.check(all(txn.no_alloc for txn in reads), f"trial {trial}: a ReadShared was not served with no_alloc")

    # Compare the reports with the failed bursts and the failed write
    beats = monitor.r_beats[beats_before:]
    responses = monitor.b_responses[b_before:]
    lasts = [beat for beat in beats if beat.last]
    failed = {beat.id for beat in beats if beat.resp}
    order = "".join("A" if beat.id == beats[0].id else "B" for beat in beats)
    read_reports = len(env.errors_seen(Err.AXI_READ)) - reads_before
    write_reports = len(env.errors_seen(Err.AXI_WRITE)) - writes_before
    dropped = await env.regs.read(env.regs.addr("KLS_SLICE_ERR_DROPPED", SLICE)) - dropped_before
    shaped = (len(lasts) == 2 and lasts[1].cycle == lasts[0].cycle + 1 and len(failed) == 2
              and len(responses) == 1 and responses[0].resp != 0)
    offset = responses[0].cycle - lasts[0].cycle if shaped else None
    env.log.info("trial %d: B released %+d cycles after R, R beats %s, last beats at %s, B at %s (offset %s); "
                 "%d ErrAxiRead, %d ErrAxiWrite, %d dropped", trial, delay, order,
                 [beat.cycle for beat in lasts], [response.cycle for response in responses], offset,
                 read_reports, write_reports, dropped)
    env.check(shaped, f"trial {trial}: the memory did not give two failed reads with last beats on consecutive "
                      f"cycles and one failed B response (beats {order}, B responses {len(responses)})")
    missing = max(0, 2 - read_reports) + max(0, 1 - write_reports)
    env.check(write_reports <= 1, f"trial {trial}: {write_reports} ErrAxiWrite for one failed write")
    env.check(missing == dropped,
              f"trial {trial}, B {offset} cycles after the last beat of the first read: {read_reports} ErrAxiRead "
              f"for two failed bursts and {write_reports} ErrAxiWrite for one failed write, while "
              f"SLICE_ERR_DROPPED rose by {dropped}")
    return offset


@cocotb.test()
async def read_errors_beside_write_error(dut):
    """Two failed no-allocate reads whose last beats are one cycle apart, and a failed write's B around them.

    Every way mask is zero, so every read is served with no_alloc. The B
    response of a no-allocate ReadUnique's CompAckData write is moved over
    the cycles around the last R beats, trial by trial. Each trial must
    report both failed bursts and the failed write, or count what it drops.
    """
    async def configure(env):
        for part in range(PARTITIONS):
            await env.regs.set_partition(part, way_mask=0)

    env = Env(dut, seed=71, name="axi_errors")
    env.directed()
    env.memories[SLICE].interleave = True
    await env.bring_up(lambda: configure(env))
    monitor = MemoryMonitor(env, SLICE)

    # Run every trial before failing, so that the result of each offset is logged
    stop_on_error = env.stop_on_error
    env.stop_on_error = False
    offsets = []
    for trial, delay in enumerate(range(-1, 10)):
        offsets.append(await error_trial(env, monitor, trial, delay))
    env.stop_on_error = stop_on_error
    reached = sorted({offset for offset in offsets if offset is not None})
    env.log.info("B offsets from the first last beat reached: %s", reached)
    env.check(all(offset in reached for offset in (-2, -1, 0, 1, 2)),
              f"the trials did not place the B response on every cycle from 2 before to 2 after the first last "
              f"beat (reached {reached})")
    await env.finish()
