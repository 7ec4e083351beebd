"""Error injection into the RAM models of a running simulation

Each function flips one or two stored bits of one codeword in place, through the simulator's
handles, so the next read of that entry finds a correctable (bits=1) or an uncorrectable (bits=2)
error. It works on either mapping of the RAM wrapper: the flop array (gen_flops.mem_q) or the
memory macro models (gen_macros, tiled in rows and columns). Call it between clock edges, when no
write of the same entry is due, because the RAM would overwrite the flip.
"""

from .build import SETS, WAYS

WORD_BITS = 64
WORDS_PER_BEAT = 4
BEATS = 4


def check_bits(data_width):
    """Check bits of the SECDED code of a data width, as the RAM's codeword carries them."""
    bits = 2
    while (1 << bits) < data_width + bits + 1:
        bits += 1
    return bits + 1


def _slice(dut, slice_index):
    try:
        top = dut.u_dut.u_llc if _has(dut.u_dut, "u_llc") else dut.u_dut
        return top.g_slice[slice_index].u_slice
    except (AttributeError, IndexError) as error:
        raise LookupError(f"no slice {slice_index} under {dut._name}") from error


def _child(handle, *names):
    for name in names:
        try:
            handle = getattr(handle, name)
        except AttributeError as error:
            raise LookupError(f"no {name} under {handle._path}") from error
    return handle


def _width(handle):
    return len(handle.value)


def _has(handle, name):
    try:
        getattr(handle, name)
    except AttributeError:
        return False
    return True


def _unsigned(value, where):
    if not value.is_resolvable:
        raise ValueError(f"{where} holds unknown bits ({value}), so there is no codeword to flip")
    return value.to_unsigned()


# Generate branches of the RAM wrapper, one per macro
MACRO_BRANCHES = (
    "gen_fakeram7_2048x39", "gen_fakeram7_256x256", "gen_fakeram7_256x32", "gen_fakeram7_128x64",
    "gen_fakeregfile_128x64", "gen_fakeregfile_64x64", "gen_fakeregfile_32x46",
)


def _macro_model(column):
    """Model of the macro in one tile, under the generate branch of whichever macro the wrapper chose."""
    for name in MACRO_BRANCHES:
        if _has(column, name):
            return _child(column, name, "u_macro", "u_model")

    # A macro added to the wrapper later: search the tile's branches
    for branch in column:
        if branch._name.startswith("gen_") and _has(branch, "u_macro"):
            return _child(branch, "u_macro", "u_model")
    raise LookupError(f"no macro model under {column._path}")


