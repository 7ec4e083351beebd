# Legal message sequences

from kls_model import Ack, CoreOp, CoreRsp, DataResp, DirMode, Err, SnpOp, clusters, owner
from kls_model.cache import NONE_STATE
from model_bench import Bench, pattern

LINE = 0x1234
OTHER = 0x5234


def fill_shared(bench, line=LINE):
    """Core 0 reads the line from memory and owns it, then core 1 shares it."""
    bench.req(0, 1, CoreOp.READ_SHARED, line)
    bench.commit(line, 2, tracker=5, mode=DirMode.OWNER, payload=0, alloc=1)
    bench.ar(5, line)
    bench.r(5, line)
    bench.data(0, 1, 5, DataResp.DATA_EXCLUSIVE, line)
    bench.compack(5, 0)
    bench.req(1, 1, CoreOp.READ_SHARED, line)
    bench.snoop(6, [0], line, SnpOp.SNP_SHARED)
    bench.acks(6, [0])
    bench.commit(line, 2, tracker=6, mode=DirMode.CLUSTER, payload=0b01)
    bench.data(1, 1, 6, DataResp.DATA_SHARED, line)
    bench.compack(6, 1)


def test_read_shared_then_shared_copy():
    print("ReadShared miss, then a second reader snoops the owner")
    bench = Bench()
    bench.init()
    fill_shared(bench)
    assert bench.model.dir_state(LINE) == clusters(0b01)
    bench.model.check_holders(LINE, {0: "S", 1: "S"})
    assert bench.model.occupancy(0, 0) == 1
    assert bench.model.finish() == []
    assert bench.model.stats["golden"] == 2
    assert bench.model.stats["outcome"] >= 4


def test_read_unique_invalidates_cluster_and_dirty_read():
    print("ReadUnique over a shared line, store, then a dirty ReadShared")
    bench = Bench()
    bench.init()
    fill_shared(bench)
    bench.req(4, 9, CoreOp.READ_UNIQUE, LINE)
    bench.commit(LINE, 2, tracker=7, mode=DirMode.OWNER, payload=4)
    bench.snoop(7, [0, 1, 2, 3], LINE, SnpOp.SNP_INVALIDATE)
    bench.model.check_holders(LINE, {0: "S", 1: "S"})
    bench.acks(7, [0, 1, 2, 3])
    bench.data(4, 9, 7, DataResp.DATA_UNIQUE, LINE)
    bench.compack(7, 4)
    bench.model.check_holders(LINE, {4: "M"})
    bench.model.store(LINE, pattern(LINE, 1))
    bench.req(5, 3, CoreOp.READ_SHARED, LINE)
    bench.snoop(8, [4], LINE, SnpOp.SNP_SHARED)
    bench.acks(8, [4], dirty=4, line=LINE)
    bench.commit(LINE, 2, tracker=8, mode=DirMode.CLUSTER, payload=0b10, dirty=1)
    bench.data(5, 3, 8, DataResp.DATA_SHARED, LINE)
    bench.compack(8, 5)
    bench.model.check_holders(LINE, {4: "S", 5: "S"})
    assert bench.model.finish() == []


