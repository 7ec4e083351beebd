"""Phases of a miss in its tracker, measured on one slice"""

import statistics

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from .build import TRACKERS
from .inject import _child, _slice
from .port import value

PHASES = (
    ("admit", "lookup", "admission to lookup pass"),
    ("lookup", "ar", "lookup pass to AR"),
    ("ar", "first_beat", "AR to first R beat"),
    ("first_beat", "last_beat", "first to last R beat"),
    ("last_beat", "fill", "last R beat to fill pass"),
    ("fill", "sent", "fill pass to data sent"),
    ("sent", "compack", "data sent to CompAck"),
    ("compack", "retire", "CompAck to retirement"),
)


class MissPhases:
    """Records the cycle of each step of every two-pass read miss on one slice.

    The tracker's admission, pass issue, miss send, CompAck and retirement are
    taken from the tracker's ports, and AR and R from the slice's memory port as
    the memory model sees them. Only a measurement: nothing here is checked.
    """

    def __init__(self, env, slice_index=0):
        self.env = env
        tracker = _child(_slice(env.dut, slice_index), "u_core", "u_tracker")
        self.h = {name: _child(tracker, name) for name in (
            "admit_valid_i", "admit_i", "issue_valid_o", "issue_ready_i", "issue_o", "miss_valid_o",
            "miss_ready_i", "miss_trk_o", "compack_valid_i", "compack_trk_i", "retire_valid_o", "retire_trk_o")}
        width = (TRACKERS - 1).bit_length()
        self.tracker_shift = {name: len(self.h[name]) - width for name in ("admit_i", "issue_o")}
        self.open = {}
        self.done = []
        self.active = False
        memory = env.memories[slice_index]
        self._ar, self._beat = memory.on_ar_handshake, memory.on_read_beat
        memory.on_ar_handshake, memory.on_read_beat = self._on_ar, self._on_beat
        cocotb.start_soon(self._watch())

    def _mark(self, tracker, step):
        record = self.open.get(tracker)
        if record is not None:
            record.setdefault(step, self.env.cycle)

    def _on_ar(self, arid):
        self._mark(arid, "ar")
        self._ar(arid)

    def _on_beat(self, arid, last):
        self._mark(arid, "first_beat")
        if last:
            self._mark(arid, "last_beat")
        self._beat(arid, last)

    async def _watch(self):
        h = self.h
        while True:
            await RisingEdge(self.env.dut.clk)
            await ReadOnly()
            if not self.active:
                continue
            if value(h["admit_valid_i"]) == 1:
                tracker = value(h["admit_i"]) >> self.tracker_shift["admit_i"]
                self.open[tracker] = {"admit": self.env.cycle, "passes": 0}
            if value(h["issue_valid_o"]) == 1 and value(h["issue_ready_i"]) == 1:
                record = self.open.get(value(h["issue_o"]) >> self.tracker_shift["issue_o"])
                if record is not None:
                    record["passes"] += 1
                    record.setdefault("lookup" if record["passes"] == 1 else "fill", self.env.cycle)
            if value(h["miss_valid_o"]) == 1 and value(h["miss_ready_i"]) == 1:
                self._mark(value(h["miss_trk_o"]), "sent")
            if value(h["compack_valid_i"]) == 1:
                self._mark(value(h["compack_trk_i"]), "compack")
            if value(h["retire_valid_o"]) == 1:
                record = self.open.pop(value(h["retire_trk_o"]), None)
                if record is not None:
                    record["retire"] = self.env.cycle
                    self.done.append(record)

    def start(self):
        self.active = True

    def stop(self):
        self.active = False

    def report(self, log):
        """Log the mean cycles of each phase over the complete misses, and return their total."""
        steps = {step for phase in PHASES for step in phase[:2]}
        misses = [record for record in self.done if record["passes"] == 2 and steps <= set(record)]
        if not misses:
            raise AssertionError("no complete miss recorded")
        for start, end, name in PHASES:
            log.info("PHASE %-26s %6.1f cycles", name, statistics.mean(r[end] - r[start] for r in misses))
        total = statistics.mean(r["retire"] - r["admit"] for r in misses)
        log.info("PHASE %-26s %6.1f cycles over %d misses", "admission to retirement", total, len(misses))
        return total
