"""Background eviction beside a read or a stash of its line"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from env import WAYS, Ack, CoreOp, EventKind, TestFailure, line_in  # noqa: E402
from env.build import ReqOp  # noqa: E402
from kls_model.maintenance import background_victim  # noqa: E402
from test_deletion import check_counters, events, model, place_of  # noqa: E402
from test_deletion_wait import record_comp_acks  # noqa: E402
from test_review3 import place_lines, settle, start  # noqa: E402

RS = CoreOp.READ_SHARED
PARTS = [0, 1, 0, 0, 1, 1, 1, 1]
MAX_LINES = 3
OFFSETS = range(-3, 4)
STASH_OFFSETS = range(-20, 21)
LOWERED_MAX = 2

# The eviction needs one pass to look its line up and one to invalidate it, each shorter than
# the 14 cycles from acceptance to data of a read hit, and one SnpInvalidate round trip
# through the ring (at most 10 cycles each way here), so 48 cycles of work. Three times that,
# rounded up, leaves room for its admission and for the other requests' pipeline slots.
EVICTION_BOUND = 150

# Cycles watched after the bound for a second eviction
AFTERMATH = 200

# Cycles watched after a stash for an eviction of its line
STASH_AFTERMATH = 400

# Cycles for which the ring holds the CompAck of the read that keeps line A busy. Line B
# leaves EVICTION_BOUND cycles and one IoWrite after the later of the two requests, more than
# 200 cycles before that CompAck, so an eviction that waits behind the read looks its line up
# well after B has gone.
HOLD = 400
BELOW_OFFSETS = range(-3, 17)
READER = 2


async def start_outside_mask(dut, seed, name, set_index, io, later):
    """Start with partition 0 at its maximum and its three lines of set X outside its way mask.

    Returns the environment, the three lines, ``later`` more lines of partition 0 in X, the
    ways of the three lines and partition 0's new way mask.
    """
    async def configure(env):
        await env.regs.set_partition(0, max_lines=MAX_LINES)

    env = await start(dut, seed, name, core_part=PARTS, configure=configure, io=io)
    own = [line_in(0, set_index, number) for number in range(MAX_LINES)]
    more = [line_in(0, set_index, number) for number in range(MAX_LINES, MAX_LINES + later)]
    env.prefill(own + more)

    # Fill three ways for partition 0 and move its mask away from them
    await place_lines(env, own, cores=[0])
    ways = sorted(place_of(env, line)[2] for line in own)
    mask = 0xFF & ~sum(1 << way for way in ways)
    await env.regs.set_partition(0, way_mask=mask)
    return env, own, more, ways, mask


async def read_beside_miss(dut, seed, name, offset, io):
    """A miss at the maximum starts a background eviction while another partition reads the victim's line.

    ``PART_LINES.MAX`` of partition 0 is 3. Core 0 reads three lines of set X and drops them,
    and the way mask of partition 0 then leaves out their ways. Core 0 sends a ReadShared of
    a fourth line of X in cycle t, which must be answered no_alloc with an EvNoAlloc, and in
    cycle t + ``offset`` partition 1 reads the line in the lowest of the three ways, by core 1
    with ReadShared or with an IoRead. Exactly one eviction of the three lines must follow
    within EVICTION_BOUND cycles of the later of that EvNoAlloc and the other read's
    retirement: of the read's line after the read, of the read's line before the read takes
    effect (the read then misses), or of the next way with a line of partition 0 outside the
    mask. Two more misses of partition 0 then allocate inside its mask, and its occupancy
    never passes its maximum.
    """
    set_index = 760
    env, own, (fourth, fifth, sixth), ways, mask = await start_outside_mask(dut, seed, name, set_index, io, 3)
    env.model.call("config_settled")
    entries = dict(model(env).slices[0].entries)
    lowest = background_victim(entries, set_index, 0, mask, WAYS)
    following = background_victim(entries, set_index, 0, mask, WAYS, busy=(lowest,))
    victim = next(line for line in own if place_of(env, line)[2] == lowest)
    occupancy = await env.regs.counter(0, 0, "occupancy")
    env.log.info("partition 0 holds ways %s of set %d (OCCUPANCY %d) and allocates in mask %#x; the lowest way "
                 "outside it is %d, then %d", ways, set_index, occupancy, mask, lowest, following)
    env.check(occupancy == MAX_LINES, f"OCCUPANCY of partition 0 reads {occupancy}, {MAX_LINES} expected")
    env.raise_errors()

    # Record when core 1's CompAck reaches the slice
    comp_acks = record_comp_acks(env, 0, 1, (Ack.COMP_ACK,))

    # Send the miss and the other read the given number of cycles apart
    since = env.cycle
    miss = env.request(0, RS, fourth, delay=1 + max(0, -offset))
    if io:
        other = env.io.read(victim, source=1, delay=1 + max(0, offset))
        await env.io.wait(other, limit=2000)
    else:
        other = env.request(1, RS, victim, delay=1 + max(0, offset))
        await env.wait(other, limit=2000)
    await env.wait(miss, limit=2000)
    await settle(env)
    reader = "IoRead" if io else "ReadShared of core 1"
    retired = other.finished if io else (comp_acks[0] if comp_acks else None)
    env.check(retired is not None, f"no CompAck of core 1 reached the slice ({other})")
    env.raise_errors()

    # Wait for the bound and a while after it
    no_alloc = [event for event in events(env, 0, EventKind.NO_ALLOC, since) if event.line_addr == fourth]
    start_cycle = max([retired] + [event.cycle for event in no_alloc])
    deadline = start_cycle + EVICTION_BOUND
    if env.cycle < deadline + AFTERMATH:
        await env.cycles(deadline + AFTERMATH - env.cycle)
    evictions = sorted((event for line in own for event in env.commit_log.get(line, [])
                        if event.cycle >= since and not event.line_valid and event.set == set_index),
                       key=lambda event: event.cycle)
    env.log.info("miss accepted at %d, no_alloc %s, EvNoAlloc at %s; %s accepted at %d (%+d cycles), answered at "
                 "%s, retired at %d; evictions (cycle, way, tracker) %s; bound ends at cycle %d", miss.accepted,
                 miss.no_alloc, [event.cycle for event in no_alloc], reader, other.accepted,
                 other.accepted - miss.accepted, other.answered if io else other.answered_at_port, retired,
                 [(event.cycle, event.way, event.tracker) for event in evictions], deadline)

    # Compare with the allocation rules
    env.check(miss.no_alloc, "the miss at the maximum was not answered no_alloc")
    env.check(len(no_alloc) == 1, f"{len(no_alloc)} EvNoAlloc for the miss at the maximum, 1 expected")
    env.check(len(evictions) == 1, f"{len(evictions)} evictions of partition 0's lines outside its mask by cycle "
                                   f"{env.cycle}, 1 expected within {EVICTION_BOUND} cycles of cycle {start_cycle}")
    if evictions:
        eviction = evictions[0]
        answered = other.answered if io else other.answered_at_port
        env.check(eviction.cycle <= deadline, f"the eviction came at cycle {eviction.cycle}, "
                                              f"{eviction.cycle - start_cycle} cycles after cycle {start_cycle}")
        env.check(eviction.way == following
                  or (eviction.way == lowest and (eviction.cycle > retired or eviction.cycle < answered)),
                  f"way {eviction.way} evicted at cycle {eviction.cycle}; way {lowest} after the other read "
                  f"retired at cycle {retired} or before it was answered at cycle {answered}, or way {following}, "
                  "expected")
    env.raise_errors()

    # Miss twice more inside the mask and watch the occupancy
    for line in (fifth, sixth):
        txn = await env.run(0, RS, line)
        await settle(env)
        counted = await env.regs.counter(0, 0, "occupancy")
        place = place_of(env, line)
        env.log.info("miss of line %#x: no_alloc %s, placed at %s, OCCUPANCY %d", line, txn.no_alloc, place, counted)
        env.check(not txn.no_alloc and place is not None and (mask >> place[2]) & 1,
                  f"miss after the eviction: no_alloc {txn.no_alloc}, placed at {place}, inside mask {mask:#x} "
                  "expected")
        env.check(counted <= MAX_LINES, f"OCCUPANCY of partition 0 reads {counted}, above its maximum {MAX_LINES}")
    await check_counters(env, "after the misses")
    await env.finish()


def describe(event):
    return (event.cycle, event.way, hex(event.line_addr), event.held_part, event.line_part,
            ReqOp(event.opcode).name, event.tracker, event.line_dirty)


def mark_held(commits):
    """Give every commit the partition of the line that its way held just before it.

    An eviction's ``line_part`` can name another partition than the line it invalidates had,
    so the holder is taken from the way's previous commit.
    """
    held = {}
    for event in commits:
        event.held_part = held.get(event.way)
        held[event.way] = event.line_part if event.line_valid else None


def set_commits_since(env, set_index, since):
    """Return the commits of a set of slice 0 from cycle ``since``, each marked with its way's holder."""
    history = sorted((event for log in env.commit_log.values() for event in log
                      if event.slice == 0 and event.set == set_index), key=lambda event: event.cycle)
    mark_held(history)
    return [event for event in history if event.cycle >= since]