def test_writeback_evict_and_upgrade_by_owner():
    print("owner upgrade, WriteBack by the owner, Evict by a non-owner")
    bench = Bench()
    bench.init()
    bench.req(2, 1, CoreOp.READ_SHARED, LINE)
    bench.commit(LINE, 0, tracker=1, mode=DirMode.OWNER, payload=2, alloc=1)
    bench.data(2, 1, 1, DataResp.DATA_EXCLUSIVE, LINE)
    bench.compack(1, 2)
    bench.req(2, 2, CoreOp.CLEAN_UNIQUE, LINE)
    bench.rsp(2, 2, 1, CoreRsp.RSP_COMP)
    bench.compack(1, 2)
    bench.model.store(LINE, pattern(LINE, 7))
    bench.req(2, 3, CoreOp.WRITE_BACK, LINE)
    bench.rsp(2, 3, 3, CoreRsp.RSP_PULL)
    bench.wdata(3, pattern(LINE, 7))
    bench.commit(LINE, 0, tracker=3, mode=DirMode.NONE, dirty=1, opcode=CoreOp.WRITE_BACK)
    bench.rsp(2, 3, 3, CoreRsp.RSP_WB_COMP)
    assert bench.model.dir_state(LINE) == NONE_STATE
    bench.req(3, 1, CoreOp.EVICT, LINE)
    bench.rsp(3, 1, 4, CoreRsp.RSP_WB_COMP)
    bench.req(1, 1, CoreOp.READ_SHARED, LINE)
    bench.commit(LINE, 0, tracker=4, mode=DirMode.OWNER, payload=1, dirty=1)
    bench.data(1, 1, 4, DataResp.DATA_EXCLUSIVE, LINE)
    bench.compack(4, 1)
    bench.req(1, 2, CoreOp.EVICT, LINE)
    bench.commit(LINE, 0, tracker=4, mode=DirMode.NONE, dirty=1, opcode=CoreOp.EVICT)
    bench.rsp(1, 2, 4, CoreRsp.RSP_WB_COMP)
    assert bench.model.finish() == []


