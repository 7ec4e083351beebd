"""Sharer pool and way-mask cases"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import MODIFIED, SLICES, CoreOp, DataResp, DirMode, Env, Rsp, Traffic, line_in  # noqa: E402

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
CU = CoreOp.CLEAN_UNIQUE
WB = CoreOp.WRITE_BACK
EV = CoreOp.EVICT

POOL_ENTRIES = 256


async def start(dut, seed, name, quotas=None, core_part=None, masks=None):
    env = Env(dut, seed=seed, name=name)
    env.directed()
    if core_part is not None:
        env.core_part = list(core_part)

    async def configure():
        for part, quota in (quotas or {}).items():
            await env.regs.set_partition(part, pool_quota=quota)
        for part, mask in (masks or {}).items():
            await env.regs.set_partition(part, way_mask=mask)

    await env.bring_up(configure)
    return env


def quiet(env, waiting=()):
    """Nothing in flight at the ports or on the ring, and no request open but those waiting."""
    open_txns = [txn for core in env.cores for txn in core.txns.values()]
    return (all(txn in waiting for txn in open_txns) and not env.ring
            and all(port.idle() and not port.by_tracker for port in env.ports))


async def settle(env, waiting=()):
    await env.until(lambda: quiet(env, waiting), 2000, "every CompAck reaching the slices")


def stop_on_findings(env):
    """End the test at a failed precondition, unless KLS_TB_CONTINUE asks to go on."""
    if env.stop_on_error:
        env.raise_errors()


def dir_of(env, line):
    return env.model.model.dir_state(line)


def mode_of(env, line):
    state = dir_of(env, line)
    return DirMode(state.mode).name if state.present else "absent"


async def pool_used(env, part, slice_index=0):
    return await env.regs.counter(slice_index, part, "pool_used")


async def share(env, line, first, second, waiting=()):
    """First core reads the line from memory and owns it, then the second core shares it."""
    await env.run(first, RS, line)
    await env.run(second, RS, line)
    await settle(env, waiting)


def expect_mode(env, line, mode, what):
    env.check(dir_of(env, line).present and dir_of(env, line).mode == mode,
              f"{what}: line {line:#x} is under {mode_of(env, line)}, {DirMode(mode).name} expected")


async def expect_used(env, part, count, what, slice_index=0):
    used = await pool_used(env, part, slice_index)
    shadow = env.model.model.pool_used(slice_index, part)
    env.log.info("%s: POOL_USED of partition %d reads %d (event shadow %d)", what, part, used, shadow)
    env.check(used == count, f"{what}: POOL_USED of partition {part} in slice {slice_index} reads {used}, "
                             f"{count} expected")
    env.check(shadow == count, f"{what}: partition {part} holds {shadow} pool entries on the event port, "
                               f"{count} expected")


class HeldSnoops:
    """A core keeps the snoops of one line unanswered until they are released."""

    def __init__(self, env, core, line):
        self.model = env.cores[core]
        self.line = line
        self.held = []
        self.answer = self.model.on_snoop
        self.model.on_snoop = self.on_snoop

    def on_snoop(self, msg):
        if msg.line == self.line:
            self.held.append(msg)
        else:
            self.answer(msg)

    def release(self):
        self.model.on_snoop = self.answer
        for msg in self.held:
            self.answer(msg)
        self.held = []


def pool_history(env, since=0):
    """Takes, reuses and fallbacks of pool entries from the EvCommit events after a cycle.

    ``reused`` counts takes of an index that an earlier commit freed, and ``by_part``
    the takes of each slice and line partition.
    """
    events = sorted((event for history in env.commit_log.values() for event in history),
                    key=lambda event: event.cycle)
    entries = {}
    freed = set()
    counts = {"taken": 0, "reused": 0, "fallback": 0, "freed": 0, "by_part": {}}
    for event in events:
        # Follow each tag entry, so that a replaced line frees its pool entry too
        place = (event.slice, event.set, event.way)
        old = entries.get(place)
        new = (event.line_addr, event.dir_mode, event.dir) if event.line_valid else None
        entries[place] = new
        before = old[1:] if old is not None and new is not None and old[0] == new[0] else None
        after = new[1:] if new is not None else None
        if event.cycle < since:
            continue
        if old is not None and old[1] == DirMode.POOL and (before is None or before != after):
            counts["freed"] += 1
            freed.add((event.slice, old[2]))
        if after is not None and after[0] == DirMode.POOL and after != before:
            counts["taken"] += 1
            key = (event.slice, event.line_part)
            counts["by_part"][key] = counts["by_part"].get(key, 0) + 1
            if (event.slice, after[1]) in freed:
                counts["reused"] += 1
        if (event.opcode == RS and before is not None and before[0] == DirMode.OWNER
                and after[0] == DirMode.CLUSTER):
            counts["fallback"] += 1
    return counts


def last_commit(env, line, opcode, since):
    events = [event for event in env.commit_log.get(line, []) if event.opcode == opcode and event.cycle >= since]
    return events[-1] if events else None


# Upgrade with invalidations outstanding

async def upgrade_with_spent_pool(env, x, holder, upgrader, others, part=0):
    """Hold an upgrade of X at its SnpInvalidate while other lines become shared."""
    index = dir_of(env, x).payload
    held = HeldSnoops(env, holder, x)
    upgrade = env.request(upgrader, CU, x)
    await env.until(lambda: held.held, 2000, f"the SnpInvalidate of X reaching core {holder}")
    env.log.info("core %d holds the SnpInvalidate of X; the upgrade keeps pool entry %d", holder, index)
    used = env.model.model.pool_used(0, part)

    # Read other lines while the entry is held
    for line, (first, second) in others:
        await share(env, line, first, second, waiting=[upgrade])
        expect_mode(env, line, DirMode.CLUSTER, "a line shared while the pool is spent")
    env.check(not upgrade.done.is_set(), "the upgrade completed before its SnpInvalidate was answered")
    await expect_used(env, part, used, "with the upgrade waiting for its ack")

    # Let the upgrade complete
    held.release()
    await env.wait(upgrade)
    await settle(env)
    env.check(Rsp.COMP in upgrade.rsps and upgrade.resp is None,
              f"the upgrade of core {upgrader} in the pool vector answered {upgrade.resp} {upgrade.rsps}, "
              f"RspComp expected")
    env.check(dir_of(env, x).mode == DirMode.OWNER and dir_of(env, x).payload == upgrader,
              f"X is under {dir_of(env, x)} after the upgrade, owner {upgrader} expected")
    await expect_used(env, part, used - 1, "after the upgrade")
    return index


@cocotb.test()
async def quota_spent_during_upgrade(dut):
    """The partition quota is spent while an upgrade of a pool line waits for its acks."""
    env = await start(dut, 301, "quota_upgrade", quotas={0: 2})
    x, z, w = (line_in(0, 700 + number, 0) for number in range(3))
    others = [(line_in(0, 710 + number, 0), (4 + number, 6 + number)) for number in range(2)]
    env.prefill([x, z, w] + [line for line, _ in others])

    env.log.info("X and Z take the two entries of partition 0's quota")
    await share(env, x, 0, 1)
    await share(env, z, 2, 3)
    expect_mode(env, x, DirMode.POOL, "X shared by cores 0 and 1")
    expect_mode(env, z, DirMode.POOL, "Z shared by cores 2 and 3")
    await expect_used(env, 0, 2, "with X and Z shared")
    stop_on_findings(env)

    await upgrade_with_spent_pool(env, x, 1, 0, others)

    env.log.info("W is shared after the upgrade freed its entry")
    await share(env, w, 4, 5)
    expect_mode(env, w, DirMode.POOL, "W shared after the upgrade")
    await expect_used(env, 0, 2, "with Z and W shared")
    await env.finish()


@cocotb.test()
async def pool_spent_during_upgrade(dut):
    """Every entry of slice 0's pool is in use while an upgrade of a pool line waits for its acks."""
    env = await start(dut, 302, "pool_upgrade", quotas={0: 300, 1: 0, 2: 0, 3: 0})
    lines = [line_in(0, set_index, 0) for set_index in range(POOL_ENTRIES)]
    others = [(line_in(0, 300 + number, 0), (4 + number, 6 + number)) for number in range(2)]
    w = line_in(0, 310, 0)
    env.prefill(lines + [line for line, _ in others] + [w])

    env.log.info("sharing %d lines of slice 0, one pool entry each", len(lines))
    await env.wait([env.request(number % 8, RS, line) for number, line in enumerate(lines)], limit=40000)
    await settle(env)
    await env.wait([env.request((number + 3) % 8, RS, line) for number, line in enumerate(lines)], limit=40000)
    await settle(env)
    under_pool = [line for line in lines if dir_of(env, line).mode == DirMode.POOL]
    env.log.info("%d of %d lines are under a pool pointer", len(under_pool), len(lines))
    env.check(len(under_pool) == POOL_ENTRIES, f"{len(under_pool)} lines under a pool pointer, {POOL_ENTRIES} expected")
    await expect_used(env, 0, POOL_ENTRIES, "with the pool full")
    stop_on_findings(env)

    x = lines[0]
    index = await upgrade_with_spent_pool(env, x, 3, 0, others)

    env.log.info("W must take the entry %d that the upgrade freed", index)
    await share(env, w, 1, 2)
    expect_mode(env, w, DirMode.POOL, "W shared after the upgrade")
    env.check(dir_of(env, w).payload == index,
              f"W took pool entry {dir_of(env, w).payload}, entry {index} is the only free one")
    await expect_used(env, 0, POOL_ENTRIES, "with the pool full again")
    await env.finish()


