"""Bad write data from the core and the I/O channel in the same cycle"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import CoreOp, DataResp, Env, Err, line_in  # noqa: E402

SLICE = 0
SHIFTS = range(0, 7)


@cocotb.test()
async def both_write_data_sources(dut):
    """A core line and an I/O beat that no pull asked for, at every offset within six cycles.

    At one of the offsets both reach the slice in the same cycle. Each must give its own
    ErrBadWriteData on the event port, and none may be dropped.
    """
    env = Env(dut, seed=93, name="wdata_errors")
    env.directed()
    env.io.enable()
    await env.bring_up()
    await env.io.wait_open()
    port = env.ports[SLICE]
    line = line_in(SLICE, 935, 0)
    env.prefill([line])

    total = len(env.errors_seen(Err.BAD_WRITE_DATA))
    rounds = 0
    for shift in SHIFTS:
        before = len(env.errors_seen(Err.BAD_WRITE_DATA))
        env.io.raw_write_data(SLICE, tracker=40, beats=(0,))
        port.send_write_data(3, 21, 0x5A5A, 0, shift)
        await env.until(lambda: len(env.errors_seen(Err.BAD_WRITE_DATA)) >= before + 2, 200,
                        f"two ErrBadWriteData with the core line {shift} cycles after the I/O beat")
        await env.cycles(20)
        seen = len(env.errors_seen(Err.BAD_WRITE_DATA)) - before
        env.log.info("shift %d: %d ErrBadWriteData", shift, seen)
        env.check(seen == 2, f"shift {shift}: {seen} ErrBadWriteData for one bad core line and one bad I/O beat")
        rounds += 1

    seen = len(env.errors_seen(Err.BAD_WRITE_DATA)) - total
    env.check(seen == 2 * rounds, f"{seen} ErrBadWriteData for {rounds} rounds of two")
    txn = await env.run(1, CoreOp.READ_SHARED, line)
    env.check(txn.resp == DataResp.EXCLUSIVE, f"read after the errors answered {txn.resp}")
    await env.finish()
