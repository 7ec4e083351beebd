"""Full queues behind held channels"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from env import Env, CoreOp, Err, EventKind, line_in  # noqa: E402
from env.inject import flip_tag  # noqa: E402
from env.streams import Stream  # noqa: E402
from kls_model.maintenance import OP_DELETE  # noqa: E402
from test_deletion import events, inject, model, place_of, settle, wait_error  # noqa: E402

RS = CoreOp.READ_SHARED
EV = CoreOp.EVICT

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


@cocotb.test()
async def uncorrectable_entries_behind_busy_deletion(dut):
    """Uncorrectable tag entries queue their deletions while a deletion waits for a held snoop."""
    env = Env(dut, seed=303, name="maint_queue")
    env.directed()
    await env.bring_up()
    owned = line_in(0, 700, 0)
    sets = range(704, 716)
    lines = [line_in(0, set_index, 0) for set_index in sets]
    others = [line_in(0, set_index, 1) for set_index in sets]
    env.prefill([owned] + lines + others)

    # Leave each bad entry valid and held by no core
    for line in lines:
        await env.run(0, RS, line)
        await env.run(0, EV, line)
    await env.run(2, RU, owned)
    await settle(env)
    places = [place_of(env, line) for line in lines]
    owner_place = place_of(env, owned)

    # Keep the maintenance tracker on the owned line behind a held snoop
    port = env.ports[0]
    port.ready_probability["snp"] = 0.0
    await env.regs.send_maintenance(*owner_place[:1], OP_DELETE, *owner_place[1:])
    await env.cycles(50)
    env.log.info("deletion of %s waits for its snoop at cycle %d", owner_place, env.cycle)

    # Break every entry and read each set
    model(env).expect_error(Err.TAG_FATAL, 128)
    for place in places:
        await inject(env, flip_tag, *place, bits=2)
    since = env.cycle
    reads = [env.request(3 + number % 5, RS, other, delay=1) for number, other in enumerate(others)]
    await env.wait(reads, limit=5000)
    await wait_error(env, Err.TAG_FATAL, len(lines))
    env.log.info("%d uncorrectable entries reported by cycle %d", len(lines), env.cycle)

    # Release the snoop and let every deletion run
    await env.cycles(200)
    port.ready_probability["snp"] = 1.0
    word = await env.regs.collect_maintenance(owner_place[0])
    env.log.info("deletion of the owned line answered %#018x at cycle %d", word, env.cycle)
    for _ in range(50):
        if len(events(env, 0, EventKind.DELETED, since)) > len(lines):
            break
        await env.cycles(100)
    deleted = sorted(event.set for event in events(env, 0, EventKind.DELETED, since))
    env.log.info("EvDeleted sets %s", deleted)
    expected = sorted([owner_place[1]] + list(sets))
    env.check(deleted == expected, f"EvDeleted sets {deleted}, expected {expected}")
    await settle(env)
    await env.finish()
