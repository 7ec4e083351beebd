"""Line deletion, the suspect table, ECC errors, poison and partition counters"""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import PARTITIONS, SLICES, WAYS, CoreOp, DirMode, Env, Err, EventKind, Traffic, line_in  # noqa: E402
from env.build import CLOCK_NS  # noqa: E402
from env.inject import flip_data, flip_map, flip_pool, flip_tag  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from kls_model.maintenance import (OP_DELETE, OP_READ_MAP, OP_READ_TAG, OP_RESTORE, RSP_DONE,  # noqa: E402
                                   WINDOW_TICKS, background_victim, decode_tag)

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
WB = CoreOp.WRITE_BACK
EV = CoreOp.EVICT


# Bring-up and waiting

async def start(dut, seed, name, core_part=None, masks=None, max_lines=None, quotas=None):
    env = Env(dut, seed=seed, name=name)
    env.directed()
    if core_part is not None:
        env.core_part = list(core_part)

    async def configure():
        for part, mask in (masks or {}).items():
            await env.regs.set_partition(part, way_mask=mask)
        for part, lines in (max_lines or {}).items():
            await env.regs.set_partition(part, max_lines=lines)
        for part, quota in (quotas or {}).items():
            await env.regs.set_partition(part, pool_quota=quota)

    await env.bring_up(configure)
    return env


def quiet(env):
    return (not any(core.txns for core in env.cores) and not env.ring
            and all(port.idle() and not port.by_tracker for port in env.ports))


async def settle(env):
    await env.until(lambda: quiet(env), 3000, "every request and CompAck reaching the slices")
    await env.cycles(10)


def model(env):
    return env.model.model


def place_of(env, line):
    """(slice, set, way) of a line in the event shadow, or None."""
    for index, state in enumerate(model(env).slices):
        place = state.where.get(line)
        if place is not None:
            return (index, *place)
    return None


def events(env, slice_index, kind, since=0):
    return [event for event in env.ports[slice_index].event_log if event.kind == kind and event.cycle >= since]


# Maintenance commands

async def command(env, slice_index, op, set_index, way):
    """Send one command and return its response, which the model checks."""
    await env.regs.send_maintenance(slice_index, op, set_index, way)
    return await env.regs.collect_maintenance(slice_index)


async def delete(env, slice_index, set_index, way):
    env.log.info("deleting slice %d set %d way %d at cycle %d", slice_index, set_index, way, env.cycle)
    word = await command(env, slice_index, OP_DELETE, set_index, way)
    env.log.info("deletion answered %#018x at cycle %d", word, env.cycle)
    return word


async def restore(env, slice_index, set_index, way):
    env.log.info("restoring slice %d set %d way %d", slice_index, set_index, way)
    return await command(env, slice_index, OP_RESTORE, set_index, way)


async def read_tag(env, slice_index, set_index, way):
    fields = decode_tag(await command(env, slice_index, OP_READ_TAG, set_index, way))
    env.log.info("tag of slice %d set %d way %d: %s", slice_index, set_index, way, fields)
    return fields


async def read_map(env, slice_index, set_index):
    word = await command(env, slice_index, OP_READ_MAP, set_index, 0)
    env.log.info("deletion map of slice %d set %d: %#x", slice_index, set_index, word & 0x1FFFF)
    return word


async def check_deleted_way_unused(env, slice_index, set_index, ways, count=12, cores=range(4)):
    """Read new lines of the set and check that none lands in the deleted ways."""
    lines = [line_in(slice_index, set_index, 40 + number) for number in range(count)]
    env.prefill(lines)
    cores = list(cores)
    for start_index in range(0, len(lines), len(cores)):
        chunk = lines[start_index:start_index + len(cores)]
        await env.wait([env.request(cores[number], RS, line) for number, line in enumerate(chunk)])
    await settle(env)
    used = sorted({event.way for line in lines for event in env.commit_log.get(line, []) if event.line_valid})
    env.log.info("ways taken by %d new lines of set %d: %s", len(lines), set_index, used)
    env.check(not set(used) & set(ways), f"deleted ways {sorted(set(used) & set(ways))} of set {set_index} "
                                         "were allocated")


# Error injection

async def inject(env, hook, *args, **kwargs):
    """Flip between clock edges, so that no RAM write of the same cycle undoes the flip."""
    await FallingEdge(env.dut.clk)
    env.log.info("injecting %s%s %s at cycle %d", hook.__name__, args, kwargs, env.cycle)
    hook(env.dut, *args, **kwargs)
    await env.cycles(1)


async def wait_error(env, code, count, limit=2000):
    await env.until(lambda: len(env.errors_seen(code)) >= count, limit, f"{count} reports of {Err(code).name}")


# Registers

async def counters(env, slice_index, part):
    return {name: await env.regs.counter(slice_index, part, name) for name in ("occupancy", "hits", "misses")}


async def check_counters(env, what):
    """Compare OCCUPANCY, HITS and MISSES of every partition and slice with the model."""
    for slice_index in range(SLICES):
        for part in range(PARTITIONS):
            read = await counters(env, slice_index, part)
            expected = {"occupancy": model(env).occupancy(slice_index, part),
                        "hits": model(env).counter(slice_index, part, "hits"),
                        "misses": model(env).counter(slice_index, part, "misses")}
            env.log.info("%s: slice %d partition %d reads %s, model %s", what, slice_index, part, read, expected)
            env.check(read == expected, f"{what}: counters of partition {part} in slice {slice_index} read {read}, "
                                        f"the model counts {expected}")


