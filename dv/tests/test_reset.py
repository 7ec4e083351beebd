"""Reset in mid-traffic, during initialization, and the first cycle after the ports open"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import PARTITIONS, CoreOp, DataResp, Env, Traffic, line_in, slice_of  # noqa: E402

RS = CoreOp.READ_SHARED


def pool(sets, lines_per_set):
    return [line_in(slice_index, set_index, number)
            for slice_index in (0, 1) for set_index in sets for number in range(lines_per_set)]


async def reset_rounds(env, write_back):
    await env.bring_up()
    lines = pool((50, 51), 10)
    env.prefill(lines)
    for round_index in range(3):
        env.traffic = Traffic(lines, activity=0.3, write_back=write_back)
        await env.cycles(2500 + 700 * round_index)
        env.log.info("round %d: %d requests open when reset is asserted", round_index,
                     sum(len(core.txns) for core in env.cores))
        env.traffic = None
        await env.reset(cycles=5 + round_index, offset_ns=0.5 + round_index)
        await env.wait_init()
        await env.regs.enable()
        await env.until(lambda: all(port.first_open_cycle is not None for port in env.ports), 200,
                        "request ports opening after enable")
    env.traffic = Traffic(lines, activity=0.3, write_back=write_back)
    await env.cycles(3000)
    await env.finish()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Random traffic, reset in the middle of it three times, then traffic again on the same lines."""
    env = Env(dut, seed=41, name="reset_traffic")
    await reset_rounds(env, write_back=True)


@cocotb.test()
async def reset_mid_traffic_no_write_back(dut):
    """The same, with modified lines leaving the cores only through snoops.

    It reaches the resets where a WriteBack fault stops reset_mid_traffic first.
    """
    env = Env(dut, seed=46, name="reset_traffic_no_wb")
    await reset_rounds(env, write_back=False)


@cocotb.test()
async def reset_during_initialization(dut):
    """Reset asserted in the middle of the initialization sweep, then a normal bring-up."""
    env = Env(dut, seed=42, name="reset_init")
    await env.start()
    await env.cycles(500)
    env.check(not any(port.init_done for port in env.ports), "EvInitDone after 500 cycles, the sweep takes 1024")
    await env.reset(cycles=3)
    await env.wait_init()
    await env.regs.enable()
    await env.until(lambda: all(port.first_open_cycle is not None for port in env.ports), 200, "ports opening")
    line = line_in(1, 7, 0)
    env.prefill([line])
    txn = await env.run(2, RS, line)
    env.check(txn.resp == DataResp.EXCLUSIVE, f"{txn}: DataExclusive expected")
    await env.finish()


async def held_requests_open(env, lines):
    """Hold requests of every partition valid until the ports open; check they go in the first open cycle."""
    for port in env.ports:
        port.prefer_ready = 0.0
    env.prefill(lines)
    txns = [env.request(part, RS, line, part=part, delay=1)
            for part, line in zip(list(range(PARTITIONS)) * 2, lines)]
    await env.wait_init()
    env.check(all(txn.accepted is None for txn in txns), "a request was accepted before the enable bit was set")
    await env.cycles(30)
    env.check(all(txn.accepted is None for txn in txns), "a request was accepted before the enable bit was set")
    await env.regs.enable()
    await env.until(lambda: all(port.first_open_cycle is not None for port in env.ports), 200, "ports opening")
    for port in env.ports:
        mine = [txn for txn in txns if slice_of(txn.line) == port.index and txn.accepted is not None]
        head = min((txn.accepted for txn in mine), default=None)
        env.log.info("slice %d opened at cycle %d, first request accepted at %s", port.index,
                     port.first_open_cycle, head)
        env.check(head == port.first_open_cycle,
                  f"slice {port.index}: the held request was not accepted in the first open cycle "
                  f"({head} vs {port.first_open_cycle})")
    await env.wait(txns)
    for port in env.ports:
        port.prefer_ready = 0.7


@cocotb.test()
async def access_in_first_open_cycle(dut):
    """Requests held valid through initialization are accepted in the first cycle the ports open.

    The check runs after the reset at start and again after a reset in the middle of traffic.
    """
    env = Env(dut, seed=43, name="first_cycle")
    await env.start()
    await held_requests_open(env, [line_in(slice_index, 60 + part, 0)
                                   for slice_index in (0, 1) for part in range(PARTITIONS)])
    lines = pool((52,), 8)
    env.prefill(lines)
    env.traffic = Traffic(lines, activity=0.3, write_back=False)
    await env.cycles(1500)
    env.traffic = None
    env.log.info("reset in the middle of traffic, then held requests again")
    await env.reset(cycles=4, offset_ns=2.5)
    await held_requests_open(env, [line_in(slice_index, 70 + part, 0)
                                   for slice_index in (0, 1) for part in range(PARTITIONS)])
    await env.finish()
