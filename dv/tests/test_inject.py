"""Error injection hook: one flipped bit in each protected array"""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import BUILD, CoreOp, DirMode, Env, Err, line_in  # noqa: E402
from env.inject import flip_data, flip_map, flip_pool, flip_tag  # noqa: E402

RS = CoreOp.READ_SHARED
CU = CoreOp.CLEAN_UNIQUE
EV = CoreOp.EVICT


def way_of(env, line):
    """Way of a line from its last EvCommit with the line valid."""
    commits = [event for event in env.commit_log.get(line, []) if event.line_valid]
    env.check(bool(commits), f"no EvCommit names line {line:#x}")
    env.raise_errors()
    return commits[-1].set, commits[-1].way


def quiet(env):
    open_txns = [txn for core in env.cores for txn in core.txns.values()]
    return not open_txns and not env.ring and all(port.idle() and not port.by_tracker for port in env.ports)


async def settle(env):
    await env.until(lambda: quiet(env), 2000, "every transaction of the slices to end")
    await env.cycles(20)


async def expect_report(env, slice_index, code, set_index, way, what):
    """Wait for the error code on the slice's event port and check where it points."""
    def reports():
        return [event for event in env.ports[slice_index].error_events if event.err == code]

    await env.until(lambda: reports(), 500, f"{code.name} on slice {slice_index} after {what}")
    event = reports()[0]
    env.log.info("%s reported at set %d way %d", code.name, event.err_set, event.err_way)
    env.check(event.err_set == set_index, f"{code.name} at set {event.err_set}, set {set_index} expected")
    if way is not None:
        env.check(event.err_way == way, f"{code.name} at way {event.err_way}, way {way} expected")


async def flip(env, action):
    """Flip between clock edges, so no RAM write of the same cycle races the flip."""
    await FallingEdge(env.dut.clk)
    action()
    await env.cycles(1)


@cocotb.test()
async def inject_each_array(dut):
    """A single flipped bit in a tag, data word, pool vector and map row is corrected and reported."""
    env = Env(dut, seed=71, name="inject")
    env.directed()

    async def configure():
        await env.regs.set_partition(0, pool_quota=4)

    await env.bring_up(configure)
    tag_line = line_in(0, 40, 0)
    data_line = line_in(1, 41, 0)
    pool_line = line_in(0, 42, 0)
    map_set = 43
    map_line = line_in(1, map_set, 0)
    env.prefill([tag_line, data_line, pool_line, map_line])

    env.log.info("build %s: tag entry", BUILD)
    await env.run(0, RS, tag_line)
    await settle(env)
    set_index, way = way_of(env, tag_line)
    env.model.model.expect_error(Err.TAG_CORRECTED)
    await flip(env, lambda: flip_tag(dut, 0, set_index, way))
    await env.run(1, RS, tag_line)
    await expect_report(env, 0, Err.TAG_CORRECTED, set_index, way, "a flipped tag bit")
    await settle(env)

    env.log.info("data word")
    await env.run(0, RS, data_line)
    await env.run(0, EV, data_line)
    await settle(env)
    set_index, way = way_of(env, data_line)
    env.model.model.expect_error(Err.DATA_CORRECTED)
    await flip(env, lambda: flip_data(dut, 1, set_index, way, beat=2, word=1))
    txn = await env.run(1, RS, data_line)
    env.check(txn.poison == 0, f"poison {txn.poison:#x} after a corrected data word")
    await expect_report(env, 1, Err.DATA_CORRECTED, set_index, way, "a flipped data bit")
    await settle(env)

    env.log.info("pool vector")
    await env.run(0, RS, pool_line)
    await env.run(1, RS, pool_line)
    await settle(env)
    state = env.model.model.dir_state(pool_line)
    env.check(state.present and state.mode == DirMode.POOL,
              f"line shared by cores 0 and 1 is in mode {state.mode}, not under a pool pointer")
    env.raise_errors()
    set_index, way = way_of(env, pool_line)
    env.model.model.expect_error(Err.POOL_CORRECTED)
    await flip(env, lambda: flip_pool(dut, 0, state.payload))
    await env.run(2, RS, pool_line)
    await expect_report(env, 0, Err.POOL_CORRECTED, set_index, way, "a flipped pool bit")
    await settle(env)

    env.log.info("deletion-map row")
    env.model.model.expect_error(Err.MAP_CORRECTED)
    await flip(env, lambda: flip_map(dut, 1, map_set))
    await env.run(3, RS, map_line)
    await expect_report(env, 1, Err.MAP_CORRECTED, map_set, None, "a flipped map bit")

    await env.finish()


