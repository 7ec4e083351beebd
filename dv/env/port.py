"""Channels of one slice: drivers, monitors and protocol checks"""

from .build import (
    CORES,
    LINE_SHIFT,
    PARTITIONS,
    Ack,
    CoreOp,
    DataResp,
    Err,
    EventKind,
    Rsp,
    SnpOp,
)

READ_OPS = (CoreOp.READ_SHARED, CoreOp.READ_UNIQUE, CoreOp.CLEAN_UNIQUE)
# Cycles after the last with rst_n low until the slice's flops first change, two in the reset
# synchronizer and one to the first edge of the released logic
RESET_RELEASE_CYCLES = 3


class Message:
    """Plain record of one transfer."""

    def __init__(self, **fields):
        self.__dict__.update(fields)

    def __repr__(self):
        text = ", ".join(f"{k}={v:#x}" if isinstance(v, int) and k in ("line", "addr") else f"{k}={v}"
                         for k, v in self.__dict__.items() if k not in ("data",))
        return f"<{text}>"


def value(handle):
    """Return a signal's value as an int, or None when it holds X or Z."""
    try:
        return int(handle.value)
    except ValueError:
        return None


class PortTxn:
    """A request as the slice has seen it so far."""

    def __init__(self, core, txn_id, op, line, part, cycle):
        self.core = core
        self.txn_id = txn_id
        self.op = op
        self.line = line
        self.part = part
        self.accepted = cycle
        self.tracker = None
        self.data_sent = None
        self.rsp_sent = []
        self.ack_due = None
        self.pulled = None
        self.wdata_sent = False
        self.txn = None

    def __repr__(self):
        name = self.op.name if isinstance(self.op, CoreOp) else f"opcode {self.op}"
        return (
            f"core {self.core} txn {self.txn_id} {name} line {self.line:#x} accepted {self.accepted} "
            f"tracker {self.tracker} data {self.data_sent} rsps {self.rsp_sent}"
        )


