"""Full queues behind held channels"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from env import CORES, PARTITIONS, Env, CoreOp, Err, EventKind, line_in  # noqa: E402
from env.build import INGRESS_ENTRIES  # noqa: E402
from env.inject import flip_tag  # noqa: E402
from env.streams import Stream  # noqa: E402
from kls_model.maintenance import OP_DELETE  # noqa: E402
from test_deletion import events, inject, model, place_of, settle, wait_error  # noqa: E402

RS = CoreOp.READ_SHARED
EV = CoreOp.EVICT

RU = CoreOp.READ_UNIQUE
WB = CoreOp.WRITE_BACK

HOLD_CYCLES = 1500

# Writeback buffer entries of a slice in the small build
WB_ENTRIES = 16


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
async def write_addresses_ahead_of_held_data(dut):
    """Misses evict dirty victims while W is held and the memory takes write addresses ahead of data."""
    env = Env(dut, seed=304, name="w_held_ahead")
    env.directed()
    await env.bring_up(env.regs.open_configuration)
    sets = range(0, 1024, 128)
    await make_dirty(env, [line_in(0, set_index, number) for set_index in sets for number in range(8)])
    for port in env.ports:
        port.prefer_ready = 1.0
    memory = env.memories[0]
    memory.take_addresses_ahead(4 * WB_ENTRIES)
    fresh = (line_in(0, sets[number % len(sets)], 8 + number // len(sets)) for number in range(100000))
    stream = Stream(env, cores=range(8), outstanding=8, fresh=fresh)

    # Hold W under the stream
    writes = memory.write_lines
    addresses = memory.write_addresses
    memory.hold("w")
    stream.start()
    await env.cycles(HOLD_CYCLES)
    stream.stop()
    ahead = memory.write_addresses - addresses
    env.log.info("W held for %d cycles: %d write addresses taken, %d lines written", HOLD_CYCLES, ahead,
                 memory.write_lines - writes)
    env.check(memory.write_lines == writes, "a line was written while W was held")
    env.check(ahead >= WB_ENTRIES, f"only {ahead} write addresses were sent while W was held, "
                                   f"fewer than the {WB_ENTRIES} writeback entries")

    # Release W and write every victim
    memory.hold("w", False)
    await env.drain(limit=40000)
    env.log.info("%d lines written after the release", memory.write_lines - writes)
    env.check(memory.write_lines - writes >= ahead, "not every write address taken during the hold got its data")
    await env.finish(sweep=False)


@cocotb.test()
async def evicts_with_responses_held(dut):
    """Every partition floods Evicts into a held response channel with the ingress entries all reserved."""
    reserve = INGRESS_ENTRIES // PARTITIONS

    # Reserve every ingress entry, an equal share per partition
    # With the 56 shared entries of the reset values the buffer cannot fill, because a partition
    # takes a shared entry only while it holds fewer than remain free.
    async def configure():
        await env.regs.open_configuration()
        for part in range(PARTITIONS):
            await env.regs.set_partition(part, reserved_entries=reserve)

    env = Env(dut, seed=305, name="evicts_held")
    env.directed()
    env.core_part = [core * PARTITIONS // CORES for core in range(CORES)]
    await env.bring_up(configure)

    # Give every core clean lines of slice 0
    held = {core: [line_in(0, 24 * core + number, 0) for number in range(24)] for core in range(CORES)}
    env.prefill([line for lines in held.values() for line in lines])
    for core, lines in held.items():
        await env.wait([env.request(core, RS, line) for line in lines])
    env.log.info("every core holds %d clean lines at cycle %d", len(held[0]), env.cycle)

    # Send every Evict into a held response channel, the cores in turn
    port = env.ports[0]
    port.prefer_ready = 1.0
    port.ready_probability["rsp"] = 0.0
    low_before = list(port.ready_low_cycles)
    accepted_before = list(port.accepted)
    evicts = [env.request(core, EV, lines[number], delay=1)
              for number in range(len(held[0])) for core, lines in held.items()]
    await env.cycles(HOLD_CYCLES // 2)
    low = [now - then for now, then in zip(port.ready_low_cycles, low_before)]
    taken = [now - then for now, then in zip(port.accepted, accepted_before)]
    env.log.info("during the hold, request ready low per partition %s, requests taken per partition %s", low, taken)
    env.check(all(count > 0 for count in low), f"request ready never fell for some partition: {low}")
    env.check(all(count >= reserve for count in taken),
              f"some partition had fewer than its {reserve} reserved entries taken: {taken}")
    env.check(not any(evict.done.is_set() for evict in evicts), "an Evict completed while responses were held")

    # Release the channel and complete every Evict
    port.ready_probability["rsp"] = 1.0
    await env.wait(evicts, limit=40000)
    env.log.info("%d Evicts completed by cycle %d", len(evicts), env.cycle)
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
