"""Throughput, latency and fairness targets of the requirements"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import CoreOp, Env, line_in  # noqa: E402
from env.phases import MissPhases  # noqa: E402
from env.streams import Stream, WriteBackFlood, make_dirty, prepare_shared  # noqa: E402

RS = CoreOp.READ_SHARED

HIT_LATENCY_TARGET = 14
READ_BANDWIDTH_TARGET = 0.90
SHARE_TOLERANCE = 0.03
IDLE_GRANT_TARGET = 16
IDLE_CYCLES = 16
FAIRNESS_CYCLES = 20000
WEIGHTS = (4, 2, 1, 1)


def quiet_ring(env):
    """Shortest ring and no backpressure, so the slice alone sets the pace."""
    env.delays = {"request": (1, 1), "ack": (1, 1), "data": (1, 1), "rsp": (1, 1), "snoop": (1, 1)}
    for port in env.ports:
        port.prefer_ready = 1.0


@cocotb.test()
async def target_hit_rate_and_latency(dut):
    """Read hits on one slice: a hit accepted every cycle, first data within 14 cycles."""
    env = Env(dut, seed=51, name="target_hits")
    env.directed()
    await env.bring_up(env.regs.open_configuration)
    hot = [line_in(0, set_index, 0) for set_index in range(0, 1024, 16)]
    env.prefill(hot)
    await prepare_shared(env, hot)
    quiet_ring(env)
    stream = Stream(env, cores=range(8), outstanding=16, lines=hot)
    port = env.ports[0]
    snoops_before = len(env.snoops())
    stream.start()
    await env.cycles(200)
    accepted_before, cycle_before = port.accepted_count(), env.cycle
    first_txn = len(stream.txns)
    window = 2000
    await env.cycles(window)
    accepted = port.accepted_count() - accepted_before
    measured = stream.txns[first_txn:]
    stream.stop()
    await env.drain()
    latencies = [txn.answered_at_port - txn.accepted for txn in measured if txn.answered_at_port is not None]
    rate = accepted / (env.cycle and window)
    worst = max(latencies)
    mean = sum(latencies) / len(latencies)
    env.log.info("FIGURE hit acceptance: %d requests in %d cycles (%.3f per cycle), target 1 per cycle",
                 accepted, window, rate)
    env.log.info("FIGURE hit first-data latency: mean %.1f, worst %d cycles over %d hits, target %d",
                 mean, worst, len(latencies), HIT_LATENCY_TARGET)
    env.check(cycle_before > 0, "no measurement window")
    env.check(accepted >= window, f"hit acceptance {rate:.3f} per cycle, target one every cycle")
    env.check(worst <= HIT_LATENCY_TARGET, f"worst hit latency {worst} cycles, target {HIT_LATENCY_TARGET}")
    env.check(all(txn.resp is not None and not txn.no_alloc for txn in measured), "a measured read was not a hit")
    snoops = len(env.snoops()) - snoops_before
    env.check(snoops == 0, f"{snoops} snoops during a pure hit stream")
    await env.finish(sweep=False)


@cocotb.test()
async def target_miss_bandwidth(dut):
    """Streaming misses on one slice: AXI read bandwidth as a share of one line per four cycles."""
    env = Env(dut, seed=52, name="target_misses")
    env.directed()
    await env.bring_up(env.regs.open_configuration)
    quiet_ring(env)
    fresh = (line_in(0, number % 1024, 1 + number // 1024) for number in range(1000000))
    stream = Stream(env, cores=range(8), outstanding=12, fresh=fresh)
    memory = env.memories[0]
    stream.start()
    await env.cycles(600)
    beats_before = memory.read_beats
    window = 4000
    await env.cycles(window)
    beats = memory.read_beats - beats_before
    stream.stop()
    await env.drain()
    share = beats / window
    env.log.info("FIGURE miss read bandwidth: %d beats in %d cycles, %.1f%% of one line per four cycles, target %.0f%%",
                 beats, window, 100 * share, 100 * READ_BANDWIDTH_TARGET)
    env.log.info("memory read latency %d to %d cycles (reads queue in the memory once the R channel is full)",
                 min(memory.latencies), max(memory.latencies))
    env.check(min(memory.latencies) == memory.read_latency,
              f"shortest memory latency {min(memory.latencies)}, the memory should give {memory.read_latency}")
    env.check(share >= READ_BANDWIDTH_TARGET, f"read bandwidth {100 * share:.1f}%, target 90%")
    await env.finish(sweep=False)


async def measure_read_share(env, stream, window, warmup=600):
    """Run a miss stream and return its AXI read beats per cycle on slice 0 and the lines written."""
    memory = env.memories[0]
    stream.start()
    await env.cycles(warmup)
    beats, writes = memory.read_beats, memory.write_lines
    for step in range(4):
        await env.cycles(window // 4)
        env.log.info("window %d%%: %d read beats, %d lines written", 25 * (step + 1), memory.read_beats - beats,
                     memory.write_lines - writes)
    read_share = (memory.read_beats - beats) / window
    written = memory.write_lines - writes
    stream.stop()
    return read_share, written


@cocotb.test()
async def target_dirty_victim_bandwidth(dut):
    """Streaming misses into sets full of dirty lines: every victim is written to memory."""
    env = Env(dut, seed=55, name="target_dirty")
    env.directed()
    await env.bring_up(env.regs.open_configuration)
    sets = range(0, 1024, 8)
    dirty = [line_in(0, set_index, number) for set_index in sets for number in range(8)]
    env.prefill(dirty)
    env.log.info("writing back %d dirty lines in %d sets", len(dirty), len(sets))
    await make_dirty(env, dirty, range(8))
    quiet_ring(env)
    fresh = (line_in(0, sets[number % len(sets)], 8 + number // len(sets)) for number in range(100000))
    stream = Stream(env, cores=range(8), outstanding=12, fresh=fresh)
    window = 3000
    share, written = await measure_read_share(env, stream, window)
    await env.drain()
    write_share = 4 * written / window
    env.log.info("FIGURE miss read bandwidth with dirty victims: %.1f%% of one line per four cycles "
                 "(writes %.1f%%), target %.0f%%", 100 * share, 100 * write_share, 100 * READ_BANDWIDTH_TARGET)
    env.check(write_share >= 0.8 * share,
              f"writes {100 * write_share:.1f}% against reads {100 * share:.1f}%: the victims were not dirty")
    env.check(share >= READ_BANDWIDTH_TARGET, f"read bandwidth {100 * share:.1f}% with dirty victims, target 90%")
    await env.finish(sweep=False)


@cocotb.test()
async def target_owned_victim_bandwidth(dut):
    """Streaming misses whose victims are modified in a core, which acks the back-invalidation with data."""
    env = Env(dut, seed=56, name="target_owned")
    env.directed()
    await env.bring_up(env.regs.open_configuration)
    sets = range(4, 1024, 8)
    owned = [line_in(0, set_index, number) for set_index in sets for number in range(8)]
    env.prefill(owned)
    env.log.info("leaving %d lines modified in the cores, in %d sets", len(owned), len(sets))
    await make_dirty(env, owned, range(8), keep=True)
    quiet_ring(env)
    snoops_before = len(env.snoops())
    fresh = (line_in(0, sets[number % len(sets)], 8 + number // len(sets)) for number in range(100000))
    stream = Stream(env, cores=range(8), outstanding=12, fresh=fresh)
    window = 3000
    share, written = await measure_read_share(env, stream, window)
    await env.drain()
    write_share = 4 * written / window
    invalidated = [snoop for snoop in env.snoops()[snoops_before:] if snoop.line in set(owned)]
    env.log.info("FIGURE miss read bandwidth with owned victims acking dirty data: %.1f%% of one line per four "
                 "cycles (writes %.1f%%, %d back-invalidations), target %.0f%%", 100 * share, 100 * write_share,
                 len(invalidated), 100 * READ_BANDWIDTH_TARGET)
    env.check(write_share >= 0.8 * share,
              f"writes {100 * write_share:.1f}% against reads {100 * share:.1f}%: the acks carried no dirty data")
    env.check(len(invalidated) >= written, f"{len(invalidated)} back-invalidations for {written} written lines")
    env.check(share >= READ_BANDWIDTH_TARGET,
              f"read bandwidth {100 * share:.1f}% with owned dirty victims, target 90%")
    await env.finish(sweep=False)


@cocotb.test()
async def target_write_back_flood_bandwidth(dut):
    """Streaming misses of six cores while two cores send WriteBacks of resident lines without pause.

    The architecture budgets about 43 trackers for the misses at full rate, so
    the flooding cores get a partition of their own with the four trackers that
    are left, reserved. The two unused partitions give up their reset reserve of
    two trackers each, or the stream would find only 39 shared trackers. The
    stream is measured alone first with the same limits, to show what the flood
    costs, and the time of its misses in their trackers is split by phase.
    """
    env = Env(dut, seed=57, name="target_wb_flood")
    env.directed()
    env.core_part = [0, 0, 0, 0, 0, 0, 1, 1]

    async def configure():
        await env.regs.set_partition(0, reserved_trackers=0, max_trackers=43)
        await env.regs.set_partition(1, reserved_trackers=4, max_trackers=4)
        for idle in (2, 3):
            await env.regs.set_partition(idle, reserved_trackers=0)

    await env.bring_up(configure)
    flooded = {core: [line_in(0, 768 + 4 * number + core - 6, 0) for number in range(32)] for core in (6, 7)}
    for core, lines in flooded.items():
        env.prefill(lines)
        await env.wait([env.request(core, CoreOp.READ_UNIQUE, line) for line in lines])
    quiet_ring(env)
    flood = WriteBackFlood(env, flooded, outstanding=8)
    fresh = (line_in(0, number % 768, 1 + number // 768) for number in range(100000))
    stream = Stream(env, cores=range(6), outstanding=16, fresh=fresh)
    env.log.info("stream alone")
    phases = MissPhases(env)
    phases.start()
    alone, _ = await measure_read_share(env, stream, 2000)
    phases.stop()
    phases.report(env.log)
    env.log.info("stream beside the flood")
    flood.start()
    before = flood.write_backs
    window = 3000
    share, _ = await measure_read_share(env, stream, window, warmup=200)
    write_backs = flood.write_backs - before
    flood.stop()
    await env.drain()
    env.log.info("FIGURE miss read bandwidth beside a WriteBack flood: %.1f%% of one line per four cycles "
                 "(%d WriteBacks sent during the run; %.1f%% with the same tracker limits and no flood), "
                 "target %.0f%%", 100 * share, write_backs, 100 * alone, 100 * READ_BANDWIDTH_TARGET)
    env.check(write_backs >= window // 10, f"only {write_backs} WriteBacks in the flood")
    env.check(share >= READ_BANDWIDTH_TARGET,
              f"read bandwidth {100 * share:.1f}% beside a WriteBack flood, target 90%")
    await env.finish(sweep=False)


@cocotb.test()
async def target_fairness(dut):
    """Four partitions at weights 4:2:1:1 saturating one slice for 20,000 cycles.

    Streaming misses saturate the slice: trackers free at the memory's pace, so
    every partition keeps requests waiting in the buffer and the arbiter alone
    decides the order. Hits cannot do this, because the request port and the
    pipeline both take one request per cycle. A partition's share is its part of
    the requests answered in the window. The target is read as each share within
    3 percent of its weight share, relative to that share; the absolute
    difference is printed too.
    """
    env = Env(dut, seed=53, name="target_fairness")
    env.directed()
    env.core_part = [0, 0, 1, 1, 2, 2, 3, 3]

    async def configure():
        for part, weight in enumerate(WEIGHTS):
            await env.regs.set_partition(part, weight=weight)

    await env.bring_up(configure)
    quiet_ring(env)
    fresh = (line_in(0, number % 1024, 1 + number // 1024) for number in range(1000000))
    stream = Stream(env, cores=range(8), outstanding=24, fresh=fresh)
    port = env.ports[0]
    stream.start()
    await env.cycles(1000)
    before = list(port.answered_by_part)
    low_before = list(port.ready_low_cycles)
    for step in range(10):
        await env.cycles(FAIRNESS_CYCLES // 10)
        env.log.info("fairness window %d%%: answered so far %s", (step + 1) * 10,
                     [now - then for now, then in zip(port.answered_by_part, before)])
    answered = [now - then for now, then in zip(port.answered_by_part, before)]
    backlog = [(now - then) / FAIRNESS_CYCLES for now, then in zip(port.ready_low_cycles, low_before)]
    stream.stop()
    env.log.info("share of cycles with the ready bit low, per partition: %s (a partition whose buffer share "
                 "is full stays backlogged)", ", ".join(f"{100 * item:.0f}%" for item in backlog))
    env.check(min(backlog) > 0.5, f"the partitions were not all backlogged (ready low {backlog})")
    total = sum(answered)
    for part, weight in enumerate(WEIGHTS):
        target = weight / sum(WEIGHTS)
        share = answered[part] / total
        relative = abs(share - target) / target
        env.log.info("FIGURE partition %d weight %d: %d of %d answered, share %.2f%% against %.2f%% "
                     "(off by %.2f points, %.1f%% relative)", part, weight, answered[part], total,
                     100 * share, 100 * target, 100 * abs(share - target), 100 * relative)
        env.check(relative <= SHARE_TOLERANCE,
                  f"partition {part} share {100 * share:.2f}%, target {100 * target:.2f}% within 3%")
    await env.drain()
    await env.finish(sweep=False)


@cocotb.test()
async def target_idle_partition_grant(dut):
    """An idle partition's first request is granted within 16 cycles while three others saturate the slice.

    Streaming misses of partitions 0 to 2 keep the buffer backlogged. A grant is
    not visible at the ports, so the wait is measured as the extra time from
    acceptance to the probe's EvCommit, against the same probe with the slice idle.

    The partition is probed at random gaps, and then in a chain in which each
    probe follows the one before once its queue has been empty for 16 cycles,
    so the boost of the probe before may have left the partition in debt.
    """
    env = Env(dut, seed=54, name="target_idle")
    env.directed()
    env.core_part = [0, 0, 1, 1, 2, 2, 3, 3]

    async def configure():
        for part, weight in enumerate(WEIGHTS):
            await env.regs.set_partition(part, weight=weight)

    await env.bring_up(configure)
    probes = [line_in(0, set_index, 1) for set_index in range(3, 1024, 64)]
    chain = [line_in(0, set_index, 1) for set_index in range(35, 1024, 64)][:8]
    env.prefill(probes + chain)
    await env.wait([env.request(6, RS, line) for line in probes + chain])
    for line in probes + chain:
        await env.run(6, CoreOp.EVICT, line)
    quiet_ring(env)

    async def probe(line):
        txn = env.request(7, RS, line)
        await env.wait(txn)
        commits = [event for event in env.commit_log.get(line, []) if event.cycle >= txn.accepted]
        env.check(commits, f"no EvCommit for the probe of line {line:#x}")
        env.raise_errors()
        await env.run(7, CoreOp.EVICT, line)
        return commits[0].cycle - txn.accepted

    async def probe_chain(lines):
        """Send each probe once the queue has been empty for 16 cycles after the one before."""
        waits = []
        previous = None
        for line in lines:
            if previous is not None and previous + IDLE_CYCLES > env.cycle:
                await env.cycles(previous + IDLE_CYCLES - env.cycle)
            txn = env.request(7, RS, line)
            await env.wait(txn)
            commits = [event for event in env.commit_log.get(line, []) if event.cycle >= txn.accepted]
            env.check(commits, f"no EvCommit for the probe of line {line:#x}")
            env.raise_errors()
            waits.append(commits[0].cycle - txn.accepted)
            previous = commits[0].cycle
        for line in lines:
            await env.run(7, CoreOp.EVICT, line)
        return waits

    idle = [await probe(line) for line in probes[:4]]
    env.log.info("idle slice: acceptance to EvCommit %s cycles", idle)
    fresh = (line_in(0, number % 1024, 2 + number // 1024) for number in range(1000000))
    stream = Stream(env, cores=range(6), outstanding=24, fresh=fresh)
    port = env.ports[0]
    stream.start()
    await env.cycles(1000)
    low_before = list(port.ready_low_cycles)
    start = env.cycle
    loaded = []
    for line in probes[4:12]:
        loaded.append(await probe(line))
        await env.cycles(env.rng.randint(50, 150))
    env.log.info("probing partition 3 again 16 cycles after each boosted probe's EvCommit")
    chained = await probe_chain(chain)
    backlog = [(now - then) / (env.cycle - start) for now, then in zip(port.ready_low_cycles, low_before)]
    stream.stop()
    env.log.info("share of cycles with the ready bit low while probing: %s",
                 ", ".join(f"{100 * item:.0f}%" for item in backlog))
    env.check(min(backlog[:3]) > 0.5, f"partitions 0 to 2 were not all backlogged (ready low {backlog})")
    extra = max(loaded) - min(idle)
    env.log.info("FIGURE idle partition first grant: acceptance to EvCommit %s cycles loaded, %s idle; "
                 "worst extra wait %d cycles, target %d", loaded, idle, extra, IDLE_GRANT_TARGET)
    env.check(extra <= IDLE_GRANT_TARGET, f"idle partition waited {extra} extra cycles, target {IDLE_GRANT_TARGET}")
    chained_extra = max(chained) - min(idle)
    env.log.info("FIGURE idle partition first grant right after a boosted grant: acceptance to EvCommit %s "
                 "cycles; worst extra wait %d cycles, target %d", chained, chained_extra, IDLE_GRANT_TARGET)
    env.check(chained_extra <= IDLE_GRANT_TARGET,
              f"partition idle after a boosted grant waited {chained_extra} extra cycles, target {IDLE_GRANT_TARGET}")
    await env.drain()
    await env.finish(sweep=False)
