"""Every request opcode alone, against the outcome table of the specification"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import MODIFIED, SHARED, Ack, CoreOp, DataResp, Env, Err, Rsp, SnpOp, line_in, slice_of  # noqa: E402
from env.build import PARTITIONS  # noqa: E402

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
CU = CoreOp.CLEAN_UNIQUE
WB = CoreOp.WRITE_BACK
EV = CoreOp.EVICT


async def start(dut, seed, name, lines=4, cluster_only=False):
    env = Env(dut, seed=seed, name=name)
    env.directed()

    # Keep shared lines under the cluster vector for the cases that test it
    async def no_pool():
        for part in range(PARTITIONS):
            await env.regs.set_partition(part, pool_quota=0)

    await env.bring_up(no_pool if cluster_only else None)
    chosen = [line_in(seed % 2, (seed * 37) % 1024, number) for number in range(lines)]
    env.prefill(chosen)
    return env, chosen


def expect(env, txn, resp=None, rsps=None, no_alloc=False):
    if resp is not None:
        env.check(txn.resp == resp, f"{txn}: expected {resp.name}, got {txn.resp}")
        env.check(txn.no_alloc == no_alloc, f"{txn}: no_alloc {txn.no_alloc}, expected {no_alloc}")
    if rsps is not None:
        env.check(txn.rsps == rsps, f"{txn}: responses {txn.rsps}, expected {rsps}")


def expect_snoops(env, line, since, expected):
    """Compare the snoops of a line after a point with a list of (opcode, targets)."""
    seen = [(msg.opcode, sorted(msg.targets)) for msg in env.snoops(line)[since:]]
    env.check(seen == expected, f"line {line:#x}: snoops {seen}, expected {expected}")


@cocotb.test()
async def read_shared_miss(dut):
    """ReadShared of a line not in the slice: DataExclusive from memory."""
    env, (line, *_) = await start(dut, 1, "rs_miss")
    txn = await env.run(0, RS, line)
    expect(env, txn, DataResp.EXCLUSIVE)
    expect_snoops(env, line, 0, [])
    await env.finish()


@cocotb.test()
async def read_shared_hit_none(dut):
    """ReadShared of a line in the slice that no core holds: DataExclusive, no snoop."""
    env, (line, *_) = await start(dut, 2, "rs_none")
    await env.run(0, RS, line)
    await env.run(0, EV, line)
    txn = await env.run(1, RS, line)
    expect(env, txn, DataResp.EXCLUSIVE)
    expect_snoops(env, line, 0, [])
    await env.finish()


@cocotb.test()
async def read_shared_hit_owner_clean(dut):
    """ReadShared of a line another core owns clean: SnpShared to the owner, then DataShared."""
    env, (line, *_) = await start(dut, 3, "rs_owner_clean")
    await env.run(0, RS, line)
    txn = await env.run(4, RS, line)
    expect(env, txn, DataResp.SHARED)
    expect_snoops(env, line, 0, [(SnpOp.SHARED, [0])])
    env.check(env.cores[0].state(line) == SHARED, "the former owner no longer holds a shared copy")
    await env.finish()


@cocotb.test()
async def read_shared_hit_owner_dirty(dut):
    """ReadShared of a line another core modified: the owner's data reaches the reader."""
    env, (line, *_) = await start(dut, 4, "rs_owner_dirty")
    await env.run(0, RU, line)
    env.check(env.cores[0].state(line) == MODIFIED, "the writer does not hold the line modified")
    txn = await env.run(1, RS, line)
    expect(env, txn, DataResp.SHARED)
    expect_snoops(env, line, 0, [(SnpOp.SHARED, [0])])
    env.check(txn.data == env.golden.value(line), "the reader did not get the owner's data")
    await env.finish()