# Design review row 4 with the pool

async def upgrade_race(env, quota_spent):
    x = line_in(0, 720, 0)
    z = line_in(0, 721, 0)
    env.prefill([x, z])
    await share(env, x, 0, 1)
    expect_mode(env, x, DirMode.POOL, "X shared by cores 0 and 1")
    stop_on_findings(env)

    # Keep X's entry held until core 2's read has been admitted
    held = HeldSnoops(env, 1, x)
    start = env.cycle
    first = env.request(0, CU, x, delay=1)
    reader = env.request(2, RS, x, delay=2)
    second = env.request(1, CU, x, delay=3)
    await env.until(lambda: held.held and reader.accepted is not None, 2000, "core 2's read at the slice")
    await env.cycles(40)
    held.release()
    await env.wait([first, reader, second])
    await settle(env)

    env.check(first.accepted < reader.accepted < second.accepted, "the three requests did not arrive in order")
    env.check(Rsp.COMP in first.rsps, f"core 0's upgrade in the pool vector answered {first.resp} {first.rsps}")
    env.check(reader.resp == DataResp.SHARED, f"core 2's read answered {reader.resp}, DataShared expected")
    shared_by_reader = last_commit(env, x, RS, start)
    expected = DirMode.CLUSTER if quota_spent else DirMode.POOL
    seen = DirMode(shared_by_reader.dir_mode).name if shared_by_reader else "no commit"
    env.log.info("core 2's read left X under %s", seen)
    env.check(shared_by_reader is not None and shared_by_reader.dir_mode == expected,
              f"core 2's read left X under {seen}, {expected.name} expected")
    env.check(second.resp == DataResp.UNIQUE and Rsp.COMP not in second.rsps,
              f"core 1's queued CleanUnique answered {second.resp} {second.rsps}; DataUnique expected")
    await env.finish()


