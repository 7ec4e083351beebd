"""Failing cases of the design review, one directed test each"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import MODIFIED, CoreOp, DataResp, Env, Rsp, line_in  # noqa: E402
from env.streams import Stream, prepare_shared  # noqa: E402

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
CU = CoreOp.CLEAN_UNIQUE
WB = CoreOp.WRITE_BACK
EV = CoreOp.EVICT


async def start(dut, seed, name, configure=None):
    env = Env(dut, seed=seed, name=name)
    env.directed()
    await env.bring_up(configure)
    return env


def present(env, line):
    return env.model.model.dir_state(line).present


@cocotb.test()
async def victim_in_use_comp_ack(dut):
    """A miss in a set whose every way holds a line awaiting its CompAck.

    The ring delays data behind snoops and holds every CompAck back, so a
    victim chosen under a line in use would snoop a core before its data.
    """
    env = await start(dut, 31, "victim_comp_ack")
    set_index = 400
    lines = [line_in(0, set_index, number) for number in range(9)]
    env.prefill(lines)
    await env.wait([env.request(0, RS, line) for line in lines[:8]])
    env.delays.update({"ack": (300, 400), "data": (20, 40), "snoop": (1, 2)})
    readers = [env.request(1, RS, line) for line in lines[:8]]
    await env.wait(readers)
    env.log.info("every way of set %d now waits for a CompAck; core 2 misses in the set", set_index)
    env.delays.update({"ack": (1, 10), "data": (1, 10), "snoop": (1, 10)})
    miss = await env.run(2, RS, lines[8])
    env.check(miss.resp is not None, "the miss was not answered")
    await env.finish()


@cocotb.test()
async def victim_in_use_pulled_data(dut):
    """A miss in a set whose every way holds a WriteBack waiting for its pulled data."""
    env = await start(dut, 32, "victim_pull")
    set_index = 401
    lines = [line_in(1, set_index, number) for number in range(9)]
    env.prefill(lines)
    await env.wait([env.request(3, RU, line) for line in lines[:8]])
    env.delays.update({"ack": (300, 400)})
    writebacks = [env.request(3, WB, line) for line in lines[:8]]
    await env.until(lambda: all(txn.pulled for txn in writebacks), 2000, "every RspPull")
    env.log.info("every way of set %d waits for pulled data; core 6 misses in the set", set_index)
    env.delays.update({"ack": (1, 10)})
    miss = await env.run(6, RS, lines[8])
    await env.wait(writebacks)
    env.check(miss.resp is not None, "the miss was not answered")
    await env.finish()


@cocotb.test()
async def set_bypass_distances(dut):
    """Back-to-back operations on one set at port distances of one to six cycles."""
    env = await start(dut, 33, "bypass")
    env.delays["request"] = (1, 1)
    for distance in range(1, 7):
        set_index = 410 + distance
        resident = [line_in(0, set_index, number) for number in range(7)]
        first, second = line_in(0, set_index, 7), line_in(0, set_index, 8)
        env.prefill([*resident, first, second])
        await env.wait([env.request(0, RS, line) for line in resident])
        env.log.info("distance %d: two misses into set %d with one way free", distance, set_index)
        txn_a = env.request(1, RS, first, delay=1)
        txn_b = env.request(2, RS, second, delay=1 + distance)
        await env.wait([txn_a, txn_b])
        env.check(txn_b.accepted - txn_a.accepted == distance,
                  f"requests {txn_b.accepted - txn_a.accepted} cycles apart, {distance} intended")
        env.log.info("distance %d: a miss and then a hit on the line it fills", distance)
        third = line_in(0, set_index, 9)
        env.prefill([third])
        txn_c = env.request(3, RS, third, delay=1)
        txn_d = env.request(4, RS, third, delay=1 + distance)
        await env.wait([txn_c, txn_d])
        env.check(present(env, third), "the filled line is not in the slice")
    await env.finish()


@cocotb.test()
async def stale_data_from_owned_line(dut):
    """ReadShared and ReadUnique of a line a private cache has modified silently."""
    env = await start(dut, 34, "owned_stale")
    for number, op in enumerate((RS, RU)):
        line = line_in(number, 420, 0)
        env.prefill([line])
        await env.run(0, RS, line)
        written = env.cores[0].store(line)
        env.check(env.cores[0].state(line) == MODIFIED, "the silent upgrade did not take place")
        reader = await env.run(5, op, line)
        env.check(reader.data == written, f"{op.name} did not return the silently written data")
    await env.finish()


@cocotb.test()
async def upgrade_under_cluster_vector(dut):
    """A queued CleanUnique whose sharer lost its copy must get DataUnique, not RspComp.

    The pool is not built, so every shared line is under the cluster vector as
    with a spent pool quota; the pool-vector error variant waits for the pool.
    """
    env = await start(dut, 35, "upgrade_cluster")
    line = line_in(0, 430, 0)
    env.prefill([line])
    await env.run(0, RS, line)
    await env.run(1, RS, line)
    first = env.request(0, CU, line, delay=1)
    reader = env.request(2, RS, line, delay=2)
    second = env.request(1, CU, line, delay=3)
    await env.wait([first, reader, second])
    env.check(first.accepted < reader.accepted < second.accepted, "the three requests did not arrive in order")
    env.check(second.resp == DataResp.UNIQUE and Rsp.COMP not in second.rsps,
              f"core 1's CleanUnique answered {second.resp} {second.rsps}; DataUnique expected")
    await env.finish()


@cocotb.test()
async def same_line_sleepers(dut):
    """Many same-line requests from every core keep their order, checked against the newest value."""
    env = await start(dut, 36, "sleepers")
    line = line_in(1, 440, 0)
    env.prefill([line])
    for round_index in range(4):
        txns = []
        for core in range(8):
            op = RU if (core + round_index) % 3 else RS
            txns.append(env.request(core, op, line, delay=1 + core))
        await env.wait(txns)
        order = [txn.core for txn in sorted(txns, key=lambda txn: txn.accepted)]
        served = [txn.core for txn in sorted(txns, key=lambda txn: txn.answered)]
        env.log.info("round %d: arrival order %s, answer order %s", round_index, order, served)
        env.check(order == served, f"same-line requests answered out of arrival order: {order} vs {served}")
        for core in range(8):
            if env.cores[core].state(line) == MODIFIED:
                await env.run(core, WB, line)
            elif env.cores[core].holds(line):
                await env.run(core, EV, line)
    await env.finish()


@cocotb.test()
async def miss_not_starved_by_hits(dut):
    """Saturating hits from one partition must not starve the misses of another."""
    env = Env(dut, seed=37, name="miss_starvation")
    env.directed()
    env.core_part = [0, 0, 0, 0, 1, 1, 1, 1]
    await env.bring_up()
    hot = [line_in(0, set_index, 0) for set_index in range(500, 532)]
    env.prefill(hot)
    await prepare_shared(env, hot, first=0, second=4)
    env.delays.update({"data": (1, 2), "ack": (1, 2), "rsp": (1, 2)})
    hits = Stream(env, cores=range(4), outstanding=12, lines=hot)
    fresh = (line_in(0, 600 + number % 64, 1 + number // 64) for number in range(100000))
    misses = Stream(env, cores=range(4, 8), outstanding=2, fresh=fresh)
    hits.start()
    misses.start()
    await env.cycles(6000)
    hits.stop()
    misses.stop()
    await env.drain()
    waits = [txn.answered - txn.issued for txn in misses.txns if txn.answered is not None]
    env.log.info("%d hits and %d misses; longest miss %d cycles", len(hits.txns), len(misses.txns), max(waits))
    env.check(len(misses.txns) > 20, f"only {len(misses.txns)} misses issued")
    env.check(max(waits) < 2000, f"a miss took {max(waits)} cycles beside the hit stream (bound 2000)")
    await env.finish(sweep=False)


@cocotb.test()
async def ingress_flood_beside_idle(dut):
    """A partition at its tracker limit floods the request buffer; two others keep their ports open.

    Core and I/O requests meeting at a nearly full buffer cannot be driven while
    the I/O port is closed, so that half of the review case is not run here.
    """
    env = Env(dut, seed=38, name="ingress_flood")
    env.directed()
    env.core_part = [0, 0, 0, 0, 0, 0, 1, 2]
    await env.bring_up()

    # Present only requests whose partition is ready, as a ring stop does, so
    # the flood never blocks the channel for the other partitions
    for port in env.ports:
        port.prefer_ready = 1.0
    for core in range(6):
        env.cores[core].ack_delay = (250, 350)
    fresh = (line_in(0, number % 1024, 1 + number // 1024) for number in range(100000))
    flood = Stream(env, cores=range(6), outstanding=24, fresh=fresh)
    flood.start()
    port = env.ports[0]
    await env.until(lambda: (port.req_ready & 1) == 0, 3000, "partition 0 reaching its buffer limit")
    env.log.info("partition 0 is at its limit at cycle %d", env.cycle)
    low_before = list(port.ready_low_cycles)
    probes = []
    for number in range(6):
        for core in (6, 7):
            line = line_in(0, 700 + number, 1 + core)
            env.prefill([line])
            probes.append(env.request(core, RS, line, delay=1))
        await env.cycles(300)
    await env.wait(probes, limit=3000)
    flood.stop()
    low = [now - then for now, then in zip(port.ready_low_cycles, low_before)]
    waits = [txn.accepted - txn.issued for txn in probes]
    env.log.info("ready low cycles during the flood per partition %s; probe acceptance waits %s", low, waits)
    env.check(low[0] > 0, "partition 0 never reached its limit, so the case was not set up")
    env.check(low[1] == 0 and low[2] == 0, f"ready of the idle partitions fell for {low[1]} and {low[2]} cycles")
    # A probe is due one cycle after it is sent, and the one request channel may
    # still carry a request of partition 0 for a cycle or two
    env.check(max(waits) <= 6, f"an idle partition's request waited {max(waits)} cycles to be accepted")
    await env.drain(limit=60000)
    await env.finish(sweep=False)


@cocotb.test()
async def occupancy_at_maximum(dut):
    """A partition at its maximum replaces its own line, even with an invalid way in the set."""
    env = Env(dut, seed=39, name="occupancy_max")
    env.directed()
    env.core_part = [0, 0, 0, 0, 1, 1, 1, 1]

    async def configure():
        await env.regs.set_partition(1, max_lines=4)

    await env.bring_up(configure)
    own = [line_in(0, 800, 0), line_in(0, 801, 0), line_in(0, 802, 0), line_in(0, 803, 0)]
    env.prefill(own)
    await env.wait([env.request(4, RS, line) for line in own])
    occupancy = await env.regs.counter(0, 1, "occupancy")
    env.check(occupancy == 4, f"OCCUPANCY of partition 1 reads {occupancy}, 4 expected")

    env.log.info("a miss of the full partition into set 800, which has seven invalid ways")
    extra = line_in(0, 800, 1)
    env.prefill([extra])
    txn = await env.run(5, RS, extra)
    env.check(not txn.no_alloc, "the miss was served with no_alloc although an own line is in the set")
    env.check(not present(env, own[0]), "the partition's own line in the set was not the one replaced")
    occupancy = await env.regs.counter(0, 1, "occupancy")
    env.check(occupancy == 4, f"OCCUPANCY of partition 1 reads {occupancy} after the miss, 4 expected")

    env.log.info("misses of the full partition into a set without an own line: no_alloc")
    for number, op in enumerate((RS, RU)):
        line = line_in(0, 810 + number, 0)
        env.prefill([line])
        txn = await env.run(6, op, line)
        env.check(txn.no_alloc, f"{op.name} at the maximum with no own line in the set was allocated")
        env.check(not present(env, line), "a no_alloc line is in the slice")
    await env.finish()


@cocotb.test()
async def minimum_protects_against_others(dut):
    """A partition below its minimum replaces its own lines; another partition may not."""
    env = Env(dut, seed=40, name="occupancy_min")
    env.directed()
    env.core_part = [0, 0, 0, 0, 2, 2, 3, 3]

    async def configure():
        await env.regs.set_partition(2, min_lines=16)

    await env.bring_up(configure)
    set_index = 820
    own = [line_in(1, set_index, number) for number in range(8)]
    env.prefill(own)
    await env.wait([env.request(4, RS, line) for line in own])
    env.log.info("partition 2 fills set %d with eight lines, below its minimum of 16", set_index)
    extra = line_in(1, set_index, 8)
    env.prefill([extra])
    txn = await env.run(5, RS, extra)
    env.check(not txn.no_alloc, "a partition below its minimum could not replace its own line")
    env.check(present(env, extra), "the new line of partition 2 is not in the slice")

    env.log.info("partition 3 misses in the set full of partition 2's protected lines")
    other = line_in(1, set_index, 9)
    env.prefill([other])
    txn = await env.run(6, RS, other)
    env.check(txn.no_alloc, "partition 3 replaced a line of a partition at or below its minimum")
    await env.finish()


async def deletions_during_initialization(dut, seed, name, set_index, count):
    """Deletions written in the first cycles after reset survive the sweep; the entries are never allocated."""
    env = Env(dut, seed=seed, name=name)
    env.directed()
    await env.start()
    delete = env.regs.addr("KLS_MAINT_OP_DELETE")
    for way in range(count):
        await env.regs.send_maintenance(0, delete, set_index, way)
    env.log.info("%d deletions written by cycle %d, during the sweep", count, env.cycle)
    env.check(not env.ports[0].init_done, "the deletions were not written during the initialization sweep")
    await env.wait_init()
    served = [env.regs.served(await env.regs.collect_maintenance(0)) for _ in range(count)]
    env.check(all(served), f"deletions answered {['served' if item else 'not served' for item in served]}; "
                           "line deletion is not yet served")
    for way, done in enumerate(served):
        if done:
            env.model.call("add_deleted", 0, set_index, way)
    await env.regs.enable()
    await env.until(lambda: all(port.first_open_cycle is not None for port in env.ports), 200, "ports opening")
    lines = [line_in(0, set_index, number) for number in range(12)]
    env.prefill(lines)
    await env.wait([env.request(number % 8, RS, line) for number, line in enumerate(lines)])
    ways = sorted({event.way for line in lines for event in env.commit_log.get(line, []) if event.line_valid})
    env.log.info("ways used in set %d: %s", set_index, ways)
    deleted = set(range(count))
    env.check(not deleted & set(ways), f"deleted ways {sorted(deleted & set(ways))} were allocated")
    await env.finish()


@cocotb.test()
async def deletion_list_during_initialization(dut):
    """Three deletions written during the sweep."""
    await deletions_during_initialization(dut, 44, "delete_init", 830, 3)


@cocotb.test()
async def deletion_queue_full_during_initialization(dut):
    """Four deletions written during the sweep fill the slice's command queue, and all are served after it."""
    await deletions_during_initialization(dut, 46, "delete_init_full", 831, 4)


