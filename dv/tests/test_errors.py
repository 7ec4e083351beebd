"""Memory error responses: poisoned reads and failed writes"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import CoreOp, Env, Err, line_in  # noqa: E402

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
WB = CoreOp.WRITE_BACK


@cocotb.test()
async def axi_read_error_poisons_beat(dut):
    """An R beat with SLVERR poisons that beat of the line, in the response and while the line stays."""
    env = Env(dut, seed=61, name="read_error")
    env.directed()
    await env.bring_up()
    line = line_in(0, 900, 0)
    env.prefill([line])
    env.memories[0].inject_read_error(line, {2})
    env.expected_poison[line] = 0b0100
    txn = await env.run(1, RS, line)
    env.log.info("first read: poison %#x", txn.poison)
    env.check(txn.poison == 0b0100, f"poison {txn.poison:#x} after an error on beat 2, 0x4 expected")
    await env.until(lambda: env.errors_seen(Err.AXI_READ), 200, "ErrAxiRead on the event port")
    await env.run(1, CoreOp.EVICT, line)
    again = await env.run(2, RS, line)
    env.log.info("second read, from the slice: poison %#x", again.poison)
    env.check(again.poison == 0b0100, f"poison {again.poison:#x} on a hit of the poisoned line, 0x4 expected")
    clean = line_in(0, 901, 0)
    env.prefill([clean])
    txn = await env.run(3, RS, clean)
    env.check(txn.poison == 0, f"poison {txn.poison:#x} on a line read without error")
    await env.finish()


@cocotb.test()
async def axi_write_error_logged(dut):
    """A B response with SLVERR is logged as ErrAxiWrite, and the cache keeps working."""
    env = Env(dut, seed=62, name="write_error")
    env.directed()
    await env.bring_up()
    set_index = 902
    victim = line_in(1, set_index, 0)
    others = [line_in(1, set_index, number) for number in range(1, 13)]
    env.prefill([victim, *others])
    await env.run(4, RU, victim)
    await env.run(4, WB, victim)
    env.memories[1].inject_write_error(victim)
    number = 0
    while env.model.model.dir_state(victim).present:
        env.check(number < len(others), "twelve new lines in an eight-way set did not replace the dirty line")
        env.raise_errors()
        await env.run(5, RS, others[number])
        number += 1
    env.log.info("dirty line %#x replaced after %d new lines", victim, number)
    await env.until(lambda: env.errors_seen(Err.AXI_WRITE), 1000, "ErrAxiWrite on the event port")
    txn = await env.run(6, RS, victim)
    env.log.info("re-read of the line after the failed write: %s", txn.resp)
    await env.finish()
