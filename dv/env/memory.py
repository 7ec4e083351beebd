"""Memory behind each slice"""

import collections

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.constants import AxiResp
from cocotbext.axi.sparse_memory import SparseMemory

from .build import BEAT_BYTES, BEATS, LINE_BYTES, LINE_SHIFT

READ_LATENCY = 150


class DelayedRead(AxiRamRead):
    """Read side of AxiRam with a fixed latency and many reads in flight.

    The AR sink and the memory of AxiRam are kept. Each accepted read takes its
    data from the memory at acceptance, and the slice port drives its four R
    beats from the cycle loop, so the latency is exact whatever order the
    coroutines of one clock edge run in. The R source of AxiRam stays idle.
    """

    def __init__(self, bus, clock, reset, memory, mem):
        self.owner = memory
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    async def _process_read(self):
        while True:
            ar = await self.ar_channel.recv()
            addr = int(ar.araddr)
            data = self.read(addr - addr % LINE_BYTES, LINE_BYTES)
            self.owner.arrived.append((int(ar.arid), addr, bytes(data), self.owner.take_read_errors(addr >> LINE_SHIFT)))


class DelayedWrite(AxiRamWrite):
    """Write side of AxiRam with a B response after a random delay.

    A whole line is written to the memory when its last W beat arrives, and
    its B response follows after a delay drawn per write, in order.
    """

    def __init__(self, bus, clock, reset, memory, mem):
        self.owner = memory
        self.pending = collections.deque()
        self.release_task = None
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    def _handle_reset(self, state):
        if state and self.release_task is not None:
            self.release_task.cancel()
            self.release_task = None
        if state:
            self.pending.clear()
        super()._handle_reset(state)
        if not state and self.release_task is None:
            self.release_task = cocotb.start_soon(self._release())

    async def _process_write(self):
        while True:
            aw = await self.aw_channel.recv()
            awid = int(aw.awid)
            addr = int(aw.awaddr)
            length = int(aw.awlen)
            data = bytearray()
            poison = 0
            for beat in range(length + 1):
                w = await self.w_channel.recv()
                data += int(w.wdata).to_bytes(BEAT_BYTES, "little")
                poison |= int(w.wuser) << beat
            base = addr - addr % LINE_BYTES
            self.write(base, bytes(data[:LINE_BYTES]))
            self.owner.write_lines += 1
            self.owner.stored_poison[base >> LINE_SHIFT] = poison
            resp = AxiResp.SLVERR if self.owner.take_write_error(base >> LINE_SHIFT) else AxiResp.OKAY
            due = self.owner.now() + self.owner.rng.randint(*self.owner.b_delay)
            self.pending.append((due, awid, base >> LINE_SHIFT, resp))

    async def _release(self):
        while True:
            if self.owner.held["b"] or not self.pending or self.pending[0][0] > self.owner.now():
                await RisingEdge(self.clock)
                continue
            _, awid, line, resp = self.pending.popleft()
            b = self.b_channel._transaction_obj()
            b.bid = awid
            b.bresp = resp
            await self.b_channel.send(b)


