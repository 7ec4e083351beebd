"""Deletions behind a busy maintenance tracker"""

import sys
from collections import Counter
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from env import Ack, CoreOp, Err, EventKind, line_in  # noqa: E402
from env.inject import flip_tag  # noqa: E402
from env.streams import Stream, prepare_shared  # noqa: E402
from kls_model.maintenance import OP_DELETE  # noqa: E402
from test_deletion import (check_deleted_way_unused, check_suspects, events, hit_for_tag_error, idle,  # noqa: E402
                           inject, model, place_of, settle, start, suspect_entries, wait_error)
from test_review3 import error_log, errors_at, place_lines  # noqa: E402

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
WB = CoreOp.WRITE_BACK
EV = CoreOp.EVICT
SPLIT = [0, 0, 0, 0, 1, 1, 1, 1]

# Four suspect-table deletions fill the maintenance unit's queue of internal requests
QUEUE_FILL = 4


def deleted_places(env, slice_index, since=0):
    return Counter((event.set, event.way) for event in events(env, slice_index, EventKind.DELETED, since))


def check_once(env, counts, places, what):
    """Every place in places has exactly one EvDeleted, and no other place has one."""
    wanted = Counter(places)
    env.log.info("%s: EvDeleted per entry %s", what, dict(sorted(counts.items())))
    for place in sorted(set(counts) | set(wanted)):
        env.check(counts[place] == wanted[place], f"{what}: set {place[0]} way {place[1]} has {counts[place]} "
                                                  f"EvDeleted, {wanted[place]} expected")


async def corrected_errors(env, line, cores):
    """One corrected tag error on the entry of a line per core, each found by that core's hit."""
    slice_index, set_index, way = place_of(env, line)
    for core in cores:
        model(env).expect_error(Err.TAG_CORRECTED)
        await inject(env, flip_tag, slice_index, set_index, way, bits=1)
        await hit_for_tag_error(env, line, core)
    return slice_index, set_index, way


async def wait_deleted(env, slice_index, places, since, limit):
    """Wait for an EvDeleted of every place, and name the ones missing after limit cycles."""
    start_cycle = env.cycle
    missing = list(places)
    while missing and env.cycle - start_cycle <= limit:
        await env.cycles(10)
        counts = deleted_places(env, slice_index, since)
        missing = [place for place in places if not counts[place]]
    env.check(not missing, f"no EvDeleted within {limit} cycles for {len(missing)} of {len(places)} entries: "
                           f"{missing}")
    env.raise_errors()


# Miss whose fill finds a bad way

