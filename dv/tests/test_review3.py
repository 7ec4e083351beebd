"""Directed cases of the review of stashing and deletion"""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import WAYS, Ack, CoreOp, DataResp, DirMode, Env, Err, EventKind, SnpOp, line_in  # noqa: E402
from env.build import IoOp, IoRsp  # noqa: E402
from env.port import value  # noqa: E402
from env.inject import flip_data, flip_map, flip_pool, flip_tag  # noqa: E402
from env.streams import Stream, prepare_shared  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from kls_model.maintenance import OP_DELETE, OP_READ_MAP, background_victim  # noqa: E402
from test_deletion import (command, delete, events, inject, model, place_of, read_tag,  # noqa: E402
                           suspect_entries, wait_error)

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
EV = CoreOp.EVICT
SPLIT = [0, 0, 0, 0, 1, 1, 1, 1]

# Interface specification, section I/O channels: a due message's first transfer comes at most
# 189 cycles later while the channel is ready in every cycle
IO_MESSAGE_BOUND = 189

# An IoRead that misses falls due once its line is in the tracker's buffer. The R beats reach the
# buffer through the bank queues a few cycles after the last one transfers, so the wait of a
# read is taken from its last R beat with this margin.
LINE_BUFFER_MARGIN = 16


# Bring-up and waiting

async def start(dut, seed, name, core_part=None, configure=None, io=False):
    env = Env(dut, seed=seed, name=name)
    env.directed()
    if io:
        env.io.enable()
    if core_part is not None:
        env.core_part = list(core_part)
    await env.bring_up(None if configure is None else lambda: configure(env))
    if io:
        await env.io.wait_open()
    return env


def quiet(env):
    return (not any(core.txns for core in env.cores) and not env.ring and not env.io.busy()
            and all(port.idle() and not port.by_tracker for port in env.ports))


async def settle(env):
    await env.until(lambda: quiet(env), 4000, "every request and CompAck reaching the slices")
    await env.cycles(10)


def errors_at(env, code, set_index, way, since=0):
    return [event for event in env.errors_seen(code)
            if (event.err_set, event.err_way) == (set_index, way) and event.cycle >= since]


async def read_map(env, slice_index, set_index):
    word = await command(env, slice_index, OP_READ_MAP, set_index, 0)
    return word & 0xFFFF


async def error_log(env, slice_index):
    regs = env.regs
    count = await regs.read(regs.addr("KLS_SLICE_ERR_COUNT", slice_index))
    dropped = await regs.read(regs.addr("KLS_SLICE_ERR_DROPPED", slice_index))
    return count & regs.addr("KLS_SLICE_ERR_COUNT_MASK"), dropped & regs.addr("KLS_SLICE_ERR_DROPPED_MASK")


async def place_lines(env, lines, cores):
    """Bring lines into the slice with a read each and drop the private copies."""
    cores = list(cores)
    for first in range(0, len(lines), len(cores)):
        chunk = list(zip(cores, lines[first:first + len(cores)]))
        await env.wait([env.request(core, RS, line) for core, line in chunk])
        await env.wait([env.request(core, EV, line) for core, line in chunk])
    await settle(env)


# Design review S2, S4, S5 and S6

@cocotb.test()
async def read_during_background_eviction(dut):
    """S2: a read of a line whose background eviction waits for its snoop ack waits, then misses.

    Partition 0 is at its maximum of two lines, both owned modified by its cores. Its way mask
    moves away from them, so a miss is served no_alloc and the lowest of the two is evicted in
    the background. The SnpInvalidate of that eviction is held 600 cycles in the ring, and core 4
    of partition 1 reads the line meanwhile.
    """
    async def configure(env):
        await env.regs.set_partition(0, way_mask=0x0F, max_lines=2)

    env = await start(dut, 601, "s2_background_read", core_part=SPLIT, configure=configure)
    set_index = 660
    own = [line_in(0, set_index, number) for number in range(2)]
    new = line_in(0, set_index, 2)
    env.prefill(own + [new])
    await env.run(0, RU, own[0])
    await env.run(1, RU, own[1])
    await settle(env)
    lowest = background_victim(model(env).slices[0].entries, set_index, 0, 0xF0, WAYS)
    victim = next((line for line in own if place_of(env, line)[2] == lowest), None)
    env.check(victim is not None, f"no own line of partition 0 in way {lowest}")
    env.raise_errors()
    owner = own.index(victim)
    env.log.info("line %#x in way %d, owned modified by core %d, will be evicted", victim, lowest, owner)
    env.check(env.cores[owner].state(victim) == "M", f"core {owner} holds the line in {env.cores[owner].state(victim)}")

    await env.regs.set_partition(0, way_mask=0xF0)
    env.model.call("config_settled")
    env.delays["snoop"] = (600, 600)
    miss = env.request(2, RS, new)
    await env.until(lambda: any(snoop.opcode == SnpOp.INVALIDATE for snoop in env.snoops(victim)), 3000,
                    "the SnpInvalidate of the background eviction")
    env.delays["snoop"] = (1, 10)
    sent = env.cycle
    env.log.info("background eviction snooped core %d at cycle %d; core 4 reads the line", owner, sent)
    reader = env.request(4, RS, victim)
    await env.wait([miss, reader], limit=4000)
    await settle(env)

    evicted = [event for event in env.commit_log.get(victim, []) if not event.line_valid and event.cycle >= sent]
    lookups = [event for event in env.commit_log.get(victim, [])
               if event.tracker == reader.tracker and event.cycle >= sent and event.line_valid]
    env.log.info("miss no_alloc %s; eviction commits at %s; read answered at %s; its commits %s", miss.no_alloc,
                 [event.cycle for event in evicted], reader.answered_at_port,
                 [(event.cycle, event.hit, event.alloc) for event in lookups])
    env.check(miss.no_alloc, "the miss at the maximum was not answered no_alloc")
    env.check(bool(evicted), "no EvCommit with line_valid clear for the evicted line")
    env.check(not evicted or reader.answered_at_port > evicted[0].cycle,
              "the read of the evicted line was answered before the eviction was done")
    env.check(any(not event.hit for event in lookups), "the read of the evicted line did not miss after the eviction")
    env.check(env.cores[4].holds(victim) and not env.cores[owner].holds(victim),
              f"after the read: core 4 holds {env.cores[4].state(victim)}, core {owner} holds "
              f"{env.cores[owner].state(victim)}")
    state = model(env).dir_state(victim)
    env.log.info("directory of the line after the read: %s", state)
    env.check(state.mode == DirMode.OWNER and state.payload == 4, f"directory {state}, owner pointer to core 4 expected")
    await env.finish()