async def suspect_entries(env, slice_index):
    """Live suspect table entries as (set, way, count), sorted."""
    regs = env.regs
    entries = []
    for index in range(16):
        word = await regs.read(regs.addr("KLS_SLICE_SUSPECT", slice_index, index))
        if word & regs.addr("KLS_SLICE_SUSPECT_VALID"):
            entries.append((word & regs.addr("KLS_SLICE_SUSPECT_SET_MASK"),
                            (word & regs.addr("KLS_SLICE_SUSPECT_WAY_MASK")) >> 16,
                            (word & regs.addr("KLS_SLICE_SUSPECT_COUNT_MASK")) >> 24))
    return sorted(entries)


async def check_suspects(env, slice_index, what):
    expected = model(env).maint.slices[slice_index].suspect.live(env.cycle)
    read = await suspect_entries(env, slice_index)
    env.log.info("%s: suspect table of slice %d reads %s, model %s", what, slice_index, read, expected)
    if expected is None:
        env.log.info("an entry is inside its window band, so the table is not compared")
        return read
    env.check(read == expected, f"{what}: suspect table of slice {slice_index} reads {read}, expected {expected}")
    return read


async def idle(env, cycles):
    """Let the cache idle for many cycles without sampling its ports.

    The cycle loop is stopped for the stretch, so run this only with nothing in
    flight. SLICE_ERR_COUNT is compared around it, so an error that nobody
    sampled still fails the test.
    """
    env.check(quiet(env), "idle stretch started with requests in flight")
    before = [await env.regs.read(env.regs.addr("KLS_SLICE_ERR_COUNT", index)) for index in range(SLICES)]
    env.tick_task.cancel()
    env.log.info("idling %d cycles from cycle %d", cycles, env.cycle)
    await Timer(cycles * CLOCK_NS, unit="ns")
    env.cycle += cycles
    env.last_progress = env.cycle
    env.tick_task = cocotb.start_soon(env._tick())
    await env.cycles(2)
    after = [await env.regs.read(env.regs.addr("KLS_SLICE_ERR_COUNT", index)) for index in range(SLICES)]
    env.check(before == after, f"SLICE_ERR_COUNT changed from {before} to {after} while the cache idled")


# Deletion of lines in each directory state

@cocotb.test()
async def delete_clean_line(dut):
    """A clean line held exclusive by a core: SnpInvalidate, no memory write, EvDeleted, DONE."""
    env = await start(dut, 501, "delete_clean")
    line = line_in(0, 610, 0)
    env.prefill([line])
    await env.run(0, RS, line)
    await settle(env)
    slice_index, set_index, way = place_of(env, line)
    writes = env.memories[0].write_lines
    await delete(env, slice_index, set_index, way)
    env.check(not env.cores[0].holds(line), "core 0 still holds the deleted line")
    env.check(env.memories[0].write_lines == writes, "the deletion of a clean line wrote memory")
    env.check(events(env, slice_index, EventKind.DELETED), "no EvDeleted for the deleted entry")
    tag = await read_tag(env, slice_index, set_index, way)
    env.check(tag["valid"] == 0 and tag["deleted"] == 1, f"tag read after the deletion: {tag}")
    word = await read_map(env, slice_index, set_index)
    env.check(word & 0xFFFF == 1 << way, f"deletion map row reads {word & 0xFFFF:#x}, only way {way} expected")
    await check_deleted_way_unused(env, slice_index, set_index, [way])
    await env.finish()


@cocotb.test()
async def delete_dirty_line(dut):
    """A dirty line with no private holder is written to memory before the entry goes."""
    env = await start(dut, 502, "delete_dirty")
    line = line_in(0, 611, 0)
    env.prefill([line])
    await env.run(1, RU, line)
    await env.run(1, WB, line)
    await settle(env)
    slice_index, set_index, way = place_of(env, line)
    env.check(model(env).entry(slice_index, set_index, way).dirty, "the written-back line is not dirty in the slice")
    writes = env.memories[0].write_lines
    await delete(env, slice_index, set_index, way)
    await settle(env)
    env.check(env.memories[0].write_lines == writes + 1,
              f"{env.memories[0].write_lines - writes} memory writes for the deletion of a dirty line, 1 expected")
    env.check(env.memory_line(line) == env.golden.value(line), "memory lacks the newest value of the deleted line")
    await check_deleted_way_unused(env, slice_index, set_index, [way])
    await env.finish()