async def stash_beside_miss(dut, seed, name, offset, lowered=None):
    """A miss at the maximum starts a background eviction while partition 1 stashes the victim's line.

    ``PART_LINES.MAX`` of partition 0 is 3. Core 0 reads three lines of set X and drops them,
    and the way mask of partition 0 then leaves out their ways. Partition 1 gets exactly those
    three ways, a stash quota of 1 and permission to stash into itself. Core 0 sends a
    ReadShared of a fourth line of X in cycle t, and in cycle t + ``offset`` partition 1 sends
    an IoWrite of the line in the lowest of the three ways with target partition 1. The
    IoWrite drops partition 0's copy, if it is still there, and stashes the line for
    partition 1. No EvCommit may then invalidate a line of partition 1, because no request of
    partition 1 asks for it, and core 1 must find the stashed line in the slice afterwards.

    With ``lowered`` set, ``PART_LINES.MAX`` of partition 0 is then written to that value, so
    that its three lines (A in the lowest way, B and C in the others) leave it above its
    maximum, and after the drop of A it is still at its maximum. Only the rule that an
    eviction takes lines of its own partition then keeps the eviction off partition 1's A.
    The one miss allows at most one background eviction. It takes A before the IoWrite drops
    it, or the next such way (the lower of B and C) after that, or no line, because an
    eviction whose line leaves first need not take another. Every other invalidation in the
    set comes from the IoWrite.
    """
    base = 700 if lowered is None else 640
    set_index = base + offset - STASH_OFFSETS.start
    env, own, (fourth,), ways, mask = await start_outside_mask(dut, seed, name, set_index, True, 1)
    env.stop_on_error = False
    env.io.beat_delays = (0, 0)

    # Hand the three ways to partition 1
    outside = 0xFF & ~mask
    await env.regs.set_partition(1, way_mask=outside, stash_quota=1, stash_permit=1 << 1)

    # Leave partition 0 above a lowered maximum
    if lowered is not None:
        await env.regs.set_partition(0, max_lines=lowered)
        occupancy = await env.regs.counter(0, 0, "occupancy")
        env.log.info("PART_LINES.MAX of partition 0 lowered to %d with OCCUPANCY %d", lowered, occupancy)
        env.check(occupancy == MAX_LINES and occupancy > lowered,
                  f"OCCUPANCY of partition 0 reads {occupancy}, {MAX_LINES} expected, above the new maximum {lowered}")
    env.model.call("config_settled")
    entries = dict(model(env).slices[0].entries)
    lowest = background_victim(entries, set_index, 0, mask, WAYS)
    following = background_victim(entries, set_index, 0, mask, WAYS, busy=(lowest,))
    victim = next(line for line in own if place_of(env, line)[2] == lowest)
    names = {line: "ABC"[index] for index, line in enumerate(sorted(own, key=lambda line: place_of(env, line)[2]))}
    env.log.info("set %d: partition 0 holds ways %s and allocates in mask %#x, partition 1 in mask %#x; "
                 "the lowest way outside is %d with line %#x, then %d", set_index, ways, mask, outside, lowest,
                 victim, following)
    env.raise_errors()

    # Send the miss and the stash the given number of cycles apart
    since = env.cycle
    miss = env.request(0, RS, fourth, delay=1 + max(0, -offset))
    stash = env.io.write(victim, source=1, target=1, delay=1 + max(0, offset))
    await env.io.wait(stash, limit=3000)
    await env.wait(miss, limit=3000)
    await settle(env)
    await env.cycles(STASH_AFTERMATH)

    # Collect the set's commits after the miss
    commits = set_commits_since(env, set_index, since)
    drops = [event for event in commits if not event.line_valid and event.opcode == ReqOp.IO_WRITE]
    fills = [event for event in commits if event.line_valid and event.opcode == ReqOp.IO_WRITE]
    cleared = [event for event in commits if not event.line_valid]
    foreign = [event for event in cleared if event.held_part == 1 and event.opcode != ReqOp.IO_WRITE]
    evictions = [event for event in cleared if event.opcode != ReqOp.IO_WRITE]

    # Look the stashed line up from partition 1
    stashed_place = place_of(env, victim)
    stashed_part = None
    if stashed_place is not None:
        stashed_part = model(env).slices[0].entries[(set_index, stashed_place[2])].part
    before = env.cycle
    check_read = await env.run(1, RS, victim)
    await settle(env)
    hit = [event for event in env.commit_log.get(victim, []) if event.cycle >= before and event.hit]
    env.log.info("offset %+d: miss accepted %s no_alloc %s; IoWrite accepted %s (%+d), outcome %s in way %s; "
                 "drop %s; fill %s; cleared (cycle, way, line, held part, line_part, opcode, tracker, dirty) %s; "
                 "stashed line at %s of partition %s; core 1 read hit %s no_alloc %s",
                 offset, miss.accepted, miss.no_alloc, stash.accepted, (stash.accepted or 0) - (miss.accepted or 0),
                 stash.outcome, stash.way, [(event.cycle, event.way) for event in drops],
                 [(event.cycle, event.way, event.line_part, event.line_stash) for event in fills],
                 [describe(event) for event in cleared], stashed_place, stashed_part, bool(hit),
                 check_read.no_alloc)

    # Compare with the allocation and stashing rules
    env.check(not foreign, f"line of partition 1 invalidated without a request of partition 1: "
                           f"{[describe(event) for event in foreign]}")
    env.check(stash.outcome == "stash", f"IoWrite outcome {stash.outcome}, a stash expected")
    env.check(stashed_place is not None and stashed_part == 1,
              f"stashed line at {stashed_place} of partition {stashed_part} after the eviction window, "
              "in the slice for partition 1 expected")
    env.check(bool(hit), "core 1 missed the stashed line")

    # Allow one eviction of partition 0's lines at the lowered maximum
    if lowered is not None:
        dropped = drops[0].cycle if drops else None
        seen = []
        for event in evictions:
            when = "" if dropped is None else " before the drop" if event.cycle < dropped else " after the drop"
            seen.append(f"eviction of {names.get(event.line_addr, hex(event.line_addr))} in way {event.way} "
                        f"at cycle {event.cycle}{when}")
        seen = ", ".join(seen) or "no eviction"
        env.log.info("offset %+d: IoWrite accepted %+d cycles after the miss, drop of A at %s; %s", offset,
                     (stash.accepted or 0) - (miss.accepted or 0), dropped, seen)
        env.check(len(evictions) <= 1, f"{len(evictions)} evictions for one miss at the maximum: "
                                       f"{[describe(event) for event in evictions]}")
        for event in evictions:
            took_a = event.way == lowest and (dropped is None or event.cycle < dropped)
            env.check(event.held_part == 0 and (took_a or event.way == following),
                      f"eviction {describe(event)}; a line of partition 0 in way {lowest} before the drop of A "
                      f"at cycle {dropped}, or in way {following}, expected")
    await check_counters(env, "after the stash")
    await finish_after_findings(env, f"offset {offset:+d}")