@cocotb.test()
async def held_entry_turns_uncorrectable(dut):
    """S4: a ReadUnique that holds an entry whose tag turns uncorrectable completes, then the entry goes.

    Core 1 owns the line modified. Core 2's ReadUnique sends SnpInvalidate, which the ring holds
    400 cycles. A double-bit upset then hits the tag, and a miss of another line of the set reads
    it. Core 2 must get DataUnique with core 1's data from its tracker's record, the entry must
    be written again, and only then deleted with back-invalidation and writeback.
    """
    env = await start(dut, 602, "s4_held_fatal")
    set_index = 661
    line = line_in(0, set_index, 0)
    other = line_in(0, set_index, 1)
    env.prefill([line, other])
    await env.run(1, RU, line)
    await settle(env)
    slice_index, _, way = place_of(env, line)
    env.check(env.cores[1].state(line) == "M", f"core 1 holds the line in {env.cores[1].state(line)}, M expected")

    env.delays["snoop"] = (400, 400)
    unique = env.request(2, RU, line)
    await env.until(lambda: env.snoops(line), 2000, "the SnpInvalidate to core 1")
    env.delays["snoop"] = (1, 10)
    model(env).expect_error(Err.TAG_FATAL, 16)
    await inject(env, flip_tag, slice_index, set_index, way, bits=2)
    upset = env.cycle
    probe = env.request(3, RS, other)
    await wait_error(env, Err.TAG_FATAL, 1)
    env.log.info("ErrTagFatal reported at cycle %d", env.errors_seen(Err.TAG_FATAL)[0].cycle)
    await env.wait([unique, probe], limit=4000)
    await env.until(lambda: events(env, slice_index, EventKind.DELETED, since=upset), 4000, "the EvDeleted of the entry")
    await settle(env)

    deleted = events(env, slice_index, EventKind.DELETED, since=upset)[0]
    rewrites = [event for event in env.commit_log.get(line, [])
                if event.tracker == unique.tracker and event.cycle >= upset and event.line_valid]
    back = [snoop for snoop in env.snoops(line) if snoop.opcode == SnpOp.INVALIDATE and 2 in snoop.targets]
    env.log.info("DataUnique at %s, rewrites %s, EvDeleted at %d, back-invalidations of core 2 at %s",
                 unique.answered_at_port, [(event.cycle, event.dir_mode, event.dir) for event in rewrites],
                 deleted.cycle, [snoop.cycle for snoop in back])
    env.check((deleted.set, deleted.way) == (set_index, way), f"EvDeleted names set {deleted.set} way {deleted.way}")
    env.check(unique.resp == DataResp.UNIQUE and not unique.no_alloc,
              f"core 2's ReadUnique answered {unique.resp} no_alloc {unique.no_alloc}, DataUnique expected")
    env.check(unique.answered_at_port is not None and unique.answered_at_port < deleted.cycle,
              "the ReadUnique was not answered before the entry was deleted")
    env.check(bool(rewrites) and rewrites[-1].way == way and rewrites[-1].dir_mode == DirMode.OWNER
              and rewrites[-1].dir == 2 and rewrites[-1].cycle < deleted.cycle,
              "the entry was not written again, owned by core 2, before its deletion")
    env.check(bool(back) and back[-1].cycle < deleted.cycle, "the deletion did not invalidate core 2")
    env.check(not env.cores[2].holds(line), "core 2 still holds the line of the deleted entry")
    await env.until(lambda: env.memory_line(line) == env.golden.value(line), 1000,
                    "core 2's data reaching memory after the deletion")
    tag = await read_tag(env, slice_index, set_index, way)
    env.check(tag["deleted"] == 1 and tag["valid"] == 0, f"tag read after the deletion: {tag}")
    await env.finish()


