# I/O requests and stashing

import pytest

from kls_model import (Ack, CoreOp, DataResp, DirMode, Err, IoOp, IoRsp, ReqOp, SnpOp, Violation,
                       beats_of, encode)
from model_bench import Bench, pattern

LINE = 0x1234
SAME_SET = 0x1634
WRITE = ReqOp.IO_WRITE
PULL = IoRsp.IO_RSP_PULL
COMP = IoRsp.IO_RSP_COMP


def flagged(check, action, *args, **kwargs):
    with pytest.raises(Violation) as caught:
        action(*args, **kwargs)
    assert caught.value.check == check, str(caught.value)
    print(f"flagged as expected: {caught.value}")
    return caught.value


def started(**settings):
    bench = Bench(stash_served=True)
    bench.init()
    for part, fields in settings.items():
        bench.model.set_partition(int(part[1:]), **fields)
    bench.model.config_settled()
    return bench


def permit(bench, source, targets):
    bench.model.set_stash_permit(source, targets)
    bench.model.config_settled()


def io_write(bench, txn, line, value, source=0, target=0, target_core=None, tracker=None):
    """An IoWrite up to its last write data beat."""
    bench.io_req(txn, IoOp.IO_WRITE, line, source=source, target=target, target_core=target_core)
    bench.io_rsp(txn, txn if tracker is None else tracker, PULL)
    bench.io_wdata(txn if tracker is None else tracker, value)


def stash_commit(bench, line, way, tracker, target, alloc=0, source=None):
    bench.commit(line, way, tracker=tracker, part=target, req_part=source if source is not None
                 else target, stash=1, dirty=1, alloc=alloc, opcode=WRITE)


def owned_by(bench, core, part, line=LINE, way=3, tracker=20, txn=1):
    """A core of the partition reads the line from memory and owns it."""
    bench.req(core, txn, CoreOp.READ_SHARED, line, part=part)
    bench.commit(line, way, tracker=tracker, mode=DirMode.OWNER, payload=core, part=part, alloc=1)
    bench.ar(tracker, line)
    bench.r(tracker, line)
    bench.data(core, txn, tracker, DataResp.DATA_EXCLUSIVE, line)
    bench.compack(tracker, core)


# Stash by allocation and the counters

def test_permitted_stash_allocates():
    bench = started(p1={"stash_quota": 2})
    permit(bench, 0, 0b0011)
    new = pattern(LINE, 7)
    io_write(bench, 1, LINE, new, source=0, target=1)
    stash_commit(bench, LINE, 4, tracker=1, target=1, source=0)
    bench.io_rsp(1, 1, COMP)
    assert bench.model.stashes(0, 1) == 1
    assert bench.model.stash_memory(0, 1) == 0
    assert bench.model.occupancy(0, 1) == 1
    assert bench.model.golden.current(LINE) == (new, 0)
    assert bench.model.entry(0, LINE & 0x3FF, 4).stash
    assert bench.model.finish() == []


def test_core_read_of_stashed_line_clears_its_bit():
    bench = started(p1={"stash_quota": 1})
    permit(bench, 1, 0b0010)
    new = pattern(LINE, 3)
    io_write(bench, 1, LINE, new, source=1, target=1)
    stash_commit(bench, LINE, 0, tracker=1, target=1)
    bench.io_rsp(1, 1, COMP)
    bench.req(2, 5, CoreOp.READ_SHARED, LINE, part=1)
    bench.commit(LINE, 0, tracker=9, mode=DirMode.OWNER, payload=2, part=1, dirty=1, hit=1,
                 opcode=ReqOp.READ_SHARED)
    bench.data(2, 5, 9, DataResp.DATA_EXCLUSIVE, LINE, data=new)
    bench.compack(9, 2)
    assert not bench.model.entry(0, LINE & 0x3FF, 0).stash
    assert bench.model.finish() == []


