"""Maintenance commands on lines in use: deletion with flush, reads, restore"""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import WAYS, CoreOp, Env, Err, Traffic, line_in  # noqa: E402
from env.inject import flip_tag  # noqa: E402

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
DONE_BIT = 62
NOT_SERVED_BIT = 63
TAG_VALID_BIT = 0
TAG_DIRTY_BIT = 1
TAG_SHIFT = 23
TAG_BITS = 31
TAG_DELETED_BIT = 55


def way_of(env, line):
    commits = [event for event in env.commit_log.get(line, []) if event.line_valid]
    env.check(bool(commits), f"no EvCommit names line {line:#x}")
    env.raise_errors()
    return commits[-1].set, commits[-1].way


def deleted(env, slice_index, set_index, way):
    """The model's record of the EvDeleted events of a slice."""
    return (set_index, way) in env.model.model.slices[slice_index].deleted


def quiet(env):
    open_txns = [txn for core in env.cores for txn in core.txns.values()]
    return not open_txns and not env.ring and all(port.idle() and not port.by_tracker for port in env.ports)


async def command(env, slice_index, name, set_index, way):
    await env.regs.send_maintenance(slice_index, env.regs.addr(name), set_index, way)
    response = await env.regs.collect_maintenance(slice_index)
    env.log.info("%s set %d way %d: response %#018x", name, set_index, way, response)
    env.check(not response >> NOT_SERVED_BIT & 1, f"{name} of set {set_index} way {way} not served")
    env.check(response >> DONE_BIT & 1, f"{name} of set {set_index} way {way} answered without DONE")
    return response


@cocotb.test()
async def delete_line_in_use(dut):
    """A dirty line held by a core is invalidated in it, written to memory and deleted; its way stays unused."""
    env = Env(dut, seed=81, name="delete_in_use")
    env.directed()
    await env.bring_up()
    set_index = 77
    line = line_in(0, set_index, 0)
    others = [line_in(0, set_index, number) for number in range(1, 2 * WAYS)]
    env.prefill([line, *others])

    env.log.info("core 2 takes line %#x unique and writes it", line)
    await env.run(2, RU, line)
    await env.until(lambda: quiet(env), 2000, "the unique read to end")
    _, way = way_of(env, line)
    before = await command(env, 0, "KLS_MAINT_OP_READ_TAG", set_index, way)
    env.check(before >> TAG_VALID_BIT & 1, "tag read of the line's way shows no valid line")
    env.check((before >> TAG_SHIFT) & ((1 << TAG_BITS) - 1) == line >> 10,
              f"tag read shows tag {(before >> TAG_SHIFT) & ((1 << TAG_BITS) - 1):#x}, line {line:#x}")

    env.log.info("delete set %d way %d while core 2 holds the line", set_index, way)
    await command(env, 0, "KLS_MAINT_OP_DELETE", set_index, way)
    env.check(deleted(env, 0, set_index, way), "no EvDeleted for the deleted entry")
    deleted_at = env.cycle
    env.check(not env.model.model.dir_state(line).present, "deleted line still present on the event port")

    after = await command(env, 0, "KLS_MAINT_OP_READ_TAG", set_index, way)
    env.check(not after >> TAG_VALID_BIT & 1, "deleted entry reads as valid")
    env.check(after >> TAG_DELETED_BIT & 1, "deleted entry reads without its map bit")
    row = await command(env, 0, "KLS_MAINT_OP_READ_MAP", set_index, 0)
    env.check(row >> way & 1, f"map row {row & 0xFFFF:#x} lacks way {way}")

    env.log.info("the line comes back in another way, and the set never uses way %d", way)
    txns = [env.request(number % 8, RS, other) for number, other in enumerate(others)]
    txns.append(env.request(3, RS, line))
    await env.wait(txns)
    later = {event.way for other in [line, *others] for event in env.commit_log.get(other, [])
             if event.line_valid and event.cycle > deleted_at}
    env.log.info("ways written after the deletion: %s", sorted(later))
    env.check(way not in later, f"deleted way {way} allocated again")
    env.check(len(later) == WAYS - 1, f"{len(later)} ways used after the deletion, {WAYS - 1} expected")

    env.log.info("restore set %d way %d", set_index, way)
    await command(env, 0, "KLS_MAINT_OP_RESTORE", set_index, way)
    env.model.call("remove_deleted", 0, set_index, way)
    row = await command(env, 0, "KLS_MAINT_OP_READ_MAP", set_index, 0)
    env.check(not row >> way & 1, f"map row {row & 0xFFFF:#x} still has way {way} after the restore")
    await env.finish()


