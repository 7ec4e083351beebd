"""Stash count of a set while a stash fill of that set leaves its tracker"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import Env, line_in  # noqa: E402

SLICE = 1
FIRST_SET = 200
DELAYS = range(0, 41)


async def start(dut, seed, name, configure):
    env = Env(dut, seed=seed, name=name)
    env.directed()
    env.io.enable()
    await env.bring_up(lambda: configure(env))
    await env.io.wait_open()
    return env


@cocotb.test()
async def stash_beside_leaving_fill(dut):
    """Two stashes into an empty set with a quota of 2 both stash, whatever the gap between them.

    The second write is sent 0 to 40 cycles after the first, each pair in a set of its own, so
    that its lookup reads the set count in every cycle around the first one's fill pass and the
    retirement of the first one's tracker. The sweep runs once without and once with a StashHint
    after the first stash, which keeps its tracker for one more pass and the hint's ack.
    """
    async def configure(env):
        await env.regs.set_partition(0, stash_quota=2)

    env = await start(dut, 120, "stash_count", configure)
    env.io.beat_delays = (0, 0)
    pairs = []
    for hint in (None, 2):
        for delay in DELAYS:
            set_index = FIRST_SET + delay + (0 if hint is None else 100)
            first = line_in(SLICE, set_index, 0)
            second = line_in(SLICE, set_index, 1)
            env.prefill([first, second])
            one = env.io.write(first, source=0, target_core=hint)
            two = env.io.write(second, source=0, delay=delay)
            await env.io.wait([one, two])
            pairs.append((delay, one, two))
            env.log.info("hint %s, gap %d: first %s in way %s at cycle %s, second %s in way %s at cycle %s", hint,
                         delay, one.outcome, one.way, one.outcome_cycle, two.outcome, two.way, two.outcome_cycle)
    missed = [(delay, two) for delay, one, two in pairs if one.outcome != "stash" or two.outcome != "stash"]
    env.log.info("%d of %d pairs had a write sent to memory", len(missed), len(pairs))
    for delay, two in missed:
        env.check(False, f"gap {delay}: a write went to memory although the set had room for two stashes ({two})")
    await env.finish()
