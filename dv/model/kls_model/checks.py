# Violations and the checked-call wrapper


class Violation(Exception):
    """A message or event that the specification does not allow."""

    def __init__(self, check, slice_index, line, text, cycle=None):
        self.check = check
        self.slice = slice_index
        self.line = line
        self.text = text
        self.cycle = cycle
        where = f"slice {slice_index}" if slice_index is not None else "cache"
        if line is not None:
            where += f" line {line:#x}"
        if cycle is not None:
            where += f" cycle {cycle}"
        self.others = []
        super().__init__(f"[{check}] {where}: {text}")


class StimulusError(Exception):
    """The testbench reported something the model cannot follow (a testbench bug)."""


def checked(method):
    """Collect the violations of one model call and raise the first when asked to."""

    def wrapper(self, *args, **kwargs):
        self._found = []
        self.now += 1
        result = method(self, *args, **kwargs)
        found, self._found = self._found, []
        if found and self.raise_on_violation:
            first = found[0]
            first.others = found[1:]
            if first.others:
                first.args = (str(first) + "".join(f"; also {item}" for item in first.others),)
            raise first
        return result
    wrapper.__doc__ = method.__doc__
    wrapper.__name__ = method.__name__
    return wrapper