def test_core_read_keeping_the_stash_bit_is_flagged():
    bench = started(p1={"stash_quota": 1})
    permit(bench, 1, 0b0010)
    io_write(bench, 1, LINE, pattern(LINE, 3), source=1, target=1)
    stash_commit(bench, LINE, 0, tracker=1, target=1)
    bench.io_rsp(1, 1, COMP)
    bench.req(2, 5, CoreOp.READ_SHARED, LINE, part=1)
    flagged("outcome", bench.commit, LINE, 0, tracker=9, mode=DirMode.OWNER, payload=2, part=1,
            dirty=1, hit=1, stash=1, opcode=ReqOp.READ_SHARED)


def test_stash_without_permission_is_flagged():
    bench = started(p1={"stash_quota": 2})
    io_write(bench, 1, LINE, pattern(LINE, 1), source=0, target=1)
    flagged("outcome", stash_commit, bench, LINE, 4, tracker=1, target=1, source=0)


# Memory outcome

def test_denied_stash_goes_to_memory():
    bench = started(p1={"stash_quota": 2})
    new = pattern(LINE, 2)
    io_write(bench, 1, LINE, new, source=0, target=1)
    bench.no_alloc(LINE, 1, WRITE, 0, line_part=1)
    bench.write_line(1, LINE, new)
    bench.io_rsp(1, 1, COMP)
    assert bench.model.stash_memory(0, 1) == 1
    assert bench.model.stashes(0, 1) == 0
    assert bench.model.finish() == []


def test_memory_outcome_beside_a_free_way_is_flagged():
    bench = started(p1={"stash_quota": 1})
    permit(bench, 0, 0b0011)
    io_write(bench, 1, LINE, pattern(LINE, 2), source=0, target=1)
    flagged("outcome", bench.no_alloc, LINE, 1, WRITE, 0, line_part=1)


def test_over_quota_stash_goes_to_memory():
    bench = started(p0={"stash_quota": 1})
    io_write(bench, 1, LINE, pattern(LINE, 1))
    stash_commit(bench, LINE, 0, tracker=1, target=0)
    bench.io_rsp(1, 1, COMP)
    second = pattern(SAME_SET, 1)
    io_write(bench, 2, SAME_SET, second)
    bench.no_alloc(SAME_SET, 2, WRITE, 0)
    bench.write_line(2, SAME_SET, second)
    bench.io_rsp(2, 2, COMP)
    assert bench.model.stashes(0, 0) == 1
    assert bench.model.stash_memory(0, 0) == 1
    assert bench.model.finish() == []


def test_stash_over_quota_is_flagged():
    bench = started(p0={"stash_quota": 1})
    io_write(bench, 1, LINE, pattern(LINE, 1))
    stash_commit(bench, LINE, 0, tracker=1, target=0)
    io_write(bench, 2, SAME_SET, pattern(SAME_SET, 1))
    flagged("occupancy", stash_commit, bench, SAME_SET, 1, tracker=2, target=0)


def test_quota_zero_by_default():
    bench = started()
    io_write(bench, 1, LINE, pattern(LINE, 1))
    flagged("occupancy", stash_commit, bench, LINE, 0, tracker=1, target=0)


# In-place update and drop

def test_in_place_update_invalidates_the_owner():
    bench = started(p1={"stash_quota": 1})
    owned_by(bench, 5, 1)
    new = pattern(LINE, 4)
    io_write(bench, 2, LINE, new, source=1, target=1, tracker=30)
    bench.snoop(30, [5], LINE, SnpOp.SNP_INVALIDATE)
    bench.model.check_holders(LINE, {5: "E"})
    bench.acks(30, [5])
    stash_commit(bench, LINE, 3, tracker=30, target=1)
    bench.io_rsp(2, 30, COMP)
    assert bench.model.stashes(0, 1) == 1
    assert bench.model.occupancy(0, 1) == 1
    assert bench.model.finish() == []