@cocotb.test()
async def write_stream_with_dirty_victims(dut):
    """Streaming misses whose victims are dirty: read and write bandwidth of the memory port."""
    env = Env(dut, seed=45, name="dirty_stream")
    env.directed()
    await env.bring_up(env.regs.open_configuration)
    sets = range(0, 1024, 8)
    dirty = [line_in(0, set_index, number) for set_index in sets for number in range(8)]
    env.prefill(dirty)
    env.log.info("making %d dirty lines in %d sets", len(dirty), len(sets))
    for start in range(0, len(dirty), 48):
        chunk = dirty[start:start + 48]
        await env.wait([env.request(number % 8, RU, line) for number, line in enumerate(chunk)])
        await env.wait([env.request(number % 8, WB, line) for number, line in enumerate(chunk)])
    env.delays = {"request": (1, 1), "ack": (1, 1), "data": (1, 1), "rsp": (1, 1), "snoop": (1, 1)}
    for port in env.ports:
        port.prefer_ready = 1.0
    fresh = (line_in(0, sets[number % len(sets)], 8 + number // len(sets)) for number in range(100000))
    stream = Stream(env, cores=range(8), outstanding=12, fresh=fresh)
    memory = env.memories[0]
    stream.start()
    await env.cycles(600)
    reads, writes = memory.read_beats, memory.write_lines
    window = 3000
    await env.cycles(window)
    read_share = (memory.read_beats - reads) / window
    write_share = 4 * (memory.write_lines - writes) / window
    stream.stop()
    await env.drain()
    env.log.info("FIGURE dirty-victim stream: read %.1f%%, write %.1f%% of one line per four cycles",
                 100 * read_share, 100 * write_share)
    env.check(write_share >= 0.8 * read_share,
              f"write bandwidth {100 * write_share:.1f}% against read {100 * read_share:.1f}%: the victims were not dirty")
    env.check(read_share >= 0.9, f"read bandwidth {100 * read_share:.1f}% with dirty victims, target 90%")
    await env.finish(sweep=False)
