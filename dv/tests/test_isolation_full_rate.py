"""Isolation of a partition beside streams at full rate"""

import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import Env, EventKind, line_in  # noqa: E402
from env.build import INGRESS_ENTRIES, TRACKERS, TXN_IDS, CoreOp, ReqOp  # noqa: E402
from env.core import EXCLUSIVE, SHARED  # noqa: E402
from env.port import value  # noqa: E402
from test_isolation import Replay  # noqa: E402

RS = CoreOp.READ_SHARED
SLICE = 0
TRACE_CORES = (0, 4)
TRACE_SEED = 2030
TRACE_LENGTH = 2000
TRACE_SETS = 256
TRACE_LINES_PER_SET = 2
OUTSTANDING = 4
STREAM_PARTS = (1, 2, 3)
STREAM_CORES = {1: (1, 5), 2: (2, 6), 3: (3, 7)}
CORE_BACKLOG = 2
IO_BACKLOG = 6
SETTLE_CYCLES = 1000

# Partition contract, the same in both runs
# Partition 0 may allocate in four ways. Each of its cores holds at most four reads and four Evicts,
# a read until its CompAck has left, so partition 0 reserves 16 buffer entries and 16 trackers and
# four more trackers for the cycles between a CompAck and the retirement. The streaming partitions
# share the other four ways, and their maxima add up to what is left beside that reserve and the
# maintenance tracker.
RESERVED_TRACKERS = 20
RESERVED_ENTRIES = 16
REPLAY_WEIGHT = 8
STREAM_TRACKERS = (TRACKERS - 1 - RESERVED_TRACKERS) // len(STREAM_PARTS)
STREAM_ENTRIES = (INGRESS_ENTRIES - RESERVED_ENTRIES) // len(STREAM_PARTS)
CONTRACT = {
    0: dict(way_mask=0x0F, reserved_trackers=RESERVED_TRACKERS, max_trackers=40, reserved_entries=RESERVED_ENTRIES,
            max_entries=32, weight=REPLAY_WEIGHT),
    **{part: dict(way_mask=0xF0, reserved_trackers=2, max_trackers=STREAM_TRACKERS, reserved_entries=2,
                  max_entries=STREAM_ENTRIES, weight=1, stash_quota=2, stash_permit=1 << part)
       for part in STREAM_PARTS},
}

# Targets of the requirements
HIT_RATE_DROP = 1.0
LATENCY_RISE = 0.20

# Streams must leave the core port idle in no more than this share of the cycles in which a
# streaming partition was ready
MAX_IDLE_SHARE = 0.01


def trace_lines():
    """Two lines in each of 256 sets of one slice, half of partition 0's four ways."""
    return [line_in(SLICE, set_index, number) for set_index in range(TRACE_SETS)
            for number in range(TRACE_LINES_PER_SET)]


def trace_order():
    rng = random.Random(TRACE_SEED)
    return [rng.randrange(TRACE_SETS * TRACE_LINES_PER_SET) for _ in range(TRACE_LENGTH)]


class EvictingReplay(Replay):
    """Reads the trace in order, each line from its own core, and evicts every line it receives."""

    def step(self):
        env = self.env
        for core in self.cores:
            model = env.cores[core]

            # Evict what has arrived, four Evicts at a time
            evicts = sum(1 for txn in model.txns.values() if txn.op == CoreOp.EVICT)
            for line in [line for line, entry in model.lines.items()
                         if entry[0] in (SHARED, EXCLUSIVE) and line not in model.by_line]:
                if evicts >= OUTSTANDING:
                    break
                model.issue(CoreOp.EVICT, line, delay=0)
                evicts += 1

            # Issue the next read while fewer than four reads hold a transaction id
            reads = TXN_IDS - len(model.free_ids) - evicts
            queue = self.pending[core]
            if queue and reads < OUTSTANDING and model.can_issue(RS, queue[0]):
                self.txns.append(model.issue(RS, queue.pop(0), delay=0))

    def done(self):
        return (not any(self.pending.values()) and all(txn.done.is_set() for txn in self.txns)
                and not any(self.env.cores[core].txns for core in self.cores))