@cocotb.test()
async def delete_shared_line(dut):
    """A line shared by cores of both clusters: every holder is invalidated."""
    env = await start(dut, 503, "delete_shared")
    line = line_in(1, 612, 0)
    env.prefill([line])
    for core in (0, 1, 5):
        await env.run(core, RS, line)
    await settle(env)
    state = model(env).dir_state(line)
    env.log.info("directory before the deletion: %s", state)
    env.check(state.mode in (DirMode.CLUSTER, DirMode.POOL), f"line is not shared: {state}")
    slice_index, set_index, way = place_of(env, line)
    snoops = len(env.snoops(line))
    await delete(env, slice_index, set_index, way)
    holders = [core for core in (0, 1, 5) if env.cores[core].holds(line)]
    env.check(not holders, f"cores {holders} still hold the deleted shared line")
    env.check(len(env.snoops(line)) > snoops, "the deletion sent no snoop to the sharers")
    await check_deleted_way_unused(env, slice_index, set_index, [way], cores=range(4, 8))
    await env.finish()


@cocotb.test()
async def delete_cluster_line(dut):
    """A line shared under the cluster vector, with no pool quota: every holder is invalidated."""
    env = await start(dut, 505, "delete_cluster", quotas={part: 0 for part in range(PARTITIONS)})
    line = line_in(1, 614, 0)
    env.prefill([line])
    for core in (0, 1, 5):
        await env.run(core, RS, line)
    await settle(env)
    state = model(env).dir_state(line)
    env.log.info("directory before the deletion: %s", state)
    env.check(state.mode == DirMode.CLUSTER, f"line is not under the cluster vector: {state}")
    slice_index, set_index, way = place_of(env, line)
    snoops = len(env.snoops(line))
    await delete(env, slice_index, set_index, way)
    holders = [core for core in (0, 1, 5) if env.cores[core].holds(line)]
    env.check(not holders, f"cores {holders} still hold the deleted shared line")
    env.check(len(env.snoops(line)) > snoops, "the deletion sent no snoop to the sharers")
    await check_deleted_way_unused(env, slice_index, set_index, [way], cores=range(4, 8))
    await env.finish()


@cocotb.test()
async def delete_owned_line(dut):
    """A line modified in a core: its AckData goes to memory through the deletion's writeback entry."""
    env = await start(dut, 504, "delete_owned")
    line = line_in(0, 613, 0)
    env.prefill([line])
    await env.run(2, RU, line)
    await settle(env)
    env.check(env.cores[2].state(line) == "M", f"core 2 holds the line in {env.cores[2].state(line)}, M expected")
    slice_index, set_index, way = place_of(env, line)
    await delete(env, slice_index, set_index, way)
    await settle(env)
    env.check(not env.cores[2].holds(line), "core 2 still holds the deleted line")
    env.check(env.memory_line(line) == env.golden.value(line), "memory lacks the data of the owner")
    await check_deleted_way_unused(env, slice_index, set_index, [way])
    await env.finish()


@cocotb.test()
async def restore_deleted_entry(dut):
    """A partition with one way gets no_alloc while it is deleted, and allocates it after the restore."""
    env = await start(dut, 505, "restore", core_part=[0, 0, 0, 0, 1, 1, 1, 1], masks={1: 0x04})
    set_index = 614
    await delete(env, 0, set_index, 2)
    lines = [line_in(0, set_index, number) for number in range(2)]
    env.prefill(lines)
    txn = await env.run(4, RS, lines[0])
    env.check(txn.no_alloc, "a miss of a partition whose only way is deleted was not answered no_alloc")
    await settle(env)
    env.check(events(env, 0, EventKind.NO_ALLOC), "no EvNoAlloc for the no_alloc read")
    await restore(env, 0, set_index, 2)
    word = await read_map(env, 0, set_index)
    env.check(word & 0xFFFF == 0, f"deletion map row reads {word & 0xFFFF:#x} after the restore")
    txn = await env.run(5, RS, lines[1])
    env.check(not txn.no_alloc, "a miss after the restore was answered no_alloc")
    env.check(place_of(env, lines[1]) == (0, set_index, 2), f"line placed at {place_of(env, lines[1])}, way 2 expected")
    await check_counters(env, "after the restore")
    await env.finish()


# Deletion protocol cases

@cocotb.test()
async def delete_with_tracker_and_back_invalidation(dut):
    """The entry is a victim whose back-invalidation is in flight, and a read of its line waits.

    Partition 1 has only way 3. Core 4 owns line A there modified. Core 5 misses
    on line B, which must evict A, and core 6 reads A behind that eviction. The
    deletion of way 3 arrives while the SnpInvalidate to core 4 is on its way.
    """
    env = await start(dut, 506, "delete_mission", core_part=[0, 0, 0, 0, 1, 1, 1, 1], masks={1: 0x08})
    set_index = 615
    line_a, line_b = line_in(0, set_index, 0), line_in(0, set_index, 1)
    env.prefill([line_a, line_b])
    await env.run(4, RU, line_a)
    await settle(env)
    env.check(place_of(env, line_a) == (0, set_index, 3), f"line A placed at {place_of(env, line_a)}")
    env.delays["snoop"] = (300, 300)
    miss = env.request(5, RS, line_b)
    await env.until(lambda: env.snoops(line_a), 2000, "the back-invalidation of line A")
    env.log.info("back-invalidation of line A sent at cycle %d", env.cycle)
    waiting = env.request(6, RS, line_a)
    await env.cycles(20)
    await env.regs.send_maintenance(0, OP_DELETE, set_index, 3)
    env.log.info("deletion written at cycle %d, while the snoop is in flight", env.cycle)
    env.delays["snoop"] = (1, 10)
    await env.wait([miss, waiting])
    word = await env.regs.collect_maintenance(0)
    env.log.info("deletion answered %#018x", word)
    await settle(env)
    env.log.info("line B no_alloc %s, line A no_alloc %s", miss.no_alloc, waiting.no_alloc)
    env.check(waiting.no_alloc, "the read of line A after the deletion allocated, but its only way is deleted")
    env.check(place_of(env, line_a) is None and place_of(env, line_b) is None,
              f"lines still in the slice: A {place_of(env, line_a)}, B {place_of(env, line_b)}")
    env.check(env.memory_line(line_a) == env.golden.value(line_a), "memory lacks the newest value of line A")
    tag = await read_tag(env, 0, set_index, 3)
    env.check(tag["valid"] == 0 and tag["deleted"] == 1, f"tag read after the deletion: {tag}")
    await check_deleted_way_unused(env, 0, set_index, [3], count=4, cores=range(4, 8))
    await env.finish()


