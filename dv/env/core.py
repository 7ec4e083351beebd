"""Private L2 model of one core"""

from cocotb.triggers import Event

from .build import LINE_BITS, TXN_IDS, Ack, CoreOp, DataResp, Rsp, SnpOp
from .slice_hash import slice_of

SHARED = "S"
EXCLUSIVE = "E"
MODIFIED = "M"

READS = (CoreOp.READ_SHARED, CoreOp.READ_UNIQUE, CoreOp.CLEAN_UNIQUE)


class Txn:
    """One request of a core and what came back for it."""

    def __init__(self, core, op, line, txn_id, part, cycle):
        self.core = core
        self.op = op
        self.line = line
        self.txn_id = txn_id
        self.part = part
        self.issued = cycle
        self.accepted = None
        self.answered = None
        self.answered_at_port = None
        self.finished = None
        self.tracker = None
        self.resp = None
        self.rsps = []
        self.no_alloc = None
        self.data = None
        self.poison = 0
        self.pulled = False
        self.done = Event()

    def __repr__(self):
        name = self.op.name if isinstance(self.op, CoreOp) else f"opcode {self.op}"
        return (
            f"core {self.core} txn {self.txn_id} {name} line {self.line:#x} part {self.part} "
            f"issued {self.issued} accepted {self.accepted} answered {self.answered} rsps {[r.name for r in self.rsps]}"
        )