@cocotb.test()
async def entry_turns_uncorrectable_before_compack(dut):
    """S4: a ReadUnique that waits only for its CompAck holds an entry whose tag turns uncorrectable.

    Core 1 owns the line modified, and core 2's ReadUnique takes it with core 1's data, so the
    slice copy is dirty. The DataUnique is held 400 cycles in the ring, so core 2's tracker holds
    the way with no pass left. A double-bit upset then hits the tag, and a miss of another line of
    the set reads it. The entry must still be deleted with back-invalidation and writeback.
    """
    env = await start(dut, 605, "s4_fatal_before_compack")
    set_index = 665
    line = line_in(0, set_index, 0)
    other = line_in(0, set_index, 1)
    env.prefill([line, other])
    await env.run(1, RU, line)
    await settle(env)
    slice_index, _, way = place_of(env, line)
    env.check(env.cores[1].state(line) == "M", f"core 1 holds the line in {env.cores[1].state(line)}, M expected")

    # Hold core 2's data in the ring, then upset the tag while its tracker waits for the CompAck
    env.delays["data"] = (400, 400)
    unique = env.request(2, RU, line)
    await env.until(lambda: unique.answered_at_port is not None, 2000, "the DataUnique to core 2")
    env.delays["data"] = (1, 10)
    model(env).expect_error(Err.TAG_FATAL, 16)
    await inject(env, flip_tag, slice_index, set_index, way, bits=2)
    upset = env.cycle
    probe = env.request(3, RS, other)
    await wait_error(env, Err.TAG_FATAL, 1)
    env.log.info("DataUnique at %d, ErrTagFatal reported at cycle %d", unique.answered_at_port,
                 env.errors_seen(Err.TAG_FATAL)[0].cycle)
    await env.wait([unique, probe], limit=4000)
    await env.until(lambda: events(env, slice_index, EventKind.DELETED, since=upset), 4000, "the EvDeleted of the entry")
    await settle(env)

    # Check the deletion against the rule for a held entry
    deleted = events(env, slice_index, EventKind.DELETED, since=upset)[0]
    back = [snoop for snoop in env.snoops(line)
            if snoop.opcode == SnpOp.INVALIDATE and 2 in snoop.targets and snoop.cycle >= upset]
    env.log.info("EvDeleted at %d, back-invalidations of core 2 at %s", deleted.cycle, [snoop.cycle for snoop in back])
    env.check((deleted.set, deleted.way) == (set_index, way), f"EvDeleted names set {deleted.set} way {deleted.way}")
    env.check(unique.resp == DataResp.UNIQUE, f"core 2's ReadUnique answered {unique.resp}, DataUnique expected")
    env.check(bool(back) and back[-1].cycle < deleted.cycle, "the deletion did not invalidate core 2")
    env.check(not env.cores[2].holds(line), "core 2 still holds the line of the deleted entry")
    await env.until(lambda: env.memory_line(line) == env.golden.value(line), 1000,
                    "the line's dirty data reaching memory after the deletion")
    tag = await read_tag(env, slice_index, set_index, way)
    env.check(tag["deleted"] == 1 and tag["valid"] == 0, f"tag read after the deletion: {tag}")
    await env.finish()


@cocotb.test()
async def deleted_ways_report_nothing(dut):
    """S5: upsets in the tags of deleted ways are never reported, and the suspect table stays empty."""
    env = await start(dut, 603, "s5_deleted_ways")
    set_index = 662
    lines = [line_in(0, set_index, number) for number in range(4)]
    env.prefill(lines)
    await place_lines(env, lines, cores=range(4))
    slice_index, _, valid_way = place_of(env, lines[0])
    used = {place_of(env, line)[2] for line in lines}
    empty_way = next(way for way in reversed(range(WAYS)) if way not in used)
    await delete(env, slice_index, set_index, valid_way)
    await delete(env, slice_index, set_index, empty_way)
    await settle(env)
    count_before, _ = await error_log(env, slice_index)
    deleted_before = len(events(env, slice_index, EventKind.DELETED))
    since = env.cycle

    await inject(env, flip_tag, slice_index, set_index, valid_way, bits=1)
    await inject(env, flip_tag, slice_index, set_index, empty_way, bits=2)
    passes = 0
    for number in range(6):
        for line in lines[1:]:
            await env.run(4 + number % 4, RS, line)
            await env.run(4 + number % 4, EV, line)
            passes += 1
    await settle(env)
    await env.cycles(50)

    reports = [event for event in env.ports[slice_index].error_events if event.cycle >= since]
    count_after, _ = await error_log(env, slice_index)
    entries = await suspect_entries(env, slice_index)
    row = await read_map(env, slice_index, set_index)
    env.log.info("%d passes over set %d: %d reports, SLICE_ERR_COUNT %d to %d, suspect table %s, map row %#x",
                 passes, set_index, len(reports), count_before, count_after, entries, row)
    env.check(not reports, f"reports after upsets in deleted ways: {[(e.err, e.err_set, e.err_way) for e in reports]}")
    env.check(count_after == count_before, f"SLICE_ERR_COUNT went from {count_before} to {count_after}")
    env.check(not entries, f"suspect table holds {entries} after upsets in deleted ways")
    env.check(len(events(env, slice_index, EventKind.DELETED)) == deleted_before, "a deleted way was deleted again")
    env.check(row == (1 << valid_way) | (1 << empty_way), f"map row reads {row:#x}")
    await env.finish()


@cocotb.test()
async def upset_reported_once(dut):
    """S6: one tag upset read by hits on five consecutive cycles is reported and counted once."""
    env = await start(dut, 604, "s6_upset_once")
    set_index = 663
    lines = [line_in(0, set_index, number) for number in range(6)]
    env.prefill(lines)
    await place_lines(env, lines, cores=range(6))
    slice_index, _, way = place_of(env, lines[0])
    env.delays["request"] = (1, 1)
    rounds = []
    for attempt in range(2):
        since = env.cycle
        if attempt == 0:
            model(env).expect_error(Err.TAG_CORRECTED, 1)
            await inject(env, flip_tag, slice_index, set_index, way, bits=1)
        txns = [env.request(core, RS, lines[core]) for core in range(6)]
        await env.wait(txns)
        for core, line in enumerate(lines):
            await env.run(core, EV, line)
        await settle(env)
        accepted = sorted(txn.accepted for txn in txns)
        reports = errors_at(env, Err.TAG_CORRECTED, set_index, way, since)
        env.log.info("round %d: hits accepted at cycles %s, %d ErrTagCorrected of way %d", attempt, accepted,
                     len(reports), way)
        env.check(accepted[-1] - accepted[0] <= len(txns), f"the hits were accepted at cycles {accepted}, not in "
                                                           "consecutive cycles")
        rounds.append(len(reports))
    env.check(rounds == [1, 0], f"ErrTagCorrected reports per round {rounds}, expected [1, 0]")
    entries = await suspect_entries(env, slice_index)
    env.log.info("suspect table: %s", entries)
    env.check(entries == [(set_index, way, 1)], f"suspect table {entries}, one count on set {set_index} way {way} "
                                                "expected")
    await env.finish()


# Error queue and suspect table under a flood of reports

def flood(env, slice_index, cycles, write_data=True, acks=True, ack_core=7):
    """Offer bad write data and bad acks in every cycle of a stretch, starting four cycles on."""
    port = env.ports[slice_index]
    for step in range(cycles):
        if write_data:
            port.send_write_data(3, 20 + step % 5, step, 0, 4 + step)
        if acks:
            kind = Ack.COMP_ACK if step % 2 else Ack.NO_DATA
            port.send_ack(ack_core, 40 + step % 5, kind, 0, 0, 4 + step)


