"""Stashes over lines modified in a core"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import PARTITIONS, Ack, CoreOp, Env, SnpOp, Traffic, line_in  # noqa: E402
from env.build import IoOp  # noqa: E402
from env.port import Message  # noqa: E402
from env.streams import Stream  # noqa: E402
from test_io import random_io  # noqa: E402

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE

SLICE = 1
SOURCE = 3
TARGET = 1
OWNERS = (1, 3)
READER = 6
PRESSURE_CORES = (0, 2, 4, 5)
CORE_PART = [0, 1, 0, 1, 2, 2, 2, 0]
VICTIM_SETS = range(440, 456)
TARGET_WAYS = 0x03
PRESSURE_WAYS = 0xFC
PRESSURE_SETS = 24
HIGH_TRACKER = 32


class AckWatch:
    """Records every AckData that answers a SnpInvalidate, as the slice receives it."""

    def __init__(self, env):
        self.env = env
        self.data_acks = []
        for port in env.ports:
            port._on_ack = self._wrap(port, port._on_ack)

    def _wrap(self, port, original):
        def on_ack(core, ident, kind, data, poison, on_sent):
            snoop = port.snoops.get(ident)
            if kind == Ack.DATA and snoop is not None and snoop.opcode == SnpOp.INVALIDATE:
                self.data_acks.append(Message(slice=port.index, tracker=ident, line=snoop.line, core=core,
                                              cycle=self.env.cycle))
            original(core, ident, kind, data, poison, on_sent)
        return on_ack

    def victims_of(self, txn):
        """Lines that a stash's own back-invalidation took modified data from."""
        if txn.pulled is None:
            return []
        end = txn.finished if txn.finished is not None else self.env.cycle
        return [ack for ack in self.data_acks
                if ack.slice == txn.slice and ack.tracker == txn.tracker and ack.line != txn.line
                and txn.pulled <= ack.cycle <= end]


def hinted_stashes(env):
    return [txn for txn in env.io.txns
            if txn.opcode == IoOp.WRITE and txn.outcome == "stash" and txn.target_core is not None]


def summarize(env, watch):
    """Log the stashes over modified victims by tracker and return how many ran on high trackers."""
    cases = [(txn, victim) for txn in hinted_stashes(env) for victim in watch.victims_of(txn)]
    trackers = sorted({txn.tracker for txn, _ in cases})
    high = sum(1 for txn, _ in cases if txn.tracker >= HIGH_TRACKER)
    env.log.info("%d hinted stashes, %d over a victim modified in a core, %d of them on trackers %d to 47; "
                 "trackers used: %s", len(hinted_stashes(env)), len(cases), high, HIGH_TRACKER, trackers)
    return cases, high


