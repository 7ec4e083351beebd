# Sequences that every check must flag

import pytest

from kls_model import (CoreOp, CoreRsp, DataResp, DirMode, Err, IoOp, IoRsp, ReqOp, SnpOp,
                       StimulusError, Violation)
from model_bench import Bench, pattern
from test_model_flows import LINE, OTHER, fill_shared


def flagged(check, action, *args, **kwargs):
    with pytest.raises(Violation) as caught:
        action(*args, **kwargs)
    assert caught.value.check == check, str(caught.value)
    print(f"flagged as expected: {caught.value}")
    return caught.value


def owned_by(bench, core, line=LINE, way=0, tracker=1, part=0, txn=1):
    bench.req(core, txn, CoreOp.READ_UNIQUE, line, part=part)
    bench.commit(line, way, tracker=tracker, mode=DirMode.OWNER, payload=core, alloc=1,
                 part=part)
    bench.data(core, txn, tracker, DataResp.DATA_UNIQUE, line)
    bench.compack(tracker, core)


def started():
    bench = Bench()
    bench.init()
    return bench


# Golden store

def test_stale_data_response():
    bench = started()
    owned_by(bench, 0)
    bench.model.store(LINE, pattern(LINE, 1))
    bench.req(1, 1, CoreOp.READ_SHARED, LINE)
    bench.snoop(2, [0], LINE, SnpOp.SNP_SHARED)
    bench.acks(2, [0], dirty=0, line=LINE)
    bench.commit(LINE, 0, tracker=2, mode=DirMode.CLUSTER, payload=1, dirty=1)
    flagged("golden", bench.data, 1, 1, 2, DataResp.DATA_SHARED, LINE, data=pattern(LINE, 0))


def test_missing_poison():
    bench = started()
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    bench.commit(LINE, 0, tracker=1, mode=DirMode.OWNER, payload=0, alloc=1)
    bench.ar(1, LINE)
    bench.r(1, LINE, errors=0b0001)
    flagged("golden", bench.data, 0, 1, 1, DataResp.DATA_EXCLUSIVE, LINE, poison=0)


def test_memory_write_of_unknown_value():
    bench = started()
    bench.aw(0, LINE)
    flagged("golden", bench.w, pattern(LINE, 9))


def test_memory_write_goes_backwards():
    bench = started()
    bench.model.store(LINE, pattern(LINE, 1))
    bench.model.store(LINE, pattern(LINE, 2))
    bench.write_line(0, LINE, pattern(LINE, 2))
    bench.aw(1, LINE)
    flagged("golden", bench.w, pattern(LINE, 1))