def flood_counts(env):
    expected = model(env).expected_errors
    return {code: expected[code] for code in (Err.BAD_WRITE_DATA, Err.BAD_ACK, Err.BAD_OPCODE)}


def accept_arrivals(env, before_expected, before_seen):
    """Let the model expect the flooded reports that arrived, once their total was checked."""
    seen = model(env).seen_errors
    for code in before_expected:
        model(env).expected_errors[code] = before_expected[code] + seen[code] - before_seen[code]


@cocotb.test()
async def suspect_counts_dropped_report(dut):
    """A corrected pool error whose report the full queue drops still counts in the suspect table.

    The line is shared under a pool pointer. Three corrected errors of its vector are found by
    three reads, the last two while bad write data and bad acks flood the error queue. The
    third error must delete the entry, whatever the queue did with its report.
    """
    env = await start(dut, 611, "suspect_flood")
    line = line_in(0, 664, 0)
    env.prefill([line])
    await env.run(0, RS, line)
    await env.run(5, RS, line)
    await settle(env)
    state = model(env).dir_state(line)
    env.check(state.mode == DirMode.POOL, f"the line is under {state}, a pool pointer was expected")
    env.raise_errors()
    slice_index, set_index, way = place_of(env, line)
    before_expected = flood_counts(env)
    before_seen = {code: model(env).seen_errors[code] for code in before_expected}
    count_before, dropped_before = await error_log(env, slice_index)
    pool_reports = []
    for number, core in enumerate((1, 2, 3)):
        flooded = number > 0
        if flooded:
            flood(env, slice_index, 80)
            await env.cycles(24)
        since = env.cycle
        model(env).expect_error(Err.POOL_CORRECTED)
        model(env).declare_corrected(slice_index, set_index, way)
        await inject(env, flip_pool, slice_index, state.payload, bits=1)
        await env.run(core, RS, line)
        await env.until(lambda: env.ports[slice_index].idle(), 400, "the end of the flood")
        await env.cycles(20)
        pool_reports.append(len(errors_at(env, Err.POOL_CORRECTED, set_index, way, since)))
        env.log.info("corrected pool error %d%s: %d reports arrived", number + 1,
                     " under the flood" if flooded else "", pool_reports[-1])
        if number < 2:
            await env.run(core, EV, line)
        await settle(env)

    await env.until(lambda: events(env, slice_index, EventKind.DELETED), 3000, "the suspect table's deletion")
    await wait_error(env, Err.SUSPECT_DELETE, 1)
    await settle(env)
    deleted = events(env, slice_index, EventKind.DELETED)[0]
    count, dropped = await error_log(env, slice_index)
    arrived = count - count_before
    offered = sum(model(env).expected_errors[code] - before_expected[code] for code in before_expected) + 3 + 1
    env.log.info("pool reports per error %s; %d reports offered, %d arrived, %d dropped; EvDeleted of set %d way %d",
                 pool_reports, offered, arrived, dropped - dropped_before, deleted.set, deleted.way)
    env.check(dropped > dropped_before, "the flood dropped no report, so the queue never filled")
    env.check(sum(pool_reports[1:]) < 2, "both corrected reports under the flood arrived, so no dropped corrected "
                                         "report reached the suspect table in this run")
    env.check(arrived + dropped - dropped_before == offered,
              f"{arrived} reports arrived and {dropped - dropped_before} were counted as dropped, {offered} offered")
    env.check((deleted.set, deleted.way) == (set_index, way), f"EvDeleted names set {deleted.set} way {deleted.way}")
    env.check(place_of(env, line) is None, "the line stayed in the slice after its entry was deleted")
    accept_arrivals(env, before_expected, before_seen)
    await env.finish()


SOURCES = {
    "tag": (Err.TAG_CORRECTED, Err.TAG_FATAL, Err.MAP_CORRECTED, Err.MAP_FATAL),
    "data": (Err.DATA_CORRECTED, Err.DATA_POISONED),
    "write data": (Err.BAD_WRITE_DATA,),
    "ack and directory": (Err.BAD_ACK,),
    "memory": (Err.AXI_READ, Err.AXI_WRITE),
    "ingress": (Err.BAD_OPCODE,),
    "pool": (Err.POOL_CORRECTED, Err.POOL_FATAL),
    "suspect table": (Err.SUSPECT_FULL, Err.SUSPECT_DELETE),
}