def _flip_stored(ram, address, positions):
    """Flip bit positions of one RAM entry, wherever the wrapper keeps it."""
    if _has(ram, "gen_flops"):
        cell = _child(ram, "gen_flops", "mem_q")[address]
        value = _unsigned(cell.value, f"{cell._path}")
        for position in positions:
            value ^= 1 << position
        cell.value = value
        return
    if not _has(ram, "gen_macros"):
        raise LookupError(f"{ram._path} has neither a flop array nor macro tiles")

    # Macro tiles: the high address bits pick the row, the data bits the column
    first = _macro_model(_child(ram, "gen_macros").gen_row[0].gen_column[0])
    macro_width = _width(first.mem[0])
    macro_depth = len(first.mem)
    changes = {}
    for position in positions:
        key = (address // macro_depth, position // macro_width)
        changes.setdefault(key, []).append(position % macro_width)
    for (row, column), bits in changes.items():
        model = _macro_model(_child(ram, "gen_macros").gen_row[row].gen_column[column])
        cell = model.mem[address % macro_depth]
        value = _unsigned(cell.value, f"{cell._path}")
        for bit in bits:
            value ^= 1 << bit
        cell.value = value


def _positions(lsb, width, bits):
    """Stored bits to flip in a codeword: its first bit, and for a double error also its middle bit."""
    if bits not in (1, 2):
        raise ValueError(f"bits is {bits}; 1 (correctable) or 2 (uncorrectable) expected")
    if bits == 1:
        return [lsb]
    return [lsb, lsb + width // 2]


def _check_range(name, value, limit):
    if not 0 <= value < limit:
        raise ValueError(f"{name} {value} is outside 0..{limit - 1}")


def flip_tag(dut, slice, set, way, bits=1):  # noqa: A002 - names fixed by the hook's interface
    """Flip stored bits of the tag entry of a set and way."""
    _check_range("set", set, SETS)
    _check_range("way", way, WAYS)
    arrays = _child(_slice(dut, slice), "u_core", "u_pipe", "u_arrays")
    ram = _child(arrays.gen_way[way], "u_ram")
    _flip_stored(ram, set, _positions(0, _width(ram.wdata_i), bits))


def flip_data(dut, slice, set, way, beat, word, bits=1):  # noqa: A002
    """Flip stored bits of one 64-bit word (with its check bits) of a beat of a data line."""
    _check_range("set", set, SETS)
    _check_range("way", way, WAYS)
    _check_range("beat", beat, BEATS)
    _check_range("word", word, WORDS_PER_BEAT)
    data_array = _child(_slice(dut, slice), "u_data_array")
    ram = _child(data_array.gen_bank[beat], "u_ram")
    code_width = WORD_BITS + check_bits(WORD_BITS)
    if _width(ram.wdata_i) != WORDS_PER_BEAT * code_width:
        raise LookupError(f"{ram._path} is {_width(ram.wdata_i)} bits wide, "
                          f"{WORDS_PER_BEAT} words of {code_width} bits expected")
    row = set * WAYS + way
    _flip_stored(ram, row, _positions(word * code_width, code_width, bits))


def flip_pool(dut, slice, index, bits=1):  # noqa: A002
    """Flip stored bits of a sharer pool vector."""
    pool = _child(_slice(dut, slice), "u_core", "u_pipe", "u_pool_port", "u_pool")
    ram = _child(pool, "u_vector_ram")
    entries = 1 << _width(ram.waddr_i)
    _check_range("pool index", index, entries)
    _flip_stored(ram, index, _positions(0, _width(ram.wdata_i), bits))


def flip_map(dut, slice, set, bits=1):  # noqa: A002
    """Flip stored bits of the deletion-map row of a set."""
    _check_range("set", set, SETS)
    ram = _child(_slice(dut, slice), "u_core", "u_pipe", "u_arrays", "u_map_ram")
    _flip_stored(ram, set, _positions(0, _width(ram.wdata_i), bits))


# Data buffer: one bank per beat, a slot per tracker and per writeback entry
BUFFER_NAMES = ("u_data_buf", "u_dbuf", "u_buf")


def _data_buffer(dut, slice_index):
    """The slice's data buffer, by its instance name or else by the shape of its banks."""
    slice_handle = _slice(dut, slice_index)
    for name in BUFFER_NAMES:
        if _has(slice_handle, name):
            return _child(slice_handle, name)
    for child in slice_handle:
        if _has(child, "gen_bank") and _has(child, "pipe_rd_slot_i"):
            return child
    raise LookupError(f"no data buffer under {slice_handle._path}")


def buffer_slots(dut, slice):  # noqa: A002
    """Number of line slots of a slice's data buffer."""
    ram = _child(_data_buffer(dut, slice).gen_bank[0], "u_ram")
    return 1 << _width(ram.waddr_i)


def flip_buffer(dut, slice, slot, beat, word, bits=1):  # noqa: A002
    """Flip stored bits of one 64-bit word (with its check bits) of a beat in a data buffer slot."""
    _check_range("beat", beat, BEATS)
    _check_range("word", word, WORDS_PER_BEAT)
    ram = _child(_data_buffer(dut, slice).gen_bank[beat], "u_ram")
    code_width = WORD_BITS + check_bits(WORD_BITS)

    # A bank word is four code words and the beat's poison bit above them
    if _width(ram.wdata_i) != WORDS_PER_BEAT * code_width + 1:
        raise LookupError(f"{ram._path} is {_width(ram.wdata_i)} bits wide, "
                          f"{WORDS_PER_BEAT} words of {code_width} bits and a poison bit expected")
    _check_range("slot", slot, 1 << _width(ram.waddr_i))
    _flip_stored(ram, slot, _positions(word * code_width, code_width, bits))
