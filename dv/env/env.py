"""Top-level test environment"""

import heapq
import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

from .build import (
    BEATS,
    CLOCK_NS,
    CORES,
    PARTITIONS,
    LINE_BITS,
    LINE_BYTES,
    LINE_SHIFT,
    SLICES,
    CoreOp,
    beat_of,
)
from .checkers import Golden, Holders, ModelBridge
from .core import CoreModel, Txn
from .io import IoChannels
from .memory import SliceMemory, flat_memory
from .port import SlicePort, value
from .regs import Registers
from .slice_hash import slice_of


class TestFailure(AssertionError):
    pass


class Traffic:
    """Profile of random traffic: action probabilities per core and cycle."""

    def __init__(self, lines, activity=0.3, store=0.2, release=0.15, upgrade=0.1, unique=0.3, outstanding=8,
                 silent=0.2, write_back=True):
        self.lines = list(lines)
        self.silent = silent
        self.write_back = write_back
        self.activity = activity
        self.store = store
        self.release = release
        self.upgrade = upgrade
        self.unique = unique
        self.outstanding = outstanding


class Env:
    """Clock, reset, memory, registers, private caches and checkers around the harness."""

    def __init__(self, dut, seed, name="env"):
        self.dut = dut
        # Shift every test case's own seed to rerun it with other stimulus
        self.seed = seed + 1000 * int(os.environ.get("KLS_TB_SEED", "0"))
        self.rng = random.Random(self.seed)
        self.log = logging.getLogger(f"cocotb.{name}")
        self.cycle = 0
        self.errors = []
        self.max_logged_errors = 20
        self.stop_on_error = not bool(int(os.environ.get("KLS_TB_CONTINUE", "0")))
        self.tracing = bool(int(os.environ.get("KLS_TB_TRACE", "0")))

        # With random two-state initial values, registers that already start low see no
        # falling edge of their reset, so they reset at the first clock edge instead and
        # the outputs are random before it. The reset checks then start one cycle later.
        self.random_init = bool(int(os.environ.get("KLS_TB_RANDOM_INIT", "0")))
        self.features = {"io": False, "stash": False, "pool": False, "deletion": False}

        # The closed I/O port is checked by its own test, so that one fault
        # there does not hide what every other test finds on the core path.
        self.check_io_idle = False

        # Timing of the ring between the cores and the slices, in cycles
        self.delays = {"request": (1, 6), "ack": (1, 10), "data": (1, 10), "rsp": (1, 10), "snoop": (1, 10)}

        self.watchdog_cycles = 5000
        self.last_progress = 0
        self.sequence_number = 0
        self.in_reset = True
        self.traffic = None
        self.touched = set()
        self.latencies = []
        self.commit_log = {}
        self.expected_poison = {}
        self.cycle_hooks = []
        self.ring = []
        self.ring_last = {}

        self.memory = flat_memory()
        self.initial_values = {}
        self.core_part = [0] * CORES
        self.model = ModelBridge(self)
        self.golden = Golden(self)
        self.holders = Holders()
        self.memories = [SliceMemory(self, index, self.memory) for index in range(SLICES)]
        self.ports = [SlicePort(self, index) for index in range(SLICES)]
        self.cores = [CoreModel(self, index) for index in range(CORES)]
        self.io = IoChannels(self)
        self.apb = ApbMaster(Apb4Bus.from_prefix(dut, "apb"), dut.clk)
        self.regs = Registers(self)

        self.tick_task = None

    # Checks

    def check(self, condition, message):
        if condition:
            return True
        self.errors.append((self.cycle, message))
        if len(self.errors) <= self.max_logged_errors:
            self.log.error("cycle %d: %s", self.cycle, message)
        return False

    def check_slice_hash(self, slice_index, line, what):
        self.check(slice_of(line) == slice_index,
                   f"slice {slice_index}: {what}: line {line:#x} belongs to slice {slice_of(line)}")

    def raise_errors(self):
        if self.errors:
            cycle, message = self.errors[0]
            raise TestFailure(f"{len(self.errors)} check(s) failed, first at cycle {cycle}: {message}")

    def trace(self, slice_index, channel, text):
        if self.tracing:
            self.log.info("trace %d s%d %-6s %s", self.cycle, slice_index, channel, text)

    def progress(self):
        self.last_progress = self.cycle

    def sequence(self):
        self.sequence_number += 1
        return self.sequence_number

    def on_error_event(self, slice_index, event):
        self.log.info("slice %d reports error %d at set %d way %d", slice_index, event.err, event.err_set,
                      event.err_way)

    # Random ring delays

    def request_delay(self):
        return self.rng.randint(*self.delays["request"])

    def ack_delay(self):
        return self.rng.randint(*self.delays["ack"])

    def _ring_push(self, channel, core, handler, msg):
        low, high = self.delays[channel]
        due = self.cycle + self.rng.randint(low, high)
        key = (channel, core)
        due = max(due, self.ring_last.get(key, 0))
        self.ring_last[key] = due
        heapq.heappush(self.ring, (due, self.sequence(), handler, msg))

    def deliver_data(self, msg):
        self._ring_push("data", msg.core, self.cores[msg.core].on_data, msg)

    def deliver_rsp(self, msg):
        self._ring_push("rsp", msg.core, self.cores[msg.core].on_rsp, msg)

    def deliver_snoop(self, slice_index, msg, targets):
        for core in targets:
            self._ring_push("snoop", core, self.cores[core].on_snoop, msg)

    # Memory content

    def prefill(self, lines):
        """Give lines random initial content in memory, before any request."""
        for line in lines:
            if line in self.initial_values:
                continue
            data = self.rng.getrandbits(LINE_BITS)
            self.initial_values[line] = data
            self.memory[line << LINE_SHIFT:(line << LINE_SHIFT) + LINE_BYTES] = data.to_bytes(LINE_BYTES, "little")

    def initial_value(self, line):
        return self.initial_values.get(line, 0)

    def memory_line(self, line):
        base = line << LINE_SHIFT
        return int.from_bytes(self.memory[base:base + LINE_BYTES], "little")

    # Clock, reset and the cycle loop

    async def start(self, reset_cycles=8):
        # Give reset a falling edge before the first clock edge. A design that starts from
        # random two-state values may hold rst_ni low already and would see no edge otherwise.
        self.in_reset = True
        self.dut.rst_n.value = 1
        await Timer(500, unit="ps")
        self.dut.rst_n.value = 0
        await Timer(500, unit="ps")
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.tick_task = cocotb.start_soon(self._tick())
        self.log.info("reset asserted for %d cycles (seed %d)", reset_cycles, self.seed)
        await self.cycles(reset_cycles)
        await self._release_reset()

    async def _release_reset(self):
        await RisingEdge(self.dut.clk)
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.log.info("reset released at cycle %d", self.cycle)

    async def reset(self, cycles=8, offset_ns=1.5):
        """Assert reset between clock edges, in the middle of whatever runs."""
        await Timer(offset_ns, unit="ns")
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.log.info("reset asserted at cycle %d", self.cycle)
        for port in self.ports:
            port.reset()
        for memory in self.memories:
            memory.reset()
        for core in self.cores:
            core.reset()
        self.io.reset()
        self.ring.clear()
        self.ring_last.clear()
        self.holders.clear()
        await self.cycles(cycles)
        snapshot = {line: self.memory_line(line) for line in set(self.golden.values) | set(self.initial_values)}
        self.initial_values = snapshot
        self.golden.rebase(self.memory_line)
        self.model.call("reset", self.initial_value)
        await self._release_reset()

    async def _tick(self):
        clk = self.dut.clk
        rst_n = self.dut.rst_n
        while True:
            await RisingEdge(clk)
            self.cycle += 1
            in_reset = value(rst_n) != 1
            self.touched.clear()
            for port in self.ports:
                port.sample(in_reset)
            self.io.sample(in_reset)
            self.touched.discard(None)
            for line in self.touched:
                holders = self.holders.of(line)
                if holders:
                    self.model.call("check_holders", line, holders)
            while self.ring and self.ring[0][0] <= self.cycle:
                _, _, handler, msg = heapq.heappop(self.ring)
                handler(msg)
            if self.traffic is not None and not in_reset:
                for core in self.cores:
                    core.step_random(self.traffic)
            for hook in list(self.cycle_hooks):
                hook()

            # A sender picks the partition to present from this cycle's ready bits, which
            # the registers show only once the edge has settled
            choosing = [port for port in self.ports if not in_reset and port.choosing()]
            io_choosing = not in_reset and self.io.choosing()
            if choosing or io_choosing:
                await ReadOnly()
                for port in choosing:
                    port.ready_now = value(port.h["core_req_ready"])
                if io_choosing:
                    self.io.read_ready()
                await Timer(1, unit="ps")
            for port in self.ports:
                port.drive(in_reset)
            self.io.drive(in_reset)
            if not in_reset and self.busy() and self.cycle - self.last_progress > self.watchdog_cycles:
                self.check(False, f"watchdog: no transfer for {self.watchdog_cycles} cycles with work outstanding; "
                                  f"{self.describe_outstanding()}")
                self.last_progress = self.cycle

    # Waiting

    def busy(self):
        return (any(core.txns for core in self.cores) or any(not port.idle() for port in self.ports)
                or bool(self.ring) or self.io.busy())

    def describe_outstanding(self, limit=6):
        txns = [txn for core in self.cores for txn in core.txns.values()]
        txns.sort(key=lambda txn: txn.issued)
        text = "; ".join(repr(txn) for txn in txns[:limit])
        io = f"; {self.io.describe()}" if self.io.busy() else ""
        return f"{len(txns)} requests open, oldest: {text}{io}"

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
            if self.stop_on_error:
                self.raise_errors()

    async def until(self, condition, limit, what):
        """Wait until condition() holds, failing after limit cycles."""
        start = self.cycle
        while not condition():
            await RisingEdge(self.dut.clk)
            if self.stop_on_error:
                self.raise_errors()
            if self.cycle - start > limit:
                self.check(False, f"{what} did not happen within {limit} cycles; {self.describe_outstanding()}")
                self.raise_errors()
        return self.cycle - start

    async def wait(self, txns, limit=20000):
        if not isinstance(txns, (list, tuple)):
            txns = [txns]
        await self.until(lambda: all(txn.done.is_set() for txn in txns), limit, f"completion of {len(txns)} requests")
        return txns

    async def drain(self, limit=40000):
        self.traffic = None
        await self.until(lambda: not self.busy(), limit, "draining every request")
        await self.cycles(20)

    # Bring-up

    async def bring_up(self, configure=None):
        """Reset, wait for initialization, program the registers and open the ports."""
        await self.start()
        await self.wait_init()
        if configure is not None:
            await configure()
            self.model.call("config_settled")
        await self.regs.enable()
        await self.until(lambda: all(port.first_open_cycle is not None for port in self.ports), 200,
                         "request ports opening after enable")

    async def wait_init(self, limit=3000):
        waited = await self.until(lambda: all(port.init_done for port in self.ports), limit,
                                  "EvInitDone on every slice")
        self.log.info("initialization done on every slice after %d cycles", waited)
        await self.regs.check_init_done()

    # Requests from tests

    def directed(self):
        """Make the private caches deterministic: keep E as E and write every unique line."""
        for core in self.cores:
            core.exclusive_as_shared = 0.0
            core.store_after_unique = 1.0

    def send_raw_request(self, core, line, opcode, part=None):
        """Send a request the private cache does not track, such as an unknown opcode."""
        model = self.cores[core]
        txn_id = model.free_ids.pop(0)
        txn = Txn(core, opcode, line, txn_id, model.part if part is None else part, self.cycle)
        self.golden.touch(line)
        self.ports[slice_of(line)].send_request(txn, opcode)
        return txn

    def release_raw(self, txn):
        self.cores[txn.core].free_ids.append(txn.txn_id)

    def snoops(self, line=None):
        """Snoops sent so far, for one line or all."""
        return [msg for port in self.ports for msg in port.snoop_log if line is None or msg.line == line]

    def errors_seen(self, code):
        return [event for port in self.ports for event in port.error_events if event.err == code]

    def request(self, core, op, line, **kwargs):
        return self.cores[core].issue(op, line, **kwargs)

    async def run(self, core, op, line, limit=20000, **kwargs):
        txn = self.request(core, op, line, **kwargs)
        await self.wait(txn, limit)
        return txn

    async def final_sweep(self):
        """Read back every line the test touched and compare it with the newest value."""
        lines = sorted(self.golden.values)
        self.log.info("reading back %d lines", len(lines))
        pending = []
        for line in lines:
            readers = [core for core in self.cores if core.can_issue(CoreOp.READ_SHARED, line)]
            if not readers:
                continue
            pending.append(self.rng.choice(readers).issue(CoreOp.READ_SHARED, line))
            if len(pending) >= 32:
                await self.wait(pending)
                pending = []
        await self.wait(pending)
        # Poisoned beats carry no value to compare
        for core in self.cores:
            for line, (state, data, poison) in core.lines.items():
                newest = self.golden.value(line)
                self.check(all(beat_of(data, beat) == beat_of(newest, beat)
                               for beat in range(BEATS) if not (poison >> beat) & 1),
                           f"core {core.index} holds line {line:#x} in {state} with a value that is not the newest")

    async def finish(self, sweep=True):
        """Drain, read back, run the model's final checks and fail on any error."""
        self.raise_errors()
        await self.drain()
        if sweep:
            await self.final_sweep()
            await self.drain()
        for slice_index in range(SLICES):
            for part in range(PARTITIONS):
                counted = await self.regs.counter(slice_index, part, "occupancy")
                shadow = self.model.model.occupancy(slice_index, part)
                self.check(counted == shadow, f"OCCUPANCY of partition {part} in slice {slice_index} reads "
                                              f"{counted}, the event shadow holds {shadow} lines")
                used = await self.regs.counter(slice_index, part, "pool_used")
                held = self.model.model.pool_used(slice_index, part)
                self.check(used == held, f"POOL_USED of partition {part} in slice {slice_index} reads {used}, "
                                         f"the event shadow holds {held} pool entries")
        if self.features["io"]:
            await self.io.check_counters()
        violations = self.model.call("finish", memory=self.memory_line, holders=self.holders.of)
        self.model.collect()
        stats = self.model.stats()
        self.log.info("model checks evaluated: %s", ", ".join(f"{k} {v}" for k, v in sorted(stats.items())))
        self.log.info("requests completed: %d, cycles: %d", sum(core.completed for core in self.cores), self.cycle)
        for memory in self.memories:
            if memory.latencies:
                self.log.info("slice %d memory: %d reads, %d writes, read latency %d to %d cycles", memory.slice,
                              memory.read_lines, memory.write_lines, min(memory.latencies), max(memory.latencies))
        self.check(violations is not None, "reference model finish did not run")
        self.raise_errors()
