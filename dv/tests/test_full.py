"""Full build at the top level"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import (  # noqa: E402
    BUILD,
    CORES,
    PARTITIONS,
    SLICES,
    WAYS,
    CoreOp,
    DataResp,
    Env,
    SnpOp,
    Traffic,
    line_in,
)

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
CLUSTER_CORES = 4


def require_full_build():
    assert BUILD == "full" and SLICES == 8 and CORES == 32 and PARTITIONS == 16 and WAYS == 16, (
        f"this module needs the full build, the environment runs the {BUILD} build")


def cluster(index):
    return set(range(index * CLUSTER_CORES, (index + 1) * CLUSTER_CORES))


@cocotb.test()
async def full_smoke(dut):
    """Every core and slice, sixteen partitions, and the snoops of a line shared across clusters."""
    require_full_build()
    env = Env(dut, seed=201, name="full_smoke")
    env.directed()
    env.core_part = [core % PARTITIONS for core in range(CORES)]
    await env.bring_up()

    # Give every core a line of its own, spread over all slices
    lines = [line_in(core % SLICES, 100 + core, 0) for core in range(CORES)]
    env.prefill(lines)
    env.log.info("each of the %d cores reads a line of slice core %% %d", CORES, SLICES)
    txns = [env.request(core, RS, line) for core, line in enumerate(lines)]
    await env.wait(txns)
    for txn in txns:
        env.check(txn.resp == DataResp.EXCLUSIVE, f"{txn}: a ReadShared of an unheld line gave {txn.resp}")
        env.check(not txn.no_alloc, f"{txn}: the first line of an empty set came with no_alloc")

    # Check the occupancy counters against the lines just placed
    expected = {}
    for core in range(CORES):
        key = (core % SLICES, core % PARTITIONS)
        expected[key] = expected.get(key, 0) + 1
    for (slice_index, part), count in sorted(expected.items()):
        counted = await env.regs.counter(slice_index, part, "occupancy")
        env.check(counted == count, f"OCCUPANCY of partition {part} in slice {slice_index} reads {counted}, "
                                    f"{count} expected")
    env.log.info("occupancy of %d partition and slice pairs checked", len(expected))

    # Share one line per slice across two clusters, then take it unique from a third, on all slices at once
    shared = [line_in(slice_index, 900 + slice_index, 0) for slice_index in range(SLICES)]
    env.prefill(shared)
    roles = [[4 * ((slice_index + step) % 8) + step for step in range(3)] for slice_index in range(SLICES)]
    for slice_index, (first, second, third) in enumerate(roles):
        env.log.info("slice %d: cores %d and %d share line %#x, core %d takes it unique", slice_index, first,
                     second, shared[slice_index], third)
    steps = ((0, RS, DataResp.EXCLUSIVE), (1, RS, DataResp.SHARED), (2, RU, DataResp.UNIQUE))
    for step, op, resp in steps:
        since = [len(env.snoops(line)) for line in shared]
        txns = await env.wait([env.request(roles[index][step], op, line) for index, line in enumerate(shared)])
        for index, (line, txn) in enumerate(zip(shared, txns)):
            env.check(txn.resp == resp, f"{txn}: expected {resp.name}, got {txn.resp}")
            first, second, third = roles[index]
            if step == 0:
                expected = []
            elif step == 1:
                expected = [(SnpOp.SHARED, [first])]
            else:
                targets = (cluster(first // CLUSTER_CORES) | cluster(second // CLUSTER_CORES)) - {third}
                expected = [(SnpOp.INVALIDATE, sorted(targets))]
            seen = [(msg.opcode, sorted(msg.targets)) for msg in env.snoops(line)[since[index]:]]
            env.check(seen == expected, f"line {line:#x}: snoops {seen}, {expected} expected")
    await env.finish()


@cocotb.test()
async def full_random(dut):
    """All 32 cores in sixteen partitions, four of them capped at two lines per slice, on every slice."""
    require_full_build()
    env = Env(dut, seed=202, name="full_random")
    env.core_part = [core % PARTITIONS for core in range(CORES)]
    capped = range(4)
    cap = 2

    async def configure():
        for part in capped:
            await env.regs.set_partition(part, max_lines=cap)

    await env.bring_up(configure)

    # Build a pool of quiet sets and one set with more lines than ways, on every slice
    lines = [line_in(slice_index, 517, number) for slice_index in range(SLICES) for number in range(4)]
    lines += [line_in(slice_index, 40, number) for slice_index in range(SLICES) for number in range(WAYS + 4)]
    env.prefill(lines)

    cycles = 1500
    env.log.info("random traffic on %d lines for %d cycles", len(lines), cycles)
    env.traffic = Traffic(lines, activity=0.15)
    for step in range(10):
        await env.cycles(cycles // 10)
        env.log.info("%d%%: %d requests completed", (step + 1) * 10, sum(core.completed for core in env.cores))

    # Check the capped partitions against their maximum, which the traffic must have reached
    counts = []
    for slice_index in range(SLICES):
        for part in capped:
            counted = await env.regs.counter(slice_index, part, "occupancy")
            counts.append(counted)
            env.check(counted <= cap, f"OCCUPANCY of partition {part} in slice {slice_index} reads {counted}, "
                                      f"above its maximum of {cap}")
    env.log.info("occupancy of the capped partitions: %s", counts)
    env.check(cap in counts, "no capped partition reached its maximum, so the bound was not exercised")
    await env.finish()
