"""Directed I/O writes on the small build"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import CoreOp, Env, Err, SnpOp, line_in  # noqa: E402


async def start(dut, seed, name):
    env = Env(dut, seed=seed, name=name)
    env.directed()
    env.io.enable()
    await env.bring_up()
    await env.io.wait_open()
    return env


async def settle(env):
    await env.until(lambda: not env.busy() and not any(port.by_tracker for port in env.ports), 2000,
                    "every request and ack reaching the slices")


@cocotb.test()
async def io_write_over_held_line(dut):
    """An IoWrite over a line a core holds modified invalidates it and goes to memory with a poisoned beat.

    The stash quota is 0 at reset, so the write cannot stash. The slice drops its copy and the
    core's dirty data, and writes the I/O line to memory with WUSER set on beat 2.
    """
    env = await start(dut, 13, "io_write_held")
    line = line_in(0, 23, 0)
    env.prefill([line])
    await env.run(0, CoreOp.READ_UNIQUE, line)
    await settle(env)
    env.check(env.cores[0].state(line) == "M", f"core 0 holds the line in {env.cores[0].state(line)}, M expected")
    env.log.info("IoWrite of line %#x held modified by core 0, beat 2 poisoned", line)
    txn = await env.io.run_write(line, source=0, poison=0b0100, limit=3000)
    await settle(env)
    env.log.info("IoWrite %s", txn)
    invalidations = [snoop for snoop in env.snoops(line) if snoop.opcode == SnpOp.INVALIDATE]
    env.check(txn.outcome == "memory" and txn.dropped, f"expected a drop and a memory write, saw {txn}")
    env.check(len(invalidations) == 1 and invalidations[0].targets == [0],
              f"one SnpInvalidate to core 0 expected, saw {invalidations}")
    env.check(not env.cores[0].holds(line), "core 0 kept the line")
    await env.until(lambda: env.memory_line(line) == txn.data, 2000, "the I/O line reaching memory")
    read = await env.run(1, CoreOp.READ_SHARED, line)
    env.log.info("core read after the IoWrite: poison %#x", read.poison)
    env.check(read.poison == 0b0100, f"the core read returned poison {read.poison:#x}, 0x4 expected")
    await env.finish()


@cocotb.test()
async def io_write_beats_swapped(dut):
    """Beats 1 and 2 sent with each other's beat field land at their counted place, poisoned, and are logged."""
    env = await start(dut, 17, "io_beats_swapped")
    line = line_in(0, 27, 0)
    env.prefill([line])
    before = len(env.errors_seen(Err.BAD_WRITE_DATA))
    txn = await env.io.run_write(line, source=3, misplaced={1: 2, 2: 1}, limit=3000)
    await settle(env)
    logged = len(env.errors_seen(Err.BAD_WRITE_DATA)) - before
    env.log.info("IoWrite %s: %d ErrBadWriteData", txn, logged)
    env.check(logged == 2, f"{logged} ErrBadWriteData for two beats out of place, 2 expected")
    read = await env.run(0, CoreOp.READ_SHARED, line)
    env.log.info("core read: poison %#x", read.poison)
    env.check(read.poison == 0b0110, f"the misplaced beats read back with poison {read.poison:#x}, 0x6 expected")
    await env.finish()
