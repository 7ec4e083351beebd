# Channel payload codec

from .build import AXI_ID_BITS, ADDR_BITS, BEAT_BITS, BEATS_PER_LINE, LINE_ADDR_BITS, LINE_BITS
from .build import build_by_name


def _layouts(build):
    txn = build.txn_id_bits
    part = build.part_bits
    core = build.core_bits
    tracker = build.tracker_bits
    axi_addr = [("id", AXI_ID_BITS), ("addr", ADDR_BITS), ("len", 8), ("size", 3), ("burst", 2)]
    return {
        "core_req": [("txn_id", txn), ("part", part), ("core", core), ("addr", ADDR_BITS),
                     ("opcode", 3)],
        "core_wdata": [("poison", BEATS_PER_LINE), ("data", LINE_BITS), ("tracker", tracker)],
        "core_rsp": [("tracker", tracker), ("txn_id", txn), ("core", core), ("rsp", 2)],
        "core_data": [("poison", BEATS_PER_LINE), ("data", LINE_BITS), ("tracker", tracker),
                      ("txn_id", txn), ("core", core), ("no_alloc", 1), ("resp", 2)],
        "snp_req": [("snoop_id", tracker), ("targets", build.cores), ("addr", ADDR_BITS),
                    ("opcode", 2)],
        "snp_ack": [("poison", BEATS_PER_LINE), ("data", LINE_BITS), ("id", tracker),
                    ("core", core), ("ack", 2)],
        "io_req": [("txn_id", txn), ("target_core", core), ("target_core_valid", 1),
                   ("target_part", part), ("source_part", part), ("addr", ADDR_BITS),
                   ("opcode", 2)],
        "io_wdata": [("last", 1), ("poison", 1), ("data", BEAT_BITS), ("beat", 2),
                     ("tracker", tracker)],
        "io_rsp": [("last", 1), ("poison", 1), ("data", BEAT_BITS), ("beat", 2),
                   ("tracker", tracker), ("txn_id", txn), ("rsp", 2)],
        "axi_aw": list(axi_addr),
        "axi_w": [("data", BEAT_BITS), ("strb", BEAT_BITS // 8), ("last", 1), ("user", 1)],
        "axi_b": [("id", AXI_ID_BITS), ("resp", 2)],
        "axi_ar": list(axi_addr),
        "axi_r": [("id", AXI_ID_BITS), ("data", BEAT_BITS), ("resp", 2), ("last", 1)],
        "event": [("err", 5), ("err_set", build.set_bits), ("err_way", build.way_bits),
                  ("kind", 3), ("hit", 1), ("alloc", 1), ("opcode", 4), ("req_part", part),
                  ("tracker", tracker), ("set", build.set_bits), ("way", build.way_bits),
                  ("line_valid", 1), ("line_addr", LINE_ADDR_BITS), ("line_part", part),
                  ("line_dirty", 1), ("line_stash", 1), ("dir_mode", 2),
                  ("dir", build.dir_bits)],
    }


_CACHE = {}


def _normalize(name):
    if name.endswith("_t"):
        name = name[:-2]
    return "snp_req" if name == "snp" else name


def fields(name, build):
    """Return the (field, width) list of a payload struct, most significant field first.

    ``name`` is the struct name with or without the ``_t`` suffix (``core_req``,
    ``core_req_t``, ``event_t``); ``build`` is ``"small"``, ``"full"`` or a Build.
    """
    build = build_by_name(build)
    if build.name not in _CACHE:
        _CACHE[build.name] = _layouts(build)
    layouts = _CACHE[build.name]
    key = _normalize(name)
    if key not in layouts:
        raise KeyError(f"unknown payload struct {name}")
    return layouts[key]


def width(name, build):
    """Total width in bits of a payload struct."""
    return sum(bits for _, bits in fields(name, build))


def decode(name, value, build):
    """Split a packed payload into a dict of unsigned field values.

    The first field of the struct sits at the most significant end, as in a
    SystemVerilog packed struct.
    """
    layout = fields(name, build)
    total = sum(bits for _, bits in layout)
    value = int(value)
    if value < 0 or value >> total:
        raise ValueError(f"{name} value does not fit in {total} bits")
    result = {}
    shift = total
    for field, bits in layout:
        shift -= bits
        result[field] = (value >> shift) & ((1 << bits) - 1)
    return result


def encode(name, values, build):
    """Pack a dict of field values into a payload integer.

    Missing fields are zero. An unknown field or a value that does not fit its
    width raises ValueError.
    """
    layout = fields(name, build)
    known = {field for field, _ in layout}
    unknown = set(values) - known
    if unknown:
        raise ValueError(f"{name} has no field {sorted(unknown)}")
    result = 0
    for field, bits in layout:
        field_value = int(values.get(field, 0))
        if field_value < 0 or field_value >> bits:
            raise ValueError(f"{name}.{field} = {field_value:#x} does not fit in {bits} bits")
        result = (result << bits) | field_value
    return result