@cocotb.test()
async def deletion_waits_for_holder(dut):
    """A deletion waits for the CompAck of a read that holds its way, and a later read waits for the deletion.

    Core 0's ReadUnique holds the way until its CompAck, which the ring delays by
    400 cycles. Core 1 reads the line after the deletion was sent, so it must wait
    until the deletion is done and then miss, taking the line that the deletion
    wrote back, from its writeback entry or from memory.
    """
    env = await start(dut, 507, "delete_holder")
    line = line_in(0, 616, 0)
    env.prefill([line])
    env.delays["ack"] = (400, 400)
    txn = env.request(0, RU, line)
    await env.until(lambda: txn.answered is not None, 2000, "the data response")
    slice_index, set_index, way = place_of(env, line)
    await env.regs.send_maintenance(slice_index, OP_DELETE, set_index, way)
    sent = env.cycle
    env.delays["ack"] = (1, 10)
    await env.cycles(100)
    reads = env.memories[slice_index].read_lines
    later = env.request(1, RS, line)
    word = await env.regs.collect_maintenance(slice_index)
    await env.wait(later)
    deleted = events(env, slice_index, EventKind.DELETED, since=sent)
    env.log.info("deletion answered %#018x; EvDeleted at %s, CompAck due at cycle %d, later read answered at %d",
                 word, [event.cycle for event in deleted], txn.answered + 400, later.answered)
    env.check(deleted, "no EvDeleted for the deleted entry")
    env.check(not deleted or deleted[0].cycle >= txn.answered + 400,
              "the entry was deleted before the CompAck of the read that holds it")
    env.check(not deleted or later.answered > deleted[0].cycle,
              "a read sent after the deletion was answered before the entry was deleted")
    # A miss may take the line from the deletion's writeback entry instead of memory, so the
    # miss is seen on the event port: a lookup of the later read's tracker that allocates.
    lookups = [event for event in env.commit_log.get(line, [])
               if event.cycle >= sent and event.tracker == later.tracker and event.alloc]
    env.log.info("memory reads of the slice went from %d to %d", reads, env.memories[slice_index].read_lines)
    env.check(any(not event.hit for event in lookups), "the read after the deletion did not miss")
    env.check(place_of(env, line) != (slice_index, set_index, way), "the line is back in the deleted way")
    await env.finish()


@cocotb.test()
async def deletion_flushes_fill_under_way(dut):
    """A miss that chose the way before the deletion bit fills it, and the deletion then flushes it."""
    env = await start(dut, 508, "delete_fill", core_part=[0, 0, 0, 0, 1, 1, 1, 1], masks={1: 0x20})
    set_index = 617
    line = line_in(1, set_index, 0)
    env.prefill([line])
    txn = env.request(4, RS, line)
    await env.until(lambda: env.memories[1].read_lines > 0, 500, "the memory read of the miss")
    await env.regs.send_maintenance(1, OP_DELETE, set_index, 5)
    await env.wait(txn)
    await env.regs.collect_maintenance(1)
    await settle(env)
    fills = [event for event in env.commit_log.get(line, []) if event.line_valid]
    env.log.info("miss answered no_alloc %s, %d fills of way 5", txn.no_alloc, len(fills))
    env.check(place_of(env, line) is None, f"line still at {place_of(env, line)} after the deletion")
    env.check(not env.cores[4].holds(line), "core 4 still holds the flushed line")
    await env.finish()


@cocotb.test()
async def deletion_of_invalid_and_deleted_entries(dut):
    """Deleting an invalid entry reports EvDeleted and DONE, and deleting it again reports only DONE."""
    env = await start(dut, 509, "delete_invalid")
    for attempt in range(2):
        before = len(events(env, 1, EventKind.DELETED))
        word = await delete(env, 1, 618, 7)
        expected = 1 if attempt == 0 else 0
        env.check(len(events(env, 1, EventKind.DELETED)) == before + expected,
                  f"deletion {attempt + 1} of an invalid entry reported "
                  f"{len(events(env, 1, EventKind.DELETED)) - before} EvDeleted, {expected} expected")
        env.check(bool(word & RSP_DONE), f"deletion {attempt + 1} answered {word:#018x} without DONE")
    word = await read_map(env, 1, 618)
    env.check(word & 0xFFFF == 0x80, f"deletion map row reads {word & 0xFFFF:#x}, 0x80 expected")
    await check_deleted_way_unused(env, 1, 618, [7])
    await env.finish()