class SlicePort:
    """Every channel of one slice, sampled and driven once per cycle."""

    EVENT_FIELDS = (
        "err", "err_set", "err_way", "kind", "hit", "alloc", "opcode", "req_part", "tracker",
        "set", "way", "line_valid", "line_addr", "line_part", "line_dirty", "line_stash", "dir_mode", "dir",
    )

    def __init__(self, env, index):
        self.env = env
        self.index = index
        dut = env.dut
        prefix = f"s{index}_"

        def handle(name):
            return getattr(dut, prefix + name)

        self.h = {}
        for name in (
            "core_req_valid", "core_req_txn_id", "core_req_part", "core_req_core", "core_req_addr",
            "core_req_opcode", "core_req_ready",
            "core_wdata_valid", "core_wdata_poison", "core_wdata_data", "core_wdata_tracker", "core_wdata_ready",
            "core_rsp_valid", "core_rsp_tracker", "core_rsp_txn_id", "core_rsp_core", "core_rsp_rsp",
            "core_rsp_ready",
            "core_data_valid", "core_data_poison", "core_data_data", "core_data_tracker", "core_data_txn_id",
            "core_data_core", "core_data_no_alloc", "core_data_resp", "core_data_ready",
            "snp_valid", "snp_snoop_id", "snp_targets", "snp_addr", "snp_opcode", "snp_ready",
            "snp_ack_valid", "snp_ack_poison", "snp_ack_data", "snp_ack_id", "snp_ack_core", "snp_ack_ack",
            "io_req_valid", "io_req_txn_id", "io_req_target_core", "io_req_target_core_valid",
            "io_req_target_part", "io_req_source_part", "io_req_addr", "io_req_opcode", "io_req_ready",
            "io_wdata_valid", "io_wdata_last", "io_wdata_poison", "io_wdata_data", "io_wdata_beat",
            "io_wdata_tracker", "io_wdata_ready",
            "io_rsp_valid", "io_rsp_ready",
            "axi_arvalid", "axi_arready", "axi_awvalid", "axi_awready", "axi_wvalid", "axi_wready",
            "axi_rvalid", "axi_rready", "axi_rid", "axi_rlast", "axi_bvalid", "axi_bready",
            "event_valid",
        ):
            self.h[name] = handle(name)
        self.event_handles = [handle("event_" + name) for name in self.EVENT_FIELDS]
        self.axi = {}
        for name in ("arid", "araddr", "arlen", "arsize", "arburst", "awid", "awaddr", "awlen", "awsize",
                     "awburst", "wdata", "wstrb", "wlast", "wuser", "rid", "rdata", "rresp", "rlast",
                     "bid", "bresp"):
            self.axi[name] = handle("axi_" + name)

        # Traffic towards the slice
        self.requests = []
        self.presented = None
        self.presented_addr = 0
        self.ready_now = None
        self.write_data = []
        self.presented_wdata = None
        self.acks = []
        self.ack_lines = {}
        self.driven_ack = None
        self.prefer_ready = 0.7
        self.first_parts = ()

        # Backpressure of the outbound channels
        self.ready_probability = {"rsp": 1.0, "data": 1.0, "snp": 1.0}
        self.ready = {"rsp": 0, "data": 0, "snp": 0, "io_rsp": 0}

        # What the slice has accepted and sent
        self.txns = {}
        self.by_tracker = {}
        self.snoops = {}
        self.awaiting_ack = {}
        self.last_outputs = {}
        self.req_ready = 0
        self.wdata_ready = 0
        self.accepted = [0] * PARTITIONS
        self.answered_by_part = [0] * PARTITIONS
        self.ready_low_cycles = [0] * PARTITIONS
        self.data_count = 0
        self.error_events = []
        self.event_log = []
        self.no_alloc_events = []
        self.snoop_log = []
        self.init_done = False
        self.init_done_cycle = None
        self.reset_cycle = 0
        self.first_open_cycle = None
        self.commits = 0

        self.drive_idle()

    # Queues filled by the core models

    def send_request(self, txn, opcode, delay=None):
        if delay is None:
            delay = self.env.request_delay()
        self.requests.append((self.env.cycle + delay, self.env.sequence(), txn, int(opcode)))

    def send_ack(self, core, ident, kind, data, poison, delay, line=None, on_sent=None):
        self.ack_lines[(core, ident, int(kind))] = line
        self.acks.append((self.env.cycle + delay, self.env.sequence(), core, ident, int(kind), data, poison, on_sent))

    def send_write_data(self, core, tracker, data, poison, delay):
        self.write_data.append((self.env.cycle + delay, self.env.sequence(), core, tracker, data, poison))

    def reset(self):
        """Drop everything in flight, at a reset of the cache."""
        self.requests.clear()
        self.presented = None
        self.write_data.clear()
        self.presented_wdata = None
        self.acks.clear()
        self.driven_ack = None
        self.txns.clear()
        self.by_tracker.clear()
        self.snoops.clear()
        self.awaiting_ack.clear()
        self.last_outputs.clear()
        self.init_done = False
        self.init_done_cycle = None
        self.first_open_cycle = None
        self.drive_idle()

    def drive_idle(self):
        h = self.h
        for name in ("core_req_valid", "core_wdata_valid", "snp_ack_valid", "io_req_valid", "io_wdata_valid"):
            h[name].value = 0
        for name in ("core_req_txn_id", "core_req_part", "core_req_core", "core_req_addr", "core_req_opcode",
                     "core_wdata_poison", "core_wdata_data", "core_wdata_tracker",
                     "snp_ack_poison", "snp_ack_data", "snp_ack_id", "snp_ack_core", "snp_ack_ack",
                     "io_req_txn_id", "io_req_target_core", "io_req_target_core_valid", "io_req_target_part",
                     "io_req_source_part", "io_req_addr", "io_req_opcode",
                     "io_wdata_last", "io_wdata_poison", "io_wdata_data", "io_wdata_beat", "io_wdata_tracker"):
            h[name].value = 0
        for name in ("core_rsp_ready", "core_data_ready", "snp_ready", "io_rsp_ready", "axi_rvalid"):
            h[name].value = 0
        self.r_accepted = False
        self.ready = {"rsp": 0, "data": 0, "snp": 0, "io_rsp": 0}

    # Sampling, once per cycle after the rising edge

    def sample(self, in_reset):
        env = self.env
        h = self.h
        check = env.check
        cycle = env.cycle
        if in_reset:
            self.reset_cycle = cycle
            if not (env.random_init and cycle <= 1):
                self._check_reset_outputs()
            return

        # Event port, then the outputs, then the inputs, as the model wants them
        self._sample_event()
        self._sample_rsp()
        self._sample_data()
        self._sample_snoop()
        self._sample_io()
        self._sample_memory_outputs()

        # Request channel
        req_ready = value(h["core_req_ready"])
        check(req_ready is not None, f"slice {self.index}: core_req_ready is unknown")
        req_ready = req_ready or 0
        if self.first_open_cycle is None and req_ready:
            self.first_open_cycle = cycle
            env.log.info("slice %d opens its request port at cycle %d", self.index, cycle)
        if self.first_open_cycle is not None:
            for part in range(PARTITIONS):
                if not (req_ready >> part) & 1:
                    self.ready_low_cycles[part] += 1
        if self.presented is not None:
            _, _, txn, opcode = self.presented
            if (req_ready >> txn.part) & 1:
                self._on_request(txn, opcode)
                self.presented = None
        self.req_ready = req_ready

        # Write data channel
        wdata_ready = value(h["core_wdata_ready"])
        check(wdata_ready is not None, f"slice {self.index}: core_wdata_ready is unknown")
        if self.presented_wdata is not None and wdata_ready:
            self._on_write_data(self.presented_wdata)
            self.presented_wdata = None
        self.wdata_ready = wdata_ready or 0

        # Ack channel, always accepted
        if self.driven_ack is not None:
            self._on_ack(*self.driven_ack)
            self.driven_ack = None

        self._sample_memory_inputs()

    def _check_reset_outputs(self):
        h = self.h
        for name in ("core_req_ready", "core_wdata_ready", "core_rsp_valid", "core_data_valid", "snp_valid",
                     "io_req_ready", "io_wdata_ready", "io_rsp_valid", "axi_arvalid", "axi_awvalid",
                     "axi_wvalid", "axi_rready", "axi_bready", "event_valid"):
            self.env.check(value(h[name]) == 0,
                           f"slice {self.index}: {name} is {h[name].value} while reset is asserted")
        if self.index == 0:
            for name in ("irq", "apb_pready"):
                handle = getattr(self.env.dut, name)
                self.env.check(value(handle) == 0, f"{name} is {handle.value} while reset is asserted")

    def _stable(self, name, fields, transferred):
        """Check that a valid output is held with the same payload until its transfer."""
        previous = self.last_outputs.get(name)
        if previous is not None and not previous[1]:
            self.env.check(fields is not None and fields == previous[0],
                           f"slice {self.index}: {name} changed or dropped before its transfer "
                           f"(was {previous[0]}, now {fields})")
        self.last_outputs[name] = (fields, transferred) if fields is not None else None

    def _sample_rsp(self):
        h = self.h
        valid = value(h["core_rsp_valid"])
        self.env.check(valid is not None, f"slice {self.index}: core_rsp_valid is unknown")
        if not valid:
            self._stable("rsp", None, False)
            return
        msg = Message(tracker=value(h["core_rsp_tracker"]), txn_id=value(h["core_rsp_txn_id"]),
                      core=value(h["core_rsp_core"]), rsp=value(h["core_rsp_rsp"]))
        transferred = bool(self.ready["rsp"])
        self._stable("rsp", tuple(msg.__dict__.values()), transferred)
        if transferred:
            self._on_rsp(msg)

    def _sample_data(self):
        h = self.h
        valid = value(h["core_data_valid"])
        self.env.check(valid is not None, f"slice {self.index}: core_data_valid is unknown")
        if not valid:
            self._stable("data", None, False)
            return
        msg = Message(poison=value(h["core_data_poison"]), data=value(h["core_data_data"]),
                      tracker=value(h["core_data_tracker"]), txn_id=value(h["core_data_txn_id"]),
                      core=value(h["core_data_core"]), no_alloc=value(h["core_data_no_alloc"]),
                      resp=value(h["core_data_resp"]))
        transferred = bool(self.ready["data"])
        self._stable("data", tuple(msg.__dict__.values()), transferred)
        if transferred:
            self._on_data(msg)

    def _sample_snoop(self):
        h = self.h
        valid = value(h["snp_valid"])
        self.env.check(valid is not None, f"slice {self.index}: snp_valid is unknown")
        if not valid:
            self._stable("snp", None, False)
            return
        msg = Message(snoop_id=value(h["snp_snoop_id"]), targets=value(h["snp_targets"]),
                      addr=value(h["snp_addr"]), opcode=value(h["snp_opcode"]))
        transferred = bool(self.ready["snp"])
        self._stable("snp", tuple(msg.__dict__.values()), transferred)
        if transferred:
            self._on_snoop(msg)

    def _sample_io(self):
        h = self.h
        check = self.env.check
        if self.env.check_io_idle:
            check(value(h["io_rsp_valid"]) == 0, f"slice {self.index}: io_rsp_valid is high with no I/O request")

    def _fields(self, prefix, names):
        return {name: value(self.h[prefix + name]) for name in names}

    def _sample_memory_outputs(self):
        h = self.h
        model = self.env.model
        check = self.env.check
        # Expect RREADY and BREADY from the first edge at which the slice's flops leave reset
        expected = 1 if self.env.cycle - self.reset_cycle > RESET_RELEASE_CYCLES else 0
        check(value(h["axi_rready"]) == expected, f"slice {self.index}: RREADY is not {expected}")
        check(value(h["axi_bready"]) == expected, f"slice {self.index}: BREADY is not {expected}")
        for channel, names in (("ar", ("id", "addr", "len", "size", "burst")),
                               ("aw", ("id", "addr", "len", "size", "burst")),
                               ("w", ("data", "strb", "last", "user"))):
            valid = value(h[f"axi_{channel}valid"])
            check(valid is not None, f"slice {self.index}: AXI {channel.upper()}VALID is unknown")
            if not valid:
                self._stable("axi_" + channel, None, False)
                continue
            fields = {name: value(self.axi[channel + name]) for name in names}
            transferred = bool(value(h[f"axi_{channel}ready"]))
            self._stable("axi_" + channel, tuple(fields.values()), transferred)
            if transferred:
                self.env.progress()
                if channel == "ar":
                    self.env.memories[self.index].on_ar_handshake(fields["id"])
                elif channel == "aw":
                    self.env.memories[self.index].write_addresses += 1
                if channel != "w":
                    self.env.trace(self.index, "axi_" + channel, str({k: v for k, v in fields.items()}))
                model.call("axi_" + channel, self.index, fields)

    def _sample_memory_inputs(self):
        h = self.h
        model = self.env.model
        memory = self.env.memories[self.index]
        self.r_accepted = bool(value(h["axi_rvalid"]) and value(h["axi_rready"]))
        if self.r_accepted:
            fields = {name: value(self.axi["r" + name]) for name in ("id", "data", "resp", "last")}
            memory.on_read_beat(fields["id"], fields["last"])
            self.env.progress()
            model.call("axi_r", self.index, fields)
        if value(h["axi_bvalid"]) and value(h["axi_bready"]):
            fields = {name: value(self.axi["b" + name]) for name in ("id", "resp")}
            model.call("axi_b", self.index, fields)

    def _sample_event(self):
        if not value(self.h["event_valid"]):
            return
        fields = [value(handle) for handle in self.event_handles]
        if any(field is None for field in fields):
            self.env.check(False, f"slice {self.index}: event with unknown fields {fields}")
            return
        event = Message(**dict(zip(self.EVENT_FIELDS, fields)))
        event.slice = self.index
        event.cycle = self.env.cycle
        self.env.trace(self.index, "event", str(event))
        self.env.model.call("event", self.index, dict(zip(self.EVENT_FIELDS, fields)))
        if event.err != Err.NONE:
            self.error_events.append(event)
            self.env.on_error_event(self.index, event)
        if event.kind == EventKind.INIT_DONE:
            self.env.check(not self.init_done, f"slice {self.index}: second EvInitDone")
            self.init_done = True
            self.init_done_cycle = self.env.cycle
            self.env.log.info("slice %d reports EvInitDone at cycle %d", self.index, self.env.cycle)
        elif event.kind == EventKind.COMMIT:
            self.commits += 1
            self.env.commit_log.setdefault(event.line_addr, []).append(event)
            if event.line_valid:
                self.env.check_slice_hash(self.index, event.line_addr, f"EvCommit {event}")
                self.env.check(event.set == event.line_addr & 0x3FF,
                               f"slice {self.index}: EvCommit set {event.set} for line {event.line_addr:#x}")
            self.env.touched.add(event.line_addr)
            self.env.io.on_event(self.index, event)
        elif event.kind in (EventKind.DELETED, EventKind.NO_ALLOC):
            self.event_log.append(event)
            if event.kind == EventKind.NO_ALLOC:
                self.no_alloc_events.append(event)
                self.env.io.on_event(self.index, event)
        elif event.kind not in (EventKind.NONE, EventKind.ERROR):
            self.env.check(False, f"slice {self.index}: event of unknown kind {event.kind}")

    # Handlers of transfers

    def _on_request(self, txn, opcode):
        env = self.env
        txn.accepted = env.cycle
        self.accepted[txn.part] += 1
        key = (txn.core, txn.txn_id)
        env.check(key not in self.txns, f"slice {self.index}: txn id reused while outstanding ({txn})")
        if opcode in tuple(int(op) for op in CoreOp):
            self.txns[key] = PortTxn(txn.core, txn.txn_id, CoreOp(opcode), txn.line, txn.part, env.cycle)
            self.txns[key].txn = txn
        env.progress()
        env.trace(self.index, "req", f"core {txn.core} txn {txn.txn_id} op {opcode} part {txn.part} line {txn.line:#x}")
        env.model.call("core_req", self.index, {"txn_id": txn.txn_id, "part": txn.part, "core": txn.core,
                                                "addr": self.presented_addr, "opcode": opcode})

    def _on_write_data(self, item):
        _, _, core, tracker, data, poison = item
        env = self.env
        port_txn = self.by_tracker.get(tracker)
        if port_txn is not None and port_txn.op == CoreOp.WRITE_BACK and port_txn.core == core:
            port_txn.wdata_sent = True
        env.progress()
        env.trace(self.index, "wdata", f"core {core} tracker {tracker} poison {poison:#x}")
        env.model.call("core_wdata", self.index, {"poison": poison, "data": data, "tracker": tracker})

    def _on_rsp(self, msg):
        env = self.env
        check = env.check
        env.progress()
        env.trace(self.index, "rsp", str(msg))
        env.model.call("core_rsp", self.index, dict(msg.__dict__))
        key = (msg.core, msg.txn_id)
        port_txn = self.txns.get(key)
        check(port_txn is not None, f"slice {self.index}: response {msg} matches no outstanding request")
        check(msg.core is not None and msg.core < CORES, f"slice {self.index}: response to core {msg.core}")
        if port_txn is None or msg.core is None or msg.core >= CORES:
            return
        rsp = msg.rsp
        port_txn.rsp_sent.append(rsp)
        if rsp == Rsp.COMP:
            check(port_txn.op == CoreOp.CLEAN_UNIQUE, f"slice {self.index}: RspComp to {port_txn}")
            self.answered_by_part[port_txn.part] += 1
            if port_txn.txn is not None:
                port_txn.txn.answered_at_port = env.cycle
            self._expect_comp_ack(port_txn, msg.tracker)
            env.touched.add(port_txn.line)
        elif rsp == Rsp.PULL:
            check(port_txn.op == CoreOp.WRITE_BACK, f"slice {self.index}: RspPull to {port_txn}")
            check(port_txn.pulled is None, f"slice {self.index}: second RspPull to {port_txn}")
            port_txn.pulled = env.cycle
            port_txn.tracker = msg.tracker
            self._claim_tracker(port_txn, msg.tracker)
            if env.holders.kind(port_txn.line, port_txn.core) == "WB":
                env.holders.drop(port_txn.line, port_txn.core)
        elif rsp == Rsp.WB_COMP:
            check(port_txn.op in (CoreOp.WRITE_BACK, CoreOp.EVICT), f"slice {self.index}: RspWbComp to {port_txn}")
            if port_txn.op == CoreOp.WRITE_BACK:
                check(port_txn.wdata_sent, f"slice {self.index}: RspWbComp before the pulled data arrived ({port_txn})")
            self._retire(port_txn)
        else:
            check(False, f"slice {self.index}: response code {rsp} ({port_txn})")
        env.deliver_rsp(msg)

    def _on_data(self, msg):
        env = self.env
        check = env.check
        env.progress()
        env.trace(self.index, "data", str(msg))
        env.model.call("core_data", self.index, dict(msg.__dict__))
        self.data_count += 1
        key = (msg.core, msg.txn_id)
        port_txn = self.txns.get(key)
        check(port_txn is not None, f"slice {self.index}: data response {msg} matches no outstanding request")
        if port_txn is None or msg.core is None or msg.core >= CORES:
            return
        check(port_txn.op in READ_OPS, f"slice {self.index}: data response to {port_txn}")
        check(port_txn.data_sent is None, f"slice {self.index}: second data response to {port_txn}")
        if port_txn.op == CoreOp.READ_SHARED:
            check(msg.resp in (DataResp.SHARED, DataResp.EXCLUSIVE),
                  f"slice {self.index}: ReadShared answered with resp {msg.resp} ({port_txn})")
        else:
            check(msg.resp == DataResp.UNIQUE, f"slice {self.index}: {port_txn.op.name} answered with resp {msg.resp}")
        port_txn.data_sent = env.cycle
        self.answered_by_part[port_txn.part] += 1
        if port_txn.txn is not None:
            port_txn.txn.answered_at_port = env.cycle
        self._expect_comp_ack(port_txn, msg.tracker)
        line = port_txn.line
        env.golden.check_line(self.index, line, msg.data, msg.poison, f"data response to {port_txn}")
        if not msg.no_alloc:
            env.holders.set(line, msg.core, "S" if msg.resp == DataResp.SHARED else "E")
        env.touched.add(line)
        env.latencies.append((port_txn.part, env.cycle - port_txn.accepted, port_txn))
        env.deliver_data(msg)

    def _expect_comp_ack(self, port_txn, tracker):
        check = self.env.check
        check(tracker is not None and tracker < 48, f"slice {self.index}: tracker {tracker} ({port_txn})")
        port_txn.tracker = tracker
        self._claim_tracker(port_txn, tracker)
        port_txn.ack_due = True
        self.awaiting_ack[(port_txn.core, port_txn.line)] = port_txn

    def _claim_tracker(self, port_txn, tracker):
        other = self.by_tracker.get(tracker)
        # A WriteBack whose data has arrived can retire before its RspWbComp transfers
        if other is not None and other.op == CoreOp.WRITE_BACK and other.wdata_sent:
            other = None
        self.env.check(other is None or other is port_txn,
                       f"slice {self.index}: tracker {tracker} given to {port_txn} while held by {other}")
        self.by_tracker[tracker] = port_txn

    def _retire(self, port_txn):
        self.txns.pop((port_txn.core, port_txn.txn_id), None)
        if port_txn.tracker is not None and self.by_tracker.get(port_txn.tracker) is port_txn:
            del self.by_tracker[port_txn.tracker]
        if self.awaiting_ack.get((port_txn.core, port_txn.line)) is port_txn:
            del self.awaiting_ack[(port_txn.core, port_txn.line)]

    def _on_snoop(self, msg):
        env = self.env
        check = env.check
        env.progress()
        env.trace(self.index, "snoop", str(msg))
        env.model.call("snoop", self.index, dict(msg.__dict__))
        line = msg.addr >> LINE_SHIFT if msg.addr is not None else None
        check(msg.addr is not None and msg.addr & 0x7F == 0, f"slice {self.index}: snoop address {msg.addr} not a line")
        check(msg.targets is not None and msg.targets != 0, f"slice {self.index}: snoop {msg} with no target")
        check(msg.opcode in (SnpOp.INVALIDATE, SnpOp.SHARED, SnpOp.STASH_HINT),
              f"slice {self.index}: snoop opcode {msg.opcode}")
        if not env.features["stash"]:
            check(msg.opcode != SnpOp.STASH_HINT, f"slice {self.index}: StashHint sent, stashing is not served")
        if line is None or not msg.targets:
            return
        env.check_slice_hash(self.index, line, f"snoop {msg}")
        check(msg.snoop_id not in self.snoops,
              f"slice {self.index}: snoop id {msg.snoop_id} reused while {self.snoops.get(msg.snoop_id)} awaits acks")
        targets = [core for core in range(CORES) if (msg.targets >> core) & 1]
        for core in targets:
            waiting = self.awaiting_ack.get((core, line))
            check(waiting is None,
                  f"slice {self.index}: snoop {SnpOp(msg.opcode).name} of line {line:#x} to core {core} "
                  f"between its data response and CompAck ({waiting})")
        self.snoops[msg.snoop_id] = Message(line=line, opcode=msg.opcode, waiting=set(targets), cycle=env.cycle)
        self.snoop_log.append(Message(line=line, opcode=SnpOp(msg.opcode), targets=targets, cycle=env.cycle))
        msg.line = line
        env.deliver_snoop(self.index, msg, targets)

    def _on_ack(self, core, ident, kind, data, poison, on_sent):
        env = self.env
        env.progress()
        env.trace(self.index, "ack", f"core {core} id {ident} ack {Ack(kind).name}")
        env.model.call("snoop_ack", self.index, {"poison": poison, "data": data, "id": ident, "core": core,
                                                 "ack": kind})
        env.touched.add(self.ack_lines.pop((core, ident, kind), None))
        if kind in (Ack.NO_DATA, Ack.DATA):
            snoop = self.snoops.get(ident)
            if snoop is not None and core in snoop.waiting:
                snoop.waiting.discard(core)
                if not snoop.waiting:
                    del self.snoops[ident]
        else:
            port_txn = self.by_tracker.get(ident)
            if port_txn is not None and port_txn.core == core and port_txn.ack_due:
                port_txn.ack_due = False
                self._retire(port_txn)
        if on_sent is not None:
            on_sent()

    # Driving, once per cycle after sampling

    def drive(self, in_reset):
        if in_reset:
            self.drive_idle()
            return
        env = self.env
        rng = env.rng
        cycle = env.cycle
        h = self.h

        # Request: pick a due request, preferring partitions ready in this cycle
        if self.presented is None and self.requests:
            due = [item for item in self.requests if item[0] <= cycle]
            ready_bits = self.ready_now if self.ready_now is not None else self.req_ready
            self.ready_now = None
            if due:
                ready = [item for item in due if (ready_bits >> item[2].part) & 1]
                first = [item for item in ready if item[2].part in self.first_parts]
                if first:
                    ready = first
                if ready and rng.random() < self.prefer_ready:
                    pick = min(ready, key=lambda item: (item[0], item[1]))
                elif self.prefer_ready >= 1.0:
                    pick = None
                else:
                    pick = min(due, key=lambda item: (item[0], item[1]))
                if pick is not None:
                    self.requests.remove(pick)
                    self.presented = pick
                    _, _, txn, opcode = pick
                    h["core_req_txn_id"].value = txn.txn_id
                    h["core_req_part"].value = txn.part
                    h["core_req_core"].value = txn.core
                    self.presented_addr = (txn.line << LINE_SHIFT) | rng.randrange(128)
                    h["core_req_addr"].value = self.presented_addr
                    h["core_req_opcode"].value = opcode
        h["core_req_valid"].value = 1 if self.presented is not None else 0

        # Write data
        if self.presented_wdata is None and self.write_data:
            due = [item for item in self.write_data if item[0] <= cycle]
            if due:
                pick = min(due, key=lambda item: (item[0], item[1]))
                self.write_data.remove(pick)
                self.presented_wdata = pick
                _, _, core, tracker, data, poison = pick
                h["core_wdata_tracker"].value = tracker
                h["core_wdata_data"].value = data
                h["core_wdata_poison"].value = poison
        h["core_wdata_valid"].value = 1 if self.presented_wdata is not None else 0

        # Snoop acks and CompAcks, one per cycle
        ack = None
        if self.acks:
            due = [item for item in self.acks if item[0] <= cycle]
            if due:
                ack = min(due, key=lambda item: (item[0], item[1]))
                self.acks.remove(ack)
        if ack is not None:
            _, _, core, ident, kind, data, poison, on_sent = ack
            h["snp_ack_core"].value = core
            h["snp_ack_id"].value = ident
            h["snp_ack_ack"].value = kind
            h["snp_ack_data"].value = data
            h["snp_ack_poison"].value = poison
            h["snp_ack_valid"].value = 1
            self.driven_ack = (core, ident, kind, data, poison, on_sent)
        else:
            h["snp_ack_valid"].value = 0

        # Memory read data
        beat = self.env.memories[self.index].next_read_beat(self.r_accepted)
        self.r_accepted = False
        if beat is None:
            h["axi_rvalid"].value = 0
        else:
            arid, data, resp, last = beat
            self.axi["rid"].value = arid
            self.axi["rdata"].value = data
            self.axi["rresp"].value = int(resp)
            self.axi["rlast"].value = last
            h["axi_rvalid"].value = 1

        # Backpressure
        for name, signal in (("rsp", "core_rsp_ready"), ("data", "core_data_ready"), ("snp", "snp_ready")):
            probability = self.ready_probability[name]
            self.ready[name] = 1 if probability >= 1.0 or rng.random() < probability else 0
            h[signal].value = self.ready[name]
        h["io_rsp_ready"].value = 1 if self.ready_probability["rsp"] >= 1.0 or rng.random() < self.ready_probability["rsp"] else 0

    def choosing(self):
        """True when the request driver will pick a new request this cycle."""
        return (self.presented is None and self.prefer_ready > 0.0
                and any(item[0] <= self.env.cycle for item in self.requests))

    def accepted_count(self):
        return sum(self.accepted)

    def idle(self):
        return not (self.requests or self.presented or self.write_data or self.presented_wdata or self.acks)