async def finish_after_findings(env, label):
    """Run the model's final sweep too, then fail on the findings recorded so far.

    The finish step stops at the first recorded error, so those findings are set aside while it
    runs, so that the log also shows whether the model flags anything on its own.
    """
    findings = list(env.errors)
    env.errors.clear()
    try:
        await env.finish()
    except TestFailure:
        pass
    env.log.info("%s: %d findings of this test, %d of the final sweep and the model %s", label,
                 len(findings), len(env.errors), [message for _, message in env.errors][:6])
    env.errors[:0] = findings
    env.raise_errors()


async def below_max_behind_read(dut, seed, name, offset):
    """An eviction that waits behind a read of its line takes none once the partition is below its maximum.

    ``PART_LINES.MAX`` of partition 0 is 3, and its lines A, B and C of set X (A in the lowest
    way, B in the highest) lie outside its way mask. Core 0 sends a ReadShared of a fourth
    line of X in cycle t, which is answered no_alloc and starts a background eviction, and in
    cycle t + ``offset`` core 2 of partition 0 reads A, whose CompAck the ring holds HOLD
    cycles. EVICTION_BOUND cycles after the later request, partition 1 sends an IoWrite of B
    that is not permitted to stash, so it drops B and goes to memory. An eviction that took
    its line before B left is allowed, but after B has left no EvCommit may invalidate A or C.
    """
    set_index = 780
    env, own, (fourth,), ways, mask = await start_outside_mask(dut, seed, name, set_index, True, 1)
    env.model.call("config_settled")
    entries = dict(model(env).slices[0].entries)
    by_way = sorted(own, key=lambda line: place_of(env, line)[2])
    first, kept, leaving = by_way
    lowest = background_victim(entries, set_index, 0, mask, WAYS)
    env.log.info("set %d: partition 0 holds A %#x, C %#x and B %#x in ways %s and allocates in mask %#x; "
                 "the lowest way outside it is %d", set_index, first, kept, leaving, ways, mask, lowest)
    env.check(place_of(env, first)[2] == lowest, f"line A sits in way {place_of(env, first)[2]}, not in way {lowest}")
    env.raise_errors()

    # Record when the reader's CompAck reaches the slice
    comp_acks = record_comp_acks(env, 0, READER, (Ack.COMP_ACK,))

    # Send the miss and the read of A the given number of cycles apart
    since = env.cycle
    env.cores[READER].ack_delay = (HOLD, HOLD)
    miss = env.request(0, RS, fourth, delay=1 + max(0, -offset))
    read = env.request(READER, RS, first, delay=1 + max(0, offset))
    await env.until(lambda: read.answered is not None, 1000, "the data response to core 2's read of A")
    env.cores[READER].ack_delay = None
    released = env.cycle + HOLD

    # Drop B with an IoWrite once an eviction that did not wait is over
    await env.until(lambda: miss.accepted is not None, 1000, "the acceptance of the miss")
    send_at = max(miss.accepted, read.accepted) + EVICTION_BOUND
    if env.cycle < send_at:
        await env.cycles(send_at - env.cycle)
    write = env.io.write(leaving, source=1, target=0)
    await env.io.wait(write, limit=HOLD)
    env.log.info("IoWrite of B accepted at %s, outcome %s, dropped %s; core 2's CompAck is due at cycle %d",
                 write.accepted, write.outcome, write.dropped, released)

    # Let the read retire and give a waiting eviction time to run
    await env.until(lambda: comp_acks, HOLD + 200, "core 2's CompAck reaching the slice")
    await env.cycles(EVICTION_BOUND + AFTERMATH)
    await env.wait(miss, limit=2000)
    await settle(env)

    # Collect the invalidations of A, B and C since the miss
    cleared = sorted((event for line in own for event in env.commit_log.get(line, [])
                      if event.cycle >= since and not event.line_valid and event.set == set_index),
                     key=lambda event: event.cycle)
    gone = [event for event in cleared if event.line_addr == leaving]
    left = gone[0].cycle if gone else None
    evictions = [event for event in cleared if event.opcode != ReqOp.IO_WRITE]
    late = [event for event in cleared if event.line_addr != leaving and left is not None and event.cycle > left]
    no_alloc = [event for event in events(env, 0, EventKind.NO_ALLOC, since) if event.line_addr == fourth]
    names = {first: "A", kept: "C", leaving: "B"}
    if not evictions:
        seen = "no eviction"
    else:
        seen = ", ".join(f"eviction of {names[event.line_addr]} at cycle {event.cycle}"
                         f"{' before' if left is None or event.cycle < left else ' after'} B left"
                         for event in evictions)
    env.log.info("offset %+d: miss accepted at %d, no_alloc %s, EvNoAlloc at %s; read of A accepted at %d (%+d), "
                 "answered at %d, CompAck at %s; B left at %s by %s; invalidations (cycle, line, way, opcode, "
                 "tracker) %s; %s", offset, miss.accepted, miss.no_alloc, [event.cycle for event in no_alloc],
                 read.accepted, read.accepted - miss.accepted, read.answered, comp_acks, left,
                 ReqOp(gone[0].opcode).name if gone else None,
                 [(event.cycle, names[event.line_addr], event.way, ReqOp(event.opcode).name, event.tracker)
                  for event in cleared], seen)

    # Compare with the allocation rules
    env.check(miss.no_alloc, "the miss at the maximum was not answered no_alloc")
    env.check(len(no_alloc) == 1, f"{len(no_alloc)} EvNoAlloc for the miss at the maximum, 1 expected")
    env.check(left is not None and left < comp_acks[0],
              f"B left at cycle {left}, before core 2's CompAck reached the slice at cycle {comp_acks[0]} expected")
    env.check(len(evictions) <= 1, f"{len(evictions)} evictions for one miss at the maximum")
    invalidated = ", ".join(f"{names[event.line_addr]} at cycle {event.cycle} in way {event.way}" for event in late)
    env.check(not late, f"partition 0 was below its maximum from cycle {left}, yet EvCommits invalidated {invalidated}")
    await check_counters(env, "after the read retired")
    await env.finish()