@cocotb.test()
async def maintenance_queue_limit(dut):
    """A fifth command while four responses wait completes with PSLVERR, and a command to no slice too."""
    env = await start(dut, 510, "maint_queue")
    for way in range(4):
        await env.regs.send_maintenance(0, OP_READ_MAP, 620 + way, 0)
    cmd = env.regs.addr("KLS_MAINT_CMD")
    for _ in range(200):
        if not await env.regs.read(cmd) & env.regs.addr("KLS_MAINT_CMD_GO"):
            break
    status = await env.regs.read(env.regs.addr("KLS_SLICE_MAINT_STATUS", 0))
    env.log.info("SLICE_MAINT_STATUS reads %#x with four commands sent", status)
    env.check(model(env).maint_refuses(0), "the model does not refuse a fifth command")
    await env.apb.write(cmd, env.regs.addr("KLS_MAINT_CMD_WORD", 0, OP_READ_MAP, 630, 0), error_expected=True)
    await env.apb.write(cmd, env.regs.addr("KLS_MAINT_CMD_WORD", SLICES, OP_READ_MAP, 630, 0), error_expected=True)
    env.log.info("both refused writes answered PSLVERR")
    for _ in range(4):
        await env.regs.collect_maintenance(0)
    word = await command(env, 0, OP_DELETE, 631, WAYS)
    env.log.info("deletion of way %d answered %#018x", WAYS, word)
    await env.finish()


# Suspect table

async def hit_for_tag_error(env, line, core):
    """A read that looks the line's set up, so the tag pipeline sees every way of it."""
    txn = await env.run(core, RS, line)
    await env.run(core, EV, line)
    return txn


@cocotb.test()
async def suspect_three_errors_within_window(dut):
    """Three corrected tag errors on one entry within the window delete it."""
    env = await start(dut, 511, "suspect_three")
    line = line_in(0, 621, 0)
    env.prefill([line])
    await env.run(0, RS, line)
    await env.run(0, EV, line)
    await settle(env)
    slice_index, set_index, way = place_of(env, line)
    for number in range(3):
        model(env).expect_error(Err.TAG_CORRECTED)
        await inject(env, flip_tag, slice_index, set_index, way, bits=1)
        await hit_for_tag_error(env, line, 1 + number)
        await wait_error(env, Err.TAG_CORRECTED, number + 1)
        await settle(env)
        if number < 2:
            await check_suspects(env, slice_index, f"after corrected error {number + 1}")
    await env.until(lambda: events(env, slice_index, EventKind.DELETED), 3000, "the suspect table's deletion")
    await wait_error(env, Err.SUSPECT_DELETE, 1)
    await settle(env)
    await check_suspects(env, slice_index, "after the deletion")
    word = await read_map(env, slice_index, set_index)
    env.check((word >> way) & 1, f"deletion map row reads {word & 0xFFFF:#x}, way {way} not deleted")
    env.check(place_of(env, line) is None, "the line stayed in the slice after its entry was deleted")
    await check_deleted_way_unused(env, slice_index, set_index, [way])
    await env.finish()


@cocotb.test()
async def suspect_two_within_one_after_window(dut):
    """Two corrected data errors, then a third after the window: the entry is not deleted."""
    env = await start(dut, 512, "suspect_window")
    line = line_in(0, 622, 0)
    env.prefill([line])
    await env.run(0, RS, line)
    await env.run(0, EV, line)
    await settle(env)
    slice_index, set_index, way = place_of(env, line)
    first = None
    for number in range(2):
        model(env).expect_error(Err.DATA_CORRECTED)
        await inject(env, flip_data, slice_index, set_index, way, number, 2, bits=1)
        await hit_for_tag_error(env, line, 1 + number)
        await wait_error(env, Err.DATA_CORRECTED, number + 1)
        first = first if first is not None else env.cycle
        await settle(env)
    await check_suspects(env, slice_index, "after two corrected errors")
    # Check the window that the model takes against the one the harness built
    window = model(env).maint.slices[slice_index].suspect.window_max
    built = int(dut.suspect_tick_shift.value) if hasattr(dut, "suspect_tick_shift") else 16
    env.check(window == (WINDOW_TICKS + 1) << built,
              f"the model's window ends at {window} cycles, the harness's tick is 2^{built}")
    await idle(env, first + window + 1000 - env.cycle)
    model(env).expect_error(Err.DATA_CORRECTED)
    await inject(env, flip_data, slice_index, set_index, way, 3, 1, bits=1)
    await hit_for_tag_error(env, line, 3)
    await wait_error(env, Err.DATA_CORRECTED, 3)
    await settle(env)
    await env.cycles(200)
    env.log.info("third error at cycle %d, %d cycles after the first", env.cycle, env.cycle - first)
    env.check(not events(env, slice_index, EventKind.DELETED), "the entry was deleted by an error after the window")
    await check_suspects(env, slice_index, "after the third error")
    env.check(place_of(env, line) is not None, "the line left the slice")
    await env.finish()


