"""I/O channel model: the channel subsystem behind every slice's I/O port"""

from cocotb.triggers import Event

from .build import BEATS, LINE_BITS, LINE_SHIFT, PARTITIONS, TXN_IDS, EventKind, IoOp, IoRsp, ReqOp, beat_of
from .port import value
from .slice_hash import slice_of

REQ_FIELDS = ("txn_id", "target_core", "target_core_valid", "target_part", "source_part", "addr", "opcode")
RSP_FIELDS = ("last", "poison", "data", "beat", "tracker", "txn_id", "rsp")


class IoTxn:
    """One I/O request and what came back for it."""

    def __init__(self, slice_index, opcode, line, source, target, target_core, txn_id, cycle):
        self.slice = slice_index
        self.opcode = opcode
        self.line = line
        self.source = source
        self.target = target
        self.target_core = target_core
        self.txn_id = txn_id
        self.issued = cycle
        self.accepted = None
        self.version = None
        self.tracker = None
        self.data = 0
        self.poison = 0
        self.misplaced = {}
        self.pulled = None
        self.beats_sent = 0
        self.outcome = None
        self.outcome_cycle = None
        self.way = None
        self.dropped = False
        self.read_beats = []
        self.answered = None
        self.finished = None
        self.done = Event()

    @property
    def name(self):
        return IoOp(self.opcode).name if self.opcode in (0, 1) else f"opcode {self.opcode}"

    def __repr__(self):
        return (f"I/O {self.name} txn {self.txn_id} line {self.line:#x} source {self.source} target {self.target} "
                f"issued {self.issued} accepted {self.accepted} tracker {self.tracker} outcome {self.outcome}")


