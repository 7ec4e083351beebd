"""Slice hash of the testbench"""

from .build import SET_BITS, SET_MASK, SLICES

assert SLICES == 2


def slice_of(line):
    """Return the slice of a line address (byte address bits [47:7]).

    The slice is the parity of the whole line address. For a fixed tag, half
    of the set indices go to each slice, so the lines of every slice cover all
    set indices evenly.
    """
    return bin(line).count("1") & 1


def line_in(slice_index, set_index, number):
    """Return the line with the given slice and set, numbered by its tag.

    Numbers 0, 1, 2, ... give distinct tags, so distinct lines of one set.
    """
    tag = (number + 1) << 1
    line = (tag << SET_BITS) | (set_index & SET_MASK)
    if slice_of(line) != slice_index:
        line ^= 1 << SET_BITS
    return line