def test_drop_of_an_updatable_line_is_flagged():
    bench = started(p1={"stash_quota": 1})
    owned_by(bench, 5, 1)
    io_write(bench, 2, LINE, pattern(LINE, 4), source=1, target=1, tracker=30)
    bench.snoop(30, [5], LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(30, [5])
    flagged("outcome", bench.commit, LINE, 3, tracker=30, valid=0, opcode=WRITE, part=1)


def test_line_of_another_partition_is_dropped_and_allocated():
    bench = started(p1={"stash_quota": 1, "way_mask": 0xF0}, p0={"way_mask": 0x0F})
    permit(bench, 0, 0b0011)
    owned_by(bench, 0, 0)
    bench.model.store(LINE, pattern(LINE, 8))
    new = pattern(LINE, 9)
    io_write(bench, 2, LINE, new, source=0, target=1, tracker=30)
    bench.snoop(30, [0], LINE, SnpOp.SNP_INVALIDATE)
    bench.ack(30, 0, Ack.ACK_DATA, pattern(LINE, 8))
    bench.commit(LINE, 3, tracker=30, valid=0, opcode=WRITE, req_part=0)
    assert bench.model.occupancy(0, 0) == 0
    stash_commit(bench, LINE, 5, tracker=30, target=1, source=0)
    bench.io_rsp(2, 30, COMP)
    assert bench.model.occupancy(0, 1) == 1
    assert bench.model.stashes(0, 1) == 1
    assert bench.model.golden.current(LINE) == (new, 0)
    assert bench.model.finish() == []


def test_in_place_update_of_another_partition_is_flagged():
    bench = started(p1={"stash_quota": 1})
    permit(bench, 0, 0b0011)
    owned_by(bench, 0, 0)
    io_write(bench, 2, LINE, pattern(LINE, 9), source=0, target=1, tracker=30)
    bench.snoop(30, [0], LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(30, [0])
    flagged("occupancy", bench.commit, LINE, 3, tracker=30, part=1, req_part=0, stash=1, dirty=1,
            opcode=WRITE)


# Stash hints

def stashed_with_hint(bench, target_core):
    io_write(bench, 1, LINE, pattern(LINE, 1), target_core=target_core)
    stash_commit(bench, LINE, 0, tracker=1, target=0)


def test_stash_hint_to_the_target_core():
    bench = started(p0={"stash_quota": 1})
    stashed_with_hint(bench, 6)
    bench.io_rsp(1, 1, COMP)
    bench.snoop(1, [6], LINE, SnpOp.STASH_HINT)
    bench.ack(1, 6, Ack.ACK_NO_DATA)
    assert bench.model.finish() == []


def test_stash_hint_to_another_core_is_flagged():
    bench = started(p0={"stash_quota": 1})
    stashed_with_hint(bench, 6)
    flagged("snoop", bench.snoop, 1, [5], LINE, SnpOp.STASH_HINT)


def test_stash_hint_without_target_is_flagged():
    bench = started(p0={"stash_quota": 1})
    stashed_with_hint(bench, None)
    flagged("snoop", bench.snoop, 1, [6], LINE, SnpOp.STASH_HINT)


def test_missing_stash_hint_is_flagged():
    bench = started(p0={"stash_quota": 1})
    stashed_with_hint(bench, 6)
    bench.io_rsp(1, 1, COMP)
    flagged("quiescence", bench.model.finish)


def test_stash_hint_after_memory_outcome_is_flagged():
    bench = started()
    io_write(bench, 1, LINE, pattern(LINE, 1), target_core=2)
    bench.no_alloc(LINE, 1, WRITE, 0)
    flagged("snoop", bench.snoop, 1, [2], LINE, SnpOp.STASH_HINT)


# IoRead

def test_io_read_of_an_owned_dirty_line():
    bench = started()
    owned_by(bench, 2, 0)
    dirty = pattern(LINE, 5)
    bench.model.store(LINE, dirty)
    bench.io_req(7, IoOp.IO_READ, LINE)
    bench.snoop(11, [2], LINE, SnpOp.SNP_SHARED)
    bench.ack(11, 2, Ack.ACK_DATA, dirty)
    bench.commit(LINE, 3, tracker=11, mode=DirMode.OWNER, payload=2, dirty=1, opcode=ReqOp.IO_READ)
    bench.io_read_data(7, 11, dirty)
    assert bench.model.dir_state(LINE).payload == 2
    assert bench.model.finish() == []


def test_io_read_of_stale_data_is_flagged():
    bench = started()
    owned_by(bench, 2, 0)
    bench.model.store(LINE, pattern(LINE, 5))
    bench.io_req(7, IoOp.IO_READ, LINE)
    bench.snoop(11, [2], LINE, SnpOp.SNP_SHARED)
    bench.ack(11, 2, Ack.ACK_DATA, pattern(LINE, 5))
    flagged("golden", bench.io_read_data, 7, 11, pattern(LINE, 0))


def test_io_read_that_drops_the_owner_is_flagged():
    bench = started()
    owned_by(bench, 2, 0)
    bench.io_req(7, IoOp.IO_READ, LINE)
    bench.snoop(11, [2], LINE, SnpOp.SNP_SHARED)
    bench.acks(11, [2])
    flagged("outcome", bench.commit, LINE, 3, tracker=11, mode=DirMode.NONE, opcode=ReqOp.IO_READ)


def test_io_read_beats_out_of_order_are_flagged():
    bench = started()
    bench.io_req(7, IoOp.IO_READ, LINE)
    flagged("protocol", bench.io_rsp, 7, 11, IoRsp.IO_RSP_DATA, beat=1,
            data=beats_of(pattern(LINE))[1])


def test_io_read_beats_interleaved_are_flagged():
    bench = started()
    bench.io_req(7, IoOp.IO_READ, LINE)
    bench.io_req(8, IoOp.IO_WRITE, SAME_SET)
    bench.io_rsp(7, 11, IoRsp.IO_RSP_DATA, beat=0, data=beats_of(pattern(LINE))[0])
    flagged("protocol", bench.io_rsp, 8, 12, PULL)


# Malformed input and response order

def test_malformed_io_input_is_expected_in_the_log():
    bench = started()
    bench.io_req(1, 2, LINE)
    bench.io_req(2, 3, LINE)
    bench.io_wdata(9, pattern(LINE))
    for _ in range(2):
        bench.error(Err.BAD_OPCODE)
    for _ in range(4):
        bench.error(Err.BAD_WRITE_DATA)
    assert bench.model.finish() == []


def test_misplaced_write_beat_is_poisoned_and_logged():
    bench = started(p0={"stash_quota": 1})
    bench.io_req(1, IoOp.IO_WRITE, LINE)
    bench.io_rsp(1, 1, PULL)
    value = pattern(LINE, 6)
    for position, part in enumerate(beats_of(value)):
        field = 2 if position == 1 else position
        bench.model.io_wdata(0, encode("io_wdata", {"last": int(position == 3), "data": part, "beat": field,
                                                    "tracker": 1}, bench.build))
    stash_commit(bench, LINE, 0, tracker=1, target=0)
    bench.io_rsp(1, 1, COMP)
    assert bench.model.golden.current(LINE) == (value, 0b0010)
    bench.error(Err.BAD_WRITE_DATA)
    assert bench.model.finish() == []


def test_write_data_error_without_cause_is_flagged():
    bench = started()
    flagged("error-log", bench.error, Err.BAD_WRITE_DATA)


def test_comp_before_the_outcome_is_flagged():
    bench = started()
    io_write(bench, 1, LINE, pattern(LINE, 1))
    flagged("outcome", bench.io_rsp, 1, 1, COMP)


def test_no_alloc_for_io_read_is_flagged():
    bench = started()
    bench.io_req(7, IoOp.IO_READ, LINE)
    flagged("outcome", bench.no_alloc, LINE, 11, ReqOp.IO_READ, 0)


# Ways held by stashes in flight

def test_stash_in_flight_holds_the_last_way():
    bench = started(p0={"stash_quota": 2, "way_mask": 0x01})
    bench.req(0, 1, CoreOp.READ_SHARED, SAME_SET)
    io_write(bench, 1, LINE, pattern(LINE, 1))
    bench.ar(4, SAME_SET)
    bench.r(4, SAME_SET)
    bench.data(0, 1, 4, DataResp.DATA_SHARED, SAME_SET, no_alloc=1)
    bench.compack(4, 0)
    stash_commit(bench, LINE, 0, tracker=1, target=0)
    bench.io_rsp(1, 1, COMP)
    assert bench.model.finish() == []


def test_line_wanted_by_a_stash_and_a_core_read_may_take_either_way():
    bench = started(p0={"stash_quota": 1, "way_mask": 0x01}, p1={"stash_quota": 1, "way_mask": 0x01},
                    p2={"way_mask": 0xFE})
    permit(bench, 0, 0b0011)
    io_write(bench, 1, SAME_SET, pattern(SAME_SET, 1), source=0, target=0)
    bench.req(4, 5, CoreOp.READ_SHARED, SAME_SET, part=2)
    new = pattern(LINE, 2)
    io_write(bench, 2, LINE, new, source=0, target=1)
    bench.no_alloc(LINE, 2, WRITE, 0, line_part=1)
    bench.write_line(2, LINE, new)
    bench.io_rsp(2, 2, COMP)
    stash_commit(bench, SAME_SET, 0, tracker=1, target=0)
    bench.io_rsp(1, 1, COMP)
    bench.commit(SAME_SET, 0, tracker=9, mode=DirMode.OWNER, payload=4, part=0, req_part=2, dirty=1,
                 hit=1, opcode=ReqOp.READ_SHARED)
    bench.data(4, 5, 9, DataResp.DATA_EXCLUSIVE, SAME_SET)
    bench.compack(9, 4)
    assert bench.model.stash_memory(0, 1) == 1
    assert bench.model.finish() == []


def test_core_read_outside_the_mask_leaves_the_way_free():
    bench = started(p0={"stash_quota": 1, "way_mask": 0x01}, p1={"stash_quota": 1, "way_mask": 0x01},
                    p2={"way_mask": 0xFE})
    permit(bench, 0, 0b0011)
    bench.req(4, 5, CoreOp.READ_SHARED, SAME_SET, part=2)
    io_write(bench, 2, LINE, pattern(LINE, 2), source=0, target=1)
    flagged("outcome", bench.no_alloc, LINE, 2, WRITE, 0, line_part=1)


def test_io_read_keeps_the_stash_bit():
    bench = started(p0={"stash_quota": 1})
    value = pattern(LINE, 2)
    io_write(bench, 1, LINE, value)
    stash_commit(bench, LINE, 0, tracker=1, target=0)
    bench.io_rsp(1, 1, COMP)
    bench.io_req(2, IoOp.IO_READ, LINE)
    flagged("outcome", bench.commit, LINE, 0, tracker=3, dirty=1, opcode=ReqOp.IO_READ)


def test_stash_in_flight_counts_against_the_quota():
    bench = started(p0={"stash_quota": 1})
    io_write(bench, 1, LINE, pattern(LINE, 1))
    second = pattern(SAME_SET, 1)
    io_write(bench, 2, SAME_SET, second)
    bench.no_alloc(SAME_SET, 2, WRITE, 0)
    bench.write_line(2, SAME_SET, second)
    bench.io_rsp(2, 2, COMP)
    stash_commit(bench, LINE, 0, tracker=1, target=0)
    bench.io_rsp(1, 1, COMP)
    assert bench.model.finish() == []


def test_txn_id_reused_while_the_hint_is_open():
    bench = started(p0={"stash_quota": 2})
    stashed_with_hint(bench, 6)
    bench.io_rsp(1, 1, COMP)
    bench.io_req(1, IoOp.IO_READ, SAME_SET)
    bench.snoop(1, [6], LINE, SnpOp.STASH_HINT)
    bench.ack(1, 6, Ack.ACK_NO_DATA)
    bench.io_read_data(1, 2, pattern(SAME_SET))
    assert bench.model.finish() == []


def test_stash_in_flight_forbids_the_update_in_place():
    bench = started(p1={"stash_quota": 1})
    owned_by(bench, 5, 1)
    io_write(bench, 3, SAME_SET, pattern(SAME_SET, 1), source=1, target=1, tracker=31)
    io_write(bench, 2, LINE, pattern(LINE, 4), source=1, target=1, tracker=30)
    bench.snoop(30, [5], LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(30, [5])
    bench.commit(LINE, 3, tracker=30, valid=0, opcode=WRITE, part=1)
    assert bench.model.occupancy(0, 1) == 0