class IoPort:
    """The I/O channels of one slice, sampled and driven once per cycle."""

    def __init__(self, channels, index):
        self.channels = channels
        self.env = channels.env
        self.index = index
        dut = self.env.dut
        self.h = {}
        for name in ("io_req_valid", "io_req_ready", "io_wdata_valid", "io_wdata_ready", "io_rsp_valid",
                     "io_rsp_ready", "io_wdata_last", "io_wdata_poison", "io_wdata_data", "io_wdata_beat",
                     "io_wdata_tracker"):
            self.h[name] = getattr(dut, f"s{index}_{name}")
        self.req = {name: getattr(dut, f"s{index}_io_req_{name}") for name in REQ_FIELDS}
        self.rsp = {name: getattr(dut, f"s{index}_io_rsp_{name}") for name in RSP_FIELDS}
        self.reset()

    def reset(self):
        self.queue = []
        self.presented = None
        self.ready_now = None
        self.req_ready = 0
        self.pulls = []
        self.extra_beats = []
        self.raw_tracker = 0
        self.presented_beat = None
        self.rsp_ready = 0
        self.last_rsp = None
        self.reading = None
        self.open = {}
        self.free_ids = list(range(TXN_IDS))
        self.first_open_cycle = None
        self.drive_idle()

    def drive_idle(self):
        self.h["io_req_valid"].value = 0
        self.h["io_wdata_valid"].value = 0
        self.h["io_rsp_ready"].value = 0
        for handle in self.req.values():
            handle.value = 0
        for name in ("io_wdata_last", "io_wdata_poison", "io_wdata_data", "io_wdata_beat", "io_wdata_tracker"):
            self.h[name].value = 0
        self.presented_beat = None
        self.rsp_ready = 0

    def idle(self):
        return not (self.queue or self.presented or self.open or self.pulls or self.extra_beats
                    or self.presented_beat)

    # Sampling

    def sample(self):
        env = self.env
        check = env.check
        req_ready = value(self.h["io_req_ready"])
        check(req_ready is not None, f"slice {self.index}: io_req_ready is unknown")
        req_ready = req_ready or 0
        if self.first_open_cycle is None and req_ready:
            self.first_open_cycle = env.cycle
            env.log.info("slice %d opens its I/O request port at cycle %d", self.index, env.cycle)
        self._sample_rsp()

        # Request
        if self.presented is not None and (req_ready >> self.presented.source) & 1:
            self._on_request(self.presented)
            self.presented = None
        self.req_ready = req_ready

        # Write data
        wdata_ready = value(self.h["io_wdata_ready"])
        check(wdata_ready is not None, f"slice {self.index}: io_wdata_ready is unknown")
        if self.presented_beat is not None and wdata_ready:
            self._on_write_beat(*self.presented_beat)
            self.presented_beat = None

    def _sample_rsp(self):
        env = self.env
        valid = value(self.h["io_rsp_valid"])
        env.check(valid is not None, f"slice {self.index}: io_rsp_valid is unknown")
        if not valid:
            if self.last_rsp is not None and not self.last_rsp[1]:
                env.check(False, f"slice {self.index}: io_rsp dropped before its transfer (was {self.last_rsp[0]})")
            self.last_rsp = None
            return
        fields = {name: value(handle) for name, handle in self.rsp.items()}
        if any(field is None for field in fields.values()):
            env.check(False, f"slice {self.index}: io_rsp with unknown fields {fields}")
            self.last_rsp = None
            return
        payload = tuple(fields.values())
        if self.last_rsp is not None and not self.last_rsp[1]:
            env.check(payload == self.last_rsp[0],
                      f"slice {self.index}: io_rsp changed before its transfer (was {self.last_rsp[0]}, now {payload})")
        transferred = bool(self.rsp_ready)
        self.last_rsp = (payload, transferred)
        if transferred:
            self._on_rsp(fields)

    # Handlers of transfers

    def _on_request(self, txn):
        env = self.env
        txn.accepted = env.cycle
        txn.version = env.model.model.golden.version(txn.line)
        env.progress()
        fields = {"txn_id": txn.txn_id, "target_core": txn.target_core or 0,
                  "target_core_valid": int(txn.target_core is not None), "target_part": txn.target,
                  "source_part": txn.source, "addr": self.presented_addr, "opcode": txn.opcode}
        env.trace(self.index, "io_req", str(txn))
        env.model.call("io_req", self.index, fields)
        if txn.opcode in (IoOp.WRITE, IoOp.READ):
            self.open[txn.txn_id] = txn
        else:
            self.free_ids.append(txn.txn_id)
            self.channels.finish_txn(txn)

    def _beat_fields(self, txn, position):
        """Payload of one write data beat; a misplaced beat carries a wrong beat field and no poison."""
        if txn is None:
            return {"last": int(position == BEATS - 1), "poison": 0, "data": 0, "beat": position,
                    "tracker": self.raw_tracker}
        field = txn.misplaced.get(position, position)
        poison = 0 if position in txn.misplaced else (txn.poison >> position) & 1
        return {"last": int(position == BEATS - 1), "poison": poison, "data": beat_of(txn.data, position),
                "beat": field, "tracker": txn.tracker}

    def _on_write_beat(self, txn, beat):
        env = self.env
        env.progress()
        fields = self._beat_fields(txn, beat)
        env.trace(self.index, "io_wd", f"tracker {fields['tracker']} beat {fields['beat']}")
        env.model.call("io_wdata", self.index, fields)
        if txn is not None:
            txn.beats_sent += 1

    def _on_rsp(self, fields):
        env = self.env
        check = env.check
        env.progress()
        env.trace(self.index, "io_rsp", str({k: v for k, v in fields.items() if k != "data"}))
        env.model.call("io_rsp", self.index, fields)
        txn = self.open.get(fields["txn_id"])
        kind = fields["rsp"]
        if not check(txn is not None, f"slice {self.index}: I/O response {fields['rsp']} to txn {fields['txn_id']} "
                                      f"matches no open I/O request"):
            return
        if self.reading is not None and (self.reading is not txn or kind != IoRsp.DATA):
            check(False, f"slice {self.index}: response to {txn} between the IoRspData beats of {self.reading}")
            self.reading = None
        if kind != IoRsp.DATA:
            check(not (fields["data"] or fields["beat"] or fields["last"] or fields["poison"]),
                  f"slice {self.index}: {IoRsp(kind).name if kind < 3 else kind} carries data fields {fields}")
        if kind == IoRsp.PULL:
            if check(txn.opcode == IoOp.WRITE and txn.pulled is None,
                     f"slice {self.index}: IoRspPull to {txn}"):
                txn.pulled = env.cycle
                txn.tracker = fields["tracker"]
                self.pulls.append([txn, 0, env.cycle + env.rng.randint(*self.channels.beat_delays)])
        elif kind == IoRsp.COMP:
            if check(txn.opcode == IoOp.WRITE and txn.beats_sent == BEATS,
                     f"slice {self.index}: IoRspComp to {txn} after {txn.beats_sent} data beats"):
                check(fields["tracker"] == txn.tracker,
                      f"slice {self.index}: IoRspComp with tracker {fields['tracker']} for {txn}")
                txn.answered = env.cycle
                self._close(txn)
        elif kind == IoRsp.DATA:
            self._on_read_beat(txn, fields)
        else:
            check(False, f"slice {self.index}: I/O response code {kind} to {txn}")

    def _on_read_beat(self, txn, fields):
        env = self.env
        check = env.check
        if not check(txn.opcode == IoOp.READ, f"slice {self.index}: IoRspData to {txn}"):
            return
        expected = len(txn.read_beats)
        check(fields["beat"] == expected and fields["last"] == int(expected == BEATS - 1),
              f"slice {self.index}: IoRspData beat {fields['beat']} last {fields['last']} where beat {expected} "
              f"of {txn} was due")
        if txn.tracker is None:
            txn.tracker = fields["tracker"]
            txn.answered = env.cycle
        check(fields["tracker"] == txn.tracker, f"slice {self.index}: IoRspData beats of {txn} change tracker")
        txn.read_beats.append((fields["data"], fields["poison"]))
        self.reading = txn
        if len(txn.read_beats) < BEATS:
            return
        self.reading = None
        txn.data = sum(data << (256 * beat) for beat, (data, _) in enumerate(txn.read_beats))
        txn.poison = sum(poison << beat for beat, (_, poison) in enumerate(txn.read_beats))
        self.channels.check_read(txn)
        self._close(txn)

    def _close(self, txn):
        self.open.pop(txn.txn_id, None)
        self.free_ids.append(txn.txn_id)
        self.channels.finish_txn(txn)

    # Driving

    def choosing(self):
        due = any(item[0] <= self.env.cycle for item in self.queue)
        return due and (self.presented is None or not (self.req_ready >> self.presented.source) & 1)

    def drive(self):
        env = self.env
        rng = env.rng
        cycle = env.cycle
        settings = self.channels

        # Request: a request may be replaced while its partition's ready bit is low
        ready_bits = self.ready_now if self.ready_now is not None else self.req_ready
        self.ready_now = None
        if self.presented is not None and not (ready_bits >> self.presented.source) & 1:
            others = [item for item in self.queue if item[0] <= cycle and (ready_bits >> item[2].source) & 1]
            if others:
                self.queue.append((cycle, env.sequence(), self.presented))
                self.presented = None
        if self.presented is None and self.queue and rng.random() >= settings.request_gap:
            due = [item for item in self.queue if item[0] <= cycle]
            ready = [item for item in due if (ready_bits >> item[2].source) & 1]
            pick = min(ready or due, key=lambda item: (item[0], item[1])) if due else None
            if pick is not None:
                self.queue.remove(pick)
                txn = pick[2]
                self.presented = txn
                self.presented_addr = (txn.line << LINE_SHIFT) | rng.randrange(128)
                self.req["txn_id"].value = txn.txn_id
                self.req["target_core"].value = txn.target_core or 0
                self.req["target_core_valid"].value = int(txn.target_core is not None)
                self.req["target_part"].value = txn.target
                self.req["source_part"].value = txn.source
                self.req["addr"].value = self.presented_addr
                self.req["opcode"].value = txn.opcode
        self.h["io_req_valid"].value = 1 if self.presented is not None else 0

        # Write data: beats of different writes interleave, each write in order
        if self.presented_beat is None and rng.random() >= settings.wdata_gap:
            if self.extra_beats:
                self.raw_tracker, beat = self.extra_beats.pop(0)
                self.presented_beat = (None, beat)
            else:
                due = [pull for pull in self.pulls if pull[2] <= cycle]
                if due:
                    pull = rng.choice(due)
                    txn, beat, _ = pull
                    pull[1] += 1
                    if pull[1] == BEATS:
                        self.pulls.remove(pull)
                    self.presented_beat = (txn, beat)
            if self.presented_beat is not None:
                for name, field in self._beat_fields(*self.presented_beat).items():
                    self.h["io_wdata_" + name].value = field
        self.h["io_wdata_valid"].value = 1 if self.presented_beat is not None else 0

        # Response ready
        self.rsp_ready = 1 if rng.random() < settings.rsp_ready else 0
        self.h["io_rsp_ready"].value = self.rsp_ready


