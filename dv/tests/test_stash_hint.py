"""Stashes with a StashHint over lines that cores modify, on the small build"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import PARTITIONS, Env, Traffic, line_in, slice_of  # noqa: E402
from env.build import IoOp  # noqa: E402


@cocotb.test()
async def stash_hints_over_modified_lines(dut):
    """Every IoWrite names a target core, and the cores keep storing to the lines the stashes replace."""
    async def configure(env):
        for part in range(PARTITIONS):
            await env.regs.set_partition(part, stash_quota=1 + part % 2, stash_permit=0b1111)

    env = Env(dut, seed=1007, name="stash_hints")
    env.io.enable()
    env.core_part = [0, 0, 1, 1, 2, 2, 3, 3]
    await env.bring_up(lambda: configure(env))
    await env.io.wait_open()
    lines = [line_in(slice_index, set_index, number)
             for slice_index in (0, 1) for set_index in (450, 451) for number in range(14)]
    env.prefill(lines)
    env.traffic = Traffic(lines, activity=0.4, store=0.5, unique=0.5, release=0.05, upgrade=0.1)

    # Keep up to 16 IoWrites with a hint open per slice
    def io_traffic():
        if env.in_reset:
            return
        for port in env.io.ports:
            if len(port.queue) + len(port.open) < 16 and env.rng.random() < 0.6:
                line = env.rng.choice([line for line in lines if slice_of(line) == port.index])
                env.io.write(line, source=env.rng.randrange(PARTITIONS), target=env.rng.randrange(PARTITIONS),
                             target_core=env.rng.randrange(8))

    env.cycle_hooks.append(io_traffic)
    await env.cycles(6000)
    env.cycle_hooks.remove(io_traffic)
    writes = [txn for txn in env.io.txns if txn.opcode == IoOp.WRITE]
    stashed = sum(txn.outcome == "stash" for txn in writes)
    env.log.info("I/O: %d writes, %d stashed", len(writes), stashed)
    env.check(stashed > 100, f"only {stashed} stashes in the test")
    await env.finish()
