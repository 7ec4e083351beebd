# Payload codec tests

import pytest

from kls_model import decode, encode, fields, width

# Expected values below were worked out by hand from the field order and widths.


def test_widths_per_build():
    print("checking struct widths of both builds")
    expected = {
        "small": {"core_req": 64, "core_wdata": 1034, "core_rsp": 19, "core_data": 1048,
                  "snp_req": 64, "snp_ack": 1039, "io_req": 66, "io_wdata": 266,
                  "io_rsp": 276, "axi_aw": 67, "axi_w": 290, "axi_b": 8, "axi_ar": 67,
                  "axi_r": 265, "event": 104},
        "full": {"core_req": 68, "core_wdata": 1034, "core_rsp": 21, "core_data": 1050,
                 "snp_req": 88, "snp_ack": 1041, "io_req": 72, "io_wdata": 266,
                 "io_rsp": 276, "axi_aw": 67, "axi_w": 290, "axi_b": 8, "axi_ar": 67,
                 "axi_r": 265, "event": 112},
    }
    for build, table in expected.items():
        for name, bits in table.items():
            assert width(name, build) == bits, (build, name)
            assert width(name + "_t", build) == bits


def test_core_req_small_example():
    value = encode("core_req", {"txn_id": 0xA5, "part": 2, "core": 5,
                                "addr": 0x123456789A80, "opcode": 1}, "small")
    assert value == 0xA5A891A2B3C4D401
    assert decode("core_req_t", 0xA5A891A2B3C4D401, "small") == {
        "txn_id": 0xA5, "part": 2, "core": 5, "addr": 0x123456789A80, "opcode": 1}


def test_core_rsp_full_example():
    value = encode("core_rsp", {"tracker": 0x2F, "txn_id": 0x3C, "core": 0x11, "rsp": 2},
                   "full")
    assert value == 0x179E46
    assert decode("core_rsp", 0x179E46, "full") == {
        "tracker": 0x2F, "txn_id": 0x3C, "core": 0x11, "rsp": 2}


def test_core_data_full_positions():
    assert encode("core_data", {"poison": 0b1000}, "full") == 1 << 1049
    assert encode("core_data", {"data": 1 << 768}, "full") == 1 << (22 + 768)
    assert encode("core_data", {"tracker": 1}, "full") == 1 << 16
    assert encode("core_data", {"txn_id": 1}, "full") == 1 << 8
    assert encode("core_data", {"core": 0x1F}, "full") == 0x1F << 3
    assert encode("core_data", {"no_alloc": 1}, "full") == 1 << 2
    assert encode("core_data", {"resp": 2}, "full") == 2


def test_event_small_positions():
    assert encode("event", {"err": 0xF}, "small") == 0xF << 99
    assert encode("event", {"err_set": 1}, "small") == 1 << 89
    assert encode("event", {"err_way": 1}, "small") == 1 << 86
    assert encode("event", {"kind": 1}, "small") == 1 << 83
    assert encode("event", {"tracker": 1}, "small") == 1 << 69
    assert encode("event", {"set": 0x3FF}, "small") == 0x3FF << 59
    assert encode("event", {"way": 7}, "small") == 7 << 56
    assert encode("event", {"line_valid": 1}, "small") == 1 << 55
    assert encode("event", {"line_addr": 1}, "small") == 1 << 14
    assert encode("event", {"dir_mode": 2}, "small") == 2 << 8
    assert encode("event", {"dir": 0xFF}, "small") == 0xFF


def test_event_full_positions():
    assert encode("event", {"err": 1}, "full") == 1 << 107
    assert encode("event", {"kind": 4}, "full") == 4 << 90
    assert encode("event", {"way": 1}, "full") == 1 << 60
    assert encode("event", {"line_part": 1}, "full") == 1 << 14
    assert encode("event", {"dir": 0x3FF}, "full") == 0x3FF


def test_snoop_and_axi_positions():
    assert encode("snp_req", {"targets": 1}, "full") == 1 << 50
    assert encode("snp_req", {"snoop_id": 1}, "full") == 1 << 82
    assert encode("snp_req", {"targets": 0x80}, "small") == 0x80 << 50
    assert encode("axi_ar", {"id": 1, "len": 3, "size": 5, "burst": 1}, "small") == \
        (1 << 61) | (3 << 5) | (5 << 2) | 1
    assert encode("axi_w", {"strb": 1, "last": 1, "user": 1}, "full") == (1 << 2) | 3
    assert encode("axi_r", {"id": 0x3F, "resp": 2, "last": 1}, "small") == \
        (0x3F << 259) | (2 << 1) | 1
    assert encode("axi_b", {"id": 5, "resp": 2}, "small") == 0x16
    assert encode("io_req", {"target_core_valid": 1}, "small") == 1 << 54


def test_round_trip_all_ones():
    print("round trip of every struct with all fields at their maximum")
    for build in ("small", "full"):
        for name in ("core_req", "core_wdata", "core_rsp", "core_data", "snp_req", "snp_ack",
                     "io_req", "io_wdata", "io_rsp", "axi_aw", "axi_w", "axi_b", "axi_ar",
                     "axi_r", "event"):
            values = {field: (1 << bits) - 1 for field, bits in fields(name, build)}
            packed = encode(name, values, build)
            assert packed == (1 << width(name, build)) - 1
            assert decode(name, packed, build) == values


def test_rejects_bad_values():
    with pytest.raises(ValueError):
        encode("core_req", {"core": 8}, "small")
    with pytest.raises(ValueError):
        encode("core_req", {"bogus": 1}, "small")
    with pytest.raises(ValueError):
        decode("core_rsp", 1 << 19, "small")
    with pytest.raises(KeyError):
        fields("no_such_struct", "small")