def test_newest_value_lost_at_end():
    bench = started()
    bench.model.set_partition(0, way_mask=0b1)
    bench.model.config_settled()
    owned_by(bench, 0)
    bench.model.store(LINE, pattern(LINE, 1))
    bench.req(1, 1, CoreOp.READ_SHARED, OTHER)
    bench.commit(OTHER, 0, tracker=3, mode=DirMode.OWNER, payload=1, alloc=1)
    bench.snoop(3, [0], LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(3, [0], dirty=0, line=LINE)
    bench.data(1, 1, 3, DataResp.DATA_EXCLUSIVE, OTHER)
    bench.compack(3, 1)
    flagged("quiescence", bench.model.finish)


# Directory against holders

def test_holder_outside_directory():
    bench = started()
    fill_shared(bench)
    flagged("directory", bench.model.check_holders, LINE, {0: "S", 5: "S"})


def test_owner_with_second_holder():
    bench = started()
    owned_by(bench, 0)
    flagged("directory", bench.model.check_holders, LINE, {0: "M", 1: "S"})


def test_holder_of_line_not_in_slice():
    bench = started()
    flagged("directory", bench.model.check_holders, LINE, [2])


# Occupancy and allocation rules

def test_allocation_outside_way_mask():
    bench = started()
    bench.model.set_partition(0, way_mask=0b0011)
    bench.model.config_settled()
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    flagged("occupancy", bench.commit, LINE, 5, tracker=1, mode=DirMode.OWNER, payload=0,
            alloc=1)


def test_partition_at_maximum_takes_invalid_way():
    bench = started()
    bench.model.set_partition(0, max_lines=1)
    bench.model.config_settled()
    owned_by(bench, 0)
    bench.req(0, 2, CoreOp.READ_SHARED, OTHER)
    flagged("occupancy", bench.commit, OTHER, 1, tracker=2, mode=DirMode.OWNER, payload=0,
            alloc=1)
    assert bench.model.occupancy(0, 0) == 2


def test_replacement_while_a_way_is_invalid():
    bench = started()
    owned_by(bench, 0, way=0)
    bench.req(1, 1, CoreOp.READ_SHARED, OTHER)
    flagged("occupancy", bench.commit, OTHER, 0, tracker=2, mode=DirMode.OWNER, payload=1,
            alloc=1)


def test_replacement_below_minimum():
    bench = started()
    bench.model.set_partition(1, min_lines=1)
    bench.model.set_partition(0, way_mask=0b1)
    bench.model.config_settled()
    owned_by(bench, 4, way=0, part=1)
    bench.req(0, 1, CoreOp.READ_SHARED, OTHER)
    flagged("occupancy", bench.commit, OTHER, 0, tracker=2, mode=DirMode.OWNER, payload=0,
            alloc=1)


def test_stash_quota_exceeded():
    bench = Bench(stash_served=True)
    bench.init()
    bench.model.set_partition(2, stash_quota=1)
    bench.model.set_stash_permit(2, 0b0100)
    for txn, line in ((1, LINE), (2, LINE + 0x400)):
        bench.io_req(txn, IoOp.IO_WRITE, line, source=2, target=2)
        bench.io_rsp(txn, txn, IoRsp.IO_RSP_PULL)
        bench.io_wdata(txn, pattern(line, 9))
    stash = {"part": 2, "stash": 1, "dirty": 1, "opcode": ReqOp.IO_WRITE}
    bench.commit(LINE, 0, tracker=1, **stash)
    flagged("occupancy", bench.commit, LINE + 0x400, 1, tracker=2, **stash)


# Deleted entries

def test_allocation_into_configured_deletion():
    bench = started()
    bench.model.add_deleted(0, LINE & 0x3FF, 3)
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    flagged("deleted", bench.commit, LINE, 3, tracker=1, mode=DirMode.OWNER, payload=0,
            alloc=1)


def test_allocation_into_reported_deletion():
    bench = started()
    bench.model.maint_command(0, 0, LINE & 0x3FF, 6)
    bench.deleted(LINE & 0x3FF, 6)
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    flagged("deleted", bench.commit, LINE, 6, tracker=1, mode=DirMode.OWNER, payload=0,
            alloc=1)


# Outcomes

def test_miss_answered_data_shared():
    bench = started()
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    bench.commit(LINE, 0, tracker=1, mode=DirMode.OWNER, payload=0, alloc=1)
    flagged("outcome", bench.data, 0, 1, 1, DataResp.DATA_SHARED, LINE)


def test_upgrade_completed_under_cluster_vector():
    bench = started()
    fill_shared(bench)
    bench.req(1, 2, CoreOp.CLEAN_UNIQUE, LINE)
    flagged("outcome", bench.rsp, 1, 2, 9, CoreRsp.RSP_COMP)


def test_directory_not_updated_before_response():
    bench = started()
    owned_by(bench, 0)
    bench.req(1, 1, CoreOp.READ_SHARED, LINE)
    bench.snoop(2, [0], LINE, SnpOp.SNP_SHARED)
    bench.acks(2, [0])
    flagged("outcome", bench.data, 1, 1, 2, DataResp.DATA_SHARED, LINE)


def test_no_alloc_on_a_hit():
    bench = started()
    fill_shared(bench)
    bench.req(2, 1, CoreOp.READ_SHARED, LINE)
    flagged("outcome", bench.data, 2, 1, 3, DataResp.DATA_SHARED, LINE, no_alloc=1)


def test_no_alloc_with_a_free_way():
    bench = started()
    bench.req(2, 1, CoreOp.READ_SHARED, LINE)
    flagged("outcome", bench.data, 2, 1, 3, DataResp.DATA_EXCLUSIVE, LINE, no_alloc=1)


def test_no_alloc_with_more_free_ways_than_misses():
    bench = started()
    bench.model.set_partition(0, way_mask=0b11)
    bench.model.config_settled()
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    bench.req(1, 1, CoreOp.READ_SHARED, OTHER)
    flagged("outcome", bench.data, 1, 1, 2, DataResp.DATA_SHARED, OTHER, no_alloc=1)


def test_no_alloc_with_a_miss_outside_the_mask():
    bench = started()
    bench.model.set_partition(0, way_mask=0b01)
    bench.model.set_partition(1, way_mask=0b10)
    bench.model.config_settled()
    bench.req(4, 1, CoreOp.READ_SHARED, LINE, part=1)
    bench.req(1, 1, CoreOp.READ_SHARED, OTHER)
    flagged("outcome", bench.data, 1, 1, 2, DataResp.DATA_SHARED, OTHER, no_alloc=1)


def test_no_alloc_with_a_miss_in_another_set():
    bench = started()
    bench.model.set_partition(0, way_mask=0b1)
    bench.model.config_settled()
    bench.req(0, 1, CoreOp.READ_SHARED, LINE + 1)
    bench.req(1, 1, CoreOp.READ_SHARED, OTHER)
    flagged("outcome", bench.data, 1, 1, 2, DataResp.DATA_SHARED, OTHER, no_alloc=1)


def test_writeback_by_non_owner_changes_directory():
    bench = started()
    fill_shared(bench)
    bench.req(0, 2, CoreOp.WRITE_BACK, LINE)
    bench.rsp(0, 2, 4, CoreRsp.RSP_PULL)
    bench.wdata(4, pattern(LINE))
    flagged("outcome", bench.commit, LINE, 2, tracker=4, mode=DirMode.NONE, dirty=1,
            opcode=CoreOp.WRITE_BACK)


def test_victim_under_a_line_in_use():
    bench = started()
    bench.model.set_partition(0, way_mask=0b1)
    bench.model.config_settled()
    bench.req(1, 1, CoreOp.READ_SHARED, LINE)
    bench.commit(LINE, 0, tracker=1, mode=DirMode.OWNER, payload=1, alloc=1)
    bench.data(1, 1, 1, DataResp.DATA_EXCLUSIVE, LINE)
    bench.req(0, 1, CoreOp.READ_SHARED, OTHER)
    flagged("outcome", bench.commit, OTHER, 0, tracker=2, mode=DirMode.OWNER, payload=0,
            alloc=1)


def test_line_in_two_ways():
    bench = started()
    owned_by(bench, 0, way=0)
    flagged("outcome", bench.commit, LINE, 1, tracker=4, mode=DirMode.OWNER, payload=0,
            alloc=1)


# Snoops

def test_snoop_to_uncovered_core():
    bench = started()
    fill_shared(bench)
    bench.req(4, 1, CoreOp.READ_UNIQUE, LINE)
    flagged("snoop", bench.snoop, 7, [0, 1, 2, 3, 6], LINE, SnpOp.SNP_INVALIDATE)


def test_second_snoop_with_one_id():
    bench = started()
    fill_shared(bench)
    bench.req(4, 1, CoreOp.READ_UNIQUE, LINE)
    bench.snoop(7, [0, 1], LINE, SnpOp.SNP_INVALIDATE)
    flagged("snoop", bench.snoop, 7, [2, 3], LINE, SnpOp.SNP_INVALIDATE)


def test_read_unique_misses_a_holder():
    bench = started()
    fill_shared(bench)
    bench.req(4, 1, CoreOp.READ_UNIQUE, LINE)
    bench.snoop(7, [0, 1, 2], LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(7, [0, 1, 2])
    bench.commit(LINE, 2, tracker=7, mode=DirMode.OWNER, payload=4)
    flagged("snoop", bench.data, 4, 1, 7, DataResp.DATA_UNIQUE, LINE)


def test_read_unique_snoops_with_snp_shared():
    bench = started()
    owned_by(bench, 0, way=2)
    bench.req(4, 1, CoreOp.READ_UNIQUE, LINE)
    bench.snoop(7, [0], LINE, SnpOp.SNP_SHARED)
    bench.acks(7, [0])
    bench.commit(LINE, 2, tracker=7, mode=DirMode.OWNER, payload=4)
    flagged("snoop", bench.data, 4, 1, 7, DataResp.DATA_UNIQUE, LINE)


def test_requester_snooped():
    bench = started()
    fill_shared(bench)
    bench.req(1, 2, CoreOp.READ_UNIQUE, LINE)
    bench.snoop(7, [0, 1, 2, 3], LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(7, [0, 1, 2, 3])
    bench.commit(LINE, 2, tracker=7, mode=DirMode.OWNER, payload=1)
    flagged("snoop", bench.data, 1, 2, 7, DataResp.DATA_UNIQUE, LINE)


def test_victim_never_invalidated():
    bench = started()
    bench.model.set_partition(0, way_mask=0b1)
    bench.model.config_settled()
    owned_by(bench, 3, way=0)
    bench.req(6, 1, CoreOp.READ_SHARED, OTHER)
    bench.commit(OTHER, 0, tracker=9, mode=DirMode.OWNER, payload=6, alloc=1)
    bench.data(6, 1, 9, DataResp.DATA_EXCLUSIVE, OTHER)
    bench.compack(9, 6)
    bench.req(6, 2, CoreOp.EVICT, OTHER)
    flagged("snoop", bench.rsp, 6, 2, 9, CoreRsp.RSP_WB_COMP)


def test_stash_hint_not_served():
    bench = started()
    flagged("snoop", bench.snoop, 1, [0], LINE, SnpOp.STASH_HINT)


# Ordering

def test_data_before_owner_ack():
    bench = started()
    owned_by(bench, 0)
    bench.model.store(LINE, pattern(LINE, 1))
    bench.req(1, 1, CoreOp.READ_SHARED, LINE)
    bench.snoop(2, [0], LINE, SnpOp.SNP_SHARED)
    bench.commit(LINE, 0, tracker=2, mode=DirMode.CLUSTER, payload=1)
    with pytest.raises(Violation) as caught:
        bench.data(1, 1, 2, DataResp.DATA_SHARED, LINE, data=pattern(LINE, 1))
    assert "order" in str(caught.value)


def test_second_request_before_compack():
    bench = started()
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    bench.req(1, 1, CoreOp.READ_SHARED, LINE, part=1)
    bench.commit(LINE, 0, tracker=1, mode=DirMode.OWNER, payload=0, alloc=1)
    bench.data(0, 1, 1, DataResp.DATA_EXCLUSIVE, LINE)
    bench.commit(LINE, 0, tracker=2, mode=DirMode.CLUSTER, payload=1)
    with pytest.raises(Violation) as caught:
        bench.data(1, 1, 2, DataResp.DATA_SHARED, LINE)
    assert caught.value.check == "order"


def test_partition_order_overtaken():
    bench = started()
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    bench.req(1, 1, CoreOp.READ_SHARED, LINE)
    bench.commit(LINE, 0, tracker=2, mode=DirMode.OWNER, payload=1, alloc=1)
    flagged("order", bench.data, 1, 1, 2, DataResp.DATA_EXCLUSIVE, LINE)


def test_snoop_between_data_and_compack():
    bench = started()
    owned_by(bench, 0)
    bench.req(0, 2, CoreOp.READ_SHARED, OTHER)
    bench.commit(OTHER, 1, tracker=3, mode=DirMode.OWNER, payload=0, alloc=1)
    bench.data(0, 2, 3, DataResp.DATA_EXCLUSIVE, OTHER)
    bench.req(1, 1, CoreOp.READ_SHARED, OTHER)
    flagged("order", bench.snoop, 4, [0], OTHER, SnpOp.SNP_SHARED)


# Protocol

def test_response_without_request():
    bench = started()
    flagged("protocol", bench.data, 0, 7, 1, DataResp.DATA_EXCLUSIVE, LINE)


def test_pull_for_a_read():
    bench = started()
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    flagged("protocol", bench.rsp, 0, 1, 1, CoreRsp.RSP_PULL)


def test_request_overtakes_writeback_before_its_data():
    bench = started()
    owned_by(bench, 0)
    bench.req(0, 2, CoreOp.WRITE_BACK, LINE)
    bench.req(4, 1, CoreOp.READ_UNIQUE, LINE)
    bench.rsp(0, 2, 3, CoreRsp.RSP_PULL)
    bench.commit(LINE, 0, tracker=5, mode=DirMode.OWNER, payload=4, opcode=CoreOp.READ_UNIQUE)
    flagged("order", bench.data, 4, 1, 5, DataResp.DATA_UNIQUE, LINE)


def test_retired_writeback_never_completed():
    bench = started()
    owned_by(bench, 0)
    bench.req(0, 2, CoreOp.WRITE_BACK, LINE)
    bench.rsp(0, 2, 3, CoreRsp.RSP_PULL)
    bench.wdata(3, pattern(LINE))
    bench.commit(LINE, 0, tracker=3, mode=DirMode.NONE, dirty=1, opcode=CoreOp.WRITE_BACK)
    bench.req(4, 1, CoreOp.READ_SHARED, LINE)
    bench.commit(LINE, 0, tracker=5, mode=DirMode.OWNER, payload=4, dirty=1)
    bench.data(4, 1, 5, DataResp.DATA_EXCLUSIVE, LINE)
    bench.compack(5, 4)
    flagged("quiescence", bench.model.finish)


def test_retired_writeback_left_the_owner():
    bench = started()
    owned_by(bench, 0)
    bench.req(0, 2, CoreOp.WRITE_BACK, LINE)
    bench.rsp(0, 2, 3, CoreRsp.RSP_PULL)
    bench.wdata(3, pattern(LINE))
    bench.req(4, 1, CoreOp.READ_SHARED, LINE)
    flagged("outcome", bench.snoop, 5, [0], LINE, SnpOp.SNP_SHARED)


def test_owner_evict_overtaken_in_its_partition():
    bench = started()
    owned_by(bench, 0)
    bench.req(0, 2, CoreOp.EVICT, LINE)
    bench.req(1, 1, CoreOp.READ_SHARED, LINE)
    bench.snoop(5, [0], LINE, SnpOp.SNP_SHARED)
    bench.acks(5, [0])
    bench.commit(LINE, 0, tracker=5, mode=DirMode.CLUSTER, payload=1)
    flagged("order", bench.data, 1, 1, 5, DataResp.DATA_SHARED, LINE)


def test_evict_comp_with_another_tracker():
    bench = started()
    owned_by(bench, 0)
    bench.req(0, 2, CoreOp.EVICT, LINE)
    bench.commit(LINE, 0, tracker=6, mode=DirMode.NONE, opcode=CoreOp.EVICT)
    flagged("protocol", bench.rsp, 0, 2, 7, CoreRsp.RSP_WB_COMP)


def test_wb_comp_before_write_data():
    bench = started()
    owned_by(bench, 0)
    bench.req(0, 2, CoreOp.WRITE_BACK, LINE)
    bench.rsp(0, 2, 1, CoreRsp.RSP_PULL)
    with pytest.raises(Violation) as caught:
        bench.rsp(0, 2, 1, CoreRsp.RSP_WB_COMP)
    assert caught.value.check == "protocol"


def test_tracker_held_twice():
    bench = started()
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    bench.req(1, 1, CoreOp.READ_SHARED, OTHER)
    bench.commit(LINE, 0, tracker=1, mode=DirMode.OWNER, payload=0, alloc=1)
    bench.data(0, 1, 1, DataResp.DATA_EXCLUSIVE, LINE)
    bench.commit(OTHER, 1, tracker=1, mode=DirMode.OWNER, payload=1, alloc=1)
    with pytest.raises(Violation) as caught:
        bench.data(1, 1, 1, DataResp.DATA_EXCLUSIVE, OTHER)
    assert caught.value.check == "protocol"


def test_data_twice():
    bench = started()
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    bench.commit(LINE, 0, tracker=1, mode=DirMode.OWNER, payload=0, alloc=1)
    bench.data(0, 1, 1, DataResp.DATA_EXCLUSIVE, LINE)
    flagged("protocol", bench.data, 0, 1, 1, DataResp.DATA_EXCLUSIVE, LINE)


# Memory port

def test_read_burst_shape():
    bench = started()
    flagged("memory", bench.ar, 0, LINE, length=0)


def test_second_write_of_a_line():
    bench = started()
    bench.aw(0, LINE)
    bench.w(pattern(LINE))
    flagged("memory", bench.aw, 1, LINE)


def test_read_behind_write():
    bench = started()
    bench.aw(0, LINE)
    bench.w(pattern(LINE))
    flagged("memory", bench.ar, 3, LINE)


def test_partial_write_strobe():
    bench = started()
    bench.aw(0, LINE)
    flagged("memory", bench.w, pattern(LINE), strb=0xFFFF)


# Error log

def test_unexpected_bad_ack_event():
    bench = started()
    flagged("error-log", bench.error, Err.BAD_ACK)


def test_missing_bad_opcode_event():
    bench = started()
    bench.req(0, 1, 7, LINE)
    flagged("error-log", bench.model.finish)


def test_ecc_error_without_injection():
    bench = started()
    flagged("error-log", bench.error, Err.TAG_CORRECTED)


# Reset and initialization

def test_request_before_init_done():
    bench = Bench()
    flagged("reset", bench.req, 0, 1, CoreOp.READ_SHARED, LINE)


def test_commit_before_init_done():
    bench = Bench()
    flagged("reset", bench.commit, LINE, 0, tracker=1, mode=DirMode.OWNER, payload=0, alloc=1)


# Field values

def test_snoop_address_offset():
    bench = started()
    fill_shared(bench)
    flagged("payload", bench.snoop, 3, [0], LINE, SnpOp.SNP_INVALIDATE, offset=0x40)


def test_commit_to_wrong_set():
    bench = started()
    flagged("payload", bench.commit, LINE, 0, tracker=1, set_index=7)


# End of test

def test_request_never_completed():
    bench = started()
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    flagged("quiescence", bench.model.finish)


# Testbench errors

def test_reused_transaction_id():
    bench = started()
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    with pytest.raises(StimulusError):
        bench.req(0, 1, CoreOp.READ_SHARED, OTHER)


def test_collecting_mode_keeps_going():
    bench = Bench(raise_on_violation=False)
    bench.init()
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    bench.commit(LINE, 0, tracker=1, mode=DirMode.OWNER, payload=0, alloc=1)
    bench.data(0, 1, 1, DataResp.DATA_SHARED, LINE, data=pattern(LINE, 5))
    checks = sorted(violation.check for violation in bench.model.violations)
    assert checks == ["golden", "outcome"]
    bench.compack(1, 0)
    assert len(bench.model.finish()) == 2


def test_no_alloc_without_event():
    bench = started()
    bench.model.set_partition(1, way_mask=0)
    bench.model.config_settled()
    bench.req(4, 1, CoreOp.READ_SHARED, LINE, part=1)
    flagged("event", bench.data, 4, 1, 3, DataResp.DATA_SHARED, LINE, no_alloc=1, event=False)


def test_no_alloc_event_charging_another_partition():
    bench = started()
    bench.model.set_partition(1, way_mask=0)
    bench.model.config_settled()
    bench.req(4, 1, CoreOp.READ_SHARED, LINE, part=1)
    flagged("payload", bench.no_alloc, LINE, 3, int(CoreOp.READ_SHARED), 1, line_part=0)


def test_no_alloc_event_on_a_hit():
    bench = started()
    fill_shared(bench)
    bench.req(2, 1, CoreOp.READ_SHARED, LINE)
    flagged("outcome", bench.no_alloc, LINE, 3, int(CoreOp.READ_SHARED), 0)