@cocotb.test()
async def read_shared_hit_cluster(dut):
    """ReadShared of a line under a cluster vector: DataShared with no snoop."""
    env, (line, *_) = await start(dut, 5, "rs_cluster")
    await env.run(0, RS, line)
    await env.run(4, RS, line)
    count = len(env.snoops(line))
    txn = await env.run(5, RS, line)
    expect(env, txn, DataResp.SHARED)
    expect_snoops(env, line, count, [])
    await env.finish()


@cocotb.test()
async def read_unique_miss(dut):
    """ReadUnique of a line not in the slice: DataUnique."""
    env, (line, *_) = await start(dut, 6, "ru_miss")
    txn = await env.run(2, RU, line)
    expect(env, txn, DataResp.UNIQUE)
    expect_snoops(env, line, 0, [])
    await env.finish()


@cocotb.test()
async def read_unique_hit_cluster(dut):
    """ReadUnique of a shared line: every other possible holder is invalidated."""
    env, (line, *_) = await start(dut, 7, "ru_cluster", cluster_only=True)
    await env.run(0, RS, line)
    await env.run(4, RS, line)
    count = len(env.snoops(line))
    txn = await env.run(1, RU, line)
    expect(env, txn, DataResp.UNIQUE)
    snoops = env.snoops(line)[count:]
    targets = sorted({core for msg in snoops for core in msg.targets})
    env.check(all(msg.opcode == SnpOp.INVALIDATE for msg in snoops), f"snoops {snoops} are not all SnpInvalidate")
    env.check(1 not in targets, f"the requester was snooped ({targets})")
    env.check({0, 4} <= set(targets), f"holders 0 and 4 were not both invalidated ({targets})")
    env.check(targets == [0, 2, 3, 4, 5, 6, 7], f"targets {targets}: both clusters minus the requester expected")
    env.check(not env.cores[0].holds(line) and not env.cores[4].holds(line), "a sharer kept the line")
    await env.finish()


@cocotb.test()
async def read_unique_hit_owner_dirty(dut):
    """ReadUnique of a line another core modified: its data moves to the new owner."""
    env, (line, *_) = await start(dut, 8, "ru_owner_dirty")
    await env.run(3, RU, line)
    txn = await env.run(6, RU, line)
    expect(env, txn, DataResp.UNIQUE)
    expect_snoops(env, line, 0, [(SnpOp.INVALIDATE, [3])])
    env.check(not env.cores[3].holds(line), "the former owner kept the line")
    await env.finish()


@cocotb.test()
async def clean_unique_owner(dut):
    """CleanUnique from a core the directory names as owner: RspComp without data."""
    env, (line, *_) = await start(dut, 9, "cu_owner")
    env.cores[2].exclusive_as_shared = 1.0
    txn = await env.run(2, RS, line)
    expect(env, txn, DataResp.EXCLUSIVE)
    env.check(env.cores[2].state(line) == SHARED, "the core did not keep its exclusive line as shared")
    txn = await env.run(2, CU, line)
    env.check(txn.resp is None, f"{txn}: data response where RspComp was expected")
    expect(env, txn, rsps=[Rsp.COMP])
    expect_snoops(env, line, 0, [])
    await env.finish()


@cocotb.test()
async def clean_unique_shared(dut):
    """CleanUnique under a cluster vector: handled as ReadUnique, DataUnique."""
    env, (line, *_) = await start(dut, 10, "cu_shared", cluster_only=True)
    await env.run(0, RS, line)
    await env.run(4, RS, line)
    count = len(env.snoops(line))
    txn = await env.run(0, CU, line)
    expect(env, txn, DataResp.UNIQUE)
    snoops = env.snoops(line)[count:]
    env.check(snoops and all(msg.opcode == SnpOp.INVALIDATE for msg in snoops), f"snoops {snoops}")
    env.check(not env.cores[4].holds(line), "the other sharer kept the line")
    await env.finish()