@cocotb.test()
async def upgrade_race_quota_spent(dut):
    """Core 1's queued upgrade after X fell back to the cluster vector gets DataUnique."""
    env = await start(dut, 303, "race_spent", quotas={0: 1})
    await upgrade_race(env, quota_spent=True)


@cocotb.test()
async def upgrade_race_quota_free(dut):
    """Core 1's queued upgrade after X went to a new pool vector without it gets DataUnique."""
    env = await start(dut, 304, "race_free", quotas={0: 2})
    await upgrade_race(env, quota_spent=False)


# Quota change in mid-traffic

@cocotb.test()
async def quota_lowered(dut):
    """A quota lowered below the use: no entry until the use falls below it."""
    env = await start(dut, 305, "quota_lowered", quotas={0: 4})
    held = [line_in(0, 730 + number, 0) for number in range(4)]
    fresh = [line_in(0, 740 + number, 0) for number in range(5)]
    env.prefill(held + fresh)
    for line in held:
        await share(env, line, 0, 1)
        expect_mode(env, line, DirMode.POOL, "a line shared under quota 4")
    await expect_used(env, 0, 4, "under quota 4")

    await env.regs.set_partition(0, pool_quota=2)
    env.model.call("config_settled")
    used = 4
    for step, line in enumerate(fresh):
        expected = DirMode.POOL if used < 2 else DirMode.CLUSTER
        await share(env, line, 2, 3)
        env.log.info("step %d: %d entries in use under quota 2, new line under %s", step, used, mode_of(env, line))
        expect_mode(env, line, expected, f"step {step}, {used} entries in use under quota 2")
        if expected == DirMode.POOL:
            used += 1
        await expect_used(env, 0, used, f"step {step}")
        if step < len(held) - 1:
            await env.run(6, RU, held[step])
            await settle(env)
            used -= 1
            await expect_used(env, 0, used, f"step {step}, after a pool line went to core 6")
    await env.finish()