@cocotb.test()
async def fill_finds_fatal_way_behind_waiting_deletion(dut):
    """A miss that a deletion waits for finds another way of its set uncorrectable with the queue full.

    Partition 1 has only way 3 of set S, where core 4 owns line A modified. Core 5's miss M on
    line B takes way 3 and must back-invalidate A, and the ring holds that SnpInvalidate for
    HOLD cycles. A register deletion of way 3 then waits for M on the maintenance tracker.
    Meanwhile four suspect-table deletions fill the maintenance queue, six entries of other
    sets turn uncorrectable and are read, and the tag of line C in another way of S turns
    uncorrectable, so that M's fill is the first pass to find it. Every request must complete
    within HOLD + 2000 cycles, and every deletion must be reported within 4000 cycles of the
    end of the hold, exactly once.
    """
    hold = 2500
    env = await start(dut, 701, "fill_finds_fatal", core_part=SPLIT, masks={1: 0x08})
    set_index = 680
    line_a, line_b, line_c = (line_in(0, set_index, number) for number in range(3))
    fatal_sets = range(688, 694)
    fatal_lines = [line_in(0, number, 0) for number in fatal_sets]
    readers = [line_in(0, number, 1) for number in fatal_sets]
    suspects = [line_in(0, 696 + number, 0) for number in range(QUEUE_FILL)]
    env.prefill([line_a, line_b, line_c] + fatal_lines + readers + suspects)

    # Place the lines
    await env.run(4, RU, line_a)
    await place_lines(env, [line_c] + fatal_lines + suspects, cores=range(4))
    env.check(place_of(env, line_a) == (0, set_index, 3), f"line A placed at {place_of(env, line_a)}")
    bad_way = place_of(env, line_c)[2]
    fatal_places = [place_of(env, line)[1:] for line in fatal_lines]
    env.log.info("line C in way %d of set %d; entries to break %s", bad_way, set_index, fatal_places)

    # Start M and hold its back-invalidation
    env.delays["snoop"] = (hold, hold)
    miss = env.request(5, RS, line_b)
    await env.until(lambda: env.snoops(line_a), 1000, "the back-invalidation of line A")
    released = env.cycle + hold
    env.delays["snoop"] = (1, 10)
    await env.regs.send_maintenance(0, OP_DELETE, set_index, 3)
    sent = env.cycle
    env.log.info("deletion of way 3 sent at cycle %d; the snoop reaches core 4 at cycle %d", sent, released)

    # Fill the maintenance queue with suspect-table deletions
    suspect_places = []
    for number, line in enumerate(suspects):
        suspect_places.append((await corrected_errors(env, line, cores=(number % 4,) * 3))[1:])
    env.log.info("suspect-table deletions of %s requested by cycle %d", suspect_places, env.cycle)

    # Break the entries of other sets and of line C, and read the other sets
    model(env).expect_error(Err.TAG_FATAL, 256)
    for place in fatal_places:
        await inject(env, flip_tag, 0, *place, bits=2)
    await inject(env, flip_tag, 0, set_index, bad_way, bits=2)
    reads = [env.request(number % 4, RS, line) for number, line in enumerate(readers)]
    await env.wait(reads, limit=hold + 2000)
    await wait_error(env, Err.TAG_FATAL, len(fatal_places))
    env.log.info("%d uncorrectable entries of other sets reported by cycle %d", len(fatal_places), env.cycle)
    env.check(env.cycle < released, f"the queue was filled only at cycle {env.cycle}, after the hold ended")

    # Let M fill and every deletion run
    await env.wait(miss, limit=hold + 2000)
    word = await env.regs.collect_maintenance(0)
    await wait_deleted(env, 0, [(set_index, 3), (set_index, bad_way)] + fatal_places + suspect_places, sent,
                       max(released + 4000 - env.cycle, 0))
    await settle(env)
    fills = [event.cycle for event in env.commit_log.get(line_b, [])
             if event.tracker == miss.tracker and event.line_valid and event.cycle >= sent]
    found = [event.cycle for event in errors_at(env, Err.TAG_FATAL, set_index, bad_way)]
    env.log.info("M answered at %s (%d cycles after its request), fills at %s; line C reported uncorrectable at "
                 "%s; deletion answered %#018x", miss.answered_at_port, miss.answered_at_port - miss.issued,
                 fills, found, word)
    env.check(bool(found) and found[0] >= released,
              f"way {bad_way} of set {set_index} was first reported at {found[:1]}, before M's fill could run")
    env.check(place_of(env, line_b) is None and not env.cores[5].holds(line_b),
              f"line B still at {place_of(env, line_b)} or in core 5 after way 3 was deleted")
    env.check(env.memory_line(line_a) == env.golden.value(line_a), "memory lacks the newest value of line A")
    check_once(env, deleted_places(env, 0, sent),
               [(set_index, 3), (set_index, bad_way)] + fatal_places + suspect_places, "after the hold")

    # Check that no deleted way is allocated again
    await check_deleted_way_unused(env, 0, set_index, [3, bad_way], count=8)
    for number, place in zip(fatal_sets, fatal_places):
        await check_deleted_way_unused(env, 0, number, [place[1]], count=8)
    await env.finish()


# One upset read by back-to-back hits

