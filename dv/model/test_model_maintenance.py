# Line deletion, suspect table, maintenance responses and counters

import pytest

from kls_model import CoreOp, DataResp, DirMode, Err, EventKind, Violation, encode
from kls_model.cache import Entry
from kls_model.maintenance import (RSP_DONE, RSP_NOT_SERVED, WINDOW_MAX, WINDOW_MIN,
                                   DeletionMap, SuspectTable, background_victim, command_word,
                                   decode_tag, map_word, tag_word)
from model_bench import Bench
from test_model_flows import LINE, OTHER

SET = LINE & 0x3FF


def flagged(check, action, *args, **kwargs):
    with pytest.raises(Violation) as caught:
        action(*args, **kwargs)
    assert caught.value.check == check, str(caught.value)
    print(f"flagged as expected: {caught.value}")
    return caught.value


def started():
    bench = Bench()
    bench.init()
    return bench


def error(bench, code, set_index, way, cycle=None, kind=EventKind.ERROR, s=0):
    if cycle is not None:
        bench.model.cycle = cycle
    bench.model.event(s, encode("event", {"kind": kind, "err": code, "err_set": set_index,
                                          "err_way": way, "set": set_index, "way": way},
                                bench.build))


def owned(bench, core, line=LINE, way=0, tracker=1, part=0, txn=1):
    bench.req(core, txn, CoreOp.READ_UNIQUE, line, part=part)
    bench.commit(line, way, tracker=tracker, mode=DirMode.OWNER, payload=core, alloc=1,
                 part=part, opcode=CoreOp.READ_UNIQUE)
    bench.ar(tracker, line)
    bench.r(tracker, line)
    bench.data(core, txn, tracker, DataResp.DATA_UNIQUE, line)
    bench.compack(tracker, core)


# Response layouts, worked out from the register map

def test_command_word_layout():
    print("bits 25:0 of a response repeat SET, WAY and OP of MAINT_CMD")
    assert command_word(0, 830, 2) == 0x0002033E
    assert command_word(3, 1, 5) == 0x03050001
    assert RSP_DONE == 0x4000000000000000
    assert RSP_NOT_SERVED == 0x8000000000000000


def test_tag_word_layout():
    print("tag read: VALID 0, DIRTY 1, STASH 2, POISON 6:3, PART 10:7, DIR_MODE 12:11, "
          "DIR 22:13, TAG 53:23, UNCORRECTABLE 54, DELETED 55")
    word = tag_word(True, dirty=True, stash=False, poison=0b0101, part=3, dir_mode=1,
                    dir_payload=5, line=0x12345678ABC, deleted=False)
    tag = 0x12345678ABC >> 10
    expected = (1 << 62) | 0b1 | 0b10 | (0b0101 << 3) | (3 << 7) | (1 << 11) | (5 << 13)
    expected |= tag << 23
    assert word == expected
    fields = decode_tag(word | (1 << 55))
    assert fields["tag"] == tag and fields["poison"] == 5 and fields["deleted"] == 1
    assert tag_word(False, uncorrectable=True) == (1 << 62) | (1 << 54)
    assert map_word(0b101, True) == (1 << 62) | 0b101 | (1 << 16)


# Suspect table

def test_third_error_within_window_deletes():
    print("three corrected errors on one entry within 2^20 cycles request its deletion")
    table = SuspectTable()
    assert table.error(100, 7, 2) == "count"
    assert table.error(5000, 7, 2) == "count"
    assert table.live(5000) == [(7, 2, 2)]
    assert table.error(100 + WINDOW_MIN - 1, 7, 2) == "delete"
    assert table.live(100 + WINDOW_MIN - 1) == []


def test_third_error_after_window_starts_again():
    print("the third error 2^20 + 2^16 cycles after the first finds the entry free")
    table = SuspectTable()
    table.error(0, 7, 2)
    table.error(10, 7, 2)
    assert table.error(WINDOW_MAX, 7, 2) == "count"
    assert table.live(WINDOW_MAX) == [(7, 2, 1)]