@cocotb.test()
async def quota_lowered_in_random_traffic(dut):
    """Random sharing while the quota drops from 4 to 1; POOL_USED stays within the quota in force."""
    env = await start(dut, 306, "quota_random", quotas={0: 4})
    lines = [line_in(number % SLICES, 750 + number // 4, number % 4) for number in range(24)]
    env.prefill(lines)
    traffic = Traffic(lines, activity=0.25, store=0.1, release=0.2, upgrade=0.1, unique=0.15, outstanding=4)
    samples = {"before": [], "after": []}

    # Entries taken under quota 4 may stay after the change, so the register is held to 4 throughout
    async def sample(phase, cycles):
        end = env.cycle + cycles
        while env.cycle < end:
            for slice_index in range(SLICES):
                used = await pool_used(env, 0, slice_index)
                samples[phase].append(used)
                env.check(used <= 4, f"{phase} the change: POOL_USED of slice {slice_index} reads {used}, "
                                     f"above every quota in force")
            await env.cycles(50)

    env.traffic = traffic
    await sample("before", 1500)
    change = env.cycle
    open_then = [txn for core in env.cores for txn in core.txns.values()]
    await env.regs.set_partition(0, pool_quota=1)
    env.log.info("quota of partition 0 lowered to 1 at cycle %d with %d requests open", change, len(open_then))

    # Operations admitted before the change may still use its old quota
    await env.until(lambda: all(txn.done.is_set() for txn in open_then), 4000, "requests open at the change")
    env.model.call("config_settled")
    settled = env.cycle
    await sample("after", 1500)
    await env.drain()

    before = pool_history(env)
    after = pool_history(env, since=settled)
    env.log.info("pool history: %s in all, %s after the change settled at cycle %d", before, after, settled)
    env.log.info("POOL_USED samples: up to %d before, up to %d after", max(samples["before"]),
                 max(samples["after"]))
    env.check(before["taken"] > 0, f"the run took no pool entry: {before}")
    env.check(after["fallback"] > 0, f"no line fell back to the cluster vector under the lowered quota: {after}")
    await env.finish()


# Evict and WriteBack under a pool vector

@cocotb.test()
async def evict_frees_pool_entry(dut):
    """Evicts empty a pool vector and free its entry; under a cluster vector they change nothing."""
    env = await start(dut, 307, "evict_pool", quotas={0: 4, 1: 0}, core_part=[0, 0, 0, 0, 1, 1, 1, 1])
    x, y, c = line_in(0, 760, 0), line_in(0, 761, 0), line_in(0, 762, 0)
    env.prefill([x, y, c])

    env.log.info("two Evicts empty the pool vector of X")
    await share(env, x, 0, 1)
    expect_mode(env, x, DirMode.POOL, "X shared by cores 0 and 1")
    await expect_used(env, 0, 1, "with X shared")
    await env.run(0, EV, x)
    await settle(env)
    expect_mode(env, x, DirMode.POOL, "X after core 0's Evict")
    await expect_used(env, 0, 1, "after core 0's Evict")
    await env.run(1, EV, x)
    await settle(env)
    expect_mode(env, x, DirMode.NONE, "X after both Evicts")
    await expect_used(env, 0, 0, "after both Evicts")

    env.log.info("a WriteBack admitted after a read of Y is not accepted and clears its core")
    await env.run(2, RU, y)
    env.check(env.cores[2].state(y) == MODIFIED, "core 2 did not write Y")
    reader = env.request(3, RS, y, delay=1)
    writeback = env.request(2, WB, y, delay=4)
    await env.wait([reader, writeback])
    await settle(env)
    env.check(reader.accepted < writeback.accepted, "the read of Y did not arrive before the WriteBack")
    env.check(reader.data == env.golden.value(y), "core 3 did not get core 2's data")
    expect_mode(env, y, DirMode.POOL, "Y after the read and the WriteBack")
    await expect_used(env, 0, 1, "with Y shared by core 3")
    await env.run(3, EV, y)
    await settle(env)
    await expect_used(env, 0, 0, "after core 3's Evict of Y")

    env.log.info("Evicts under a cluster vector leave it as it is")
    await share(env, c, 4, 5)
    expect_mode(env, c, DirMode.CLUSTER, "C shared in partition 1 without pool quota")
    vector = dir_of(env, c).payload
    await env.run(4, EV, c)
    await env.run(5, EV, c)
    await settle(env)
    env.check(dir_of(env, c).mode == DirMode.CLUSTER and dir_of(env, c).payload == vector,
              f"C is under {dir_of(env, c)} after the Evicts, clusters {vector:#x} expected")
    await expect_used(env, 1, 0, "partition 1")
    await env.finish()


# Way mask shrunk under dirty lines

@cocotb.test()
async def way_mask_shrink_dirty(dut):
    """Partition 0's dirty lines outside its new mask hit, and go to memory when partition 1 takes their ways."""
    env = await start(dut, 308, "mask_shrink", core_part=[0, 0, 0, 0, 1, 1, 1, 1], masks={0: 0x0F, 1: 0xF0})
    set_index = 770
    old = [line_in(0, set_index, number) for number in range(4)]
    new = [line_in(0, set_index, 4 + number) for number in range(16)]
    env.prefill(old + new)

    env.log.info("partition 0 writes four lines of set %d: two written back, two kept modified", set_index)
    for line in old:
        await env.run(0 if line in old[:2] else 1, RU, line)
    for line in old[:2]:
        await env.run(0, WB, line)
    await settle(env)
    ways = {line: env.model.model.slices[0].where.get(line) for line in old}
    env.log.info("ways of partition 0's lines: %s", {hex(line): place for line, place in ways.items()})
    env.check(all(place is not None and place[1] < 4 for place in ways.values()),
              f"partition 0's lines are not all in ways 0 to 3: {ways}")
    env.check(all(env.model.model.entry(0, *ways[line]).dirty for line in old[:2] if ways[line]),
              "the written-back lines are not dirty in the slice")

    env.log.info("the masks swap: partition 0 gets ways 4 to 7, partition 1 ways 0 to 3")
    await env.regs.set_partition(0, way_mask=0xF0)
    await env.regs.set_partition(1, way_mask=0x0F)
    env.model.call("config_settled")

    env.log.info("partition 0 reads and writes its lines again, which must hit")
    reads_before = env.memories[0].read_lines
    await env.run(2, RS, old[0])
    await env.run(2, RS, old[2])
    await env.run(3, RU, old[1])
    await settle(env)
    env.check(env.memories[0].read_lines == reads_before,
              f"partition 0's reads of its own lines read memory {env.memories[0].read_lines - reads_before} times")
    for line in old:
        env.check(dir_of(env, line).present, f"line {line:#x} of partition 0 left the slice after the mask change")
    env.cores[2].store(old[0])

    # The replacement order is the partition's pseudo-LRU, so read until the old lines are gone
    env.log.info("partition 1 reads new lines of set %d until partition 0's lines are replaced", set_index)
    misses = []
    for number, line in enumerate(new):
        misses.append(await env.run(4 + number % 4, RS, line))
        await settle(env)
        if not any(dir_of(env, old_line).present for old_line in old):
            break
    env.log.info("partition 0's lines were replaced after %d reads of partition 1", len(misses))
    await env.drain()
    for txn in misses:
        env.check(not txn.no_alloc, f"partition 1's read of {txn.line:#x} was answered with no_alloc")
    for line in old:
        env.check(not dir_of(env, line).present, f"line {line:#x} of partition 0 is still in the slice")
        env.check(env.memory_line(line) == env.golden.value(line),
                  f"memory does not hold the newest value of line {line:#x} after its eviction")
    await env.finish()


# Random sharing with small quotas

@cocotb.test()
async def pool_random(dut):
    """Random sharing in four partitions with pool quotas of 1 to 4 entries and two-way masks."""
    core_part = [0, 1, 2, 3, 0, 1, 2, 3]
    quotas = {0: 1, 1: 2, 2: 3, 3: 4}
    masks = {part: 0x3 << (2 * part) for part in range(4)}
    env = await start(dut, 309, "pool_random", quotas=quotas, core_part=core_part, masks=masks)

    # Give every partition lines of its own, three to a set and way pair, so shared lines are replaced
    lines_of = {part: [line_in(number % SLICES, 780 + number // 6, 4 * part + number % 3) for number in range(12)]
                for part in range(4)}
    env.prefill([line for lines in lines_of.values() for line in lines])
    profiles = {part: Traffic(lines, activity=0.3, store=0.15, release=0.2, upgrade=0.15, unique=0.15,
                              outstanding=4) for part, lines in lines_of.items()}

    def step():
        for core in env.cores:
            core.step_random(profiles[core.part])

    env.cycle_hooks.append(step)
    end = env.cycle + 3000
    peak = {}
    while env.cycle < end:
        for slice_index in range(SLICES):
            for part, quota in quotas.items():
                used = await pool_used(env, part, slice_index)
                peak[(slice_index, part)] = max(peak.get((slice_index, part), 0), used)
                env.check(used <= quota, f"POOL_USED of partition {part} in slice {slice_index} reads {used}, "
                                         f"quota {quota}")
        await env.cycles(100)
    env.cycle_hooks.remove(step)
    await env.drain()

    # A partition takes more entries than its quota only by reusing the quota of freed ones
    history = pool_history(env)
    recycled = sum(max(0, taken - quotas[part]) for (_, part), taken in history["by_part"].items())
    env.log.info("pool history: %s; takes beyond the quota %d; POOL_USED peaks %s", history, recycled, peak)
    env.check(history["taken"] >= 10, f"only {history['taken']} pool entries taken")
    env.check(history["fallback"] >= 10, f"only {history['fallback']} fallbacks to the cluster vector")
    env.check(recycled >= 10, f"only {recycled} entries taken on the quota of freed ones")
    await env.finish()
