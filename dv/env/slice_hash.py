"""Slice hash of the testbench"""

from .build import SET_BITS, SET_MASK, SLICES

SLICE_BITS = SLICES.bit_length() - 1

assert SLICES == 1 << SLICE_BITS


def slice_of(line):
    """Return the slice of a line address (byte address bits [47:7]).

    The slice is the XOR of the line address cut into groups of log2(slices)
    bits, which is the parity of the address in the small build. For a fixed
    tag, every slice gets an equal share of the set indices, spread over the
    whole range.
    """
    mask = SLICES - 1
    slice_index = 0
    while line:
        slice_index ^= line & mask
        line >>= SLICE_BITS
    return slice_index


def line_in(slice_index, set_index, number):
    """Return the line with the given slice and set, numbered by its tag.

    Numbers 0, 1, 2, ... give distinct tags, so distinct lines of one set.
    The low log2(slices) bits of the tag pick the slice.
    """
    base = (((number + 1) << SLICE_BITS) << SET_BITS) | (set_index & SET_MASK)
    for low in range(SLICES):
        line = base | (low << SET_BITS)
        if slice_of(line) == slice_index:
            return line
    raise ValueError(f"no line of set {set_index} maps to slice {slice_index}")