class Streams:
    """Keeps ReadShareds of fresh lines due at the core port and IoWrites of fresh lines at the I/O port.

    Each streaming partition keeps a few requests due on each port, so that the core port takes one
    in every cycle that partition 0 leaves free, and the I/O port in every cycle that a ready bit allows.
    """

    def __init__(self, env):
        self.env = env
        self.active = False
        self.core_lines = (line_in(SLICE, number % 1024, 2 + number // 1024) for number in range(4000000))
        self.io_lines = (line_in(SLICE, number % 1024, 5000 + number // 1024) for number in range(4000000))
        self.turn = {part: 0 for part in STREAM_PARTS}
        self.io_turn = 0
        self.reads = 0
        self.writes = []
        self.window = None
        env.cycle_hooks.append(self.step)

    def start(self):
        self.active = True

    def stop(self):
        self.active = False

    def step(self):
        env = self.env
        if env.in_reset:
            return
        port = env.ports[SLICE]
        self._count(port)

        # Drop what has arrived
        for cores in STREAM_CORES.values():
            for core in cores:
                model = env.cores[core]
                for line in [line for line, entry in model.lines.items()
                             if entry[0] in (SHARED, EXCLUSIVE) and line not in model.by_line]:
                    model.drop(line)
        if not self.active:
            return

        # Top up the core port
        for part in STREAM_PARTS:
            waiting = sum(1 for item in port.requests if item[2].part == part)
            while waiting < CORE_BACKLOG:
                cores = STREAM_CORES[part]
                core = cores[self.turn[part] % len(cores)]
                self.turn[part] += 1
                model = env.cores[core]
                if not model.free_ids:
                    break
                line = next(self.core_lines)
                env.prefill([line])
                model.issue(RS, line, delay=0)
                self.reads += 1
                waiting += 1

        # Top up the I/O port
        io_port = env.io.ports[SLICE]
        while len(io_port.queue) < IO_BACKLOG and io_port.free_ids:
            part = STREAM_PARTS[self.io_turn % len(STREAM_PARTS)]
            self.io_turn += 1
            line = next(self.io_lines)
            env.prefill([line])
            self.writes.append(env.io.write(line, source=part, target=part))

    def _count(self, port):
        """Count the cycles in which a streaming partition was ready and the core port took nothing."""
        if self.window is None:
            return
        accepted = port.accepted_count()
        ready = any((port.req_ready >> part) & 1 for part in STREAM_PARTS)
        if ready:
            self.window["ready"] += 1
            if accepted == self.window["last"]:
                self.window["idle"] += 1
        self.window["last"] = accepted

    def open_window(self):
        self.window = {"ready": 0, "idle": 0, "last": self.env.ports[SLICE].accepted_count()}

    def close_window(self):
        window, self.window = self.window, None
        return window


class Stages:
    """Splits the slice latency of partition 0's reads at grant, admission, first pass and EvCommit."""

    NAMES = ("ingress queue", "admission stage", "wait for a pipeline slot", "first pass to EvCommit",
             "EvCommit to data")

    def __init__(self, env):
        self.env = env
        top = env.dut.u_dut.u_llc.g_slice[SLICE].u_slice
        order = top.u_core.u_tracker.u_order
        self.grant = top.u_ingress.grant
        self.admit = top.u_ingress.admit_valid_o
        self.tracker = top.u_ingress.free_tracker_i
        self.mask = order.issue_mask_o
        self.take_new = order.take_new
        self.last_grant = None
        self.pending = {}
        self.admitted = {}
        env.cycle_hooks.append(self.step)

    def step(self):
        cycle = self.env.cycle
        grant = value(self.grant)
        mask = value(self.mask)
        if mask and value(self.take_new):
            tracker = mask.bit_length() - 1
            if tracker in self.pending:
                self.admitted.setdefault(tracker, []).append(self.pending.pop(tracker) + (cycle,))
        if value(self.admit) and self.last_grant is not None:
            part, granted = self.last_grant
            if part == 0:
                self.pending[value(self.tracker)] = (granted, cycle)
            self.last_grant = None
        if grant:
            self.last_grant = ((grant & -grant).bit_length() - 1, cycle)

    def stop(self):
        self.env.cycle_hooks.remove(self.step)

    def split(self, label, port_txns):
        """Log the mean of each stage over the reads that a record matches, and return the means."""
        sums = [0] * len(self.NAMES)
        matched = 0
        for port_txn in port_txns:
            records = self.admitted.get(port_txn.tracker, [])
            record = next((record for record in records
                           if port_txn.accepted <= record[0] and record[2] <= port_txn.data_sent), None)
            if record is None:
                continue
            granted, admitted, first_pass = record
            commit = next((event.cycle for event in self.env.commit_log.get(port_txn.line, [])
                           if event.slice == SLICE and event.tracker == port_txn.tracker
                           and event.opcode == ReqOp.READ_SHARED and event.kind == EventKind.COMMIT
                           and first_pass <= event.cycle <= port_txn.data_sent), None)
            if commit is None:
                continue
            marks = (port_txn.accepted, granted, admitted, first_pass, commit, port_txn.data_sent)
            for index in range(len(self.NAMES)):
                sums[index] += marks[index + 1] - marks[index]
            matched += 1
        self.env.check(matched >= 0.9 * len(port_txns), f"{label}: only {matched} of {len(port_txns)} reads "
                                                        f"matched their admission, first pass and EvCommit")
        means = [total / max(1, matched) for total in sums]
        self.env.log.info("FIGURE isolation at full rate %s: %s over %d reads", label,
                          ", ".join(f"{name} {mean:.2f}" for name, mean in zip(self.NAMES, means)), matched)
        return means


async def hit_counts(env):
    return (await env.regs.counter(SLICE, 0, "hits"), await env.regs.counter(SLICE, 0, "misses"))


async def replay(env, lines, label):
    """Replay the trace once; return hit rate in percent and mean slice latency of its reads."""
    env.log.info("replaying %d reads of partition 0 (%s)", TRACE_LENGTH, label)
    before = await hit_counts(env)
    stages = Stages(env)
    trace = EvictingReplay(env, lines, trace_order(), TRACE_CORES)
    start = env.cycle
    await env.until(trace.done, 100000, f"the {label} replay")
    trace.stop()
    stages.stop()
    after = await hit_counts(env)
    hits = after[0] - before[0]
    misses = after[1] - before[1]
    answered = trace.answered()
    env.check(hits + misses == TRACE_LENGTH, f"{label}: HITS and MISSES of partition 0 rose by {hits} and "
                                             f"{misses}, the trace has {TRACE_LENGTH} reads")
    env.check(len(answered) == TRACE_LENGTH, f"{label}: {len(answered)} data responses for {TRACE_LENGTH} reads")
    rate = 100.0 * hits / max(1, hits + misses)
    mean = sum(latency for latency, _ in answered) / max(1, len(answered))
    env.log.info("FIGURE isolation at full rate %s: hit rate %.2f%% (%d hits, %d misses), mean slice latency "
                 "%.2f cycles, %d cycles for the trace", label, rate, hits, misses, mean, env.cycle - start)
    stages.split(label, [port_txn for _, port_txn in answered])
    return rate, mean


@cocotb.test()
async def isolation_full_rate(dut):
    """A partition's hit rate and slice latency beside three partitions streaming misses and stashes at full rate."""
    env = Env(dut, seed=131, name="isolation_full_rate")
    env.directed()
    env.io.enable()
    env.core_part = [0, 1, 2, 3, 0, 1, 2, 3]
    port = env.ports[SLICE]
    port.prefer_ready = 1.0
    port.first_parts = (0,)

    async def configure():
        for part, fields in CONTRACT.items():
            await env.regs.set_partition(part, **fields)

    await env.bring_up(configure)
    await env.io.wait_open()

    # Warm the trace's lines, then measure alone
    lines = trace_lines()
    env.prefill(lines)
    await replay(env, lines, "warm-up")
    await env.drain()
    alone = await replay(env, lines, "alone")
    await env.drain()

    # Measure beside the streams once they fill their trackers
    streams = Streams(env)
    streams.start()
    await env.cycles(SETTLE_CYCLES)
    reads_before, writes_before = streams.reads, len(streams.writes)
    streams.open_window()
    beside = await replay(env, lines, "beside")
    window = streams.close_window()
    reads, writes = streams.reads - reads_before, len(streams.writes) - writes_before
    streams.stop()
    await env.drain(limit=80000)

    stashed = sum(1 for txn in streams.writes if txn.outcome == "stash")
    idle_share = window["idle"] / max(1, window["ready"])
    env.log.info("FIGURE isolation at full rate streams: %d ReadShareds and %d IoWrites sent during the replay, "
                 "%d stashes in all, core port idle in %d of %d cycles with a streaming partition ready",
                 reads, writes, stashed, window["idle"], window["ready"])
    env.check(reads > 100 and stashed > 100, f"the streams made only {reads} reads and {stashed} stashes")
    env.check(idle_share <= MAX_IDLE_SHARE, f"the core port took nothing in {window['idle']} of {window['ready']} "
                                            f"cycles with a streaming partition ready")

    drop = alone[0] - beside[0]
    rise = (beside[1] - alone[1]) / alone[1] if alone[1] else float("inf")
    env.log.info("FIGURE isolation at full rate: hit rate %.2f%% alone and %.2f%% beside (fell by %.2f points, "
                 "target at most %.1f), mean slice latency %.2f alone and %.2f beside (rose by %.1f%%, target at "
                 "most %.0f%%)", alone[0], beside[0], drop, HIT_RATE_DROP, alone[1], beside[1], 100 * rise,
                 100 * LATENCY_RISE)
    env.check(drop <= HIT_RATE_DROP, f"hit rate fell by {drop:.2f} points beside the streams, at most "
                                     f"{HIT_RATE_DROP} allowed")
    env.check(rise <= LATENCY_RISE, f"mean slice latency rose by {100 * rise:.1f}% beside the streams, at most "
                                    f"{100 * LATENCY_RISE:.0f}% allowed")
    await env.finish(sweep=False)
