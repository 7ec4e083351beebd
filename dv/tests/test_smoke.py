"""Bring-up of the small build"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import CoreOp, DataResp, Env, line_in  # noqa: E402


@cocotb.test()
async def smoke_read_shared(dut):
    """Reset, initialization, enable and one ReadShared miss."""
    env = Env(dut, seed=1, name="smoke")
    await env.bring_up()

    # Read one line that no core holds
    line = line_in(0, 5, 0)
    env.prefill([line])
    env.log.info("core 0 reads line %#x", line)
    txn = await env.run(0, CoreOp.READ_SHARED, line)
    env.log.info("answered %s after %d cycles", txn.resp.name, txn.answered - txn.accepted)
    assert txn.resp == DataResp.EXCLUSIVE, f"a ReadShared of an unheld line gave {txn.resp.name}, not DataExclusive"
    assert not txn.no_alloc, "the first line of an empty set came with no_alloc"
    await env.finish()


@cocotb.test()
async def io_port_idle_under_core_traffic(dut):
    """With no I/O request, the I/O response channel stays idle under core traffic."""
    env = Env(dut, seed=2, name="io_idle")
    env.check_io_idle = True
    await env.bring_up()
    lines = [line_in(slice_index, 9, number) for slice_index in (0, 1) for number in range(4)]
    env.prefill(lines)
    txns = [env.request(core, CoreOp.READ_SHARED, line) for core, line in enumerate(lines)]
    await env.wait(txns)
    await env.cycles(200)
    await env.finish()
