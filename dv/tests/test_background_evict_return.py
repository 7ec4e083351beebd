"""Background eviction beside a line that returns to its way"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from env import WAYS, EventKind  # noqa: E402
from env.build import ReqOp  # noqa: E402
from kls_model.maintenance import background_victim  # noqa: E402
from test_background_evict import (  # noqa: E402
    RS, describe, finish_after_findings, set_commits_since, start_outside_mask)
from test_deletion import check_counters, events, model, place_of  # noqa: E402
from test_review3 import settle  # noqa: E402

READER = 1
CHECKER = 4
WRITE_OFFSETS = range(-6, 21)
READ_GAPS = (1, 8)

# Cycles watched after the last request for an eviction that waited behind the read
REFILL_AFTERMATH = 400


def part_of(txn):
    return txn.source if hasattr(txn, "source") else txn.part


def explained_by(event, requests):
    """The request of the list whose opcode, tracker and partition the commit carries while it is open, or None."""
    for opcode, txn in requests:
        last = txn.finished if txn.finished is not None else event.cycle
        if (event.opcode == opcode and event.tracker == txn.tracker and event.req_part == part_of(txn)
                and txn.accepted is not None and txn.accepted <= event.cycle <= last):
            return txn
    return None


async def refill_beside_miss(dut, seed, name, index, offset, gap):
    """A miss at the maximum offers a background eviction while partition 1 drops its line and reads it back.

    ``PART_LINES.MAX`` of partition 0 is 3. Core 0 reads three lines of set X and drops them,
    and the way mask of partition 0 then leaves out their ways. Partition 1 gets exactly those
    three ways and a stash quota of 0, so its IoWrites go to memory. Core 0 sends a ReadShared
    of a fourth line of X in cycle t. Partition 1 sends an IoWrite of A, the line in the lowest
    of the three ways, in cycle t + ``offset``, and core 1 of partition 1 sends a ReadShared of A
    ``gap`` cycles after the IoWrite.

    The IoWrite drops partition 0's copy of A if it is still there. When that drop comes before
    the miss's lookup, partition 0 is below its maximum and the miss allocates inside its mask.
    Otherwise the miss is served no_alloc and the slice evicts A's way in the background. Core
    1's read misses and allocates A for partition 1, in the freed way when that is the only
    invalid way of the mask. When the IoWrite and the read are both ahead of the eviction in
    the order of line A, the eviction finds A back in its way, now a line of partition 1, and
    partition 0 below its maximum, so it must take nothing.

    An EvCommit that invalidates a line of partition 1 is explained only when it carries the
    opcode, tracker and partition of the IoWrite or of core 1's read, in a cycle while that
    request is open. No other such commit may come, because no other request of partition 1
    touches the set and a background eviction takes only lines of its own partition. At most
    one eviction may come, after a no_alloc miss, and of a line of partition 0 outside its
    mask, before the IoWrite's drop. The lines outside the mask have no private holders, so an
    eviction needs no snoop round trip between reading the set and invalidating its line. Core
    1's read must allocate, A must then be in the slice for partition 1, and core 4 of
    partition 1 must hit on it. Each case is logged with a CASE line that names the order seen
    at the ports.
    """
    set_index = 800 + index
    env, own, (fourth,), ways, mask = await start_outside_mask(dut, seed, name, set_index, True, 1)
    env.stop_on_error = False
    env.io.beat_delays = (0, 0)

    # Hand the three ways to partition 1 without a stash quota
    outside = 0xFF & ~mask
    await env.regs.set_partition(1, way_mask=outside, stash_quota=0)
    env.model.call("config_settled")
    entries = dict(model(env).slices[0].entries)
    lowest = background_victim(entries, set_index, 0, mask, WAYS)
    victim = next(line for line in own if place_of(env, line)[2] == lowest)
    env.log.info("set %d: partition 0 holds ways %s and allocates in mask %#x, partition 1 in mask %#x; "
                 "the lowest way outside is %d with line A %#x", set_index, ways, mask, outside, lowest, victim)
    env.raise_errors()

    # Record the last write data beat of the IoWrite
    last_beat = []
    io_port = env.io.ports[0]
    beat_sample = io_port._on_write_beat

    def on_write_beat(txn, beat):
        beat_sample(txn, beat)
        if txn is not None and txn.beats_sent == 4:
            last_beat.append(env.cycle)

    io_port._on_write_beat = on_write_beat

    # Send the miss, the IoWrite and the read of A at their offsets
    since = env.cycle
    miss_delay = 1 + max(0, -offset)
    miss = env.request(0, RS, fourth, delay=miss_delay)
    write = env.io.write(victim, source=1, target=1, delay=miss_delay + offset)
    read = env.request(READER, RS, victim, delay=miss_delay + offset + gap)
    await env.io.wait(write, limit=3000)
    await env.wait([miss, read], limit=3000)
    await settle(env)
    await env.cycles(REFILL_AFTERMATH)

    # Collect the set's commits after the miss
    commits = set_commits_since(env, set_index, since)
    requests = [(ReqOp.READ_SHARED, miss), (ReqOp.IO_WRITE, write), (ReqOp.READ_SHARED, read)]
    cleared = [event for event in commits if not event.line_valid]
    drops = [event for event in cleared if explained_by(event, requests) is write]
    refills = [event for event in commits if event.line_valid and explained_by(event, requests) is read
               and event.line_addr == victim]
    evictions = [event for event in cleared if explained_by(event, requests) is None]
    foreign = [event for event in cleared if event.held_part == 1
               and explained_by(event, [(ReqOp.IO_WRITE, write), (ReqOp.READ_SHARED, read)]) is None]
    no_alloc = [event for event in events(env, 0, EventKind.NO_ALLOC, since) if event.line_addr == fourth]

    # Place the eviction against the refill
    # The IoWrite holds A's way only from its lookup pass, which follows its last data beat, so a
    # last beat no earlier than the EvNoAlloc shows that the miss offered A's way to the eviction.
    refill = refills[-1] if refills else None
    drop = drops[0] if drops else None
    offered = no_alloc[0].cycle if no_alloc else None
    if not miss.no_alloc:
        case = "miss allocated after the drop"
    elif evictions and drop is None:
        case = "eviction took A before the IoWrite"
    elif drop is None or evictions or refill is None:
        case = "other"
    elif not last_beat or last_beat[0] < offered:
        case = "IoWrite data complete before the offer, so A's way may have been in use"
    elif refill.way != lowest:
        case = "A refilled into another way than the offered one"
    elif read.accepted < offered:
        case = "A refilled into the offered way, read accepted before the offer"
    else:
        case = "A refilled into the offered way, read accepted after the offer"
    env.log.info("offset %+d gap %d: miss accepted %s, EvNoAlloc %s; IoWrite accepted %s (%+d), last beat %s, "
                 "outcome %s, drop (cycle, way) %s; read of A accepted %s (%+d), no_alloc %s, refill (cycle, way, "
                 "part) %s, %s cycles after the drop; evictions %s", offset, gap, miss.accepted, offered,
                 write.accepted, (write.accepted or 0) - (miss.accepted or 0), last_beat, write.outcome,
                 None if drop is None else (drop.cycle, drop.way), read.accepted,
                 (read.accepted or 0) - (miss.accepted or 0), read.no_alloc,
                 None if refill is None else (refill.cycle, refill.way, refill.line_part),
                 None if refill is None or drop is None else refill.cycle - drop.cycle,
                 [describe(event) for event in evictions])
    env.log.info("offset %+d gap %d: CASE %s (lowest way %d)", offset, gap, case, lowest)

    # Compare with the allocation and I/O rules
    env.check(len(no_alloc) == int(bool(miss.no_alloc)),
              f"miss answered with no_alloc {miss.no_alloc} and {len(no_alloc)} EvNoAlloc")
    if drop is None or drop.cycle > (miss.answered_at_port or env.cycle):
        env.check(miss.no_alloc, "the miss at the maximum was not answered no_alloc")
    if drop is not None and drop.cycle <= miss.accepted:
        fourth_place = place_of(env, fourth)
        env.check(not miss.no_alloc and fourth_place is not None and (mask >> fourth_place[2]) & 1,
                  f"the miss after the drop: no_alloc {miss.no_alloc}, placed at {fourth_place}, inside mask "
                  f"{mask:#x} expected")
    env.check(write.outcome == "memory", f"IoWrite outcome {write.outcome}, a memory write expected")
    env.check(not foreign, f"line of partition 1 invalidated without a request of partition 1: "
                           f"{[describe(event) for event in foreign]}")
    env.check(len(evictions) <= int(bool(miss.no_alloc)),
              f"{len(evictions)} background evictions after a miss with no_alloc {miss.no_alloc}: "
              f"{[describe(event) for event in evictions]}")
    for event in evictions:
        env.check(event.held_part == 0 and not (mask >> event.way) & 1,
                  f"background eviction of way {event.way} holding a line of partition {event.held_part}, "
                  f"a line of partition 0 outside mask {mask:#x} expected")
        env.check(drop is None or event.cycle < drop.cycle,
                  f"background eviction at cycle {event.cycle}, after the IoWrite's drop at cycle "
                  f"{drop and drop.cycle} left partition 0 below its maximum")
    if write.accepted is not None and read.accepted is not None and read.accepted > write.accepted:
        env.check(read.no_alloc is False, "core 1's read of A after the IoWrite was answered no_alloc")

    # Look A up from another core of partition 1
    place = place_of(env, victim)
    part = None if place is None else model(env).slices[0].entries[(set_index, place[2])].part
    before = env.cycle
    check_read = await env.run(CHECKER, RS, victim)
    await settle(env)
    hit = [event for event in env.commit_log.get(victim, []) if event.cycle >= before and event.hit]
    env.log.info("offset %+d gap %d: A at %s of partition %s; core %d read hit %s no_alloc %s", offset, gap,
                 place, part, CHECKER, bool(hit), check_read.no_alloc)
    env.check(place is not None and part == 1, f"A at {place} of partition {part}, in the slice for "
                                               "partition 1 expected")
    if place is not None and part == 1:
        env.check(bool(hit), f"core {CHECKER} of partition 1 missed A, which its partition holds")
    await check_counters(env, "after the refill")
    await finish_after_findings(env, f"offset {offset:+d} gap {gap}")


@cocotb.test()
@cocotb.parametrize(offset=WRITE_OFFSETS, gap=READ_GAPS)
async def refill_beside_miss_sweep(dut, offset, gap):
    """Partition 1 writes the lowest way's line to memory and reads it back, offset cycles after the miss."""
    index = (offset - WRITE_OFFSETS.start) * len(READ_GAPS) + READ_GAPS.index(gap)
    await refill_beside_miss(dut, 901 + index, f"evict_refill_{offset}_{gap}", index, offset, gap)