def test_error_inside_window_band_is_either():
    print("between 2^20 and 2^20 + 2^16 cycles the slice may count or start again")
    table = SuspectTable()
    table.error(0, 7, 2)
    table.error(10, 7, 2)
    assert table.error(WINDOW_MIN, 7, 2) == "either"
    assert WINDOW_MIN == 1 << 20 and WINDOW_MAX == (1 << 20) + (1 << 16)


def test_overflow_and_reuse_after_window():
    print("a 17th entry overflows while 16 are live, and fits once their windows pass")
    table = SuspectTable()
    for index in range(16):
        assert table.error(index, index, 0) == "count"
    assert table.error(100, 16, 0) == "overflow"
    assert table.overflow == 1
    assert table.error(200, 3, 0) == "count"
    assert table.error(WINDOW_MAX + 20, 16, 0) == "count"
    assert table.live(WINDOW_MAX + 20) == [(16, 0, 1)]


# Deletion map

def test_map_rows():
    print("delete and restore bits, and the rewrite of an uncorrectable row")
    rows = DeletionMap(8)
    rows.delete(4, 1)
    rows.delete(4, 6)
    assert rows.row(4) == 0b01000010
    rows.restore(4, 1)
    assert rows.row(4) == 0b01000000
    rows.fatal(9)
    assert all(rows.deleted(9, way) for way in range(8))
    assert rows.read(9)[0] == (1 << 62) | (1 << 16) | 0xFF
    rows.restore(9, 3)
    assert rows.row(9) == 0b11110111
    rows.fatal(10)
    rows.delete(10, 0)
    assert rows.row(10) == 0xFF and not rows.read(10)[0] & (1 << 16)


# Deletion through the model

def test_deletion_command_response_and_no_allocation():
    print("a deletion reports EvDeleted, answers DONE with the command, and its way stays empty")
    bench = started()
    model = bench.model
    model.maint_command(0, 0, SET, 6)
    bench.deleted(SET, 6)
    model.maint_response(0, RSP_DONE | command_word(0, SET, 6))
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    flagged("deleted", bench.commit, LINE, 6, tracker=1, mode=DirMode.OWNER, payload=0,
            alloc=1)


def test_restore_allows_allocation():
    print("after a restore the way can be allocated again")
    bench = started()
    model = bench.model
    model.maint_command(0, 0, SET, 6)
    bench.deleted(SET, 6)
    model.maint_response(0, RSP_DONE | command_word(0, SET, 6))
    model.maint_command(0, 3, SET, 6)
    model.maint_response(0, RSP_DONE | command_word(3, SET, 6))
    owned(bench, 0, way=6)
    assert model.occupancy(0, 0) == 1


def test_deletion_answered_before_evdeleted():
    bench = started()
    bench.model.maint_command(0, 0, SET, 6)
    flagged("maintenance", bench.model.maint_response, 0, RSP_DONE | command_word(0, SET, 6))


def test_not_served_is_flagged():
    bench = started()
    bench.model.maint_command(0, 1, SET, 6)
    flagged("maintenance", bench.model.maint_response, 0,
            RSP_NOT_SERVED | command_word(1, SET, 6))


def test_deletion_without_cause():
    print("an unasked deletion is taken as an isolated entry and flagged when no ErrTagFatal follows")
    bench = started()
    bench.deleted(SET, 2)
    flagged("error-log", bench.model.finish)


def test_deletion_never_reported():
    bench = started()
    bench.model.maint_command(0, 0, SET, 2)
    flagged("maintenance", bench.model.finish)


def test_deletion_of_dirty_line_frees_occupancy():
    print("a deleted line leaves the occupancy of its partition")
    bench = started()
    model = bench.model
    owned(bench, 0, way=3)
    model.store(LINE, 5)
    bench.req(0, 2, CoreOp.WRITE_BACK, LINE)
    bench.rsp(0, 2, 2, 1)
    bench.wdata(2, 5)
    bench.commit(LINE, 3, tracker=2, dirty=1, opcode=CoreOp.WRITE_BACK)
    bench.rsp(0, 2, 2, 2)
    model.maint_command(0, 0, SET, 3)
    bench.write_line(47, LINE, 5)
    bench.deleted(SET, 3)
    assert model.occupancy(0, 0) == 0
    model.maint_response(0, RSP_DONE | command_word(0, SET, 3))
    assert model.finish() == []


