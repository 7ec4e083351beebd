"""Full queues behind held channels"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import Env, CoreOp, line_in  # noqa: E402
from env.streams import Stream  # noqa: E402

RU = CoreOp.READ_UNIQUE
WB = CoreOp.WRITE_BACK

HOLD_CYCLES = 1500


async def make_dirty(env, lines):
    """Leave every line dirty in the slice and held by no core."""
    env.prefill(lines)
    for start in range(0, len(lines), 48):
        chunk = lines[start:start + 48]
        await env.wait([env.request(number % 8, RU, line) for number, line in enumerate(chunk)])
        await env.wait([env.request(number % 8, WB, line) for number, line in enumerate(chunk)])
    env.log.info("%d dirty lines made by cycle %d", len(lines), env.cycle)


@cocotb.test()
async def memory_writes_held(dut):
    """Misses evict dirty victims while B, then W, then AW is held."""
    env = Env(dut, seed=301, name="writes_held")
    env.directed()
    await env.bring_up(env.regs.open_configuration)
    sets = range(0, 1024, 32)
    await make_dirty(env, [line_in(0, set_index, number) for set_index in sets for number in range(8)])
    for port in env.ports:
        port.prefer_ready = 1.0
    memory = env.memories[0]
    fresh = (line_in(0, sets[number % len(sets)], 8 + number // len(sets)) for number in range(100000))
    stream = Stream(env, cores=range(8), outstanding=8, fresh=fresh)

    # Hold each write channel in turn
    for channel in ("b", "w", "aw"):
        writes = memory.write_lines
        memory.hold(channel)
        stream.start()
        await env.cycles(HOLD_CYCLES)
        stream.stop()
        memory.hold(channel, False)
        await env.drain(limit=40000)
        env.log.info("%s held for %d cycles: %d lines written after release", channel.upper(), HOLD_CYCLES,
                     memory.write_lines - writes)
        env.check(memory.write_lines > writes, f"no dirty victim was written around the {channel.upper()} hold")
    await env.finish(sweep=False)


@cocotb.test()
async def writebacks_with_responses_held(dut):
    """Two partitions flood WriteBacks while the core response channel is held."""
    env = Env(dut, seed=302, name="rsp_held")
    env.directed()
    env.core_part = [0, 0, 0, 0, 1, 1, 1, 1]
    await env.bring_up(env.regs.open_configuration)

    # Give every core modified lines of slice 0
    owned = {core: [line_in(0, 16 * core + number % 16, 1 + number // 16) for number in range(24)]
             for core in range(8)}
    env.prefill([line for lines in owned.values() for line in lines])
    for core, lines in owned.items():
        await env.wait([env.request(core, RU, line) for line in lines])
    env.log.info("every core holds %d modified lines at cycle %d", len(owned[0]), env.cycle)

    # Send every WriteBack into a held response channel
    port = env.ports[0]
    port.prefer_ready = 1.0
    port.ready_probability["rsp"] = 0.0
    low_before = list(port.ready_low_cycles)
    writebacks = [env.request(core, WB, line, delay=1) for core, lines in owned.items() for line in lines]
    await env.cycles(HOLD_CYCLES)
    low = [now - then for now, then in zip(port.ready_low_cycles, low_before)]
    env.log.info("request ready low per partition during the hold: %s", low[:2])
    port.ready_probability["rsp"] = 1.0

    await env.wait(writebacks, limit=40000)
    env.check(low[0] > 0 and low[1] > 0, f"request ready never fell for both partitions: {low[:2]}")
    await env.drain()
    await env.finish(sweep=False)