def test_victim_eviction_with_dirty_ack():
    print("a miss replaces an owned line: back-invalidation and memory write")
    bench = Bench()
    bench.init()
    bench.model.set_partition(0, way_mask=0b1)
    bench.model.config_settled()
    bench.req(3, 1, CoreOp.READ_UNIQUE, LINE)
    bench.commit(LINE, 0, tracker=2, mode=DirMode.OWNER, payload=3, alloc=1)
    bench.data(3, 1, 2, DataResp.DATA_UNIQUE, LINE)
    bench.compack(2, 3)
    bench.model.store(LINE, pattern(LINE, 4))
    bench.req(6, 1, CoreOp.READ_SHARED, OTHER)
    bench.commit(OTHER, 0, tracker=9, mode=DirMode.OWNER, payload=6, alloc=1)
    bench.model.check_holders(LINE, {3: "M"})
    bench.snoop(9, [3], LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(9, [3], dirty=3, line=LINE)
    bench.write_line(20, LINE, pattern(LINE, 4))
    bench.ar(9, OTHER)
    bench.r(9, OTHER)
    bench.data(6, 1, 9, DataResp.DATA_EXCLUSIVE, OTHER)
    bench.compack(9, 6)
    assert bench.model.dir_state(LINE).present is False
    assert bench.model.finish() == []


def test_no_alloc_reads():
    print("partition with an empty way mask gets no_alloc; CompAckData goes to memory")
    bench = Bench()
    bench.init()
    bench.model.set_partition(1, way_mask=0)
    bench.model.config_settled()
    bench.req(4, 1, CoreOp.READ_SHARED, LINE, part=1)
    bench.data(4, 1, 3, DataResp.DATA_SHARED, LINE, no_alloc=1)
    bench.compack(3, 4)
    bench.req(4, 2, CoreOp.READ_UNIQUE, LINE, part=1)
    bench.data(4, 2, 3, DataResp.DATA_UNIQUE, LINE, no_alloc=1)
    bench.model.store(LINE, pattern(LINE, 2))
    bench.compack(3, 4, data=pattern(LINE, 2))
    bench.write_line(0, LINE, pattern(LINE, 2))
    assert bench.model.slices[0].misses == [0, 2, 0, 0]
    assert bench.model.finish() == []


def test_no_alloc_while_a_miss_holds_the_last_way():
    print("a miss waiting for memory has taken the only way, so a second miss gets no_alloc")
    bench = Bench()
    bench.init()
    bench.model.set_partition(0, way_mask=0b1)
    bench.model.config_settled()
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    bench.ar(1, LINE)
    bench.req(1, 1, CoreOp.READ_SHARED, OTHER)
    bench.ar(2, OTHER)
    bench.r(2, OTHER)
    bench.data(1, 1, 2, DataResp.DATA_SHARED, OTHER, no_alloc=1)
    bench.compack(2, 1)
    bench.r(1, LINE)
    bench.commit(LINE, 0, tracker=1, mode=DirMode.OWNER, payload=0, alloc=1)
    bench.data(0, 1, 1, DataResp.DATA_EXCLUSIVE, LINE)
    bench.compack(1, 0)
    assert bench.model.finish() == []


def test_no_alloc_while_misses_of_two_partitions_hold_the_ways():
    print("misses of partitions 0 and 1 hold both shared ways, so partition 2 gets no_alloc")
    bench = Bench()
    bench.init()
    bench.model.set_partition(0, way_mask=0b001)
    bench.model.set_partition(1, way_mask=0b011)
    bench.model.set_partition(2, way_mask=0b011)
    bench.model.config_settled()
    bench.req(1, 1, CoreOp.READ_UNIQUE, LINE, part=1)
    bench.req(0, 1, CoreOp.READ_SHARED, LINE + 0x400, part=0)
    bench.req(2, 1, CoreOp.READ_SHARED, OTHER, part=2)
    bench.data(2, 1, 3, DataResp.DATA_SHARED, OTHER, no_alloc=1)
    bench.compack(3, 2)
    bench.commit(LINE, 1, tracker=1, mode=DirMode.OWNER, payload=1, alloc=1, part=1)
    bench.data(1, 1, 1, DataResp.DATA_UNIQUE, LINE)
    bench.compack(1, 1)
    bench.commit(LINE + 0x400, 0, tracker=2, mode=DirMode.OWNER, payload=0, alloc=1)
    bench.data(0, 1, 2, DataResp.DATA_EXCLUSIVE, LINE + 0x400)
    bench.compack(2, 0)
    assert bench.model.finish() == []


def test_writeback_retires_before_its_comp_transfers():
    print("a ReadUnique takes effect, on the WriteBack's tracker, while RspWbComp waits")
    bench = Bench()
    bench.init()
    bench.req(2, 1, CoreOp.READ_UNIQUE, LINE)
    bench.commit(LINE, 0, tracker=1, mode=DirMode.OWNER, payload=2, alloc=1)
    bench.data(2, 1, 1, DataResp.DATA_UNIQUE, LINE)
    bench.compack(1, 2)
    bench.model.store(LINE, pattern(LINE, 5))
    bench.req(2, 2, CoreOp.WRITE_BACK, LINE)
    bench.req(4, 1, CoreOp.READ_UNIQUE, LINE)
    bench.rsp(2, 2, 3, CoreRsp.RSP_PULL)
    bench.wdata(3, pattern(LINE, 5))
    bench.commit(LINE, 0, tracker=3, mode=DirMode.NONE, dirty=1, opcode=CoreOp.WRITE_BACK)
    bench.commit(LINE, 0, tracker=3, mode=DirMode.OWNER, payload=4, dirty=1,
                 opcode=CoreOp.READ_UNIQUE)
    bench.data(4, 1, 3, DataResp.DATA_UNIQUE, LINE)
    bench.rsp(2, 2, 3, CoreRsp.RSP_WB_COMP)
    bench.compack(3, 4)
    assert bench.model.dir_state(LINE) == owner(4)
    assert bench.model.finish() == []


def test_evict_retires_before_its_comp_transfers():
    print("a clearing Evict and a silent Evict retire while their RspWbComp wait")
    bench = Bench()
    bench.init()
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    bench.commit(LINE, 0, tracker=1, mode=DirMode.OWNER, payload=0, alloc=1)
    bench.data(0, 1, 1, DataResp.DATA_EXCLUSIVE, LINE)
    bench.compack(1, 0)
    bench.req(0, 2, CoreOp.EVICT, LINE)
    bench.req(1, 1, CoreOp.READ_SHARED, LINE)
    bench.commit(LINE, 0, tracker=2, mode=DirMode.NONE, opcode=CoreOp.EVICT)
    bench.commit(LINE, 0, tracker=2, mode=DirMode.OWNER, payload=1)
    bench.data(1, 1, 2, DataResp.DATA_EXCLUSIVE, LINE)
    bench.rsp(0, 2, 2, CoreRsp.RSP_WB_COMP)
    bench.compack(2, 1)
    fill_shared(bench, OTHER)
    bench.req(1, 2, CoreOp.EVICT, OTHER)
    bench.req(2, 1, CoreOp.READ_SHARED, OTHER)
    bench.data(2, 1, 4, DataResp.DATA_SHARED, OTHER)
    bench.rsp(1, 2, 4, CoreRsp.RSP_WB_COMP)
    bench.compack(4, 2)
    assert bench.model.finish() == []


def test_writeback_loses_race_to_read_unique():
    print("a WriteBack admitted after a ReadUnique: AckData now, pulled data dropped later")
    bench = Bench()
    bench.init()
    bench.req(0, 1, CoreOp.READ_UNIQUE, LINE)
    bench.commit(LINE, 1, tracker=1, mode=DirMode.OWNER, payload=0, alloc=1)
    bench.data(0, 1, 1, DataResp.DATA_UNIQUE, LINE)
    bench.compack(1, 0)
    bench.model.store(LINE, pattern(LINE, 1))
    bench.req(5, 1, CoreOp.READ_UNIQUE, LINE, part=2)
    bench.req(0, 2, CoreOp.WRITE_BACK, LINE)
    bench.snoop(2, [0], LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(2, [0], dirty=0, line=LINE)
    bench.commit(LINE, 1, tracker=2, mode=DirMode.OWNER, payload=5, dirty=1)
    bench.data(5, 1, 2, DataResp.DATA_UNIQUE, LINE)
    bench.compack(2, 5)
    bench.rsp(0, 2, 3, CoreRsp.RSP_PULL)
    bench.wdata(3, pattern(LINE, 1))
    bench.rsp(0, 2, 3, CoreRsp.RSP_WB_COMP)
    assert bench.model.dir_state(LINE) == owner(5)
    assert bench.model.finish() == []


def test_upgrade_race_second_gets_data_unique():
    print("two sharers upgrade: the second is invalidated and gets DataUnique")
    bench = Bench()
    bench.init()
    fill_shared(bench)
    bench.req(0, 2, CoreOp.CLEAN_UNIQUE, LINE)
    bench.req(1, 2, CoreOp.CLEAN_UNIQUE, LINE, part=1)
    bench.snoop(10, [1, 2, 3], LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(10, [1, 2, 3])
    bench.commit(LINE, 2, tracker=10, mode=DirMode.OWNER, payload=0)
    bench.data(0, 2, 10, DataResp.DATA_UNIQUE, LINE)
    bench.compack(10, 0)
    bench.model.store(LINE, pattern(LINE, 3))
    bench.snoop(11, [0], LINE, SnpOp.SNP_INVALIDATE)
    bench.acks(11, [0], dirty=0, line=LINE)
    bench.commit(LINE, 2, tracker=11, mode=DirMode.OWNER, payload=1, dirty=1)
    bench.data(1, 2, 11, DataResp.DATA_UNIQUE, LINE)
    bench.compack(11, 1)
    assert bench.model.finish() == []


def test_memory_write_older_version_then_superseded():
    print("a victim write of version 1 lands after the owner wrote version 2")
    bench = Bench()
    bench.init()
    bench.req(0, 1, CoreOp.READ_UNIQUE, LINE)
    bench.commit(LINE, 0, tracker=1, mode=DirMode.OWNER, payload=0, alloc=1)
    bench.data(0, 1, 1, DataResp.DATA_UNIQUE, LINE)
    bench.compack(1, 0)
    bench.model.store(LINE, pattern(LINE, 1))
    bench.model.store(LINE, pattern(LINE, 2))
    bench.aw(4, LINE)
    bench.w(pattern(LINE, 1))
    bench.b(4)
    assert bench.model.finish(holders=lambda line: {0: "M"} if line == LINE else {}) == []


def test_error_events_from_port_traffic():
    print("bad opcode, stray ack, stray write data and AXI errors are expected in the log")
    bench = Bench()
    bench.init()
    bench.req(0, 1, 6, LINE)
    bench.ack(3, 0, Ack.ACK_NO_DATA)
    bench.wdata(9, 0)
    bench.error(Err.BAD_OPCODE)
    bench.error(Err.BAD_ACK)
    bench.error(Err.BAD_WRITE_DATA)
    bench.req(0, 2, CoreOp.READ_SHARED, LINE)
    bench.commit(LINE, 0, tracker=1, mode=DirMode.OWNER, payload=0, alloc=1)
    bench.ar(1, LINE)
    bench.r(1, LINE, errors=0b0100)
    bench.error(Err.AXI_READ)
    bench.data(0, 2, 1, DataResp.DATA_EXCLUSIVE, LINE)
    assert bench.model.golden.current(LINE)[1] == 0b0100
    bench.compack(1, 0)
    bench.aw(2, OTHER)
    bench.w(pattern(OTHER))
    bench.b(2, resp=2)
    bench.error(Err.AXI_WRITE)
    assert bench.model.finish() == []


def test_full_build_cluster_snoop():
    print("full build: ReadUnique over two cluster bits snoops eight cores less the requester")
    bench = Bench("full")
    bench.init()
    line = 0x4321
    bench.req(9, 1, CoreOp.READ_SHARED, line, s=3)
    bench.commit(line, 15, tracker=47, mode=DirMode.OWNER, payload=9, alloc=1, s=3)
    bench.data(9, 1, 47, DataResp.DATA_EXCLUSIVE, line, s=3)
    bench.compack(47, 9, s=3)
    bench.req(30, 1, CoreOp.READ_SHARED, line, part=15, s=3)
    bench.snoop(0, [9], line, SnpOp.SNP_SHARED, s=3)
    bench.acks(0, [9], s=3)
    bench.commit(line, 15, tracker=0, mode=DirMode.CLUSTER, payload=0b10000100, s=3)
    bench.data(30, 1, 0, DataResp.DATA_SHARED, line, s=3)
    bench.compack(0, 30, s=3)
    bench.req(8, 1, CoreOp.READ_UNIQUE, line, part=3, s=3)
    targets = [9, 10, 11, 28, 29, 30, 31]
    bench.snoop(12, targets, line, SnpOp.SNP_INVALIDATE, s=3)
    bench.acks(12, targets, s=3)
    bench.commit(line, 15, tracker=12, mode=DirMode.OWNER, payload=8, s=3)
    bench.data(8, 1, 12, DataResp.DATA_UNIQUE, line, s=3)
    bench.compack(12, 8, s=3)
    assert bench.model.finish() == []


def test_predict_follows_the_outcome_table():
    print("predictions for each directory state")
    bench = Bench()
    bench.init()
    model = bench.model
    assert model.predict(0, CoreOp.READ_SHARED, LINE) == (
        {("data", DataResp.DATA_EXCLUSIVE)}, None, frozenset(), owner(0))
    fill_shared(bench)
    assert model.predict(5, CoreOp.READ_SHARED, LINE) == (
        {("data", DataResp.DATA_SHARED)}, None, frozenset(), clusters(0b11))
    assert model.predict(1, CoreOp.CLEAN_UNIQUE, LINE) == (
        {("data", DataResp.DATA_UNIQUE)}, SnpOp.SNP_INVALIDATE, frozenset({0, 2, 3}), owner(1))
    assert model.predict(1, CoreOp.EVICT, LINE)[3] == clusters(0b01)
    owned = Bench()
    owned.init()
    owned.req(6, 1, CoreOp.READ_SHARED, LINE)
    owned.commit(LINE, 0, tracker=1, mode=DirMode.OWNER, payload=6, alloc=1)
    owned.data(6, 1, 1, DataResp.DATA_EXCLUSIVE, LINE)
    owned.compack(1, 6)
    assert owned.model.predict(1, CoreOp.READ_SHARED, LINE) == (
        {("data", DataResp.DATA_SHARED)}, SnpOp.SNP_SHARED, frozenset({6}), clusters(0b11))
    assert owned.model.predict(6, CoreOp.CLEAN_UNIQUE, LINE) == (
        {("rsp", CoreRsp.RSP_COMP)}, None, frozenset(), owner(6))
    assert owned.model.predict(6, CoreOp.WRITE_BACK, LINE)[3] == NONE_STATE
