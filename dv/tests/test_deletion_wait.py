"""Deletions waiting behind an I/O write"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from env import WAYS, Ack, CoreOp, EventKind, SnpOp, line_in  # noqa: E402
from kls_model.maintenance import OP_DELETE, RSP_DONE  # noqa: E402
from test_deletion import check_deleted_way_unused, delete, events, place_of, read_map  # noqa: E402
from test_review3 import place_lines, settle, start  # noqa: E402

RU = CoreOp.READ_UNIQUE
SPLIT = [0, 0, 0, 0, 1, 1, 1, 1]
HOLDER = 2

# Cycles for which the ring holds the holder's CompAck. The IoWrite and the deletion
# command need a few hundred of them to be admitted and written.
HOLD = 1000


def record_comp_acks(env, slice_index, core, kinds):
    """Return a list that gathers the cycles in which the core's acknowledgements of the kinds reach the slice."""
    cycles = []
    port = env.ports[slice_index]
    ack_sample = port._on_ack

    def on_ack(sender, ident, kind, data, poison, on_sent):
        if sender == core and kind in kinds:
            cycles.append(env.cycle)
        ack_sample(sender, ident, kind, data, poison, on_sent)

    port._on_ack = on_ack
    return cycles


async def deletion_behind_io_write(dut, seed, name, source, target, configure=None, outcome="memory",
                                   dropped=True, repeat=False, deleted_before=False):
    """Delete the way of a line that a ReadUnique and then an IoWrite of the line hold.

    Core 2 of partition 0 reads line L, which sits in way w of set S, with ReadUnique and
    writes it, and the ring holds its CompAck for HOLD cycles. An IoWrite of L from
    partition ``source`` to partition ``target`` is admitted behind the read, and a
    deletion of (S, w) is written once the IoWrite has its pull. With ``repeat`` a second
    deletion of (S, w) follows, which finds the entry deleted when it runs. When the
    CompAck arrives, the IoWrite takes effect with ``outcome`` and then the deletion runs.
    With ``deleted_before`` the command deletes instead the last way of S, which was
    deleted before L was placed, and must answer DONE with no EvDeleted.
    """
    env = await start(dut, seed, name, core_part=SPLIT, configure=configure, io=True)
    set_index = 740
    line = line_in(0, set_index, 0)
    env.prefill([line])

    # Delete the last way beforehand when asked
    if deleted_before:
        await delete(env, 0, set_index, WAYS - 1)
        await settle(env)

    # Place the line and note its way
    await place_lines(env, [line], cores=[0])
    slice_index, _, way = place_of(env, line)
    env.log.info("line %#x in slice %d set %d way %d", line, slice_index, set_index, way)
    deleted_way = WAYS - 1 if deleted_before else way

    # Record when the holder's CompAck reaches the slice
    comp_acks = record_comp_acks(env, slice_index, HOLDER, (Ack.COMP_ACK, Ack.COMP_ACK_DATA))

    # Read the line for ownership and hold the CompAck
    env.cores[HOLDER].ack_delay = (HOLD, HOLD)
    holder = env.request(HOLDER, RU, line)
    await env.until(lambda: holder.answered is not None, 1000, "the DataUnique at core 2")
    env.cores[HOLDER].ack_delay = None
    released = env.cycle + HOLD
    env.check(env.cores[HOLDER].state(line) == "M", f"core 2 holds the line in {env.cores[HOLDER].state(line)}")

    # Queue the IoWrite behind the read and wait for its admission
    write = env.io.write(line, source=source, target=target)
    await env.until(lambda: write.pulled is not None, 300, "the IoRspPull of the IoWrite")
    env.log.info("IoWrite from partition %d to partition %d admitted at cycle %d on tracker %d", source, target,
                 write.pulled, write.tracker)

    # Delete the way while both wait
    await env.regs.send_maintenance(slice_index, OP_DELETE, set_index, deleted_way)
    sent = env.cycle
    if repeat:
        await env.regs.send_maintenance(slice_index, OP_DELETE, set_index, deleted_way)
    env.log.info("deletion of set %d way %d written at cycle %d%s; the CompAck reaches the slice at cycle %d",
                 set_index, deleted_way, sent, ", and again" if repeat else "", released)
    env.check(env.cycle < released - 100, f"the deletion was written at cycle {env.cycle}, too close to the "
                                          f"release of the CompAck at cycle {released}")
    await env.cycles(50)
    env.check(not events(env, slice_index, EventKind.DELETED, since=sent),
              "the entry was deleted while the ReadUnique held it")
    env.check(write.outcome is None and not write.dropped, f"the IoWrite took effect before the CompAck: {write}")

    # Let the holder retire, then the IoWrite and the deletion
    words = [await env.regs.collect_maintenance(slice_index)]
    answered = env.cycle
    if repeat:
        words.append(await env.regs.collect_maintenance(slice_index))
    await env.io.wait(write, limit=HOLD + 2000)
    await settle(env)

    # Compare what the ports showed with the specification
    deleted = events(env, slice_index, EventKind.DELETED, since=sent)
    drops = [event for event in env.commit_log.get(line, [])
             if event.cycle >= sent and event.tracker == write.tracker and not event.line_valid]
    invalidations = [snoop for snoop in env.snoops(line) if snoop.opcode == SnpOp.INVALIDATE and snoop.cycle >= sent]
    row = await read_map(env, slice_index, set_index)
    env.log.info("CompAck at %s; IoWrite %s, dropped at %s, answered at %d; SnpInvalidate at %s; deletion answered "
                 "%s by cycle %d; EvDeleted at %s; map row %#x", comp_acks, write,
                 [event.cycle for event in drops], write.answered,
                 [(snoop.cycle, snoop.targets) for snoop in invalidations], [f"{word:#018x}" for word in words],
                 answered, [(event.cycle, event.set, event.way, event.tracker) for event in deleted], row & 0xFFFF)
    env.check(all(word & RSP_DONE for word in words), "a deletion was answered without DONE")
    env.check(write.outcome == outcome and write.dropped == dropped,
              f"IoWrite outcome {write.outcome}, dropped {write.dropped}; {outcome}, dropped {dropped} expected")
    env.check(not dropped or (len(drops) == 1 and drops[0].way == way),
              f"EvCommit of the IoWrite invalidating the line: {[(event.cycle, event.way) for event in drops]}, "
              f"one in way {way} expected")
    wanted = [] if deleted_before else [(set_index, way)]
    env.check([(event.set, event.way) for event in deleted] == wanted,
              f"{len(deleted)} EvDeleted since the deletion was written "
              f"({[(event.set, event.way) for event in deleted]}), {wanted} expected")
    env.check(not deleted or deleted[0].cycle < answered,
              "the EvDeleted came after the deletion answered DONE")
    env.check(not deleted or not comp_acks or deleted[0].cycle > comp_acks[0],
              "the entry was deleted before the holder's CompAck reached the slice")
    env.check(not (deleted and drops) or deleted[0].cycle > drops[0].cycle,
              "the entry was deleted before the IoWrite admitted ahead of the deletion took effect")
    expected_row = (1 << deleted_way) if deleted_before else (1 << way)
    env.check(row & 0xFFFF == expected_row, f"map row reads {row & 0xFFFF:#x}, {expected_row:#x} expected")
    env.check(not env.cores[HOLDER].holds(line), "core 2 still holds the line")
    env.check(place_of(env, line) is None, f"the line is still at {place_of(env, line)}")
    await env.until(lambda: env.memory_line(line) == write.data, 1000, "the IoWrite's data reaching memory")

    # Check that the deleted way stays unused
    await check_deleted_way_unused(env, slice_index, set_index, [deleted_way], count=8)
    await env.finish()