def test_tag_read_matches_shadow():
    print("a tag read gives the shadow entry with its deletion bit")
    bench = started()
    model = bench.model
    owned(bench, 2, way=1, part=1)
    model.maint_command(0, 1, SET, 1)
    good = tag_word(True, part=1, dir_mode=DirMode.OWNER, dir_payload=2, line=LINE)
    model.maint_response(0, good)
    model.maint_command(0, 1, SET, 1)
    flagged("maintenance", model.maint_response, 0, good | (1 << 55))
    model.maint_command(0, 2, SET, 0)
    model.maint_response(0, map_word(0))


def test_tag_read_poison():
    print("the POISON field of a line without an owner follows the poisoned beats")
    bench = started()
    model = bench.model
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    bench.commit(LINE, 0, tracker=1, mode=DirMode.OWNER, payload=0, alloc=1)
    bench.ar(1, LINE)
    bench.r(1, LINE, errors=0b0100)
    bench.data(0, 1, 1, DataResp.DATA_EXCLUSIVE, LINE)
    bench.compack(1, 0)
    bench.req(0, 2, CoreOp.EVICT, LINE)
    bench.commit(LINE, 0, tracker=2, opcode=CoreOp.EVICT)
    bench.rsp(0, 2, 2, 2)
    model.maint_command(0, 1, SET, 0)
    flagged("maintenance", model.maint_response, 0, tag_word(True, line=LINE))
    model.maint_command(0, 1, SET, 0)
    model.maint_response(0, tag_word(True, poison=0b0100, line=LINE))


def test_queue_limit():
    print("a fifth command or response for one slice, or a slice out of range, is refused")
    bench = started()
    model = bench.model
    for way in range(4):
        assert not model.maint_refuses(0)
        model.maint_command(0, 2, SET, way)
    assert model.maint_refuses(0)
    assert not model.maint_refuses(1)
    assert model.maint_refuses(2)
    model.maint_response(0, map_word(0))
    assert not model.maint_refuses(0)


# Uncorrectable tag and map rows

def test_uncorrectable_tag_keeps_occupancy():
    print("ErrTagFatal with no holder: the deletion keeps the line in the occupancy, even after a restore")
    bench = started()
    model = bench.model
    owned(bench, 0, way=4)
    bench.req(0, 2, CoreOp.EVICT, LINE)
    bench.commit(LINE, 4, tracker=2, opcode=CoreOp.EVICT)
    bench.rsp(0, 2, 2, 2)
    model.expect_error(Err.TAG_FATAL, 3)
    error(bench, Err.TAG_FATAL, SET, 4, cycle=100)
    error(bench, Err.TAG_FATAL, SET, 4, cycle=104)
    model.maint_command(0, 1, SET, 4)
    model.maint_response(0, tag_word(False, uncorrectable=True))
    bench.deleted(SET, 4)
    error(bench, Err.TAG_FATAL, SET, 4, cycle=110)
    assert model.occupancy(0, 0) == 1
    assert not model.dir_state(LINE).present
    model.maint_command(0, 1, SET, 4)
    model.maint_response(0, tag_word(False, uncorrectable=True, deleted=True))
    bench.req(1, 1, CoreOp.READ_SHARED, OTHER)
    flagged("deleted", bench.commit, OTHER, 4, tracker=3, mode=DirMode.OWNER, payload=1,
            alloc=1)


def test_restore_after_uncorrectable_tag():
    bench = started()
    model = bench.model
    owned(bench, 0, way=4)
    bench.req(0, 2, CoreOp.EVICT, LINE)
    bench.commit(LINE, 4, tracker=2, opcode=CoreOp.EVICT)
    bench.rsp(0, 2, 2, 2)
    model.expect_error(Err.TAG_FATAL)
    error(bench, Err.TAG_FATAL, SET, 4)
    bench.deleted(SET, 4)
    model.maint_command(0, 3, SET, 4)
    model.maint_response(0, RSP_DONE | command_word(3, SET, 4))
    model.maint_command(0, 1, SET, 4)
    flagged("maintenance", model.maint_response, 0, tag_word(False, uncorrectable=True))
    owned(bench, 1, line=OTHER, way=4, tracker=3)
    assert model.occupancy(0, 0) == 2