@cocotb.test()
async def upset_read_on_four_consecutive_cycles(dut):
    """One tag upset read by hits to its set in four consecutive cycles is logged and counted once.

    Two rounds each flip one bit of the same entry and send four hits to its set, which must
    pass the pipeline in four consecutive cycles. Each round must add one ErrTagCorrected to
    the event port and to SLICE_ERR_COUNT, and one count to the suspect entry.
    """
    env = await start(dut, 702, "upset_four_hits")
    set_index = 682
    lines = [line_in(0, set_index, number) for number in range(4)]
    env.prefill(lines)
    await place_lines(env, lines, cores=range(4))
    slice_index, _, way = place_of(env, lines[0])
    env.delays["request"] = (1, 1)
    for port in env.ports:
        port.prefer_ready = 1.0

    for upset in range(2):
        count_before, _ = await error_log(env, slice_index)
        since = env.cycle

        # Flip one bit, then hit the set from four cores at once
        model(env).expect_error(Err.TAG_CORRECTED)
        await inject(env, flip_tag, slice_index, set_index, way, bits=1)
        txns = [env.request(core, RS, lines[core]) for core in range(4)]
        await env.wait(txns)
        for core, line in enumerate(lines):
            await env.run(core, EV, line)
        await settle(env)

        # Compare the reports with one upset
        passes = sorted(event.cycle for txn in txns for event in env.commit_log.get(txn.line, [])
                        if event.tracker == txn.tracker and event.cycle >= since and event.hit)
        reports = errors_at(env, Err.TAG_CORRECTED, set_index, way, since)
        count_after, _ = await error_log(env, slice_index)
        entries = await suspect_entries(env, slice_index)
        env.log.info("upset %d: hits accepted at %s, passed at %s; %d ErrTagCorrected, SLICE_ERR_COUNT %d to %d, "
                     "suspect table %s", upset + 1, sorted(txn.accepted for txn in txns), passes, len(reports),
                     count_before, count_after, entries)
        env.check(len(passes) == 4 and passes[-1] - passes[0] == 3,
                  f"upset {upset + 1}: the four hits passed at cycles {passes}, not in four consecutive cycles")
        env.check(len(reports) == 1, f"upset {upset + 1}: {len(reports)} ErrTagCorrected reports, 1 expected")
        env.check(count_after - count_before == 1,
                  f"upset {upset + 1}: SLICE_ERR_COUNT went from {count_before} to {count_after}")
        env.check(entries == [(set_index, way, upset + 1)],
                  f"upset {upset + 1}: suspect table {entries}, count {upset + 1} on set {set_index} way {way} "
                  "expected")
        await check_suspects(env, slice_index, f"after upset {upset + 1}")
    env.check(not events(env, slice_index, EventKind.DELETED), "two upsets deleted the entry")
    await env.finish()


# Third error late in the window