@cocotb.test()
async def inject_uncorrectable(dut):
    """Two flipped bits: a tag entry is deleted at once, a data beat stays poisoned after one report."""
    env = Env(dut, seed=72, name="inject_fatal")
    env.directed()
    await env.bring_up()
    tag_line = line_in(0, 50, 0)
    data_line = line_in(1, 51, 0)
    env.prefill([tag_line, data_line])

    env.log.info("build %s: uncorrectable tag entry of a clean line no core holds", BUILD)
    await env.run(0, RS, tag_line)
    await env.run(0, EV, tag_line)
    await settle(env)
    set_index, way = way_of(env, tag_line)
    env.model.model.expect_error(Err.TAG_FATAL, 4)
    await flip(env, lambda: flip_tag(dut, 0, set_index, way, bits=2))
    await env.run(1, RS, line_in(0, 50, 1))
    await expect_report(env, 0, Err.TAG_FATAL, set_index, way, "two flipped tag bits")
    await env.until(lambda: (set_index, way) in env.model.model.slices[0].deleted, 200,
                    "EvDeleted of the uncorrectable entry")
    reports = len([event for event in env.ports[0].error_events if event.err == Err.TAG_FATAL])
    env.log.info("%d ErrTagFatal reports before the deletion", reports)
    txn = await env.run(2, RS, tag_line)
    env.check(txn.poison == 0, f"poison {txn.poison:#x} on a line read again from memory")
    await settle(env)
    _, new_way = way_of(env, tag_line)
    env.check(new_way != way, f"line placed again in deleted way {way}")

    env.log.info("uncorrectable data word in beat 1")
    await env.run(0, RS, data_line)
    await env.run(0, EV, data_line)
    await settle(env)
    set_index, way = way_of(env, data_line)
    env.model.model.expect_error(Err.DATA_POISONED)
    env.expected_poison[data_line] = 0b0010
    await flip(env, lambda: flip_data(dut, 1, set_index, way, beat=1, word=3, bits=2))
    env.model.model.golden.poison(data_line, 0b0010)
    txn = await env.run(1, RS, data_line)
    env.check(txn.poison == 0b0010, f"poison {txn.poison:#x} after two flipped bits in beat 1, 0x2 expected")
    await expect_report(env, 1, Err.DATA_POISONED, set_index, way, "two flipped data bits")
    await env.run(1, EV, data_line)
    await settle(env)
    again = await env.run(3, RS, data_line)
    env.check(again.poison == 0b0010, f"poison {again.poison:#x} on the next read, 0x2 expected")
    await env.finish()


@cocotb.test()
async def inject_uncorrectable_pool(dut):
    """Two flipped bits in a pool vector: it is reported at its use and counts as every core."""
    env = Env(dut, seed=73, name="inject_pool_fatal")
    env.directed()

    async def configure():
        await env.regs.set_partition(0, pool_quota=4)

    await env.bring_up(configure)
    pool_line = line_in(0, 44, 0)
    env.prefill([pool_line])
    await env.run(0, RS, pool_line)
    await env.run(1, RS, pool_line)
    await settle(env)
    state = env.model.model.dir_state(pool_line)
    env.check(state.present and state.mode == DirMode.POOL,
              f"line shared by cores 0 and 1 is in mode {state.mode}, not under a pool pointer")
    env.raise_errors()
    set_index, way = way_of(env, pool_line)

    # Every later use reports the vector again until its entry is freed
    env.model.model.expect_error(Err.POOL_FATAL, 8)
    await flip(env, lambda: flip_pool(dut, 0, state.payload, bits=2))
    await env.run(2, RS, pool_line)
    await expect_report(env, 0, Err.POOL_FATAL, set_index, way, "two flipped pool bits")
    await settle(env)

    # Upgrade against the bad vector, which snoops every core
    env.log.info("core 0 upgrades the line under the bad vector")
    await env.run(0, CU, pool_line)
    await settle(env)
    holders = [core for core in range(1, 8) if env.cores[core].holds(pool_line)]
    env.check(not holders, f"cores {holders} still hold the line after core 0's upgrade")
    await env.finish()