def test_uncorrectable_tag_rewritten_by_holder():
    print("a request that held the bad entry writes it again, so the deletion lowers the occupancy")
    bench = started()
    model = bench.model
    bench.req(0, 1, CoreOp.READ_UNIQUE, LINE)
    model.expect_error(Err.TAG_FATAL)
    error(bench, Err.TAG_FATAL, SET, 4)
    bench.commit(LINE, 4, tracker=1, mode=DirMode.OWNER, payload=0, alloc=1,
                 opcode=CoreOp.READ_UNIQUE)
    bench.ar(1, LINE)
    bench.r(1, LINE)
    bench.data(0, 1, 1, DataResp.DATA_UNIQUE, LINE)
    bench.compack(1, 0)
    bench.snoop(47, [0], LINE, 0)
    bench.acks(47, [0])
    model.event(0, encode("event", {"kind": EventKind.DELETED, "tracker": 47, "set": SET,
                                    "way": 4}, bench.build))
    assert model.occupancy(0, 0) == 0
    assert model.finish() == []


def test_error_of_deleted_way():
    print("a report of a deleted way may trail its EvDeleted by the report latency only")
    bench = started()
    model = bench.model
    model.maint_command(0, 0, SET, 6)
    model.cycle = 1000
    bench.deleted(SET, 6)
    model.expect_error(Err.TAG_CORRECTED, 2)
    error(bench, Err.TAG_CORRECTED, SET, 6, cycle=1010)
    flagged("error-log", error, bench, Err.TAG_CORRECTED, SET, 6, cycle=1017)


def test_way_beyond_build():
    print("a command for way 8 of the small build is answered NOT_SERVED")
    bench = started()
    model = bench.model
    model.maint_command(0, 0, SET, 8)
    model.maint_response(0, RSP_NOT_SERVED | command_word(0, SET, 8))
    model.maint_command(0, 0, SET, 8)
    flagged("maintenance", model.maint_response, 0, RSP_DONE | command_word(0, SET, 8))


def test_uncorrectable_map_row_blocks_the_set():
    print("ErrMapFatal makes every way of the set count as deleted until a command writes it")
    bench = started()
    model = bench.model
    model.expect_error(Err.MAP_FATAL)
    error(bench, Err.MAP_FATAL, SET, 0)
    model.maint_command(0, 2, SET, 0)
    flagged("maintenance", model.maint_response, 0, map_word(0x00, True))
    model.maint_command(0, 2, SET, 0)
    model.maint_response(0, map_word(0xFF, True))
    bench.req(0, 1, CoreOp.READ_SHARED, LINE)
    flagged("deleted", bench.commit, LINE, 5, tracker=1, mode=DirMode.OWNER, payload=0,
            alloc=1)


def test_line_stays_under_uncorrectable_map_row():
    print("a line already in a set whose map row goes bad may still be committed in place")
    bench = started()
    model = bench.model
    owned(bench, 0, way=2)
    model.expect_error(Err.MAP_FATAL)
    error(bench, Err.MAP_FATAL, SET, 0)
    bench.req(0, 2, CoreOp.EVICT, LINE)
    bench.commit(LINE, 2, tracker=2, opcode=CoreOp.EVICT)
    bench.rsp(0, 2, 2, 2)
    assert model.finish() == []


def test_restore_rewrites_uncorrectable_row():
    bench = started()
    model = bench.model
    model.expect_error(Err.MAP_FATAL)
    error(bench, Err.MAP_FATAL, SET, 0)
    model.maint_command(0, 3, SET, 5)
    model.maint_response(0, RSP_DONE | command_word(3, SET, 5))
    model.maint_command(0, 2, SET, 0)
    model.maint_response(0, map_word(0xDF))
    owned(bench, 0, way=5)
    bench.req(1, 1, CoreOp.READ_SHARED, OTHER)
    flagged("deleted", bench.commit, OTHER, 4, tracker=3, mode=DirMode.OWNER, payload=1,
            alloc=1)


# Suspect table through the model

