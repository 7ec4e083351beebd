"""Golden lines, holders and the reference model"""

import collections
import dataclasses
import sys
from pathlib import Path

from .build import BEATS, BUILD, BUILD_CHANGES, beat_of
from .slice_hash import slice_of

MODEL_DIR = Path(__file__).resolve().parents[1] / "model"


class Golden:
    """Newest value of every line, from the stores of the cores."""

    def __init__(self, env):
        self.env = env
        self.values = {}
        self.writers = {}

    def touch(self, line):
        if line not in self.values:
            self.values[line] = self.env.initial_value(line)

    def value(self, line):
        self.touch(line)
        return self.values[line]

    def store(self, line, data, core):
        self.values[line] = data
        self.writers[line] = core
        self.env.model.call("store", line, data, 0)

    def check_line(self, slice_index, line, data, poison, what):
        """Compare the unpoisoned beats of a returned line with the newest value."""
        expected = self.value(line)
        env = self.env
        if data is None:
            env.check(False, f"slice {slice_index}: {what} carries unknown data")
            return
        allowed = env.expected_poison.get(line, 0)
        env.check(poison & ~allowed == 0,
                  f"slice {slice_index}: {what} has poison {poison:#x}, none expected for line {line:#x}")
        for beat in range(BEATS):
            if (poison >> beat) & 1:
                continue
            if beat_of(data, beat) != beat_of(expected, beat):
                writer = self.writers.get(line)
                env.check(False, f"slice {slice_index}: {what}: beat {beat} of line {line:#x} differs from "
                                 f"the newest value (last store by core {writer})")
                return

    def rebase(self, memory_line):
        """Take memory as the newest value of every line, after a reset."""
        for line in self.values:
            self.values[line] = memory_line(line)
        self.writers.clear()


class Holders:
    """Cores that hold each line, as the testbench's private caches see it."""

    def __init__(self):
        self.lines = collections.defaultdict(dict)

    def set(self, line, core, state):
        self.lines[line][core] = state

    def drop(self, line, core):
        cores = self.lines.get(line)
        if cores is not None:
            cores.pop(core, None)
            if not cores:
                del self.lines[line]

    def kind(self, line, core):
        return self.lines.get(line, {}).get(core)

    def of(self, line):
        """Holders in the model's terms; a WriteBack not yet pulled still holds M."""
        return {core: ("M" if state == "WB" else state) for core, state in self.lines.get(line, {}).items()}

    def clear(self):
        self.lines.clear()


class ModelBridge:
    """Feeds the reference model and turns its findings into test failures."""

    def __init__(self, env):
        self.env = env
        if str(MODEL_DIR) not in sys.path:
            sys.path.insert(0, str(MODEL_DIR))
        from kls_model import CacheModel, StimulusError, Violation  # noqa: PLC0415
        from kls_model.build import build_by_name  # noqa: PLC0415

        self.stimulus_error = StimulusError
        self.violation = Violation
        self.model = CacheModel(
            dataclasses.replace(build_by_name(BUILD), **BUILD_CHANGES),
            initial=env.initial_value,
            slice_of=slice_of,
            raise_on_violation=False,
            stash_served=env.features["stash"],
        )
        self.seen = 0
        self.calls = collections.Counter()

    def call(self, name, *args, **kwargs):
        self.model.cycle = self.env.cycle
        self.calls[name] += 1
        try:
            result = getattr(self.model, name)(*args, **kwargs)
        except self.stimulus_error as error:
            self.env.check(False, f"reference model cannot follow the testbench at {name}: {error}")
            result = None
        except self.violation as error:
            self.env.check(False, f"model: {error}")
            result = None
        self.collect()
        return result

    def collect(self):
        violations = self.model.violations
        while self.seen < len(violations):
            self.env.check(False, f"model: {violations[self.seen]}")
            self.seen += 1

    def stats(self):
        return dict(self.model.stats)
