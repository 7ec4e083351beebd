# Sharer pool rules, each with a legal sequence and a violation

import pytest

from kls_model import CoreOp, CoreRsp, DataResp, DirMode, Err, EventKind, SnpOp, Violation
from model_bench import Bench, pattern
from test_model_flows import LINE, OTHER, fill_shared

THIRD = 0x9234
WAY = 2


def flagged(check, action, *args, **kwargs):
    with pytest.raises(Violation) as caught:
        action(*args, **kwargs)
    assert caught.value.check == check, str(caught.value)
    print(f"flagged as expected: {caught.value}")
    return caught.value


def started(**options):
    bench = Bench(**options)
    bench.init()
    return bench


def owned(bench, core, line=LINE, way=WAY, tracker=5, part=0, txn=1):
    """A ReadShared miss makes the core the owner."""
    bench.req(core, txn, CoreOp.READ_SHARED, line, part=part)
    bench.commit(line, way, tracker=tracker, mode=DirMode.OWNER, payload=core, alloc=1, part=part)
    bench.data(core, txn, tracker, DataResp.DATA_EXCLUSIVE, line)
    bench.compack(tracker, core)


def shared(bench, second, first, line=LINE, way=WAY, mode=DirMode.POOL, payload=7, tracker=6,
           part=0, txn=2):
    """A second core reads an owned line: SnpShared to the owner, then the shared state."""
    bench.req(second, txn, CoreOp.READ_SHARED, line, part=part)
    bench.snoop(tracker, [first], line, SnpOp.SNP_SHARED)
    bench.acks(tracker, [first])
    bench.commit(line, way, tracker=tracker, mode=mode, payload=payload, part=part)
    bench.data(second, txn, tracker, DataResp.DATA_SHARED, line)
    bench.compack(tracker, second)


def pool_line(bench, first=0, second=1, line=LINE, way=WAY, index=7, part=0, trackers=(5, 6)):
    owned(bench, first, line, way, trackers[0], part)
    shared(bench, second, first, line, way, DirMode.POOL, index, trackers[1], part)


def evict(bench, core, txn, tracker, line=LINE, part=0, commit=None, way=WAY, line_part=0,
          dirty=0):
    bench.req(core, txn, CoreOp.EVICT, line, part=part)
    if commit is not None:
        bench.commit(line, way, tracker=tracker, mode=commit, opcode=CoreOp.EVICT,
                     part=line_part, req_part=part, dirty=dirty)
    bench.rsp(core, txn, tracker, CoreRsp.RSP_WB_COMP)


# A line that becomes shared

def test_line_becomes_shared_under_pool_entry():
    bench = started()
    pool_line(bench)
    model = bench.model
    assert model.dir_state(LINE).mode == DirMode.POOL
    assert model.pool_vector(0, LINE) == {0, 1}
    assert model.pool_used(0, 0) == 1
    model.check_holders(LINE, {0: "S", 1: "S"})
    assert model.finish() == []


def test_pool_entry_from_cluster_vector():
    bench = started()
    fill_shared(bench)
    bench.req(4, 1, CoreOp.READ_SHARED, LINE)
    flagged("outcome", bench.commit, LINE, 2, tracker=7, mode=DirMode.POOL, payload=3)


def test_pool_vector_turned_into_cluster_vector():
    bench = started()
    pool_line(bench)
    bench.req(4, 1, CoreOp.READ_SHARED, LINE)
    flagged("outcome", bench.commit, LINE, WAY, tracker=8, mode=DirMode.CLUSTER, payload=0b11)


# Partition quota

def test_spent_quota_falls_back_to_cluster_vector():
    bench = started()
    bench.model.set_partition(0, pool_quota=1)
    bench.model.config_settled()
    pool_line(bench)
    owned(bench, 2, OTHER, way=3, tracker=9)
    shared(bench, 3, 2, OTHER, way=3, mode=DirMode.CLUSTER, payload=0b01, tracker=10)
    assert bench.model.pool_used(0, 0) == 1
    assert bench.model.finish() == []