@cocotb.test()
async def third_error_late_in_window_behind_busy_tracker(dut):
    """A third corrected error just inside the suspect window, while the tracker is busy, deletes the entry.

    The maintenance tracker runs a deletion of a line that core 2 owns, whose SnpInvalidate the
    held snoop channel keeps in the slice. The target entry takes its first two corrected errors,
    then six other entries take three each, so their deletions fill the maintenance queue and
    the target's request must stay in the suspect table. The cache idles until the third error
    of the target lands 200 cycles before the shortest window ends, and then until every window
    has passed. Eight new corrected errors then need table entries. Once the snoop is released,
    the target and the six others must each be deleted exactly once within 4000 cycles, each
    with one ErrSuspectDelete. It runs on the harness with the short suspect tick, whose window
    the model takes from the build.
    """
    env = await start(dut, 703, "late_third_error")
    owned = line_in(0, 720, 0)
    target = line_in(0, 721, 0)
    fillers = [line_in(0, 722 + number, 0) for number in range(QUEUE_FILL + 2)]
    fresh = [line_in(0, 730 + number, 0) for number in range(8)]
    env.prefill([owned, target] + fillers + fresh)
    await place_lines(env, [target] + fillers + fresh, cores=(0, 1, 3))
    await env.run(2, RU, owned)
    await settle(env)
    owner_place = place_of(env, owned)
    target_place = place_of(env, target)[1:]

    # Keep the maintenance tracker on the owned line behind the held snoop channel
    port = env.ports[0]
    port.ready_probability["snp"] = 0.0
    await env.regs.send_maintenance(0, OP_DELETE, *owner_place[1:])
    await env.cycles(50)
    since = env.cycle
    env.log.info("deletion of %s waits for its snoop at cycle %d", owner_place, env.cycle)

    # Give the target its first two errors, then fill the queue
    await corrected_errors(env, target, cores=(0,))
    await env.until(lambda: errors_at(env, Err.TAG_CORRECTED, *target_place), 200, "the target's first report")
    first = errors_at(env, Err.TAG_CORRECTED, *target_place)[0].cycle
    await corrected_errors(env, target, cores=(1,))
    filler_places = []
    for number, line in enumerate(fillers):
        filler_places.append((await corrected_errors(env, line, cores=(number % 2, 3, 0)))[1:])
    await settle(env)
    env.log.info("first error of the target %s at cycle %d; fillers %s requested by cycle %d", target_place,
                 first, filler_places, env.cycle)

    # Land the third error in the last cycles of the window
    suspect = model(env).maint.slices[0].suspect
    window_min, window_max = suspect.window_min, suspect.window_max
    env.check(first + window_min - 200 > env.cycle, f"the queue was filled only at cycle {env.cycle}, too late for a "
                                                    f"window of {window_min} cycles from cycle {first}")
    await idle(env, first + window_min - 200 - env.cycle)
    await corrected_errors(env, target, cores=(3,))
    await env.until(lambda: len(errors_at(env, Err.TAG_CORRECTED, *target_place)) >= 3, 200,
                    "the target's third report")
    third = errors_at(env, Err.TAG_CORRECTED, *target_place)[-1].cycle
    env.log.info("third error of the target at cycle %d, %d cycles after its first, %d before the window's end",
                 third, third - first, first + window_min - third)
    env.check(third - first < window_min, f"the third error came {third - first} cycles after the first, outside "
                                          "the window")
    await settle(env)
    env.log.info("suspect table after the third error: %s", await suspect_entries(env, 0))

    # Pass every window while the tracker stays busy, then ask for table entries
    await idle(env, first + window_max + 2000 - env.cycle)
    env.log.info("suspect table after every window: %s", await suspect_entries(env, 0))
    for number, line in enumerate(fresh):
        model(env).expect_error(Err.TAG_CORRECTED)
        await inject(env, flip_tag, *place_of(env, line), bits=1)
        await hit_for_tag_error(env, line, (0, 1, 3)[number % 3])
    await settle(env)
    env.check(not deleted_places(env, 0, since), "an entry was deleted while the maintenance tracker was busy")

    # Release the snoop and let every deletion run
    port.ready_probability["snp"] = 1.0
    released = env.cycle
    word = await env.regs.collect_maintenance(0)
    env.log.info("deletion of the owned line answered %#018x at cycle %d", word, env.cycle)
    wanted = [owner_place[1:], target_place] + filler_places
    await wait_deleted(env, 0, wanted, since, 4000)
    await env.until(lambda: len(env.errors_seen(Err.SUSPECT_DELETE)) >= len(wanted) - 1, 200,
                    "ErrSuspectDelete of every suspect-table deletion")
    await settle(env)
    await env.cycles(100)
    env.log.info("every deletion reported by cycle %d, %d cycles after the release", env.cycle, env.cycle - released)
    check_once(env, deleted_places(env, 0, since), wanted, "after the release")
    for place in [target_place] + filler_places:
        reports = errors_at(env, Err.SUSPECT_DELETE, *place, since)
        env.check(len(reports) == 1, f"{len(reports)} ErrSuspectDelete for set {place[0]} way {place[1]}, 1 expected")
    await check_suspects(env, 0, "after the deletions")
    await check_deleted_way_unused(env, 0, target_place[0], [target_place[1]], count=8)
    await env.finish()


# Deletion lookup of a held way