@cocotb.test()
async def suspect_pool_error_names_tag_way(dut):
    """A corrected pool vector is recorded at the set and way of the tag entry that points at it."""
    env = await start(dut, 521, "suspect_pool")
    line = line_in(0, 632, 0)
    env.prefill([line])
    await env.run(0, RS, line)
    await env.run(5, RS, line)
    await settle(env)
    state = model(env).dir_state(line)
    env.log.info("directory of the shared line: %s", state)
    env.check(state.mode == DirMode.POOL, f"the line is under {state}, a pool pointer was expected")
    env.raise_errors()
    slice_index, set_index, way = place_of(env, line)
    model(env).expect_error(Err.POOL_CORRECTED)
    await inject(env, flip_pool, slice_index, state.payload, bits=1)
    await env.run(2, RS, line)
    await wait_error(env, Err.POOL_CORRECTED, 1)
    event = env.errors_seen(Err.POOL_CORRECTED)[0]
    env.check((event.err_set, event.err_way) == (set_index, way),
              f"ErrPoolCorrected names set {event.err_set} way {event.err_way}, the tag entry is at set "
              f"{set_index} way {way}")
    await settle(env)
    await check_suspects(env, slice_index, "after the corrected pool error")
    await env.finish()


@cocotb.test()
async def suspect_table_overflow(dut):
    """Seventeen entries with one corrected error each: the last is dropped and counted."""
    env = await start(dut, 513, "suspect_overflow")
    lines = [line_in(0, 640 + number, 0) for number in range(17)]
    env.prefill(lines)
    for number, line in enumerate(lines):
        await env.run(number % 8, RS, line)
        await env.run(number % 8, EV, line)
    await settle(env)
    for number, line in enumerate(lines):
        slice_index, set_index, way = place_of(env, line)
        model(env).expect_error(Err.TAG_CORRECTED)
        await inject(env, flip_tag, slice_index, set_index, way, bits=1)
        await hit_for_tag_error(env, line, number % 8)
        await wait_error(env, Err.TAG_CORRECTED, number + 1)
    await wait_error(env, Err.SUSPECT_FULL, 1)
    await settle(env)
    overflow = await env.regs.read(env.regs.addr("KLS_SLICE_SUSPECT_OVERFLOW", 0))
    env.log.info("SLICE_SUSPECT_OVERFLOW reads %d", overflow)
    env.check(overflow == 1, f"SLICE_SUSPECT_OVERFLOW reads {overflow}, 1 expected")
    read = await check_suspects(env, 0, "after seventeen errors")
    env.check(len(read) == 16, f"{len(read)} live suspect entries, 16 expected")
    await env.finish()


# Uncorrectable tag and map rows, corrected data, poison

@cocotb.test()
async def uncorrectable_tag(dut):
    """An uncorrectable tag entry is deleted at once and keeps its occupancy."""
    env = await start(dut, 514, "tag_fatal")
    line = line_in(0, 623, 0)
    other = line_in(0, 623, 1)
    env.prefill([line, other])
    await env.run(0, RS, line)
    await env.run(0, EV, line)
    await env.run(1, RS, other)
    await settle(env)
    slice_index, set_index, way = place_of(env, line)
    occupancy = await env.regs.counter(slice_index, 0, "occupancy")
    model(env).expect_error(Err.TAG_FATAL, 8)
    await inject(env, flip_tag, slice_index, set_index, way, bits=2)
    await env.run(1, EV, other)
    await env.run(2, RS, other)
    await wait_error(env, Err.TAG_FATAL, 1)
    await env.until(lambda: events(env, slice_index, EventKind.DELETED), 500, "EvDeleted of the bad entry")
    await settle(env)
    after = await env.regs.counter(slice_index, 0, "occupancy")
    env.check(after == occupancy, f"OCCUPANCY went from {occupancy} to {after}; the bad entry stays counted")
    tag = await read_tag(env, slice_index, set_index, way)
    env.check(tag["deleted"] == 1, f"tag read of the bad entry after its deletion: {tag}")
    await check_deleted_way_unused(env, slice_index, set_index, [way])
    again = await env.run(3, RS, line)
    env.check(not again.no_alloc and place_of(env, line) not in (None, (slice_index, set_index, way)),
              f"line re-read after the bad tag is at {place_of(env, line)}")
    await restore(env, slice_index, set_index, way)
    tag = await read_tag(env, slice_index, set_index, way)
    env.check(not tag["uncorrectable"] and not tag["deleted"], f"tag read after the restore: {tag}")
    after = await env.regs.counter(slice_index, 0, "occupancy")
    env.check(after == model(env).occupancy(slice_index, 0),
              f"OCCUPANCY reads {after} after the restore, the model counts {model(env).occupancy(slice_index, 0)} "
              "with the lost line")
    await env.finish()