@cocotb.test()
@cocotb.parametrize(offset=OFFSETS)
async def core_read_beside_miss(dut, offset):
    """Core 1 reads the lowest way's line with ReadShared, offset cycles after the miss.

    The request channel of a slice takes one request per cycle, so at offset 0 the read
    transfers in the cycle after the miss.
    """
    await read_beside_miss(dut, 821 + offset, f"evict_core_read_{offset}", offset, io=False)


@cocotb.test()
@cocotb.parametrize(offset=OFFSETS)
async def io_read_beside_miss(dut, offset):
    """Partition 1 reads the lowest way's line with an IoRead, offset cycles after the miss."""
    await read_beside_miss(dut, 841 + offset, f"evict_io_read_{offset}", offset, io=True)


@cocotb.test()
@cocotb.parametrize(offset=STASH_OFFSETS)
async def stash_beside_miss_sweep(dut, offset):
    """Partition 1 stashes the lowest way's line, offset cycles after the miss."""
    await stash_beside_miss(dut, 861 + offset, f"evict_stash_{offset}", offset)


@cocotb.test()
@cocotb.parametrize(offset=STASH_OFFSETS)
async def stash_at_max_sweep(dut, offset):
    """Partition 1 stashes the lowest way's line, offset cycles after the miss, and partition 0 stays at its maximum."""
    await stash_beside_miss(dut, 941 + offset, f"evict_stash_at_max_{offset}", offset, lowered=LOWERED_MAX)


@cocotb.test()
@cocotb.parametrize(offset=BELOW_OFFSETS)
async def below_max_sweep(dut, offset):
    """Core 2 reads the lowest way's line, offset cycles after the miss, while line B leaves."""
    await below_max_behind_read(dut, 901 + offset, f"evict_below_max_{offset}", offset)