class IoChannels:
    """Issues I/O requests on every slice and checks what comes back."""

    def __init__(self, env):
        self.env = env
        self.ports = [IoPort(self, index) for index in range(len(env.ports))]
        self.request_gap = 0.0
        self.wdata_gap = 0.0
        self.rsp_ready = 1.0
        self.beat_delays = (0, 4)
        self.txns = []
        self.completed = 0
        self.report_every = 200
        self.outcomes = {"stash": 0, "memory": 0}

    def enable(self):
        """Serve the I/O path in this test: the model accepts stashed lines and StashHints."""
        self.env.features["io"] = True
        self.env.features["stash"] = True
        self.env.model.model.stash_served = True

    def backpressure(self, request_gap=0.3, wdata_gap=0.3, rsp_ready=0.6):
        self.request_gap = request_gap
        self.wdata_gap = wdata_gap
        self.rsp_ready = rsp_ready

    # Requests from tests

    def _issue(self, opcode, line, source, target=None, target_core=None, delay=0):
        env = self.env
        port = self.ports[slice_of(line)]
        assert port.free_ids, f"slice {port.index}: no free I/O txn id"
        txn_id = port.free_ids.pop(env.rng.randrange(len(port.free_ids)))
        target = source if target is None else target
        txn = IoTxn(port.index, opcode, line, source, target, target_core, txn_id, env.cycle)
        port.queue.append((env.cycle + delay, env.sequence(), txn))
        self.txns.append(txn)
        env.golden.touch(line)
        return txn

    def write(self, line, source, target=None, target_core=None, data=None, poison=0, delay=0, misplaced=None):
        """Send an IoWrite of a whole line; random data unless given.

        ``misplaced`` maps a beat's position to a wrong ``beat`` field. The slice keeps such a beat
        at its position with its poison bit set, so the line's expected poison includes it.
        """
        txn = self._issue(IoOp.WRITE, line, source, target, target_core, delay)
        txn.data = self.env.rng.getrandbits(LINE_BITS) if data is None else data
        txn.misplaced = dict(misplaced or {})
        txn.poison = poison | sum(1 << position for position in txn.misplaced)
        return txn

    def read(self, line, source, delay=0):
        return self._issue(IoOp.READ, line, source, delay=delay)

    def raw_request(self, opcode, line, source):
        """Send a request with an opcode the slice must drop (2 or 3)."""
        return self._issue(opcode, line, source)

    def raw_write_data(self, slice_index, tracker, beats=(0, 1, 2, 3)):
        """Send write data beats that no IoRspPull asked for."""
        self.ports[slice_index].extra_beats.extend((tracker, beat) for beat in beats)

    def finish_txn(self, txn):
        txn.finished = self.env.cycle
        txn.done.set()
        self.completed += 1
        if self.completed % self.report_every == 0:
            reads = sum(1 for item in self.txns if item.finished is not None and item.opcode == IoOp.READ)
            self.env.log.info("I/O progress at cycle %d: %d requests done (%d reads), %d stashes, %d to memory",
                              self.env.cycle, self.completed, reads, self.outcomes["stash"], self.outcomes["memory"])

    async def wait(self, txns, limit=20000):
        if not isinstance(txns, (list, tuple)):
            txns = [txns]
        await self.env.until(lambda: all(txn.done.is_set() for txn in txns), limit,
                             f"completion of {len(txns)} I/O requests")
        return txns

    async def run_write(self, line, source, limit=20000, **kwargs):
        txn = self.write(line, source, **kwargs)
        await self.wait(txn, limit)
        return txn

    async def run_read(self, line, source, limit=20000):
        txn = self.read(line, source)
        await self.wait(txn, limit)
        return txn

    async def wait_open(self, limit=200):
        """Fail at once when the I/O request port stays closed after enable."""
        await self.env.until(lambda: all(port.first_open_cycle is not None for port in self.ports), limit,
                             "the I/O request ports opening after enable")

    # Golden values

    def check_read(self, txn):
        """An IoRead returns a value the line had between its acceptance and its last beat."""
        env = self.env
        golden = env.model.model.golden
        history = golden._history(txn.line)
        fits = [index for index in range(txn.version or 0, len(history))
                if self._same(txn.data, txn.poison, *history[index])]
        env.check(bool(fits), f"slice {txn.slice}: {txn} returned a value that line {txn.line:#x} did not have "
                              f"since the request was accepted (poison {txn.poison:#x})")
        env.golden.touch(txn.line)
        allowed = env.expected_poison.get(txn.line, 0)
        env.check(txn.poison & ~allowed == 0, f"slice {txn.slice}: {txn} returned poison {txn.poison:#x}")

    @staticmethod
    def _same(data, poison, other_data, other_poison):
        if poison != other_poison:
            return False
        for beat in range(BEATS):
            if not (poison >> beat) & 1 and beat_of(data, beat) != beat_of(other_data, beat):
                return False
        return True

    def on_event(self, slice_index, event):
        """Follow the outcome of every IoWrite from the event port."""
        if event.opcode != ReqOp.IO_WRITE or event.kind not in (EventKind.COMMIT, EventKind.NO_ALLOC):
            return
        port = self.ports[slice_index]
        txn = next((item for item in port.open.values()
                    if item.opcode == IoOp.WRITE and item.tracker == event.tracker and item.outcome is None
                    and item.line == event.line_addr), None)
        if txn is None:
            return
        if event.kind == EventKind.COMMIT and not event.line_valid:
            txn.dropped = True
            return
        if event.kind == EventKind.COMMIT and not event.line_stash:
            return
        txn.outcome = "stash" if event.kind == EventKind.COMMIT else "memory"
        txn.outcome_cycle = self.env.cycle
        txn.way = event.way if event.kind == EventKind.COMMIT else None
        self.outcomes[txn.outcome] += 1
        env = self.env
        env.golden.values[txn.line] = txn.data
        env.golden.writers[txn.line] = "I/O"
        if txn.poison:
            env.expected_poison[txn.line] = env.expected_poison.get(txn.line, 0) | txn.poison

    # Cycle loop

    def sample(self, in_reset):
        if in_reset:
            return
        for port in self.ports:
            port.sample()

    def choosing(self):
        return any(port.choosing() for port in self.ports)

    def read_ready(self):
        for port in self.ports:
            port.ready_now = value(port.h["io_req_ready"])

    def drive(self, in_reset):
        for port in self.ports:
            if in_reset:
                port.drive_idle()
            else:
                port.drive()

    def reset(self):
        for port in self.ports:
            for _, _, txn in port.queue:
                txn.done.set()
            for txn in list(port.open.values()):
                txn.done.set()
            if port.presented is not None:
                port.presented.done.set()
            port.reset()

    def busy(self):
        return any(not port.idle() for port in self.ports)

    def describe(self, limit=4):
        txns = [txn for port in self.ports for txn in port.open.values()]
        queued = sum(len(port.queue) + (port.presented is not None) for port in self.ports)
        return f"{len(txns)} I/O requests open, {queued} queued: " + "; ".join(repr(txn) for txn in txns[:limit])

    # Counters

    async def check_counters(self):
        """Compare STASHES and STASH_MEMORY of every slice and partition with the model."""
        model = self.env.model.model
        for slice_index in range(len(self.ports)):
            for part in range(PARTITIONS):
                for name, expected in (("stashes", model.stashes(slice_index, part)),
                                       ("stash_memory", model.stash_memory(slice_index, part))):
                    counted = await self.env.regs.counter(slice_index, part, name)
                    self.env.check(counted == expected,
                                   f"{name.upper()} of partition {part} in slice {slice_index} reads {counted}, "
                                   f"the model counts {expected}")