@cocotb.test()
async def fatal_tags_in_many_sets(dut):
    """Six uncorrectable tag entries found at once queue six deletions, which all complete."""
    env = await start(dut, 518, "tag_fatal_many")
    sets = range(640, 646)
    lines = [line_in(0, set_index, 0) for set_index in sets]
    others = [line_in(0, set_index, 1) for set_index in sets]
    env.prefill(lines + others)
    for line, other in zip(lines, others):
        await env.run(0, RS, line)
        await env.run(0, EV, line)
        await env.run(1, RS, other)
    await settle(env)
    places = [place_of(env, line) for line in lines]
    env.log.info("bad entries at %s", places)

    # Break every entry, then pass over all six sets at once
    model(env).expect_error(Err.TAG_FATAL, 64)
    for slice_index, set_index, way in places:
        await inject(env, flip_tag, slice_index, set_index, way, bits=2)
    since = env.cycle
    await env.wait([env.request(2 + number % 6, RS, other) for number, other in enumerate(others)])
    await wait_error(env, Err.TAG_FATAL, len(lines))
    await env.until(lambda: len(events(env, 0, EventKind.DELETED, since)) >= len(lines), 2000,
                    "EvDeleted of every bad entry")
    await settle(env)
    for slice_index, set_index, way in places:
        tag = await read_tag(env, slice_index, set_index, way)
        env.check(tag["deleted"] == 1, f"tag read of the bad entry in set {set_index} after its deletion: {tag}")
    await env.finish()


@cocotb.test()
async def uncorrectable_map_row(dut):
    """An uncorrectable deletion-map row makes the set unusable until a command rewrites it."""
    env = await start(dut, 515, "map_fatal")
    set_index = 624
    lines = [line_in(1, set_index, number) for number in range(3)]
    env.prefill(lines)
    model(env).expect_error(Err.MAP_FATAL, 4)
    await inject(env, flip_map, 1, set_index, bits=2)
    txn = await env.run(0, RS, lines[0])
    await wait_error(env, Err.MAP_FATAL, 1)
    env.check(txn.no_alloc, "a miss in a set with an uncorrectable map row allocated")
    word = await read_map(env, 1, set_index)
    env.check(word & (1 << 16), f"map read {word:#x} does not show the uncorrectable row")
    await restore(env, 1, set_index, 4)
    word = await read_map(env, 1, set_index)
    expected = ((1 << WAYS) - 1) & ~(1 << 4)
    env.check(word & 0x1FFFF == expected, f"map row reads {word & 0x1FFFF:#x} after the restore, {expected:#x} expected")
    txn = await env.run(1, RS, lines[1])
    env.check(place_of(env, lines[1]) == (1, set_index, 4), f"line placed at {place_of(env, lines[1])}, way 4 expected")
    await env.finish()


@cocotb.test()
async def corrected_data_written_back(dut):
    """A corrected data word is written back, so a second read reports no new error."""
    env = await start(dut, 516, "data_corrected")
    line = line_in(0, 625, 0)
    env.prefill([line])
    await env.run(0, RS, line)
    await env.run(0, EV, line)
    await settle(env)
    slice_index, set_index, way = place_of(env, line)
    model(env).expect_error(Err.DATA_CORRECTED)
    await inject(env, flip_data, slice_index, set_index, way, 1, 3, bits=1)
    await env.run(1, RS, line)
    await wait_error(env, Err.DATA_CORRECTED, 1)
    await env.run(1, EV, line)
    await env.run(2, RS, line)
    await settle(env)
    count = len(env.errors_seen(Err.DATA_CORRECTED))
    env.check(count == 1, f"{count} ErrDataCorrected reports after two reads of one corrected word")
    await env.finish()


@cocotb.test()
async def poison_in_slice_and_memory(dut):
    """An uncorrectable data beat stays poisoned in the slice and reaches memory as WUSER."""
    env = await start(dut, 517, "poison", core_part=[0, 0, 0, 0, 1, 1, 1, 1], masks={1: 0x02})
    set_index = 626
    line = line_in(0, set_index, 0)
    evictor = line_in(0, set_index, 1)
    env.prefill([line, evictor])
    await env.run(4, RU, line)
    await env.run(4, WB, line)
    await settle(env)
    slice_index, _, way = place_of(env, line)
    env.check(way == 1, f"line placed in way {way}, way 1 expected")
    model(env).expect_error(Err.DATA_POISONED, 4)
    await inject(env, flip_data, slice_index, set_index, way, 2, 0, bits=2)
    model(env).golden.poison(line, 0b0100)
    env.expected_poison[line] = 0b0100
    txn = await env.run(5, RS, line)
    env.check(txn.poison == 0b0100, f"read returned poison {txn.poison:#x}, 0x4 expected")
    await wait_error(env, Err.DATA_POISONED, 1)
    await env.run(5, EV, line)
    await settle(env)
    tag = await read_tag(env, slice_index, set_index, way)
    env.check(tag["poison"] == 0b0100, f"tag entry poison {tag['poison']:#x}, 0x4 expected")
    again = await env.run(6, RS, line)
    env.check(again.poison == 0b0100, f"second read returned poison {again.poison:#x}")
    await env.run(6, EV, line)
    await settle(env)
    env.log.info("a miss of the partition evicts the dirty poisoned line to memory")
    await env.run(7, RS, evictor)
    await settle(env)
    env.check(place_of(env, line) is None, "the poisoned line was not evicted")
    env.log.info("the line is read from memory, whose beat 2 answers with an error")
    again = await env.run(4, RU, line)
    env.check(again.poison == 0b0100, f"read from memory returned poison {again.poison:#x}")
    await env.run(4, WB, line)
    await settle(env)
    env.expected_poison.pop(line)
    slice_index, set_index, way = place_of(env, line)
    tag = await read_tag(env, slice_index, set_index, way)
    env.check(tag["poison"] == 0, f"poison {tag['poison']:#x} after a WriteBack of the whole line")
    await env.finish()