@cocotb.test()
async def stash_victims_modified_in_cores(dut):
    """Hinted stashes whose victims are modified in a core, on high trackers beside a stream of evictions.

    Partition 1 owns two ways of each victim set, both filled with lines that
    cores 1 and 3 have modified. Partition 3 then stashes two new lines into
    each of those sets with a StashHint, while partitions 0 and 2 keep about
    forty misses with owned victims in flight. The misses hold most trackers,
    so many stashes run on trackers above 32 while lower trackers commit
    evictions of their own. Every victim line is read back by core 6 and must
    hold the data that its owner wrote.
    """
    async def configure(env):
        await env.regs.open_configuration()
        await env.regs.set_partition(TARGET, way_mask=TARGET_WAYS, stash_quota=2)
        await env.regs.set_partition(SOURCE, stash_permit=1 << TARGET)
        for part in (0, 2):
            await env.regs.set_partition(part, way_mask=PRESSURE_WAYS)

    env = Env(dut, seed=601, name="stash_victims")
    env.directed()
    env.io.enable()
    env.core_part = list(CORE_PART)
    await env.bring_up(lambda: configure(env))
    await env.io.wait_open()
    watch = AckWatch(env)

    # Start the eviction stream
    fresh = (line_in(SLICE, 600 + number % PRESSURE_SETS, 1 + number // PRESSURE_SETS) for number in range(100000))
    pressure = Stream(env, cores=PRESSURE_CORES, outstanding=10, fresh=fresh, op=RU, drop=False)
    pressure.start()
    await env.cycles(1200)
    env.log.info("eviction stream running: %d misses issued", len(pressure.txns))

    stop_on_error = env.stop_on_error
    for round_index in range(4):
        # Fill the target ways with modified lines
        lost = []
        victims = {}
        requests = []
        for set_index in VICTIM_SETS:
            for slot, owner in enumerate(OWNERS):
                line = line_in(SLICE, set_index, 100 + 2 * round_index + slot)
                env.prefill([line])
                victims[line] = owner
                requests.append(env.request(owner, RU, line))
        await env.wait(requests)
        env.check(all(env.cores[owner].state(line) == "M" for line, owner in victims.items()),
                  f"round {round_index}: a victim line is not modified in its core")
        env.log.info("round %d: %d victim lines modified in cores %s", round_index, len(victims), OWNERS)

        # Stash two new lines into every victim set
        stashes = []
        for set_index in VICTIM_SETS:
            for slot in range(2):
                line = line_in(SLICE, set_index, 300 + 2 * round_index + slot)
                env.prefill([line])
                stashes.append(env.io.write(line, source=SOURCE, target=TARGET,
                                            target_core=OWNERS[(set_index + slot) % 2]))
        await env.io.wait(stashes)
        trackers = sorted(txn.tracker for txn in stashes)
        env.log.info("round %d: %d stashes done (%d stashed) on trackers %s", round_index, len(stashes),
                     sum(txn.outcome == "stash" for txn in stashes), trackers)

        # Read every victim back from another core
        # Hold the first finding until every read is in, so that each lost line is named with its stash.
        env.stop_on_error = False
        readers = [env.request(READER, RS, line) for line in victims if env.cores[READER].can_issue(RS, line)]
        await env.wait(readers)
        for txn in readers:
            owner = victims[txn.line]
            newest = env.golden.value(txn.line)
            if txn.data != newest:
                stash = next((item for item in stashes for ack in watch.victims_of(item) if ack.line == txn.line),
                             None)
                lost.append(txn.line)
                seen = "the old memory copy" if txn.data == env.memory_line(txn.line) else "another value"
                env.check(False, f"round {round_index}: core {READER} read {seen} of line {txn.line:#x}, not the "
                                 f"data that core {owner} modified; the line was replaced by {stash}")
        env.log.info("round %d: %d victim lines read back, %d without their modified data", round_index,
                     len(readers), len(lost))
        env.stop_on_error = stop_on_error
        if stop_on_error:
            env.raise_errors()
        for txn in readers:
            if env.cores[READER].state(txn.line) in ("S", "E"):
                env.cores[READER].drop(txn.line)

    pressure.stop()
    cases, high = summarize(env, watch)
    env.check(high >= 16, f"only {high} hinted stashes over a modified victim ran on trackers {HIGH_TRACKER} "
                          f"to 47, at least 16 needed")
    await env.finish()


async def random_stash_heavy(dut, seed, name):
    """Random core traffic that keeps lines modified in the cores, beside hinted stashes into the same sets."""
    quotas = [2, 1, 2, 1]
    masks = [0x0F, 0x3C, 0xF0, 0xC3]

    async def configure(env):
        await env.regs.open_configuration()
        for part in range(PARTITIONS):
            await env.regs.set_partition(part, way_mask=masks[part], stash_quota=quotas[part],
                                         stash_permit=(1 << PARTITIONS) - 1)

    env = Env(dut, seed=seed, name=name)
    env.io.enable()
    env.core_part = [0, 1, 2, 3, 0, 1, 2, 3]
    await env.bring_up(lambda: configure(env))
    await env.io.wait_open()
    watch = AckWatch(env)
    lines = [line_in(slice_index, set_index, number)
             for slice_index in (0, 1) for set_index in (460, 461, 462) for number in range(10)]
    env.prefill(lines)
    env.io.report_every = 200

    # Keep misses with owned victims in flight
    fresh = (line_in(number % 2, 660 + (number // 2) % 16, 1 + number // 32) for number in range(100000))
    pressure = Stream(env, cores=(4, 5, 6, 7), outstanding=6, fresh=fresh, op=RU, drop=False)
    pressure.start()
    env.traffic = Traffic(lines, activity=0.3, store=0.3, release=0.05, upgrade=0.1, unique=0.6, write_back=False)

    # Send hinted stashes, a few plain ones and reads
    io_traffic = random_io(env, lines, write_share=0.85, hint_share=0.85)
    env.cycle_hooks.append(io_traffic)
    await env.cycles(8000)
    env.cycle_hooks.remove(io_traffic)
    pressure.stop()
    env.traffic = None
    cases, high = summarize(env, watch)
    env.check(len(cases) >= 40, f"only {len(cases)} hinted stashes over a victim modified in a core, at least 40 "
                                f"needed")
    env.check(high >= 10, f"only {high} of them ran on trackers {HIGH_TRACKER} to 47, at least 10 needed")
    await env.finish()


@cocotb.test()
async def random_stash_heavy_first(dut):
    """Random stash-heavy traffic, first seed."""
    await random_stash_heavy(dut, 602, "stash_random_1")


@cocotb.test()
async def random_stash_heavy_second(dut):
    """Random stash-heavy traffic, second seed."""
    await random_stash_heavy(dut, 603, "stash_random_2")
