# Golden line store

from .build import BEATS_PER_LINE, BEAT_BITS


def _beat_mask(poison):
    mask = 0
    for beat in range(BEATS_PER_LINE):
        if not (poison >> beat) & 1:
            mask |= ((1 << BEAT_BITS) - 1) << (BEAT_BITS * beat)
    return mask


def same_line(data_a, poison_a, data_b, poison_b):
    """Compare two line values. Poisoned beats carry no defined data."""
    if poison_a != poison_b:
        return False
    mask = _beat_mask(poison_a)
    return (data_a & mask) == (data_b & mask)


class GoldenMemory:
    """Flat memory as the cores see it: every version of every line, newest last.

    Version 0 of a line is its initial memory content. Every core store reported
    with store() adds a version, and so does a memory read that poisons beats.
    Memory writes are checked against the versions: a write may carry the newest
    version or an older one, but never a value the line did not have and never a
    version older than the last one written.
    """

    def __init__(self, initial=None):
        self.initial = initial if initial is not None else (lambda line: 0)
        self.versions = {}
        self.written = {}

    def _history(self, line):
        if line not in self.versions:
            self.versions[line] = [(self.initial(line), 0)]
        return self.versions[line]

    def current(self, line):
        """Return (data, poison) of the newest version of a line."""
        return self._history(line)[-1]

    def version(self, line):
        return len(self._history(line)) - 1

    def store(self, line, data, poison=0):
        history = self._history(line)
        history.append((data, poison))

    def poison(self, line, beats):
        data, poison = self.current(line)
        if beats & ~poison:
            self.store(line, data, poison | beats)

    def match_write(self, line, data, poison):
        """Index of the newest version equal to a memory write, or None."""
        history = self._history(line)
        for index in range(len(history) - 1, -1, -1):
            if same_line(data, poison, *history[index]):
                return index
        return None

    def memory_write(self, line, data, poison):
        """Record a memory write. Return an error text, or None when it is legal."""
        floor = self.written.get(line, (0, None))[0]
        index = self.match_write(line, data, poison)
        if index is None:
            return "memory write carries a value the line never had"
        if index < floor:
            return f"memory write goes back to version {index} after version {floor} was written"
        self.written[line] = (index, (data, poison))
        return None

    def memory_value(self, line):
        """(data, poison) that memory holds after the writes seen so far."""
        if line in self.written:
            return self.written[line][1]
        return self._history(line)[0]

    def lines(self):
        return set(self.versions) | set(self.written)
