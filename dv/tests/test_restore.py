"""Restore of a deleted entry with a tag upset"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from env import CoreOp, Err, EventKind, line_in  # noqa: E402
from env.inject import flip_tag  # noqa: E402
from test_deletion import (delete, events, inject, place_of, read_map, read_tag, restore, settle,  # noqa: E402
                           start)

RS = CoreOp.READ_SHARED
EV = CoreOp.EVICT
SPLIT = [0, 0, 0, 0, 1, 1, 1, 1]
WAY = 2


async def restore_after_upset(dut, seed, name, bits):
    """Delete (S, w), flip stored bits of its tag entry, restore it and use set S again.

    Partition 1 may allocate only in way w and partition 0 everywhere else. A line of
    partition 1 is placed in way w and the entry is deleted. ``bits`` stored bits of the
    entry are flipped and the entry is restored, which must write it invalid with good
    check bits. Reads of partition 0 then pass over set S, and a miss of partition 1 must
    allocate way w. No tag error and no EvDeleted may follow the restore.
    """
    others = 0xFF & ~(1 << WAY)
    env = await start(dut, seed, name, core_part=SPLIT, masks={0: others, 1: 1 << WAY})
    set_index = 750
    first, passing, later = (line_in(0, set_index, number) for number in range(3))
    env.prefill([first, passing, later])

    # Place a line in way w and delete the entry
    await env.run(4, RS, first)
    await env.run(4, EV, first)
    await settle(env)
    env.check(place_of(env, first) == (0, set_index, WAY), f"first line placed at {place_of(env, first)}")
    env.raise_errors()
    await delete(env, 0, set_index, WAY)
    await settle(env)
    env.check(len(events(env, 0, EventKind.DELETED)) == 1, "no EvDeleted for the deletion")

    # Flip the deleted entry and restore it
    await inject(env, flip_tag, 0, set_index, WAY, bits=bits)
    since = env.cycle
    await restore(env, 0, set_index, WAY)
    row = await read_map(env, 0, set_index)
    env.check(row & 0xFFFF == 0, f"map row reads {row & 0xFFFF:#x} after the restore")

    # Pass over the set from partition 0, then allocate way w from partition 1
    await env.run(0, RS, passing)
    await env.run(0, EV, passing)
    await env.run(1, RS, passing)
    miss = await env.run(5, RS, later)
    await settle(env)

    # Compare the event port with an entry written good by the restore
    fatal = [event for event in env.errors_seen(Err.TAG_FATAL) if event.cycle >= since]
    corrected = [event for event in env.errors_seen(Err.TAG_CORRECTED) if event.cycle >= since]
    deleted = events(env, 0, EventKind.DELETED, since=since)
    env.log.info("after the restore: ErrTagFatal at %s, ErrTagCorrected at %s, EvDeleted at %s; miss of partition 1 "
                 "no_alloc %s, line at %s", [(event.cycle, event.err_set, event.err_way) for event in fatal],
                 [(event.cycle, event.err_set, event.err_way) for event in corrected],
                 [(event.cycle, event.set, event.way) for event in deleted], miss.no_alloc, place_of(env, later))
    env.check(not fatal, f"{len(fatal)} ErrTagFatal after the restore")
    env.check(not corrected, f"{len(corrected)} ErrTagCorrected after the restore")
    env.check(not deleted, f"{len(deleted)} EvDeleted after the restore")
    env.check(not miss.no_alloc and place_of(env, later) == (0, set_index, WAY),
              f"the miss of partition 1 was answered no_alloc {miss.no_alloc} and placed at {place_of(env, later)}, "
              f"way {WAY} expected")
    tag = await read_tag(env, 0, set_index, WAY)
    env.check(not tag["uncorrectable"] and not tag["deleted"], f"tag read of the restored entry: {tag}")
    await env.finish()


@cocotb.test()
async def restore_after_double_upset(dut):
    """Two flipped bits in the deleted entry: no ErrTagFatal after the restore."""
    await restore_after_upset(dut, 811, "restore_double_upset", bits=2)


@cocotb.test()
async def restore_after_single_upset(dut):
    """One flipped bit in the deleted entry: no ErrTagCorrected after the restore."""
    await restore_after_upset(dut, 812, "restore_single_upset", bits=1)