def test_suspect_deletion_expected():
    print("the third ErrTagCorrected within the window must end in an EvDeleted")
    bench = started()
    model = bench.model
    model.expect_error(Err.TAG_CORRECTED, 3)
    for cycle in (10, 2000, 900000):
        error(bench, Err.TAG_CORRECTED, SET, 2, cycle=cycle)
    flagged("deleted", model.finish)


def test_suspect_deletion_reported():
    bench = started()
    model = bench.model
    model.expect_error(Err.DATA_CORRECTED, 3)
    for cycle in (10, 2000, 900000):
        error(bench, Err.DATA_CORRECTED, SET, 2, cycle=cycle)
    error(bench, Err.SUSPECT_DELETE, SET, 2, kind=EventKind.DELETED)
    assert model.finish() == []


def test_suspect_deletion_without_report():
    bench = started()
    model = bench.model
    model.expect_error(Err.DATA_CORRECTED, 3)
    for cycle in (10, 2000, 900000):
        error(bench, Err.DATA_CORRECTED, SET, 2, cycle=cycle)
    bench.deleted(SET, 2)
    flagged("error-log", model.finish)


def test_no_suspect_deletion_after_window():
    bench = started()
    model = bench.model
    model.expect_error(Err.POOL_CORRECTED, 3)
    for cycle in (10, 2000, 10 + WINDOW_MAX + 100):
        error(bench, Err.POOL_CORRECTED, SET, 2, cycle=cycle)
    bench.deleted(SET, 2)
    flagged("error-log", model.finish)


def test_map_corrected_is_not_suspect():
    bench = started()
    model = bench.model
    model.expect_error(Err.MAP_CORRECTED, 3)
    for cycle in (10, 20, 30):
        error(bench, Err.MAP_CORRECTED, SET, 2, cycle=cycle)
    assert model.finish() == []


def test_suspect_full():
    print("the 17th live entry is dropped with ErrSuspectFull")
    bench = started()
    model = bench.model
    model.expect_error(Err.TAG_CORRECTED, 17)
    for index in range(17):
        error(bench, Err.TAG_CORRECTED, index, 0, cycle=100 + index)
    flagged("error-log", model.finish)
    bench = started()
    bench.model.expect_error(Err.TAG_CORRECTED, 17)
    for index in range(17):
        error(bench, Err.TAG_CORRECTED, index, 0, cycle=100 + index)
    error(bench, Err.SUSPECT_FULL, 16, 0)
    assert bench.model.finish() == []


def test_suspect_full_without_overflow():
    bench = started()
    bench.model.expect_error(Err.TAG_CORRECTED, 1)
    error(bench, Err.TAG_CORRECTED, 1, 0, cycle=5)
    flagged("error-log", error, bench, Err.SUSPECT_FULL, 1, 0)


# Counters and EvNoAlloc

def test_counters_from_events():
    print("HITS and MISSES count read commits and EvNoAlloc; writes load them")
    bench = started()
    model = bench.model
    owned(bench, 0, part=1)
    bench.req(0, 2, CoreOp.EVICT, LINE, part=1)
    bench.commit(LINE, 0, tracker=2, opcode=CoreOp.EVICT, part=1)
    bench.rsp(0, 2, 2, 2)
    bench.req(1, 1, CoreOp.READ_SHARED, LINE, part=1)
    bench.commit(LINE, 0, tracker=3, mode=DirMode.OWNER, payload=1, hit=1, part=1,
                 opcode=CoreOp.READ_SHARED)
    bench.data(1, 1, 3, DataResp.DATA_EXCLUSIVE, LINE)
    bench.compack(3, 1)
    assert (model.counter(0, 1, "hits"), model.counter(0, 1, "misses")) == (1, 1)
    model.set_partition(2, way_mask=0)
    model.config_settled()
    bench.req(4, 1, CoreOp.READ_SHARED, OTHER, part=2)
    bench.data(4, 1, 4, DataResp.DATA_SHARED, OTHER, no_alloc=1)
    bench.compack(4, 4)
    assert model.counter(0, 2, "misses") == 1
    model.counter_written(0, 2, "misses", 0xFFFFFFFF)
    bench.req(4, 2, CoreOp.READ_SHARED, OTHER, part=2)
    bench.data(4, 2, 4, DataResp.DATA_SHARED, OTHER, no_alloc=1)
    bench.compack(4, 4)
    assert model.counter(0, 2, "misses") == 0
    assert model.finish() == []