@cocotb.test()
async def delete_under_traffic(dut):
    """Ways of two busy sets are deleted and restored one after another under random traffic."""
    env = Env(dut, seed=82, name="delete_traffic")
    await env.bring_up()
    sets = (120, 121)
    lines = [line_in(slice_index, set_index, number)
             for slice_index in (0, 1) for set_index in sets for number in range(12)]
    env.prefill(lines)
    env.traffic = Traffic(lines, activity=0.3, unique=0.4)
    await env.cycles(500)
    for round_number in range(2):
        for way in range(WAYS // 2):
            for slice_index in (0, 1):
                set_index = sets[(way + round_number) % 2]
                await command(env, slice_index, "KLS_MAINT_OP_DELETE", set_index, way)
                env.check(deleted(env, slice_index, set_index, way),
                          f"no EvDeleted for slice {slice_index} set {set_index} way {way}")
                env.raise_errors()
            await env.cycles(100)
        env.log.info("round %d: %d requests completed", round_number, sum(core.completed for core in env.cores))
        await env.cycles(1000)
        for way in range(WAYS // 2):
            for slice_index in (0, 1):
                set_index = sets[(way + round_number) % 2]
                await command(env, slice_index, "KLS_MAINT_OP_RESTORE", set_index, way)
                env.model.call("remove_deleted", slice_index, set_index, way)
        await env.cycles(500)
    await env.finish()


async def flip_between_edges(env, action):
    await FallingEdge(env.dut.clk)
    action()
    await env.cycles(1)


async def suspect_word(env, slice_index, entry):
    return await env.regs.read(env.regs.addr("KLS_SLICE_SUSPECT", slice_index, entry))


@cocotb.test()
async def suspect_deletes_third_error(dut):
    """The third corrected error on one tag entry deletes it; the table shows the first two."""
    env = Env(dut, seed=83, name="suspect")
    env.directed()
    await env.bring_up()
    set_index = 200
    line = line_in(1, set_index, 0)
    env.prefill([line])
    await env.run(0, RS, line)
    await env.run(0, CoreOp.EVICT, line)
    _, way = way_of(env, line)
    for count in range(1, 4):
        env.model.model.expect_error(Err.TAG_CORRECTED)
        await flip_between_edges(env, lambda: flip_tag(dut, 1, set_index, way))
        await env.run(count, RS, line)
        await env.run(count, CoreOp.EVICT, line)
        await env.until(lambda: len([event for event in env.ports[1].error_events
                                     if event.err == Err.TAG_CORRECTED]) >= count, 200,
                        f"corrected error {count}")
        if count < 3:
            word = await suspect_word(env, 1, 0)
            env.log.info("after error %d: SLICE_SUSPECT 0 reads %#010x", count, word)
            env.check(word >> 31 & 1 and word & 0x3FF == set_index and (word >> 16) & 0xF == way
                      and (word >> 24) & 3 == count,
                      f"SLICE_SUSPECT 0 reads {word:#010x} after {count} errors on set {set_index} way {way}")
    await env.until(lambda: deleted(env, 1, set_index, way), 500, "deletion after the third error")
    word = await suspect_word(env, 1, 0)
    env.check(not word >> 31 & 1, f"SLICE_SUSPECT 0 reads {word:#010x} after the deletion, not free")
    txn = await env.run(5, RS, line)
    env.check(not txn.no_alloc, "line not placed again in another way")
    await env.finish()


@cocotb.test()
async def suspect_table_full(dut):
    """A seventeenth entry finds the table full: ErrSuspectFull and one overflow count."""
    env = Env(dut, seed=84, name="suspect_full")
    env.directed()
    await env.bring_up()
    sets = range(300, 317)
    lines = [line_in(0, set_index, 0) for set_index in sets]
    env.prefill(lines)
    env.model.model.expect_error(Err.SUSPECT_FULL)
    for set_index, line in zip(sets, lines):
        env.model.model.expect_error(Err.TAG_CORRECTED)
        await flip_between_edges(env, lambda set_index=set_index: flip_tag(dut, 0, set_index, 5))
        await env.run(0, RS, line)
    await env.until(lambda: [event for event in env.ports[0].error_events if event.err == Err.SUSPECT_FULL],
                    500, "ErrSuspectFull")
    overflow = await env.regs.read(env.regs.addr("KLS_SLICE_SUSPECT_OVERFLOW", 0))
    env.log.info("SLICE_SUSPECT_OVERFLOW reads %d", overflow)
    env.check(overflow == 1, f"SLICE_SUSPECT_OVERFLOW reads {overflow}, 1 expected")
    live = [await suspect_word(env, 0, entry) for entry in range(16)]
    env.check(all(word >> 31 & 1 for word in live), "a table entry is free after sixteen errors")
    env.check(sorted(word & 0x3FF for word in live) == list(sets[:16]),
              f"table holds sets {sorted(word & 0x3FF for word in live)}")
    await env.finish()


@cocotb.test()
async def evict_at_maximum(dut):
    """A miss at the maximum with its own lines only outside its new mask is served without allocation,
    and the maintenance tracker evicts the lowest such way, so the next miss allocates."""
    env = Env(dut, seed=85, name="evict_at_max")
    env.directed()
    env.core_part = [0, 0, 0, 0, 1, 1, 1, 1]

    async def configure():
        await env.regs.set_partition(0, way_mask=0x0F, max_lines=4)
        await env.regs.set_partition(1, way_mask=0xF0)

    await env.bring_up(configure)
    set_index = 90
    old = [line_in(0, set_index, number) for number in range(4)]
    new = [line_in(0, set_index, 4 + number) for number in range(2)]
    env.prefill(old + new)
    for number, line in enumerate(old):
        await env.run(number % 2, RU if number % 2 else RS, line)
    await env.until(lambda: quiet(env), 2000, "the fills to end")
    ways = sorted(way_of(env, line)[1] for line in old)
    env.check(ways == [0, 1, 2, 3], f"partition 0's lines in ways {ways}, not 0 to 3")

    env.log.info("partition 0 moves to ways 4 to 7 at its maximum of four lines")
    await env.regs.set_partition(0, way_mask=0xF0)
    await env.regs.set_partition(1, way_mask=0x0F)
    env.model.call("config_settled")
    start = env.cycle
    txn = await env.run(2, RS, new[0])
    env.check(txn.no_alloc, "miss at the maximum allocated a way")
    await env.until(lambda: quiet(env), 2000, "the eviction to end")
    evicted = [event for line in old for event in env.commit_log.get(line, [])
               if event.cycle > start and not event.line_valid]
    env.check(all(event.line_addr == old[0] for event in evicted), "invalidating commit names another line")
    env.log.info("invalidating commits: %s", [(event.set, event.way) for event in evicted])
    env.check(len(evicted) == 1 and evicted[0].way == 0,
              f"{len(evicted)} invalidating commits, one of way 0 expected")
    txn = await env.run(3, RS, new[1])
    env.check(not txn.no_alloc, "miss after the eviction served without allocation")
    env.check(way_of(env, new[1])[1] >= 4, "the new line is outside partition 0's mask")
    await env.finish()