@cocotb.test()
async def io_write_without_permission_drops_line(dut):
    """Partition 1 may not stash into partition 0, so its IoWrite drops the line and writes memory."""
    await deletion_behind_io_write(dut, 801, "delete_wait_no_permit", source=1, target=0)


@cocotb.test()
async def io_write_to_other_partition_drops_line(dut):
    """An IoWrite of partition 0 that targets partition 1 without permission drops the line and writes memory."""
    await deletion_behind_io_write(dut, 802, "delete_wait_other_target", source=0, target=1)


@cocotb.test()
async def permitted_io_write_over_quota_drops_line(dut):
    """An IoWrite permitted into partition 1, whose stash quota is 0, drops the line of partition 0 and writes memory."""
    async def configure(env):
        await env.regs.set_partition(0, stash_permit=0b0011)

    await deletion_behind_io_write(dut, 803, "delete_wait_over_quota", source=0, target=1, configure=configure)


@cocotb.test()
async def io_write_in_place_keeps_line(dut):
    """A permitted IoWrite into partition 0 updates the line in its way, and the deletion writes it to memory."""
    async def configure(env):
        await env.regs.set_partition(0, stash_quota=1)

    await deletion_behind_io_write(dut, 804, "delete_wait_in_place", source=0, target=0, configure=configure,
                                   outcome="stash", dropped=False)


@cocotb.test()
async def second_deletion_behind_io_write(dut):
    """A second deletion of the waiting entry finds it deleted: two DONE answers and one EvDeleted."""
    await deletion_behind_io_write(dut, 805, "delete_wait_twice", source=1, target=0, repeat=True)


@cocotb.test()
async def deletion_of_deleted_entry_beside_io_write(dut):
    """A deletion of a way deleted before the line was placed answers DONE with no EvDeleted."""
    await deletion_behind_io_write(dut, 806, "delete_wait_deleted_before", source=1, target=0, deleted_before=True)