def test_pool_quota_exceeded():
    bench = started()
    bench.model.set_partition(0, pool_quota=1)
    bench.model.config_settled()
    pool_line(bench)
    owned(bench, 2, OTHER, way=3, tracker=9)
    bench.req(3, 2, CoreOp.READ_SHARED, OTHER)
    bench.snoop(10, [2], OTHER, SnpOp.SNP_SHARED)
    bench.acks(10, [2])
    flagged("occupancy", bench.commit, OTHER, 3, tracker=10, mode=DirMode.POOL, payload=8)


def test_quota_lowered_under_use():
    bench = started()
    model = bench.model
    model.set_partition(0, pool_quota=2)
    model.config_settled()
    pool_line(bench)
    model.set_partition(0, pool_quota=1)
    print("a credit granted before the change may still take an entry")
    pool_line(bench, 2, 3, OTHER, way=3, index=8, trackers=(9, 10))
    assert model.pool_used(0, 0) == 2
    model.config_settled()
    print("once the change has settled, no entry beyond the new quota")
    owned(bench, 4, THIRD, way=4, tracker=11)
    bench.req(5, 2, CoreOp.READ_SHARED, THIRD)
    bench.snoop(12, [4], THIRD, SnpOp.SNP_SHARED)
    bench.acks(12, [4])
    flagged("occupancy", bench.commit, THIRD, 4, tracker=12, mode=DirMode.POOL, payload=9)


def test_quota_counts_the_line_partition():
    bench = started()
    bench.model.set_partition(1, pool_quota=0)
    bench.model.config_settled()
    pool_line(bench, part=0)
    owned(bench, 2, OTHER, way=3, tracker=9, part=1)
    bench.req(3, 2, CoreOp.READ_SHARED, OTHER, part=1)
    bench.snoop(10, [2], OTHER, SnpOp.SNP_SHARED)
    bench.acks(10, [2])
    flagged("occupancy", bench.commit, OTHER, 3, tracker=10, mode=DirMode.POOL, payload=8,
            part=1)


# One line per entry, index in range