@cocotb.test()
async def flood_from_every_source(dut):
    """Every unit reports in a steady flood, and every unit's reports reach the event port.

    Bad write data, bad acks and I/O requests with a bad opcode come in every cycle. Reads in
    the same stretch find poisoned data, a bad deletion-map row, a bad pool vector, AXI read
    errors and corrected tag errors on new entries while the suspect table is full. The ack
    checks of the trackers and of the directory report the same code, so the ports cannot tell
    their reports apart.
    """
    async def configure(env):
        await env.regs.open_configuration()

    env = await start(dut, 612, "flood_every_source", configure=configure, io=True)
    slice_index = 0
    cores = range(6)

    # Fill the suspect table with sixteen entries before the flood
    suspects = [line_in(slice_index, 400 + number, 0) for number in range(16)]
    env.prefill(suspects)
    await place_lines(env, suspects, cores)
    for line in suspects:
        _, set_index, way = place_of(env, line)
        model(env).expect_error(Err.TAG_CORRECTED)
        await inject(env, flip_tag, slice_index, set_index, way, bits=1)
        await env.run(0, RS, line)
        await env.run(0, EV, line)
    await settle(env)
    env.check(len(await suspect_entries(env, slice_index)) == 16, "the suspect table is not full before the flood")

    # Prepare the lines that report during the flood
    poisoned = [line_in(slice_index, 440 + number, 0) for number in range(24)]
    overflow = [line_in(slice_index, 470 + number, 0) for number in range(12)]
    env.prefill(poisoned + overflow)
    await place_lines(env, poisoned + overflow, cores)
    bad_row = 500
    map_lines = [line_in(slice_index, bad_row, number) for number in range(24)]
    read_errors = [line_in(slice_index, 520 + number, 0) for number in range(24)]
    pool_line = line_in(slice_index, 560, 0)
    env.prefill(map_lines + read_errors + [pool_line])
    await env.run(0, RS, pool_line)
    await env.run(5, RS, pool_line)
    await settle(env)
    pool_state = model(env).dir_state(pool_line)
    env.check(pool_state.mode == DirMode.POOL, f"line {pool_line:#x} is under {pool_state}, a pool pointer expected")
    env.raise_errors()

    for line in poisoned:
        _, set_index, way = place_of(env, line)
        await inject(env, flip_data, slice_index, set_index, way, 1, 0, bits=2)
        model(env).golden.poison(line, 0b0010)
        env.expected_poison[line] = 0b0010
    model(env).expect_error(Err.DATA_POISONED, 4 * len(poisoned))
    for line in overflow:
        _, set_index, way = place_of(env, line)
        await inject(env, flip_tag, slice_index, set_index, way, bits=1)
    model(env).expect_error(Err.MAP_FATAL, 4 * len(map_lines) + 40)
    await inject(env, flip_map, slice_index, bad_row, bits=2)
    model(env).expect_error(Err.POOL_FATAL, 400)
    await inject(env, flip_pool, slice_index, pool_state.payload, bits=2)
    for line in read_errors:
        env.memories[slice_index].inject_read_error(line, {3})
        env.expected_poison[line] = 0b1000

    # Flood, and send the reads in the same stretch
    stretch = 400
    before_expected = flood_counts(env)
    before_seen = {code: model(env).seen_errors[code] for code in before_expected}
    count_before, dropped_before = await error_log(env, slice_index)
    start_cycle = env.cycle
    flood(env, slice_index, stretch)

    def bad_io():
        port = env.io.ports[slice_index]
        if env.cycle - start_cycle < stretch and not port.queue and port.free_ids:
            env.io.raw_request(2 + env.cycle % 2, pool_line, env.cycle % 4)

    def pool_reads():
        if env.cycle - start_cycle >= stretch:
            return
        for core in range(1, 5):
            model_core = env.cores[core]
            if model_core.holds(pool_line) and not model_core.busy(pool_line):
                model_core.drop(pool_line)
            elif model_core.can_issue(RS, pool_line) and model_core.outstanding() < 6:
                txns.append(model_core.issue(RS, pool_line))

    txns = []
    env.cycle_hooks.append(bad_io)
    env.cycle_hooks.append(pool_reads)
    await env.cycles(16)
    for number in range(24):
        core = number % 6
        for line in (poisoned[number], map_lines[number], read_errors[number]):
            txns.append(env.request(core, RS, line))
        if number < len(overflow):
            line = overflow[number]
            _, set_index, way = place_of(env, line)
            model(env).expect_error(Err.TAG_CORRECTED)
            model(env).declare_corrected(slice_index, set_index, way)
            txns.append(env.request(core, RS, line))
        await env.cycles(12)
    await env.until(lambda: env.cycle - start_cycle >= stretch, stretch, "the end of the flood")
    env.cycle_hooks.remove(bad_io)
    env.cycle_hooks.remove(pool_reads)
    end_cycle = env.cycle
    await env.wait(txns, limit=6000)
    await settle(env)
    await env.cycles(100)

    # Count the reports of each unit that reached the event port while the flood ran
    window = [event for event in env.ports[slice_index].error_events if start_cycle + 24 <= event.cycle <= end_cycle]
    reached = {name: sum(1 for event in window if event.err in codes) for name, codes in SOURCES.items()}
    count, dropped = await error_log(env, slice_index)
    arrived = sum(1 for event in env.ports[slice_index].error_events if event.cycle > start_cycle)
    env.log.info("flood of %d cycles: reports per unit on the event port %s; %d arrived in all, %d dropped",
                 stretch, reached, arrived, dropped - dropped_before)
    env.check(dropped > dropped_before, "the flood dropped no report, so the queue never filled")
    env.check(count - count_before == arrived, f"SLICE_ERR_COUNT grew by {count - count_before}, "
                                               f"{arrived} reports arrived")
    for name, number in reached.items():
        env.check(number > 0, f"no report of the {name} unit reached the event port during the flood")

    # Drops are counted in total only, so the model takes the flooded and overflow reports as they arrived
    accept_arrivals(env, before_expected, before_seen)
    seen_full = model(env).seen_errors[Err.SUSPECT_FULL]
    table = model(env).maint.slices[slice_index].suspect
    overflow = await env.regs.read(env.regs.addr("KLS_SLICE_SUSPECT_OVERFLOW", slice_index))
    env.log.info("ErrSuspectFull: %d arrived, %d overflows predicted, SLICE_SUSPECT_OVERFLOW reads %d", seen_full,
                 table.overflow, overflow)
    env.check(overflow == table.overflow, f"SLICE_SUSPECT_OVERFLOW reads {overflow}, {table.overflow} corrected errors "
                                          "found the suspect table full")
    env.check(seen_full <= table.overflow, f"{seen_full} ErrSuspectFull for {table.overflow} overflows")
    table.overflow = seen_full
    model(env).axi_read_error_bursts = min(model(env).axi_read_error_bursts, model(env).seen_errors[Err.AXI_READ])
    await env.finish(sweep=False)