class CoreModel:
    """MESI private cache that follows the slice's protocol.

    The cache holds a line in S, E or M and writes an E line silently (E to M).
    It never requests a line it holds, except CleanUnique from S, and keeps at
    most one request per line. A WriteBack keeps the modified data until its
    pull is answered, so a snoop that overtakes the pull still gets the data.

    With keep_after_pull set, the core breaks the interface as the keeping
    cores of the protocol models do. It keeps the written-back data after the
    pull until its RspWbComp arrives, and answers the first snoop of the line
    meanwhile with AckData of that old copy. The copy is not counted as held.
    """

    def __init__(self, env, index):
        self.env = env
        self.index = index
        self.rng = env.rng
        self.lines = {}
        self.txns = {}
        self.by_line = {}
        self.writebacks = {}
        self.kept = {}
        self.keep_after_pull = False
        self.stale_acks = []
        self.free_ids = list(range(TXN_IDS))
        self.generation = 0
        self.exclusive_as_shared = 0.0
        self.store_after_unique = 1.0
        self.ack_delay = None
        self.completed = 0

    @property
    def part(self):
        return self.env.core_part[self.index]

    def reset(self):
        """Drop every line and request, as the core does with the cache."""
        for txn in self.txns.values():
            txn.done.set()
        self.lines.clear()
        self.txns.clear()
        self.by_line.clear()
        self.writebacks.clear()
        self.kept.clear()
        self.free_ids = list(range(TXN_IDS))
        self.generation += 1

    def state(self, line):
        entry = self.lines.get(line)
        return entry[0] if entry else None

    def holds(self, line):
        return line in self.lines

    def busy(self, line):
        return line in self.by_line

    def outstanding(self):
        return len(self.txns)

    def can_issue(self, op, line):
        if line in self.by_line or not self.free_ids:
            return False
        state = self.state(line)
        if op in (CoreOp.READ_SHARED, CoreOp.READ_UNIQUE):
            return state is None
        if op == CoreOp.CLEAN_UNIQUE:
            return state == SHARED
        if op == CoreOp.WRITE_BACK:
            return state == MODIFIED
        if op == CoreOp.EVICT:
            return state in (SHARED, EXCLUSIVE)
        return False

    def issue(self, op, line, part=None, raw_opcode=None, delay=None):
        """Send a request towards the line's slice and return its Txn."""
        assert self.can_issue(op, line), f"core {self.index} may not send {op.name} for line {line:#x}"
        env = self.env
        txn_id = self.free_ids.pop(self.rng.randrange(len(self.free_ids)))
        txn = Txn(self.index, op, line, txn_id, self.part if part is None else part, env.cycle)
        self.txns[txn_id] = txn
        self.by_line[line] = txn
        env.golden.touch(line)
        if op == CoreOp.WRITE_BACK:
            _, data, poison = self.lines.pop(line)
            self.writebacks[line] = (data, poison, True)
            env.holders.set(line, self.index, "WB")
        elif op == CoreOp.EVICT:
            del self.lines[line]
            env.holders.drop(line, self.index)
        env.log.debug("core %d sends %s line %#x txn %d", self.index, op.name, line, txn_id)
        env.ports[slice_of(line)].send_request(txn, op if raw_opcode is None else raw_opcode, delay)
        return txn

    def store(self, line):
        """Write new data into an E or M line."""
        state, _, _ = self.lines[line]
        assert state in (EXCLUSIVE, MODIFIED)
        data = self.rng.getrandbits(LINE_BITS)
        self.lines[line] = (MODIFIED, data, 0)
        self.env.holders.set(line, self.index, MODIFIED)
        self.env.golden.store(line, data, self.index)
        return data

    def drop(self, line):
        """Drop a clean line without telling the slice, which the directory allows."""
        assert self.state(line) in (SHARED, EXCLUSIVE) and line not in self.by_line
        del self.lines[line]
        self.env.holders.drop(line, self.index)

    def _finish(self, txn, id_free=True):
        """Close a request. The id of a read stays taken until its CompAck reaches the slice."""
        txn.finished = self.env.cycle
        self.txns.pop(txn.txn_id, None)
        if self.by_line.get(txn.line) is txn:
            del self.by_line[txn.line]
        if id_free:
            self.free_ids.append(txn.txn_id)
        self.completed += 1
        txn.done.set()
        self.env.progress()

    def _lookup(self, txn_id, what):
        txn = self.txns.get(txn_id)
        self.env.check(txn is not None, f"core {self.index}: {what} for txn {txn_id}, which is not outstanding")
        return txn

    def _delay(self):
        if self.ack_delay is not None:
            return self.rng.randint(*self.ack_delay)
        return self.env.ack_delay()

    def _send_ack(self, line, ident, kind, data=0, poison=0, txn=None):
        on_sent = None
        if txn is not None:
            generation = self.generation
            txn_id = txn.txn_id

            def on_sent():
                if self.generation == generation:
                    self.free_ids.append(txn_id)

        self.env.ports[slice_of(line)].send_ack(self.index, ident, kind, data, poison, self._delay(), line, on_sent)

    # Messages from the slices, after the ring delay

    def on_data(self, msg):
        txn = self._lookup(msg.txn_id, f"data response {DataResp(msg.resp).name}")
        if txn is None:
            return
        env = self.env
        line = txn.line
        env.check(txn.op in READS, f"core {self.index}: data response to {txn.op.name} ({txn})")
        env.check(txn.resp is None, f"core {self.index}: second data response ({txn})")
        if txn.op == CoreOp.READ_SHARED:
            env.check(
                msg.resp in (DataResp.SHARED, DataResp.EXCLUSIVE),
                f"core {self.index}: ReadShared answered {DataResp(msg.resp).name} ({txn})",
            )
        else:
            env.check(
                msg.resp == DataResp.UNIQUE, f"core {self.index}: {txn.op.name} answered {DataResp(msg.resp).name} ({txn})"
            )
        txn.resp = DataResp(msg.resp)
        txn.no_alloc = bool(msg.no_alloc)
        txn.tracker = msg.tracker
        txn.data = msg.data
        txn.poison = msg.poison
        txn.answered = env.cycle

        if txn.no_alloc:
            self.lines.pop(line, None)
            env.holders.drop(line, self.index)
            if txn.op == CoreOp.READ_SHARED:
                self._send_ack(line, msg.tracker, Ack.COMP_ACK, txn=txn)
            else:
                data = self.rng.getrandbits(LINE_BITS)
                env.golden.store(line, data, self.index)
                self._send_ack(line, msg.tracker, Ack.COMP_ACK_DATA, data, 0, txn=txn)
            self._finish(txn, id_free=False)
            return

        if msg.resp == DataResp.SHARED:
            state = SHARED
        elif msg.resp == DataResp.EXCLUSIVE:
            state = SHARED if self.rng.random() < self.exclusive_as_shared else EXCLUSIVE
        else:
            state = EXCLUSIVE
        self.lines[line] = (state, msg.data, msg.poison)
        env.holders.set(line, self.index, state)
        if msg.resp == DataResp.UNIQUE and self.rng.random() < self.store_after_unique:
            self.store(line)
        self._send_ack(line, msg.tracker, Ack.COMP_ACK, txn=txn)
        self._finish(txn, id_free=False)

    def on_rsp(self, msg):
        rsp = Rsp(msg.rsp) if msg.rsp in (0, 1, 2) else msg.rsp
        txn = self._lookup(msg.txn_id, f"response {rsp}")
        if txn is None:
            return
        env = self.env
        txn.rsps.append(rsp)
        if rsp == Rsp.COMP:
            env.check(txn.op == CoreOp.CLEAN_UNIQUE, f"core {self.index}: RspComp to {txn.op.name} ({txn})")
            env.check(
                self.state(txn.line) == SHARED,
                f"core {self.index}: RspComp for line {txn.line:#x}, whose shared copy was invalidated ({txn})",
            )
            txn.tracker = msg.tracker
            txn.answered = env.cycle
            if self.state(txn.line) == SHARED:
                _, data, poison = self.lines[txn.line]
                self.lines[txn.line] = (EXCLUSIVE, data, poison)
                env.holders.set(txn.line, self.index, EXCLUSIVE)
                if self.rng.random() < self.store_after_unique:
                    self.store(txn.line)
            self._send_ack(txn.line, msg.tracker, Ack.COMP_ACK, txn=txn)
            self._finish(txn, id_free=False)
        elif rsp == Rsp.PULL:
            env.check(txn.op == CoreOp.WRITE_BACK, f"core {self.index}: RspPull to {txn.op.name} ({txn})")
            env.check(not txn.pulled, f"core {self.index}: second RspPull ({txn})")
            txn.tracker = msg.tracker
            if txn.op == CoreOp.WRITE_BACK and not txn.pulled:
                txn.pulled = True
                data, poison, _ = self.writebacks.pop(txn.line)
                if self.keep_after_pull:
                    self.kept[txn.line] = (data, poison)
                env.ports[slice_of(txn.line)].send_write_data(self.index, msg.tracker, data, poison, self._delay())
        elif rsp == Rsp.WB_COMP:
            env.check(
                txn.op in (CoreOp.WRITE_BACK, CoreOp.EVICT), f"core {self.index}: RspWbComp to {txn.op.name} ({txn})"
            )
            if txn.op == CoreOp.WRITE_BACK:
                env.check(txn.pulled, f"core {self.index}: RspWbComp before RspPull ({txn})")
                self.kept.pop(txn.line, None)
            txn.answered = env.cycle
            self._finish(txn)
        else:
            env.check(False, f"core {self.index}: unknown response code {msg.rsp}")

    def on_snoop(self, msg):
        env = self.env
        line = msg.line
        opcode = msg.opcode
        if opcode == SnpOp.STASH_HINT:
            env.log.info("core %d: StashHint for line %#x", self.index, line)
            self._send_ack(line, msg.snoop_id, Ack.NO_DATA)
            return
        if line in self.writebacks and self.writebacks[line][2]:
            data, poison, _ = self.writebacks[line]
            self.writebacks[line] = (data, poison, False)
            env.holders.drop(line, self.index)
            self._send_ack(line, msg.snoop_id, Ack.DATA, data, poison)
            return
        state = self.state(line)
        if state is None and line in self.kept:
            data, poison = self.kept.pop(line)
            self.stale_acks.append((env.cycle, line, msg.snoop_id, SnpOp(opcode)))
            env.log.info("core %d answers %s of line %#x with its kept written-back copy", self.index,
                         SnpOp(opcode).name, line)
            self._send_ack(line, msg.snoop_id, Ack.DATA, data, poison)
            return
        if state is None:
            self._send_ack(line, msg.snoop_id, Ack.NO_DATA)
            return
        _, data, poison = self.lines[line]
        if opcode == SnpOp.INVALIDATE:
            del self.lines[line]
            env.holders.drop(line, self.index)
        else:
            self.lines[line] = (SHARED, data, poison)
            env.holders.set(line, self.index, SHARED)
        if state == MODIFIED:
            self._send_ack(line, msg.snoop_id, Ack.DATA, data, poison)
        else:
            self._send_ack(line, msg.snoop_id, Ack.NO_DATA)

    # Random traffic

    def step_random(self, traffic):
        """Take at most one random action from the traffic profile."""
        rng = self.rng
        if rng.random() >= traffic.activity:
            return
        roll = rng.random()
        if roll < traffic.store and self.lines:
            line = rng.choice(list(self.lines))
            if self.state(line) in (EXCLUSIVE, MODIFIED) and line not in self.by_line:
                self.store(line)
            return
        if self.outstanding() >= traffic.outstanding:
            return
        if roll < traffic.store + traffic.release and self.lines:
            line = rng.choice(list(self.lines))
            state = self.state(line)
            if state == MODIFIED and traffic.write_back and self.can_issue(CoreOp.WRITE_BACK, line):
                self.issue(CoreOp.WRITE_BACK, line)
            elif self.can_issue(CoreOp.EVICT, line):
                if rng.random() < traffic.silent:
                    self.drop(line)
                else:
                    self.issue(CoreOp.EVICT, line)
            return
        if roll < traffic.store + traffic.release + traffic.upgrade:
            shared = [line for line, entry in self.lines.items() if entry[0] == SHARED and line not in self.by_line]
            if shared:
                self.issue(CoreOp.CLEAN_UNIQUE, rng.choice(shared))
            return
        line = rng.choice(traffic.lines)
        if self.can_issue(CoreOp.READ_SHARED, line):
            op = CoreOp.READ_UNIQUE if rng.random() < traffic.unique else CoreOp.READ_SHARED
            self.issue(op, line)