# Allocation at the maximum and counters

@cocotb.test()
async def background_eviction_at_maximum(dut):
    """A partition at its maximum after a way-mask change: no_alloc, then its lowest outside line is evicted."""
    env = await start(dut, 518, "background_evict", core_part=[0, 0, 0, 0, 1, 1, 1, 1],
                      masks={0: 0x0F}, max_lines={0: 2})
    set_index = 627
    own = [line_in(0, set_index, number) for number in range(2)]
    new = [line_in(0, set_index, 2 + number) for number in range(2)]
    env.prefill(own + new)
    await env.run(0, RU, own[0])
    await env.run(1, RS, own[1])
    await settle(env)
    way_of = {line: place_of(env, line)[2] for line in own}
    env.log.info("partition 0 holds ways %s of set %d", sorted(way_of.values()), set_index)
    lowest = background_victim(model(env).slices[0].entries, set_index, 0, 0xF0, WAYS)
    await env.regs.set_partition(0, way_mask=0xF0)
    env.model.call("config_settled")
    since = env.cycle
    txn = await env.run(2, RS, new[0])
    env.check(txn.no_alloc, "a miss at the maximum with no own line in the mask allocated")
    await env.until(lambda: sum(1 for line in own if place_of(env, line) is None) >= 1, 3000,
                    "the background eviction of an own line outside the mask")
    await settle(env)
    evicted = sorted(way for line, way in way_of.items() if place_of(env, line) is None)
    env.log.info("ways evicted in the background: %s", evicted)
    env.check(evicted == [lowest], f"ways {evicted} evicted, only way {lowest} (the lowest with an own line "
                                   "outside the mask) expected")
    env.check(events(env, 0, EventKind.NO_ALLOC, since=since), "no EvNoAlloc for the no_alloc miss")
    txn = await env.run(3, RS, new[1])
    env.check(not txn.no_alloc, "the miss after the background eviction was answered no_alloc")
    place = place_of(env, new[1])
    env.check(place is not None and (0xF0 >> place[2]) & 1, f"new line placed at {place}, inside mask 0xF0 expected")
    await check_counters(env, "after the background eviction")
    await env.finish()


@cocotb.test()
async def counters_under_way_mask_changes(dut):
    """Random traffic of four partitions while their way masks change: counters match the model."""
    env = await start(dut, 519, "counters_masks", core_part=[0, 0, 1, 1, 2, 2, 3, 3],
                      max_lines={1: 40, 3: 24})
    lines = [line_in(slice_index, 700 + set_offset, number) for slice_index in range(SLICES)
             for set_offset in range(3) for number in range(16)]
    env.prefill(lines)
    env.traffic = Traffic(lines, activity=0.2)
    masks = [{0: 0x0F, 1: 0xF0, 2: 0x3C, 3: 0xFF}, {0: 0xF0, 1: 0x0F, 2: 0xC3, 3: 0x01},
             {0: 0xFF, 1: 0x33, 2: 0x00, 3: 0xCC}]
    for step, setting in enumerate(masks):
        await env.cycles(1500)
        env.log.info("way masks change to %s at cycle %d", {part: hex(mask) for part, mask in setting.items()},
                     env.cycle)
        for part, mask in setting.items():
            await env.regs.set_partition(part, way_mask=mask)
    await env.cycles(1500)
    await env.drain()
    env.model.call("config_settled")
    await settle(env)
    await check_counters(env, "after the traffic")
    await env.finish(sweep=False)


@cocotb.test()
async def no_alloc_read_counted_as_miss(dut):
    """A no_alloc ReadShared and ReadUnique each report EvNoAlloc and count as misses."""
    env = await start(dut, 520, "noalloc_miss", core_part=[0, 0, 0, 0, 1, 1, 1, 1], masks={1: 0x00})
    lines = [line_in(0, 628, number) for number in range(2)]
    env.prefill(lines)
    shared = await env.run(4, RS, lines[0])
    unique = await env.run(5, RU, lines[1])
    await settle(env)
    env.check(shared.no_alloc and unique.no_alloc, "reads of a partition without ways allocated")
    noalloc = events(env, 0, EventKind.NO_ALLOC)
    env.log.info("EvNoAlloc events: %s", noalloc)
    env.check(len(noalloc) == 2, f"{len(noalloc)} EvNoAlloc events for two no_alloc reads")
    hits = await env.regs.counter(0, 1, "hits")
    misses = await env.regs.counter(0, 1, "misses")
    env.log.info("partition 1: HITS %d, MISSES %d", hits, misses)
    env.check((hits, misses) == (0, 2), f"partition 1 counts HITS {hits} MISSES {misses}, 0 and 2 expected")
    await check_counters(env, "after the no_alloc reads")
    await env.finish()