@cocotb.test()
async def bad_core_line_and_io_beat_together(dut):
    """A bad core write-data line and a bad I/O write beat in one cycle give two ErrBadWriteData."""
    env = await start(dut, 613, "bad_write_data_pair", io=True)
    port = env.ports[0]
    io_port = env.io.ports[0]
    core_cycles, io_cycles = [], []
    core_sample, io_sample = port._on_write_data, io_port._on_write_beat

    def on_core_line(item):
        core_cycles.append(env.cycle)
        core_sample(item)

    def on_io_beat(txn, beat):
        io_cycles.append(env.cycle)
        io_sample(txn, beat)

    port._on_write_data = on_core_line
    io_port._on_write_beat = on_io_beat
    results = []
    for offset in (0, -1, 1, 0, 2, 0):
        before = len(env.errors_seen(Err.BAD_WRITE_DATA))
        core_start = len(core_cycles)
        io_start = len(io_cycles)
        due = env.cycle + 3

        def send(due=due, offset=offset):
            if env.cycle == due:
                port.send_write_data(3, 33, 0x1234 + offset, 0, 0)
            if env.cycle == due + offset:
                env.io.raw_write_data(0, tracker=34, beats=(0,))

        env.cycle_hooks.append(send)
        await env.until(lambda: len(core_cycles) > core_start and len(io_cycles) > io_start, 100,
                        "the core line and the I/O beat")
        env.cycle_hooks.remove(send)
        await env.cycles(40)
        reports = len(env.errors_seen(Err.BAD_WRITE_DATA)) - before
        distance = io_cycles[io_start] - core_cycles[core_start]
        env.log.info("I/O beat %d cycles after the core line: %d ErrBadWriteData", distance, reports)
        env.check(distance == offset, f"the beat followed the core line by {distance} cycles, {offset} intended")
        env.check(reports == 2, f"{reports} ErrBadWriteData for a bad core line and a bad I/O beat {distance} "
                                "cycles apart, 2 expected")
        results.append((distance, reports))
    env.log.info("reports by distance: %s", results)
    await env.finish()


# Stash count of a leaving fill

@cocotb.test()
async def stash_count_of_leaving_fill(dut):
    """A second stash into a set with room allocates, wherever its count falls against the first's fill.

    Partition 0 has a stash quota of two. Each round writes two new lines of an empty set. The
    last beat of the second write is held until a chosen number of cycles after the last beat of
    the first, one cycle later in each round, so the second's count in S2 sweeps across the cycle
    in which the first stash's fill leaves its tracker. The set always holds at most one other
    stashed line, so every second write must stash.
    """
    async def configure(env):
        await env.regs.set_partition(0, stash_quota=2)

    env = await start(dut, 621, "stash_leaving_fill", configure=configure, io=True)
    env.io.beat_delays = (0, 0)
    io_port = env.io.ports[0]
    last_beat = {}
    io_sample = io_port._on_write_beat

    def on_beat(txn, beat):
        if txn is not None and beat == 3:
            last_beat[id(txn)] = env.cycle
        io_sample(txn, beat)

    io_port._on_write_beat = on_beat
    distances = []
    for hold in range(1, 41):
        set_index = 100 + hold
        first, second = line_in(0, set_index, 0), line_in(0, set_index, 1)
        one = env.io.write(first, source=0)
        two = env.io.write(second, source=0, delay=1)

        # Hold the second write's last beat until the first's last beat is in, then release it
        def release(one=one, two=two, hold=hold):
            for pull in io_port.pulls:
                if pull[0] is two and pull[1] == 3:
                    pull[2] = last_beat[id(one)] + hold if id(one) in last_beat else 1 << 40

        env.cycle_hooks.append(release)
        await env.io.wait([one, two], limit=3000)
        env.cycle_hooks.remove(release)
        await settle(env)
        distance = None
        if one.outcome_cycle is not None and id(two) in last_beat:
            distance = last_beat[id(two)] - one.outcome_cycle
        distances.append(distance)
        env.log.info("hold %d: first %s at %s, second %s at %s, second's last beat %s cycles from the first's "
                     "fill commit", hold, one.outcome, one.outcome_cycle, two.outcome, two.outcome_cycle, distance)
        env.check(one.outcome == "stash", f"hold {hold}: the first stash into an empty set went to {one.outcome}")
        env.check(two.outcome == "stash", f"hold {hold}: the second stash went to {two.outcome}, although the set "
                                          "held one stashed line against a quota of two")
        if env.errors:
            break
    covered = sorted({distance for distance in distances if distance is not None})
    env.log.info("distances from the first fill commit to the second's last beat: %s", covered)
    env.check(all(distance in covered for distance in range(-8, 13)) or env.errors,
              "the rounds did not place the second write's last beat at every distance from -8 to 12 cycles "
              "of the first fill commit")
    await env.finish()


# I/O response unit

