"""Isolation of one partition from the traffic of the others, at a lighter load"""

import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import EXCLUSIVE, PARTITIONS, SHARED, CoreOp, Env, line_in, slice_of  # noqa: E402
from env.build import INGRESS_ENTRIES, TRACKERS  # noqa: E402
from env.port import value  # noqa: E402
from env.streams import Stream  # noqa: E402

RS = CoreOp.READ_SHARED
WAY_MASKS = [0x03, 0x0C, 0x30, 0xC0]
TRACE_CORES = (0, 1)
TRACE_SEED = 2024
TRACE_LENGTH = 2000
TRACE_SETS = 32
OUTSTANDING = 4

# Contract of the replaying partition, the same in both runs
# Partition 0 keeps a tracker and a buffer entry for each read that its two cores can have in
# flight, all of which may go to one slice. The maxima of the streaming partitions add up to what
# is left beside that reserve, and partition 0 is weighted above them.
REPLAY_RESERVE = OUTSTANDING * len(TRACE_CORES)
STREAM_PARTS = (1, 2, 3)
CONTRACT = {
    0: dict(reserved_trackers=REPLAY_RESERVE, reserved_entries=REPLAY_RESERVE, weight=4),
    **{part: dict(max_trackers=(TRACKERS - 1 - REPLAY_RESERVE) // len(STREAM_PARTS),
                  max_entries=(INGRESS_ENTRIES - REPLAY_RESERVE) // len(STREAM_PARTS), weight=1)
       for part in STREAM_PARTS},
}

# Limits of the isolation target, here at a lighter load than the requirement's
HIT_RATE_DROP = 1.0
LATENCY_RISE = 0.20


def line_stream(slice_index, first_set, sets, first_number):
    """Distinct lines of one slice, spread over a range of sets."""
    number = 0
    while True:
        yield line_in(slice_index, first_set + number % sets, first_number + number // sets)
        number += 1


def trace_lines(first_set):
    """One line per set and slice, so the trace fills half of partition 0's two ways."""
    return [line_in(slice_index, first_set + number, 0) for number in range(TRACE_SETS) for slice_index in (0, 1)]


def trace_order():
    rng = random.Random(TRACE_SEED)
    return [rng.randrange(TRACE_SETS * 2) for _ in range(TRACE_LENGTH)]


class Replay:
    """Reads the trace in order, each line always from the same core, a few reads in flight per core."""

    def __init__(self, env, lines, order, cores=TRACE_CORES):
        self.env = env
        self.cores = cores
        self.pending = {core: [] for core in cores}
        for index in order:
            self.pending[cores[index % len(cores)]].append(lines[index])
        self.txns = []
        env.cycle_hooks.append(self.step)

    def step(self):
        env = self.env
        for core in self.cores:
            model = env.cores[core]
            for line in [line for line, entry in model.lines.items()
                         if entry[0] in (SHARED, EXCLUSIVE) and line not in model.by_line]:
                model.drop(line)
            queue = self.pending[core]
            if queue and model.outstanding() < OUTSTANDING and model.can_issue(RS, queue[0]):
                self.txns.append(model.issue(RS, queue.pop(0)))

    def done(self):
        return not any(self.pending.values()) and all(txn.done.is_set() for txn in self.txns)

    def stop(self):
        self.env.cycle_hooks.remove(self.step)

    def answered(self):
        """Slice latency and port transfer of every data response to the replay's reads."""
        mine = {id(txn) for txn in self.txns}
        return [(latency, port_txn) for part, latency, port_txn in self.env.latencies
                if part == 0 and port_txn.txn is not None and id(port_txn.txn) in mine]


class Phases:
    """Splits the slice latency of partition 0's reads at their grant, admission and first pass."""

    NAMES = ("ingress queue", "admission stage", "admission to first pass", "first pass to data")

    def __init__(self, env):
        self.env = env
        self.probes = []
        for slice_index in (0, 1):
            top = env.dut.u_dut.u_llc.g_slice[slice_index].u_slice
            order = top.u_core.u_tracker.u_order
            self.probes.append(dict(grant=top.u_ingress.grant, admit=top.u_ingress.admit_valid_o,
                                    tracker=top.u_ingress.free_tracker_i, mask=order.issue_mask_o,
                                    take_new=order.take_new))
        self.last_grant = [None, None]
        self.pending = [{}, {}]
        self.admitted = [{}, {}]
        env.cycle_hooks.append(self.step)

    def step(self):
        cycle = self.env.cycle
        for slice_index, probe in enumerate(self.probes):
            grant = value(probe["grant"])
            tracker = probe_bit(value(probe["mask"]))
            if tracker is not None and value(probe["take_new"]):
                if tracker in self.pending[slice_index]:
                    record = self.pending[slice_index].pop(tracker)
                    self.admitted[slice_index].setdefault(tracker, []).append(record + (cycle,))
            if value(probe["admit"]) and self.last_grant[slice_index] is not None:
                part, granted = self.last_grant[slice_index]
                if part == 0:
                    self.pending[slice_index][value(probe["tracker"])] = (granted, cycle)
                self.last_grant[slice_index] = None
            if grant:
                self.last_grant[slice_index] = ((grant & -grant).bit_length() - 1, cycle)

    def stop(self):
        self.env.cycle_hooks.remove(self.step)

    def report(self, label, port_txns):
        """Log the mean of each phase over the reads that a record matches."""
        sums = [0] * len(self.NAMES)
        matched = 0
        for port_txn, slice_index in port_txns:
            records = self.admitted[slice_index].get(port_txn.tracker, [])
            record = next((record for record in records
                           if port_txn.accepted <= record[0] and record[2] <= port_txn.data_sent), None)
            if record is None:
                continue
            granted, admitted, first_pass = record
            marks = (port_txn.accepted, granted, admitted, first_pass, port_txn.data_sent)
            for index in range(len(self.NAMES)):
                sums[index] += marks[index + 1] - marks[index]
            matched += 1
        self.env.check(matched >= 0.9 * len(port_txns), f"{label}: only {matched} of {len(port_txns)} reads "
                                                        f"matched their admission and first pass")
        self.env.log.info("FIGURE isolation %s: %s over %d reads", label,
                          ", ".join(f"{name} {total / max(1, matched):.2f}" for name, total in zip(self.NAMES, sums)),
                          matched)


def probe_bit(vector):
    """Index of the single set bit of a one-hot vector, or None."""
    if not vector:
        return None
    return vector.bit_length() - 1


async def hit_counts(env):
    hits = misses = 0
    for slice_index in (0, 1):
        hits += await env.regs.counter(slice_index, 0, "hits")
        misses += await env.regs.counter(slice_index, 0, "misses")
    return hits, misses


async def measure(env, first_set, label):
    """Replay the trace on its own copy of the lines; return hit rate in percent and mean latency."""
    lines = trace_lines(first_set)
    env.prefill(lines)
    before = await hit_counts(env)
    phases = Phases(env)
    replay = Replay(env, lines, trace_order())
    await env.until(replay.done, 60000, f"the {label} replay")
    replay.stop()
    phases.stop()
    after = await hit_counts(env)
    hits = after[0] - before[0]
    misses = after[1] - before[1]
    answered = replay.answered()
    latencies = [latency for latency, _ in answered]
    env.check(hits + misses == TRACE_LENGTH, f"{label}: HITS and MISSES of partition 0 rose by {hits} and "
                                             f"{misses}, the trace has {TRACE_LENGTH} reads")
    env.check(len(latencies) == TRACE_LENGTH, f"{label}: {len(latencies)} data responses for {TRACE_LENGTH} reads")
    phases.report(label, [(port_txn, slice_of(port_txn.line)) for _, port_txn in answered])
    rate = 100.0 * hits / max(1, hits + misses)
    mean = sum(latencies) / max(1, len(latencies))
    env.log.info("FIGURE isolation %s: hit rate %.2f%% (%d hits, %d misses), mean slice latency %.2f cycles",
                 label, rate, hits, misses, mean)
    return rate, mean


@cocotb.test()
async def isolation(dut):
    """A partition's hit rate and slice latency beside three partitions streaming misses and stashes.

    The streams are held to eight reads per core and spread over both slices, and the means include
    the trace's first reads of each line, so this is a lighter load than the requirement's isolation
    target. test_isolation_full_rate.py measures at the requirement's conditions.
    """
    env = Env(dut, seed=121, name="isolation")
    env.directed()
    env.io.enable()
    env.core_part = [0, 0, 1, 1, 2, 2, 3, 3]

    async def configure():
        for part in range(PARTITIONS):
            await env.regs.set_partition(part, way_mask=WAY_MASKS[part], stash_quota=2, **CONTRACT.get(part, {}))

    await env.bring_up(configure)
    await env.io.wait_open()
    alone = await measure(env, 100, "alone")
    await env.drain()

    # Three partitions stream misses and stashes over the same sets
    fresh = (line_in(number % 2, 300 + (number // 2) % TRACE_SETS, 1 + number // 64) for number in range(1000000))
    streams = Stream(env, cores=range(2, 8), outstanding=8, fresh=fresh)
    stash_lines = [line_stream(slice_index, 300, TRACE_SETS, 5000) for slice_index in (0, 1)]

    def stashes():
        if env.in_reset:
            return
        for port in env.io.ports:
            while len(port.queue) + len(port.open) < 24:
                part = 1 + env.rng.randrange(3)
                line = next(stash_lines[port.index])
                env.prefill([line])
                env.io.write(line, source=part, target=part)

    env.cycle_hooks.append(stashes)
    streams.start()
    await env.cycles(500)
    beside = await measure(env, 300, "beside")
    streams.stop()
    env.cycle_hooks.remove(stashes)
    await env.drain()

    drop = alone[0] - beside[0]
    rise = (beside[1] - alone[1]) / alone[1] if alone[1] else float("inf")
    stashed = sum(1 for txn in env.io.txns if txn.outcome == "stash")
    env.log.info("FIGURE isolation: hit rate fell by %.2f points (limit %.1f), mean latency rose by %.1f%% "
                 "(limit %.0f%%); %d stashes and %d misses of the other partitions",
                 drop, HIT_RATE_DROP, 100 * rise, 100 * LATENCY_RISE, stashed, len(streams.txns))
    env.check(stashed > 100 and len(streams.txns) > 100,
              f"the other partitions made only {stashed} stashes and {len(streams.txns)} misses")
    env.check(drop <= HIT_RATE_DROP, f"hit rate fell by {drop:.2f} points beside the others, at most "
                                     f"{HIT_RATE_DROP} allowed")
    env.check(rise <= LATENCY_RISE, f"mean slice latency rose by {100 * rise:.1f}% beside the others, at most "
                                    f"{100 * LATENCY_RISE:.0f}% allowed")
    await env.finish(sweep=False)