def test_no_alloc_without_event():
    bench = started()
    model = bench.model
    model.set_partition(2, way_mask=0)
    model.config_settled()
    bench.req(4, 1, CoreOp.READ_SHARED, OTHER, part=2)
    flagged("event", bench.data, 4, 1, 4, DataResp.DATA_SHARED, OTHER, no_alloc=1, event=False)


def test_no_alloc_event_charges_other_partition():
    bench = started()
    flagged("payload", bench.model.event, 0, encode("event", {
        "kind": EventKind.NO_ALLOC, "opcode": CoreOp.READ_SHARED, "req_part": 2, "tracker": 4,
        "set": SET, "line_addr": LINE, "line_part": 1}, bench.build))


# Background eviction at the maximum

def test_background_victim():
    print("the lowest way with an own valid line outside the mask that no request uses")
    entries = {(9, way): Entry(True, 0x100 + way, part) for way, part in
               ((0, 1), (2, 0), (3, 0), (5, 0), (6, 0))}
    entries[(9, 1)] = Entry(False, 0, 0)
    assert background_victim(entries, 9, 0, 0xF0, 8) == 2
    assert background_victim(entries, 9, 0, 0xF0, 8, busy={2}) == 3
    assert background_victim(entries, 9, 0, 0xFC, 8) is None
    assert background_victim(entries, 9, 1, 0xFE, 8) == 0


def test_second_deletion_reports_nothing():
    print("a deletion of a deleted entry completes with DONE and reports no EvDeleted")
    bench = started()
    model = bench.model
    model.maint_command(0, 0, SET, 5)
    bench.deleted(SET, 5)
    model.maint_response(0, RSP_DONE | command_word(0, SET, 5))
    model.maint_command(0, 0, SET, 5)
    model.maint_response(0, RSP_DONE | command_word(0, SET, 5))
    assert model.finish() == []


def test_second_deletion_with_evdeleted():
    bench = started()
    model = bench.model
    model.maint_command(0, 0, SET, 5)
    bench.deleted(SET, 5)
    model.maint_response(0, RSP_DONE | command_word(0, SET, 5))
    model.maint_command(0, 0, SET, 5)
    flagged("deleted", bench.deleted, SET, 5)


def test_deletion_after_queued_restore_reports():
    print("a deletion queued behind a restore of the entry expects its EvDeleted")
    bench = started()
    model = bench.model
    model.maint_command(0, 0, SET, 5)
    bench.deleted(SET, 5)
    model.maint_response(0, RSP_DONE | command_word(0, SET, 5))
    model.maint_command(0, 3, SET, 5)
    model.maint_command(0, 0, SET, 5)
    model.maint_response(0, RSP_DONE | command_word(3, SET, 5))
    flagged("maintenance", model.maint_response, 0, RSP_DONE | command_word(0, SET, 5))


def test_declared_error_counts_once():
    print("a declared corrected error counts once, whether its report arrives or not")
    bench = started()
    model = bench.model
    model.expect_error(Err.POOL_CORRECTED, 3)
    for cycle in (10, 20, 30):
        model.cycle = cycle
        model.declare_corrected(0, SET, 2)
    error(bench, Err.POOL_CORRECTED, SET, 2, cycle=15)
    error(bench, Err.POOL_CORRECTED, SET, 2, cycle=35)
    error(bench, Err.SUSPECT_DELETE, SET, 2, kind=EventKind.DELETED)
    assert model.finish() == []


def test_declared_errors_below_three():
    bench = started()
    model = bench.model
    model.expect_error(Err.TAG_CORRECTED, 2)
    for cycle in (10, 20):
        model.cycle = cycle
        model.declare_corrected(0, SET, 2)
        error(bench, Err.TAG_CORRECTED, SET, 2, cycle=cycle)
    bench.deleted(SET, 2)
    flagged("error-log", model.finish)