async def deletion_of_held_way(dut, seed, name, writeback):
    """Delete the way of a line that core 7's tracker holds, beside a stream of hits to other sets."""
    hold = 2500
    window = 1000
    env = await start(dut, seed, name)
    set_index = 684
    line = line_in(0, set_index, 0)
    hot = [line_in(0, number, 0) for number in range(0, 1024, 16) if number != set_index]
    env.prefill([line] + hot)
    await prepare_shared(env, hot)

    # Leave the line dirty in the slice or modified in core 7
    await env.run(6, RU, line)
    await env.run(6, WB, line)
    if writeback:
        await env.run(7, RU, line)
    await settle(env)
    slice_index, _, way = place_of(env, line)

    # Measure hits to other sets without the deletion
    env.delays.update({"request": (1, 1), "ack": (1, 1), "data": (1, 1), "rsp": (1, 1)})
    for port in env.ports:
        port.prefer_ready = 1.0
    stream = Stream(env, cores=range(4), outstanding=16, lines=hot)
    stream.start()
    await env.cycles(200)
    accepted = env.ports[0].accepted_count()
    await env.cycles(window)
    baseline = env.ports[0].accepted_count() - accepted

    # Record when the holder's last message reaches the slice
    retired = []
    port = env.ports[0]
    ack_sample, data_sample = port._on_ack, port._on_write_data

    def on_ack(core, ident, kind, data, poison, on_sent):
        if core == 7 and kind in (Ack.COMP_ACK, Ack.COMP_ACK_DATA):
            retired.append(env.cycle)
        ack_sample(core, ident, kind, data, poison, on_sent)

    def on_write_data(item):
        if item[2] == 7:
            retired.append(env.cycle)
        data_sample(item)

    port._on_ack, port._on_write_data = on_ack, on_write_data

    # Start the holder with its CompAck or pulled data held in the ring
    env.cores[7].ack_delay = (hold, hold)
    holder = env.request(7, WB if writeback else RU, line)
    if writeback:
        await env.until(lambda: holder.pulled, 1000, "the pull of the WriteBack")
    else:
        await env.until(lambda: holder.answered is not None, 1000, "the DataUnique at core 7")
    env.cores[7].ack_delay = None
    started = env.cycle
    await env.regs.send_maintenance(slice_index, OP_DELETE, set_index, way)
    sent = env.cycle
    env.log.info("%s of core 7 holds way %d of set %d from cycle %d; deletion sent at cycle %d",
                 holder.op.name, way, set_index, started, sent)

    # Measure hits to other sets while the deletion waits
    await env.cycles(100)
    accepted = env.ports[0].accepted_count()
    await env.cycles(window)
    waiting = env.ports[0].accepted_count() - accepted
    env.check(not events(env, slice_index, EventKind.DELETED, since=sent),
              "the entry was deleted while another tracker held it")
    stream.stop()

    # Let the holder retire and the deletion run
    await env.wait(holder, limit=hold + 1000)
    word = await env.regs.collect_maintenance(slice_index)
    await settle(env)
    deleted = events(env, slice_index, EventKind.DELETED, since=sent)
    env.log.info("FIGURE hits accepted in %d cycles: %d before the deletion, %d while it waits", window, baseline,
                 waiting)
    commits = [(event.cycle, event.tracker, event.hit, event.line_valid) for event in env.commit_log.get(line, [])
               if event.cycle >= sent]
    env.log.info("deletion answered %#018x; holder's last message at %s; EvDeleted at %s; EvCommit of the line "
                 "(cycle, tracker, hit, valid) %s", word, retired, [event.cycle for event in deleted], commits)
    check_once(env, Counter((event.set, event.way) for event in deleted), [(set_index, way)], "after the holder")
    env.check(bool(retired) and bool(deleted) and deleted[0].cycle > retired[-1],
              "the entry was deleted before its holder's last message reached the slice")
    env.check(not env.cores[7].holds(line), "core 7 still holds the line of the deleted entry")
    env.check(place_of(env, line) is None, f"the line is still at {place_of(env, line)}")
    await env.until(lambda: env.memory_line(line) == env.golden.value(line), 1000,
                    "the newest value of the line reaching memory")
    env.check(baseline >= window - 10, f"only {baseline} hits accepted in {window} cycles without a deletion")
    env.check(waiting >= baseline - 10, f"{waiting} hits accepted in {window} cycles while the deletion waits, "
                                        f"{baseline} without it")
    await check_deleted_way_unused(env, slice_index, set_index, [way], count=8)
    await env.finish(sweep=False)


@cocotb.test()
async def deletion_waits_for_comp_ack(dut):
    """The deleted way's line is held by a ReadUnique whose CompAck the ring holds 2500 cycles."""
    await deletion_of_held_way(dut, 704, "delete_held_comp_ack", writeback=False)


@cocotb.test()
async def deletion_waits_for_pulled_data(dut):
    """The deleted way's line is held by a WriteBack whose pulled data the ring holds 2500 cycles."""
    await deletion_of_held_way(dut, 705, "delete_held_pull", writeback=True)