@cocotb.test()
async def io_flood_every_source(dut):
    """IoReads and IoWrites of every source partition on both slices, then back-to-back reads.

    Each IoRspComp of a stash must transfer within the bound of the interface specification
    after the stash commit, when the write took effect. The wait of every request is reported.
    The second part measures the IoRspData beats per cycle of a stream of IoReads that hit.
    """
    async def configure(env):
        await env.regs.open_configuration()
        for part in range(4):
            await env.regs.set_partition(part, stash_quota=2, stash_permit=0xF)

    env = await start(dut, 622, "io_flood", configure=configure, io=True)
    env.io.report_every = 500
    comp_cycles = {}
    data_cycles = []
    last_r = {}

    def r_beats():
        for port in env.ports:
            if value(port.h["axi_rvalid"]) == 1 and value(port.axi["rlast"]) == 1:
                last_r.setdefault((port.index, value(port.axi["rid"])), []).append(env.cycle)

    env.cycle_hooks.append(r_beats)
    for io_port in env.io.ports:
        def on_rsp(fields, io_port=io_port, sample=io_port._on_rsp):
            txn = io_port.open.get(fields["txn_id"])
            if txn is not None and fields["rsp"] == IoRsp.COMP:
                comp_cycles[id(txn)] = env.cycle
            if fields["rsp"] == IoRsp.DATA:
                data_cycles.append((io_port.index, env.cycle))
            sample(fields)
        io_port._on_rsp = on_rsp

    lines = {slice_index: [line_in(slice_index, 300 + number % 32, number // 32) for number in range(96)]
             for slice_index in range(2)}
    for slice_lines in lines.values():
        env.prefill(slice_lines)
    for slice_index in range(2):
        await place_lines(env, lines[slice_index][:48], cores=range(8))

    stretch = 6000
    start_cycle = env.cycle

    def traffic():
        if env.cycle - start_cycle >= stretch:
            return
        for io_port in env.io.ports:
            if len(io_port.queue) < 6 and len(io_port.open) < 40:
                line = env.rng.choice(lines[io_port.index])
                source = env.rng.randrange(4)
                if env.rng.random() < 0.6:
                    env.io.read(line, source=source)
                else:
                    env.io.write(line, source=source, target=env.rng.randrange(4))

    env.cycle_hooks.append(traffic)
    await env.cycles(stretch)
    env.cycle_hooks.remove(traffic)
    await env.io.wait(list(env.io.txns), limit=20000)
    await settle(env)

    reads = [txn for txn in env.io.txns if txn.opcode == IoOp.READ]
    writes = [txn for txn in env.io.txns if txn.opcode == IoOp.WRITE]
    read_waits = [txn.finished - txn.accepted for txn in reads]
    write_waits = [txn.finished - txn.accepted for txn in writes]
    comp_waits = [comp_cycles[id(txn)] - txn.outcome_cycle for txn in writes
                  if txn.outcome == "stash" and id(txn) in comp_cycles and txn.outcome_cycle is not None]
    env.log.info("FIGURE I/O flood: %d reads (longest %d cycles from acceptance to last beat), %d writes (longest "
                 "%d cycles to IoRspComp)", len(reads), max(read_waits), len(writes), max(write_waits))
    env.log.info("FIGURE I/O flood: IoRspComp of %d stashes, longest %d cycles after the stash commit (bound %d)",
                 len(comp_waits), max(comp_waits, default=0), IO_MESSAGE_BOUND)
    env.check(len(reads) > 300 and len(writes) > 200, f"only {len(reads)} reads and {len(writes)} writes in the flood")
    env.check(len(comp_waits) > 50, f"only {len(comp_waits)} stashes in the flood")
    env.check(max(comp_waits, default=0) <= IO_MESSAGE_BOUND,
              f"an IoRspComp came {max(comp_waits)} cycles after its stash commit, bound {IO_MESSAGE_BOUND}")

    # Bound the first IoRspData of each read that missed by its last R beat
    miss_waits = []
    for txn in reads:
        beats = [cycle for cycle in last_r.get((txn.slice, txn.tracker), []) if txn.accepted < cycle <= txn.answered]
        if beats:
            miss_waits.append((txn.answered - beats[-1], txn))
    worst = max(miss_waits, key=lambda item: item[0], default=(0, None))
    env.log.info("FIGURE I/O flood: %d IoReads that missed, longest %d cycles from the last R beat to the first "
                 "IoRspData (bound %d and %d cycles to reach the line buffer)", len(miss_waits), worst[0],
                 IO_MESSAGE_BOUND, LINE_BUFFER_MARGIN)
    env.check(len(miss_waits) > 20, f"only {len(miss_waits)} IoReads missed in the flood")
    env.check(worst[0] <= IO_MESSAGE_BOUND + LINE_BUFFER_MARGIN,
              f"{worst[1]} sent its first IoRspData {worst[0]} cycles after its last R beat, bound "
              f"{IO_MESSAGE_BOUND} after the line is in its buffer")

    # Measure back-to-back IoReads of lines that hit, on slice 0
    hits = [line_in(0, 340 + number, 0) for number in range(48)]
    env.prefill(hits)
    await place_lines(env, hits, cores=range(8))
    measured = []

    def stream():
        io_port = env.io.ports[0]
        if len(io_port.queue) + len(io_port.open) < 24:
            measured.append(env.io.read(env.rng.choice(hits), source=env.rng.randrange(4)))

    env.cycle_hooks.append(stream)
    await env.cycles(300)
    first = env.cycle
    window = 2000
    await env.cycles(window)
    beats = sum(1 for slice_index, cycle in data_cycles if slice_index == 0 and first < cycle <= first + window)
    env.cycle_hooks.remove(stream)
    await env.io.wait(measured, limit=5000)
    env.cycle_hooks.remove(r_beats)
    rate = beats / window
    env.log.info("FIGURE I/O read bandwidth, back-to-back lines that hit: %d beats in %d cycles (%.3f per cycle, "
                 "%.2f lines per four cycles)", beats, window, rate, rate)
    env.check(rate >= 0.99, f"{rate:.3f} IoRspData beats per cycle from a stream of IoReads that hit, one per "
                            "cycle expected from back-to-back messages")
    await env.finish(sweep=False)


# Deletion of a deleted entry, and a deletion that waits for a holder

@cocotb.test()
async def second_deletion_of_deleted_entry(dut):
    """A second deletion of a deleted entry completes with DONE, reports no EvDeleted and changes nothing."""
    env = await start(dut, 631, "delete_twice")
    set_index = 670
    lines = [line_in(1, set_index, number) for number in range(2)]
    env.prefill(lines)
    await env.run(0, RS, lines[0])
    await env.run(1, RS, lines[1])
    await settle(env)
    slice_index, _, way = place_of(env, lines[0])
    _, _, kept_way = place_of(env, lines[1])
    invalid_way = next(number for number in reversed(range(WAYS)) if number not in (way, kept_way))
    await delete(env, slice_index, set_index, way)
    await delete(env, slice_index, set_index, invalid_way)
    await settle(env)
    first = len(events(env, slice_index, EventKind.DELETED))
    env.check(first == 2, f"{first} EvDeleted for two deletions")
    occupancy = [await env.regs.counter(slice_index, part, "occupancy") for part in range(4)]
    snoops = len(env.snoops())
    writes = env.memories[slice_index].write_lines
    since = env.cycle

    for again in (way, invalid_way, way):
        word = await delete(env, slice_index, set_index, again)
        env.check((word >> 62) & 3 == 1, f"second deletion of way {again} answered {word:#018x}, DONE expected")
    await env.cycles(100)
    repeated = events(env, slice_index, EventKind.DELETED, since=since)
    after = [await env.regs.counter(slice_index, part, "occupancy") for part in range(4)]
    row = await read_map(env, slice_index, set_index)
    env.log.info("after the second deletions: %d EvDeleted, occupancy %s (was %s), map row %#x, kept line at %s",
                 len(repeated), after, occupancy, row, place_of(env, lines[1]))
    env.check(not repeated, f"{len(repeated)} EvDeleted for deletions of deleted entries")
    env.check(after == occupancy, f"OCCUPANCY went from {occupancy} to {after}")
    env.check(row == (1 << way) | (1 << invalid_way), f"map row reads {row:#x}")
    env.check(place_of(env, lines[1]) == (slice_index, set_index, kept_way), "the other line of the set moved")
    env.check(env.cores[1].holds(lines[1]), "core 1 lost the other line of the set")
    env.check(len(env.snoops()) == snoops and env.memories[slice_index].write_lines == writes,
              "a deletion of a deleted entry sent a snoop or wrote memory")
    for checked in (way, invalid_way):
        tag = await read_tag(env, slice_index, set_index, checked)
        env.check(tag["deleted"] == 1 and tag["valid"] == 0, f"tag of way {checked}: {tag}")
    await env.finish()


@cocotb.test()
async def deletion_sleeps_on_holder(dut):
    """A deletion of a way that a miss holds completes after the miss, and takes no pipeline slot meanwhile.

    Partition 1 has only way 3, where core 4 owns line A modified. Core 5 misses on line B, which
    takes way 3 and must back-invalidate A; the ring holds that SnpInvalidate 2500 cycles. The
    way is deleted meanwhile. Hits of partition 0 run throughout, and their acceptance rate
    while the deletion waits is compared with the rate before it, because a waiting deletion
    that looks again takes pipeline slots from them.
    """
    async def configure(env):
        await env.regs.open_configuration()
        await env.regs.set_partition(1, way_mask=0x08)

    env = await start(dut, 632, "delete_sleeps", core_part=SPLIT, configure=configure)
    set_index = 671
    line_a, line_b = line_in(0, set_index, 0), line_in(0, set_index, 1)
    hot = [line_in(0, number, 0) for number in range(0, 1024, 16) if number != set_index]
    env.prefill([line_a, line_b] + hot)
    await env.run(4, RU, line_a)
    await prepare_shared(env, hot)
    await settle(env)
    env.check(place_of(env, line_a) == (0, set_index, 3), f"line A placed at {place_of(env, line_a)}")

    env.delays.update({"request": (1, 1), "ack": (1, 1), "data": (1, 1), "rsp": (1, 1)})
    for port in env.ports:
        port.prefer_ready = 1.0
    stream = Stream(env, cores=range(4), outstanding=16, lines=hot)
    stream.start()
    await env.cycles(200)
    window = 1000
    accepted = env.ports[0].accepted_count()
    await env.cycles(window)
    baseline = env.ports[0].accepted_count() - accepted

    comp_acks = []
    ack_sample = env.ports[0]._on_ack

    def on_ack(core, ident, kind, data, poison, on_sent):
        if core == 5 and kind in (Ack.COMP_ACK, Ack.COMP_ACK_DATA):
            comp_acks.append((ident, env.cycle))
        ack_sample(core, ident, kind, data, poison, on_sent)

    env.ports[0]._on_ack = on_ack
    env.delays["snoop"] = (2500, 2500)
    miss = env.request(5, RS, line_b)
    await env.until(lambda: env.snoops(line_a), 1000, "the back-invalidation of line A")
    env.delays["snoop"] = (1, 10)
    await env.regs.send_maintenance(0, OP_DELETE, set_index, 3)
    sent = env.cycle
    await env.cycles(100)
    accepted = env.ports[0].accepted_count()
    await env.cycles(window)
    waiting = env.ports[0].accepted_count() - accepted
    stream.stop()
    env.check(not events(env, 0, EventKind.DELETED, since=sent), "the deletion ran before the miss that holds the way")
    word = await env.regs.collect_maintenance(0)
    await env.wait(miss, limit=4000)
    await settle(env)
    deleted = events(env, 0, EventKind.DELETED, since=sent)
    fills = [event for event in env.commit_log.get(line_b, []) if event.line_valid and event.tracker == miss.tracker]
    env.log.info("FIGURE hits accepted in %d cycles: %d before the deletion, %d while it waits", window, baseline,
                 waiting)
    retired = [cycle for ident, cycle in comp_acks if ident == miss.tracker]
    env.log.info("deletion answered %#018x; fill of line B at %s; its CompAck at %s; EvDeleted at %s", word,
                 [event.cycle for event in fills], retired, [event.cycle for event in deleted])
    env.check(bool(deleted), "no EvDeleted for way 3")
    env.check(bool(retired) and bool(deleted) and deleted[0].cycle > retired[0],
              "the deletion was reported before the CompAck of the miss that held the way")
    env.check(not fills or not deleted or deleted[0].cycle > fills[-1].cycle,
              "the deletion was reported before the fill of the miss that held the way")
    env.check(place_of(env, line_b) is None and not env.cores[5].holds(line_b),
              f"line B still at {place_of(env, line_b)} or in core 5 after the deletion")
    await env.until(lambda: env.memory_line(line_a) == env.golden.value(line_a), 1000,
                    "the newest value of line A reaching memory")
    env.check(baseline >= window - 10, f"only {baseline} hits accepted in {window} cycles without a deletion")
    env.check(waiting >= baseline - 10, f"{waiting} hits accepted in {window} cycles while the deletion waits, "
                                        f"{baseline} without it: the waiting deletion takes pipeline slots")
    await env.finish(sweep=False)