class SliceMemory:
    """AxiRam of one slice over the flat memory shared by all slices."""

    def __init__(self, env, slice_index, mem):
        self.env = env
        self.slice = slice_index
        self.rng = env.rng
        self.read_latency = READ_LATENCY
        self.arrived = collections.deque()
        self.handshakes = collections.deque()
        self.burst = None
        self.interleave = False
        self.due_bursts = []
        self.b_delay = (4, 40)
        self.held = {"aw": False, "w": False, "ar": False, "b": False, "r": False}
        self.ready_probability = {"aw": 1.0, "w": 1.0, "ar": 1.0}
        self.read_errors = {}
        self.stored_poison = {}
        self.write_errors = set()
        self.read_beats = 0
        self.read_lines = 0
        self.write_lines = 0
        self.write_addresses = 0
        self.ar_cycles = {}
        self.first_beat = {}
        self.latencies = []
        dut = env.dut
        bus = AxiBus.from_prefix(dut, f"s{slice_index}_axi")
        self.write_if = DelayedWrite(bus.write, dut.clk, dut.rst_n, self, mem)
        self.read_if = DelayedRead(bus.read, dut.clk, dut.rst_n, self, mem)

    def now(self):
        return self.env.cycle

    def channels(self):
        return {"aw": self.write_if.aw_channel, "w": self.write_if.w_channel, "ar": self.read_if.ar_channel}

    def set_backpressure(self, ready_probability):
        """Hold AW, W and AR ready low at random, or never when 1.0."""
        for name, channel in self.channels().items():
            self.ready_probability[name] = ready_probability
            if ready_probability >= 1.0:
                channel.set_pause_generator(None)
                channel.pause = self.held[name]
            else:
                channel.set_pause_generator(self._pauses(ready_probability, name))

    def _pauses(self, ready_probability, name):
        while True:
            # Draw in every cycle, held or not, so a hold leaves the random sequence as it was
            paused = self.rng.random() >= ready_probability
            yield paused or self.held[name]

    def hold(self, channel, held=True):
        """Hold AWREADY, WREADY or ARREADY low, or BVALID or RVALID back, until released.

        A held B channel keeps every B response of the slice in its queue, in
        order. A held R channel sends no beat, and the reads that fall due
        meanwhile wait. The hold adds to any random backpressure.
        """
        self.held[channel] = held
        if channel in self.ready_probability and self.ready_probability[channel] >= 1.0:
            self.channels()[channel].pause = held
        self.env.log.info("slice %d memory: %s %s at cycle %d", self.slice, channel.upper(),
                          "held" if held else "released", self.now())

    def take_addresses_ahead(self, count):
        """Let AW take up to count write addresses ahead of their W data.

        AxiRam takes two, so a held W channel soon holds AW as well.
        """
        self.write_if.aw_channel.queue_occupancy_limit = count
        self.env.log.info("slice %d memory: takes up to %d write addresses ahead of their data", self.slice, count)

    def inject_read_error(self, line, beats, keep=False):
        """Fail these beats of the next read of a line, or with keep of every read until the line is written."""
        self.read_errors[line] = set(beats)
        if keep:
            self.stored_poison[line] = self.stored_poison.get(line, 0) | sum(1 << beat for beat in beats)

    def take_read_errors(self, line):
        """Beats of a read that get an error response: injected ones and those written poisoned."""
        stored = self.stored_poison.get(line, 0)
        return self.read_errors.pop(line, set()) | {beat for beat in range(BEATS) if (stored >> beat) & 1}

    def inject_write_error(self, line):
        self.write_errors.add(line)

    def take_write_error(self, line):
        if line in self.write_errors:
            self.write_errors.discard(line)
            return True
        return False

    def reset(self):
        """Forget transfers in flight, as the cache does at reset."""
        self.arrived.clear()
        self.handshakes.clear()
        self.burst = None
        self.due_bursts.clear()
        self.ar_cycles.clear()
        self.first_beat.clear()

    def on_ar_handshake(self, arid):
        """Note the cycle of an AR transfer, as the port monitor sees it."""
        self.ar_cycles.setdefault(arid, collections.deque()).append(self.now())
        self.handshakes.append(self.now())
        self.read_lines += 1

    def next_read_beat(self, accepted):
        """Return the R beat to drive in this cycle as (id, data, resp, last), or None.

        The first beat of a read transfers exactly read_latency cycles after its AR
        transfer, or later when earlier reads still hold the channel. With
        interleave set, the reads that are due take turns beat by beat.
        """
        if self.interleave:
            return self._next_interleaved_beat(accepted)
        if self.burst is not None and accepted:
            self.burst[1] += 1
            if self.burst[1] == BEATS:
                self.burst = None
        if self.held["r"]:
            return None
        if self.burst is None and self.handshakes and self.arrived:
            if self.handshakes[0] + self.read_latency - 1 <= self.now():
                self.handshakes.popleft()
                self.burst = [self.arrived.popleft(), 0]
        if self.burst is None:
            return None
        return self._beat(self.burst)

    def _next_interleaved_beat(self, accepted):
        # Send the burst whose beat was taken to the back of the turn
        current = self.burst
        if current is not None and accepted:
            current[1] += 1
            self.due_bursts.remove(current)
            if current[1] < BEATS:
                self.due_bursts.append(current)
            current = None

        # Add the reads that fall due in this cycle
        while self.handshakes and self.arrived and self.handshakes[0] + self.read_latency - 1 <= self.now():
            self.handshakes.popleft()
            self.due_bursts.append([self.arrived.popleft(), 0])

        if current is None and (self.held["r"] or not self.due_bursts):
            self.burst = None
            return None
        self.burst = current if current is not None else self.due_bursts[0]
        return self._beat(self.burst)

    @staticmethod
    def _beat(burst):
        (arid, _, data, errors), beat = burst
        word = int.from_bytes(data[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES], "little")
        return arid, word, (AxiResp.SLVERR if beat in errors else AxiResp.OKAY), int(beat == BEATS - 1)

    def on_read_beat(self, arid, last):
        """Count R beats and the latency of each read, seen on the port."""
        self.read_beats += 1
        queue = self.ar_cycles.get(arid)
        if queue and self.first_beat.get(arid, True):
            self.latencies.append(self.now() - queue[0])
        self.first_beat[arid] = bool(last)
        if last and queue:
            queue.popleft()


def flat_memory():
    return SparseMemory(2**48)