@cocotb.test()
async def write_back_owner(dut):
    """WriteBack from the owner: pull, data, RspWbComp, and the next reader gets the data."""
    env, (line, *_) = await start(dut, 11, "wb_owner")
    await env.run(5, RU, line)
    txn = await env.run(5, WB, line)
    expect(env, txn, rsps=[Rsp.PULL, Rsp.WB_COMP])
    count = len(env.snoops(line))
    reader = await env.run(1, RS, line)
    expect(env, reader, DataResp.EXCLUSIVE)
    expect_snoops(env, line, count, [])
    await env.finish()


@cocotb.test()
async def evict_owner(dut):
    """Evict from the owner: RspWbComp, then a reader gets DataExclusive with no snoop."""
    env, (line, *_) = await start(dut, 12, "evict_owner")
    await env.run(7, RS, line)
    txn = await env.run(7, EV, line)
    expect(env, txn, rsps=[Rsp.WB_COMP])
    reader = await env.run(0, RS, line)
    expect(env, reader, DataResp.EXCLUSIVE)
    expect_snoops(env, line, 0, [])
    await env.finish()


@cocotb.test()
async def evict_shared(dut):
    """Evict under a cluster vector: RspWbComp and the directory is unchanged."""
    env, (line, *_) = await start(dut, 13, "evict_shared", cluster_only=True)
    await env.run(0, RS, line)
    await env.run(4, RS, line)
    txn = await env.run(4, EV, line)
    expect(env, txn, rsps=[Rsp.WB_COMP])
    count = len(env.snoops(line))
    txn = await env.run(1, RU, line)
    targets = sorted({core for msg in env.snoops(line)[count:] for core in msg.targets})
    env.check(4 in targets, f"the evicted sharer was not snooped ({targets}); the vector should be unchanged")
    await env.finish()


@cocotb.test()
async def bad_opcodes(dut):
    """Unknown opcodes 5, 6 and 7 are accepted, dropped and logged as ErrBadOpcode."""
    env, lines = await start(dut, 14, "bad_opcode")
    for opcode, line in zip((5, 6, 7), lines):
        before = len(env.errors_seen(Err.BAD_OPCODE))
        txn = env.send_raw_request(1, line, opcode)
        await env.until(lambda: txn.accepted is not None, 200, f"acceptance of opcode {opcode}")
        await env.until(lambda: len(env.errors_seen(Err.BAD_OPCODE)) > before, 200, f"ErrBadOpcode for opcode {opcode}")
        env.release_raw(txn)
    await env.cycles(50)
    txn = await env.run(1, RS, lines[0])
    expect(env, txn, DataResp.EXCLUSIVE)
    await env.finish()


@cocotb.test()
async def bad_acks(dut):
    """A CompAck and a snoop ack that nothing waits for are dropped and logged as ErrBadAck."""
    env, lines = await start(dut, 15, "bad_ack")
    port = env.ports[slice_of(lines[0])]
    for kind, ident in ((Ack.COMP_ACK, 7), (Ack.NO_DATA, 9), (Ack.COMP_ACK_DATA, 11), (Ack.DATA, 13)):
        before = len(env.errors_seen(Err.BAD_ACK))
        port.send_ack(2, ident, kind, 0, 0, 1, lines[0])
        await env.until(lambda: len(env.errors_seen(Err.BAD_ACK)) > before, 200, f"ErrBadAck for {kind.name}")
    txn = await env.run(2, RS, lines[0])
    expect(env, txn, DataResp.EXCLUSIVE)
    await env.finish()


@cocotb.test()
async def bad_write_data(dut):
    """Write data that no pull asked for is dropped and logged as ErrBadWriteData."""
    env, lines = await start(dut, 16, "bad_wdata")
    port = env.ports[0]
    before = len(env.errors_seen(Err.BAD_WRITE_DATA))
    port.send_write_data(3, 21, 0x1234, 0, 1)
    await env.until(lambda: len(env.errors_seen(Err.BAD_WRITE_DATA)) > before, 200, "ErrBadWriteData")
    txn = await env.run(3, RS, lines[0])
    expect(env, txn, DataResp.EXCLUSIVE)
    await env.finish()