def test_pool_entry_reused_after_it_is_freed():
    bench = started()
    pool_line(bench, index=7)
    bench.req(2, 1, CoreOp.READ_UNIQUE, LINE)
    bench.snoop(8, [0, 1], LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(8, [0, 1])
    bench.commit(LINE, WAY, tracker=8, mode=DirMode.OWNER, payload=2, opcode=CoreOp.READ_UNIQUE)
    bench.data(2, 1, 8, DataResp.DATA_UNIQUE, LINE)
    bench.compack(8, 2)
    assert bench.model.pool_used(0, 0) == 0
    pool_line(bench, 4, 5, OTHER, way=3, index=7, trackers=(9, 10))
    assert bench.model.pool_vector(0, OTHER) == {4, 5}
    assert bench.model.finish() == []


def test_two_lines_under_one_pool_entry():
    bench = started()
    pool_line(bench, index=7)
    owned(bench, 4, OTHER, way=3, tracker=9)
    bench.req(5, 2, CoreOp.READ_SHARED, OTHER)
    bench.snoop(10, [4], OTHER, SnpOp.SNP_SHARED)
    bench.acks(10, [4])
    flagged("outcome", bench.commit, OTHER, 3, tracker=10, mode=DirMode.POOL, payload=7)


def test_last_pool_index():
    bench = started()
    pool_line(bench, index=bench.build.pool_entries - 1)
    assert bench.model.finish() == []


def test_pool_index_out_of_range():
    bench = started()
    owned(bench, 0)
    bench.req(1, 2, CoreOp.READ_SHARED, LINE)
    bench.snoop(6, [0], LINE, SnpOp.SNP_SHARED)
    bench.acks(6, [0])
    # The port is as wide as the index, so only a field dict can carry this value
    event = {"kind": EventKind.COMMIT, "tracker": 6, "set": LINE & 0x3FF, "way": WAY,
             "line_valid": 1, "line_addr": LINE, "dir_mode": DirMode.POOL,
             "dir": bench.build.pool_entries}
    flagged("payload", bench.model.event, 0, event)


# Pool vector against holders and snoops

def test_invalidation_snoops_exactly_the_pool_vector():
    bench = started()
    pool_line(bench)
    bench.model.check_holders(LINE, {0: "S", 1: "S"})
    bench.req(3, 1, CoreOp.READ_UNIQUE, LINE)
    assert bench.model.predict(3, CoreOp.READ_UNIQUE, LINE)[2] == {0, 1}
    bench.snoop(8, [0, 1], LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(8, [0, 1])
    bench.commit(LINE, WAY, tracker=8, mode=DirMode.OWNER, payload=3, opcode=CoreOp.READ_UNIQUE)
    bench.data(3, 1, 8, DataResp.DATA_UNIQUE, LINE)
    bench.compack(8, 3)
    assert bench.model.finish() == []


def test_holder_outside_pool_vector():
    bench = started()
    pool_line(bench)
    # Core 2 shares cluster 0 with the sharers, which a cluster vector would cover
    flagged("directory", bench.model.check_holders, LINE, {0: "S", 1: "S", 2: "S"})


def test_invalidation_misses_the_old_owner():
    bench = started()
    pool_line(bench)
    bench.req(3, 1, CoreOp.READ_UNIQUE, LINE)
    bench.snoop(8, [1], LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(8, [1])
    bench.commit(LINE, WAY, tracker=8, mode=DirMode.OWNER, payload=3, opcode=CoreOp.READ_UNIQUE)
    flagged("snoop", bench.data, 3, 1, 8, DataResp.DATA_UNIQUE, LINE)


def test_reader_joins_pool_vector():
    bench = started()
    pool_line(bench)
    bench.req(6, 3, CoreOp.READ_SHARED, LINE)
    bench.data(6, 3, 8, DataResp.DATA_SHARED, LINE)
    bench.compack(8, 6)
    assert bench.model.pool_vector(0, LINE) == {0, 1, 6}
    bench.req(2, 1, CoreOp.READ_UNIQUE, LINE)
    flagged("snoop", bench.snoop, 9, [0, 1, 2, 6], LINE, SnpOp.SNP_INVALIDATE)


# Upgrades

def test_upgrade_in_pool_vector_completes():
    bench = started()
    pool_line(bench)
    bench.req(0, 3, CoreOp.CLEAN_UNIQUE, LINE)
    bench.snoop(8, [1], LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(8, [1])
    bench.commit(LINE, WAY, tracker=8, mode=DirMode.OWNER, payload=0,
                 opcode=CoreOp.CLEAN_UNIQUE)
    assert bench.model.pool_used(0, 0) == 0
    bench.rsp(0, 3, 8, CoreRsp.RSP_COMP)
    bench.compack(8, 0)
    assert bench.model.finish() == []


def test_upgrade_completed_outside_pool_vector():
    bench = started()
    pool_line(bench)
    bench.req(2, 1, CoreOp.CLEAN_UNIQUE, LINE)
    bench.snoop(8, [0, 1], LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(8, [0, 1])
    bench.commit(LINE, WAY, tracker=8, mode=DirMode.OWNER, payload=2,
                 opcode=CoreOp.CLEAN_UNIQUE)
    flagged("outcome", bench.rsp, 2, 1, 8, CoreRsp.RSP_COMP)


def test_upgrade_in_pool_vector_answered_with_data():
    bench = started()
    pool_line(bench)
    bench.req(1, 3, CoreOp.CLEAN_UNIQUE, LINE)
    bench.snoop(8, [0], LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(8, [0])
    bench.commit(LINE, WAY, tracker=8, mode=DirMode.OWNER, payload=1,
                 opcode=CoreOp.CLEAN_UNIQUE)
    flagged("outcome", bench.data, 1, 3, 8, DataResp.DATA_UNIQUE, LINE)


# Evict and WriteBack

def test_evicts_empty_pool_vector():
    bench = started()
    pool_line(bench)
    evict(bench, 0, 3, 8)
    assert bench.model.pool_vector(0, LINE) == {1}
    assert bench.model.pool_used(0, 0) == 1
    evict(bench, 1, 3, 9, commit=DirMode.NONE)
    assert bench.model.pool_used(0, 0) == 0
    assert bench.model.dir_state(LINE).mode == DirMode.NONE
    assert bench.model.finish() == []


def test_back_to_back_evicts_empty_pool_vector():
    for order in (((1, 9), (0, 8)), ((0, 8), (1, 9))):
        print(f"Evicts of cores 0 and 1 in arrival order, RspWbComp order {order}")
        bench = started()
        pool_line(bench)
        bench.req(0, 3, CoreOp.EVICT, LINE)
        bench.req(1, 3, CoreOp.EVICT, LINE)
        bench.commit(LINE, WAY, tracker=9, mode=DirMode.NONE, opcode=CoreOp.EVICT)
        assert bench.model.pool_used(0, 0) == 0
        for core, tracker in order:
            bench.rsp(core, 3, tracker, CoreRsp.RSP_WB_COMP)
        assert bench.model.finish() == []


def test_back_to_back_evicts_empty_pool_vector_out_of_order():
    bench = started()
    pool_line(bench)
    bench.req(0, 3, CoreOp.EVICT, LINE)
    bench.req(1, 3, CoreOp.EVICT, LINE)
    print("the commit that empties the vector comes from the tracker of core 0, which arrived first")
    bench.commit(LINE, WAY, tracker=8, mode=DirMode.NONE, opcode=CoreOp.EVICT)
    flagged("protocol", bench.rsp, 1, 3, 9, CoreRsp.RSP_WB_COMP)


def test_evict_empties_pool_vector_too_early():
    bench = started()
    pool_line(bench)
    bench.req(0, 3, CoreOp.EVICT, LINE)
    flagged("outcome", bench.commit, LINE, WAY, tracker=8, mode=DirMode.NONE,
            opcode=CoreOp.EVICT)


def test_evict_keeps_cluster_vector():
    bench = started()
    fill_shared(bench)
    evict(bench, 0, 3, 8)
    assert bench.model.dir_state(LINE).mode == DirMode.CLUSTER
    assert bench.model.finish() == []


def test_evict_clears_cluster_bit():
    bench = started()
    owned(bench, 0)
    shared(bench, 4, 0, mode=DirMode.CLUSTER, payload=0b11)
    bench.req(4, 3, CoreOp.EVICT, LINE)
    flagged("outcome", bench.commit, LINE, WAY, tracker=8, mode=DirMode.CLUSTER, payload=0b01,
            opcode=CoreOp.EVICT)


def test_unaccepted_writeback_leaves_pool_vector():
    bench = started()
    bench.req(0, 1, CoreOp.READ_UNIQUE, LINE)
    bench.commit(LINE, WAY, tracker=5, mode=DirMode.OWNER, payload=0, alloc=1,
                 opcode=CoreOp.READ_UNIQUE)
    bench.data(0, 1, 5, DataResp.DATA_UNIQUE, LINE)
    bench.compack(5, 0)
    bench.model.store(LINE, pattern(LINE, 1))
    print("core 1 of partition 1 is admitted first and gets core 0's dirty data")
    bench.req(0, 2, CoreOp.WRITE_BACK, LINE)
    bench.req(1, 1, CoreOp.READ_SHARED, LINE, part=1)
    bench.snoop(6, [0], LINE, SnpOp.SNP_SHARED)
    bench.acks(6, [0], dirty=0, line=LINE)
    bench.commit(LINE, WAY, tracker=6, mode=DirMode.POOL, payload=4, dirty=1, req_part=1)
    bench.data(1, 1, 6, DataResp.DATA_SHARED, LINE)
    bench.compack(6, 1)
    print("the WriteBack is not accepted and clears core 0's bit")
    bench.rsp(0, 2, 7, CoreRsp.RSP_PULL)
    bench.wdata(7, pattern(LINE, 1))
    bench.rsp(0, 2, 7, CoreRsp.RSP_WB_COMP)
    assert bench.model.pool_vector(0, LINE) == {1}
    evict(bench, 1, 2, 8, part=1, commit=DirMode.NONE, dirty=1)
    assert bench.model.pool_used(0, 0) == 0
    assert bench.model.finish() == []


def test_snoop_may_skip_a_core_whose_evict_is_open():
    for sent in ([1], [0, 1]):
        print(f"ReadUnique beside an open Evict of core 0, snoop to {sent}")
        bench = started()
        pool_line(bench)
        bench.req(0, 3, CoreOp.EVICT, LINE, part=1)
        bench.req(5, 1, CoreOp.READ_UNIQUE, LINE)
        bench.snoop(8, sent, LINE, SnpOp.SNP_INVALIDATE)
        bench.acks(8, sent)
        bench.commit(LINE, WAY, tracker=8, mode=DirMode.OWNER, payload=5,
                     opcode=CoreOp.READ_UNIQUE)
        bench.data(5, 1, 8, DataResp.DATA_UNIQUE, LINE)
        bench.compack(8, 5)
        bench.rsp(0, 3, 9, CoreRsp.RSP_WB_COMP)
        assert bench.model.finish() == []


# Uncorrectable pool vector

def bad_vector(bench):
    bench.model.expect_error(Err.POOL_FATAL)
    pool_line(bench)
    bench.model.event(0, {"kind": EventKind.ERROR, "err": Err.POOL_FATAL,
                          "err_set": LINE & 0x3FF, "err_way": WAY})


def test_bad_pool_vector_counts_every_core():
    bench = started()
    bad_vector(bench)
    everyone = set(range(1, bench.build.cores))
    bench.model.check_holders(LINE, {0: "S", 1: "S", 6: "S"})
    bench.req(0, 3, CoreOp.CLEAN_UNIQUE, LINE)
    bench.snoop(8, sorted(everyone), LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(8, sorted(everyone))
    bench.commit(LINE, WAY, tracker=8, mode=DirMode.OWNER, payload=0,
                 opcode=CoreOp.CLEAN_UNIQUE)
    bench.data(0, 3, 8, DataResp.DATA_UNIQUE, LINE)
    bench.compack(8, 0)
    assert bench.model.finish() == []


def test_upgrade_completed_under_bad_pool_vector():
    bench = started()
    bad_vector(bench)
    everyone = list(range(1, bench.build.cores))
    bench.req(0, 3, CoreOp.CLEAN_UNIQUE, LINE)
    bench.snoop(8, everyone, LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(8, everyone)
    bench.commit(LINE, WAY, tracker=8, mode=DirMode.OWNER, payload=0,
                 opcode=CoreOp.CLEAN_UNIQUE)
    flagged("outcome", bench.rsp, 0, 3, 8, CoreRsp.RSP_COMP)


def test_evict_empties_bad_pool_vector():
    bench = started()
    bad_vector(bench)
    evict(bench, 0, 3, 8)
    bench.req(1, 3, CoreOp.EVICT, LINE)
    flagged("outcome", bench.commit, LINE, WAY, tracker=9, mode=DirMode.NONE,
            opcode=CoreOp.EVICT)


# Replacement of a pool line

def replace_pool_line(bench, snooped):
    bench.model.set_partition(0, way_mask=1 << WAY)
    bench.model.config_settled()
    pool_line(bench)
    bench.req(3, 1, CoreOp.READ_SHARED, OTHER)
    bench.commit(OTHER, WAY, tracker=9, mode=DirMode.OWNER, payload=3, alloc=1)
    assert bench.model.pool_used(0, 0) == 0
    bench.snoop(9, snooped, LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(9, snooped)
    bench.data(3, 1, 9, DataResp.DATA_EXCLUSIVE, OTHER)
    bench.compack(9, 3)


def test_pool_victim_invalidated_in_its_vector():
    bench = started()
    replace_pool_line(bench, [0, 1])
    assert bench.model.finish() == []


def test_pool_victim_invalidation_misses_a_sharer():
    bench = started()
    replace_pool_line(bench, [0])
    flagged("snoop", bench.model.finish)
