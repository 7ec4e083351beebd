# Protocol-following slice and cores for the model self-tests

import random

from kls_model import Ack, CoreOp, CoreRsp, DataResp, DirMode, EventKind, SnpOp
from kls_model.build import BEATS_PER_LINE, beats_of
from model_bench import pattern

FAULTS = ("early_pull", "data_before_ack", "skip_victim_snoop", "drop_dirty_victim",
          "shared_for_exclusive", "no_cluster_bit", "read_behind_write", "no_compack_wait",
          "victim_over_mask", "no_alloc_beside_free_way", "victim_beside_free_way",
          "comp_under_cluster", "evict_clears_cluster_bit")

# Test bugs that need the sharer pool
POOL_FAULTS = ("pool_over_quota", "pool_entry_in_use", "pool_vector_drops_owner",
               "evict_empties_pool_early")


class Tag:
    def __init__(self, line, part, mode, payload, data, dirty=False):
        self.line = line
        self.part = part
        self.mode = mode
        self.payload = payload
        self.data = data
        self.dirty = dirty


class Core:
    def __init__(self, index, part):
        self.index = index
        self.part = part
        self.lines = {}
        self.data = {}
        self.writebacks = {}
        self.dropped = set()
        self.busy = set()
        self.next_txn = 0
        self.inbox = {"data": [], "rsp": [], "snp": []}


class Request:
    def __init__(self, core, txn, opcode, line, part):
        self.core = core
        self.txn = txn
        self.opcode = opcode
        self.line = line
        self.part = part
        self.tracker = None
        self.wdata = None
        self.compack = None
        self.credit = False


class SpecSlice:
    """One slice of the small build that follows the specification, with random timing.

    Every transfer is reported to the model as it happens. ``faults`` switches on
    deliberate protocol breaks (test bugs) that the model must flag.
    """

    def __init__(self, model, seed, lines, masks, max_lines=None, faults=(), pool_quotas=None,
                 pool_entries=0):
        self.model = model
        self.build = model.build
        self.rng = random.Random(seed)
        self.lines = lines
        self.faults = set(faults)
        self.masks = masks
        self.max_lines = max_lines or {}
        self.cores = [Core(index, index % len(masks)) for index in range(self.build.cores)]
        self.tags = {}
        self.reserved = {}
        self.memory = {}
        self.locks = {}
        self.queues = {line: [] for line in lines}
        self.free_trackers = list(range(self.build.trackers))
        self.free_writes = list(range(self.build.trackers))
        self.pending_writes = set()
        self.writing = False
        self.snoop_acks = {}
        self.processes = []
        self.cycle = 0
        self.pool_quotas = pool_quotas or {}
        self.pool = {}
        self.pool_free = list(range(pool_entries))
        self.credits = [0] * len(masks)
        self.pool_taken = 0
        self.pool_fallbacks = 0
        for part, mask in enumerate(masks):
            model.set_partition(part, way_mask=mask, max_lines=self.max_lines.get(part),
                                pool_quota=self.pool_quotas.get(part, 0))
        model.config_settled()
        model.event(0, {"kind": EventKind.INIT_DONE})

    # Scheduling

    def spawn(self, generator):
        self.processes.append([generator, lambda: True])

    def wait(self, condition):
        while not condition():
            yield condition

    def step(self):
        self.cycle += 1
        self.model.cycle = self.cycle
        actions = [("process", item) for item in self.processes if item[1]()]
        for core in self.cores:
            for channel, queue in core.inbox.items():
                if queue:
                    actions.append(("deliver", (core, channel)))
        actions.append(("core", None))
        kind, item = self.rng.choice(actions)
        if kind == "process":
            try:
                item[1] = next(item[0])
            except StopIteration:
                self.processes.remove(item)
        elif kind == "deliver":
            core, channel = item
            core.inbox[channel].pop(0)()
        else:
            self.core_action(self.rng.choice(self.cores))

    def run(self, steps):
        for _ in range(steps):
            self.step()
            self.check_holders()

    def drain(self, limit=20000):
        for _ in range(limit):
            busy = self.processes or any(queue for core in self.cores
                                         for queue in core.inbox.values())
            if not busy:
                return True
            actions = [("process", item) for item in self.processes if item[1]()]
            for core in self.cores:
                for channel, queue in core.inbox.items():
                    if queue:
                        actions.append(("deliver", (core, channel)))
            if not actions:
                return False
            kind, item = self.rng.choice(actions)
            if kind == "process":
                try:
                    item[1] = next(item[0])
                except StopIteration:
                    self.processes.remove(item)
            else:
                core, channel = item
                core.inbox[channel].pop(0)()
            self.check_holders()
        return False

    def check_holders(self):
        for line in self.lines:
            holders = {core.index: core.lines[line] for core in self.cores if line in core.lines}
            for core in self.cores:
                if (line in core.writebacks and line not in core.dropped
                        and core.index not in holders):
                    holders[core.index] = "M"
            self.model.check_holders(line, holders)

    def holders(self, line):
        return {core.index: core.lines[line] for core in self.cores if line in core.lines}

    # Private caches

    def store(self, core, line):
        value = pattern(line, self.rng.randrange(1, 1 << 12))
        core.lines[line] = "M"
        core.data[line] = value
        self.model.store(line, value)

    def core_action(self, core):
        line = self.rng.choice(self.lines)
        if line in core.busy or line in core.writebacks:
            return
        state = core.lines.get(line)
        choice = self.rng.random()
        if state is None:
            opcode = CoreOp.READ_SHARED if choice < 0.6 else CoreOp.READ_UNIQUE
        elif state == "S":
            opcode = CoreOp.CLEAN_UNIQUE if choice < 0.5 else CoreOp.EVICT
        elif state == "E":
            if choice < 0.4:
                self.store(core, line)
                return
            if choice < 0.7:
                core.lines[line] = "S"
                opcode = CoreOp.CLEAN_UNIQUE
            else:
                opcode = CoreOp.EVICT
        else:
            if choice < 0.5:
                self.store(core, line)
                return
            opcode = CoreOp.WRITE_BACK
        if opcode == CoreOp.EVICT:
            del core.lines[line]
        if opcode == CoreOp.WRITE_BACK:
            core.writebacks[line] = core.data[line]
            del core.lines[line]
        core.busy.add(line)
        core.next_txn = (core.next_txn + 1) % 256
        request = Request(core.index, core.next_txn, opcode, line, core.part)
        self.model.core_req(0, {"txn_id": request.txn, "part": request.part, "core": core.index,
                                "addr": line << 7, "opcode": opcode})
        self.queues[line].append(request)
        self.spawn(self.transaction(request))

    def deliver_snoop(self, core, snoop_id, line, opcode):
        state = core.lines.get(line)
        ack = {"id": snoop_id, "core": core.index, "ack": Ack.ACK_NO_DATA, "data": 0,
               "poison": 0}
        if line in core.writebacks and line not in core.dropped:
            ack["ack"] = Ack.ACK_DATA
            ack["data"] = core.writebacks[line]
            core.dropped.add(line)
        elif state == "M":
            ack["ack"] = Ack.ACK_DATA
            ack["data"] = core.data[line]
        if opcode == SnpOp.SNP_INVALIDATE:
            core.lines.pop(line, None)
        elif state is not None:
            core.lines[line] = "S"
        self.model.snoop_ack(0, ack)
        self.snoop_acks[snoop_id][core.index] = ack

    def deliver_data(self, core, request, resp, no_alloc, data):
        line = request.line
        if no_alloc:
            if request.opcode != CoreOp.READ_SHARED:
                value = pattern(line, self.rng.randrange(1, 1 << 12))
                self.model.store(line, value)
                self.send_compack(core, request, value)
            else:
                self.send_compack(core, request, None)
            return
        core.data[line] = data
        if resp == DataResp.DATA_SHARED:
            core.lines[line] = "S"
        elif resp == DataResp.DATA_EXCLUSIVE:
            core.lines[line] = "E"
        else:
            core.lines[line] = "E"
            self.store(core, line)
        self.send_compack(core, request, None)

    def deliver_comp(self, core, request):
        core.lines[request.line] = "E"
        self.store(core, request.line)
        self.send_compack(core, request, None)

    def deliver_pull(self, core, request):
        data = core.writebacks.pop(request.line)
        core.dropped.discard(request.line)
        self.model.core_wdata(0, {"poison": 0, "data": data, "tracker": request.tracker})
        request.wdata = data

    def send_compack(self, core, request, data):
        def action():
            kind = Ack.COMP_ACK if data is None else Ack.COMP_ACK_DATA
            self.model.snoop_ack(0, {"poison": 0, "data": data or 0, "id": request.tracker,
                                     "core": core.index, "ack": kind})
            request.compack = (kind, data)
            core.busy.discard(request.line)
        self.spawn(self.later(action))

    def later(self, action, steps=1):
        for _ in range(steps):
            yield lambda: True
        action()

    # Slice helpers

    def find(self, line):
        for place, tag in self.tags.items():
            if tag.line == line:
                return place
        return None

    def commit(self, tracker, place, tag, alloc=0, hit=0, opcode=0, part=0):
        event = {"kind": EventKind.COMMIT, "tracker": tracker, "set": place[0],
                 "way": place[1], "alloc": alloc, "hit": hit, "opcode": opcode,
                 "req_part": part}
        if tag is None:
            event.update(line_valid=0)
        else:
            event.update(line_valid=1, line_addr=tag.line, line_part=tag.part,
                         line_dirty=int(tag.dirty), dir_mode=tag.mode, dir=tag.payload)
        self.model.event(0, event)

    def covered(self, tag):
        if tag.mode == DirMode.OWNER:
            return {tag.payload}
        if tag.mode == DirMode.POOL:
            return set(self.pool[tag.payload])
        if tag.mode == DirMode.CLUSTER:
            cores = set()
            for cluster in range(self.build.clusters):
                if (tag.payload >> cluster) & 1:
                    cores |= self.build.cluster_cores_of(cluster)
            return cores
        return set()

    def occupancy(self, part):
        lines = sum(1 for tag in self.tags.values() if tag.part == part)
        return lines + sum(1 for owner in self.reserved.values() if owner == part)

    # Sharer pool

    def pool_held(self, part):
        return sum(1 for tag in self.tags.values() if tag.mode == DirMode.POOL and tag.part == part)

    def grant_credit(self, request):
        """Give a ReadShared a pool credit at admission when its partition and the pool allow."""
        if request.opcode != CoreOp.READ_SHARED:
            return
        part = request.part
        fits = self.pool_held(part) + self.credits[part] < self.pool_quotas.get(part, 0)
        spare = len(self.pool_free) - sum(self.credits)
        if spare > 0 and (fits or "pool_over_quota" in self.faults):
            request.credit = True
            self.credits[part] += 1

    def return_credit(self, request):
        if request.credit:
            request.credit = False
            self.credits[request.part] -= 1

    def take_entry(self, request, tag):
        """Index of the pool entry for a line that becomes shared, or None to fall back."""
        credit = request.credit
        self.return_credit(request)
        if not credit:
            self.pool_fallbacks += 1
            return None
        if "pool_entry_in_use" in self.faults and self.pool:
            return self.rng.choice(sorted(self.pool))
        # The entry counts against the partition of the line
        fits = self.pool_held(tag.part) < self.pool_quotas.get(tag.part, 0)
        if not (fits or "pool_over_quota" in self.faults):
            self.pool_fallbacks += 1
            return None
        self.pool_taken += 1
        return self.pool_free.pop(self.rng.randrange(len(self.pool_free)))

    def set_dir(self, tag, mode, payload, vector=None):
        """Change a tag's directory state, freeing or taking pool entries."""
        if tag.mode == DirMode.POOL and (mode, payload) != (tag.mode, tag.payload):
            self.pool.pop(tag.payload, None)
            if tag.payload not in self.pool_free:
                self.pool_free.append(tag.payload)
        if mode == DirMode.POOL and vector is not None:
            self.pool[payload] = set(vector)
        tag.mode, tag.payload = mode, payload

    def replace(self, place, tag, old):
        if old is not None and old.mode == DirMode.POOL:
            self.set_dir(old, DirMode.NONE, 0)
        self.tags[place] = tag

    def leave(self, tag, core, opcode):
        """An Evict or a WriteBack that is not accepted clears the core's pool bit."""
        vector = self.pool[tag.payload]
        vector.discard(core.index)
        early = opcode == CoreOp.EVICT and "evict_empties_pool_early" in self.faults
        return not vector or early

    def victim(self, line, part):
        set_index = self.build.set_of(line)
        mask = self.masks[part]
        if "victim_over_mask" in self.faults:
            mask = (1 << self.build.ways) - 1
        limit = self.max_lines.get(part, 1 << 30)
        at_max = self.occupancy(part) >= limit
        ways = [way for way in range(self.build.ways) if (mask >> way) & 1]
        invalid = [way for way in ways if (set_index, way) not in self.tags
                   and (set_index, way) not in self.reserved]
        usable = [way for way in ways if (set_index, way) in self.tags
                  and self.tags[(set_index, way)].line not in self.locks]
        if at_max:
            own = [way for way in usable if self.tags[(set_index, way)].part == part]
            return self.rng.choice(own) if own else None
        if invalid and "no_alloc_beside_free_way" in self.faults:
            return None
        if invalid and usable and "victim_beside_free_way" in self.faults:
            return self.rng.choice(usable)
        if invalid:
            return self.rng.choice(invalid)
        return self.rng.choice(usable) if usable else None

    def snoop(self, tracker, line, targets, opcode):
        self.snoop_acks[tracker] = {}
        self.model.snoop(0, {"snoop_id": tracker, "targets": sum(1 << core for core in targets),
                             "addr": line << 7, "opcode": opcode})
        for core in sorted(targets):
            target = self.cores[core]
            target.inbox["snp"].append(
                lambda target=target: self.deliver_snoop(target, tracker, line, opcode))

    def snoop_done(self, tracker, targets):
        return lambda: set(self.snoop_acks[tracker]) == set(targets)

    def dirty_ack(self, tracker):
        for ack in self.snoop_acks.pop(tracker).values():
            if ack["ack"] == Ack.ACK_DATA:
                return ack["data"]
        return None

    def read_memory(self, tracker, line):
        if "read_behind_write" not in self.faults:
            yield from self.wait(lambda: line not in self.pending_writes)
        self.model.axi_ar(0, {"id": tracker, "addr": line << 7, "len": 3, "size": 5,
                              "burst": 1})
        for _ in range(self.rng.randrange(1, 12)):
            yield lambda: True
        value = self.memory.get(line, pattern(line))
        for beat, part in enumerate(beats_of(value)):
            self.model.axi_r(0, {"id": tracker, "data": part, "resp": 0,
                                 "last": int(beat == BEATS_PER_LINE - 1)})
        return value

    def write_memory(self, line, value):
        self.pending_writes.add(line)
        # Keep W beats in AW order, as AXI4 requires
        yield from self.wait(lambda: self.free_writes and not self.writing)
        self.writing = True
        ident = self.free_writes.pop(0)
        beats = beats_of(value)
        early = self.rng.random() < 0.3
        if early:
            for beat, part in enumerate(beats):
                self.model.axi_w(0, {"data": part, "strb": (1 << 32) - 1,
                                     "last": int(beat == 3), "user": 0})
        self.model.axi_aw(0, {"id": ident, "addr": line << 7, "len": 3, "size": 5, "burst": 1})
        yield lambda: True
        if not early:
            for beat, part in enumerate(beats):
                self.model.axi_w(0, {"data": part, "strb": (1 << 32) - 1,
                                     "last": int(beat == 3), "user": 0})
        self.writing = False
        self.memory[line] = value
        yield lambda: True
        self.model.axi_b(0, {"id": ident, "resp": 0})
        self.free_writes.append(ident)
        self.pending_writes.discard(line)

    # Transactions

    def transaction(self, request):
        yield from self.wait(lambda: self.free_trackers)
        tracker = self.free_trackers.pop(0)
        request.tracker = tracker
        self.grant_credit(request)
        line = request.line
        core = self.cores[request.core]
        early_pull = (request.opcode == CoreOp.WRITE_BACK and "early_pull" in self.faults
                      and self.rng.random() < 0.5)
        if early_pull:
            self.send_rsp(core, request, CoreRsp.RSP_PULL)
        yield from self.wait(lambda: line not in self.locks and self.queues[line][0] is request)
        self.queues[line].pop(0)
        self.locks[line] = tracker
        if request.opcode == CoreOp.WRITE_BACK:
            yield from self.writeback(request, early_pull)
        elif request.opcode == CoreOp.EVICT:
            yield from self.evict(request)
        else:
            yield from self.read(request)
        del self.locks[line]
        self.free_trackers.append(tracker)
        self.free_trackers.sort()

    def send_rsp(self, core, request, kind):
        self.model.core_rsp(0, {"tracker": request.tracker, "txn_id": request.txn,
                                "core": core.index, "rsp": kind})
        if kind == CoreRsp.RSP_PULL:
            core.inbox["rsp"].append(lambda: self.deliver_pull(core, request))
        elif kind == CoreRsp.RSP_COMP:
            core.inbox["rsp"].append(lambda: self.deliver_comp(core, request))
        else:
            core.inbox["rsp"].append(lambda: core.busy.discard(request.line))

    def send_data(self, core, request, resp, data, no_alloc=0):
        self.model.core_data(0, {"poison": 0, "data": data, "tracker": request.tracker,
                                 "txn_id": request.txn, "core": core.index,
                                 "no_alloc": no_alloc, "resp": resp})
        core.inbox["data"].append(
            lambda: self.deliver_data(core, request, resp, no_alloc, data))

    def writeback(self, request, early_pull):
        core = self.cores[request.core]
        if not early_pull:
            self.send_rsp(core, request, CoreRsp.RSP_PULL)
        yield from self.wait(lambda: request.wdata is not None)
        place = self.find(request.line)
        tag = self.tags.get(place)
        if tag is not None and tag.mode == DirMode.OWNER and tag.payload == core.index:
            tag.mode, tag.payload, tag.data, tag.dirty = DirMode.NONE, 0, request.wdata, True
            self.commit(request.tracker, place, tag, hit=1, opcode=3, part=request.part)
        elif tag is not None and tag.mode == DirMode.POOL:
            if self.leave(tag, core, CoreOp.WRITE_BACK):
                self.set_dir(tag, DirMode.NONE, 0)
                self.commit(request.tracker, place, tag, hit=1, opcode=3, part=request.part)
        self.complete_write(core, request)

    def evict(self, request):
        core = self.cores[request.core]
        place = self.find(request.line)
        tag = self.tags.get(place)
        if tag is not None and tag.mode == DirMode.OWNER and tag.payload == core.index:
            tag.mode, tag.payload = DirMode.NONE, 0
            self.commit(request.tracker, place, tag, hit=1, opcode=4, part=request.part)
        elif tag is not None and tag.mode == DirMode.POOL:
            if self.leave(tag, core, CoreOp.EVICT):
                self.set_dir(tag, DirMode.NONE, 0)
                self.commit(request.tracker, place, tag, hit=1, opcode=4, part=request.part)
        elif (tag is not None and tag.mode == DirMode.CLUSTER
              and "evict_clears_cluster_bit" in self.faults):
            bit = 1 << self.build.cluster_of(core.index)
            if tag.payload & bit and tag.payload != bit:
                tag.payload &= ~bit
                self.commit(request.tracker, place, tag, hit=1, opcode=4, part=request.part)
        self.complete_write(core, request)
        yield lambda: True

    def complete_write(self, core, request):
        """Send RspWbComp now, or queue it and let the request retire first."""
        if self.rng.random() < 0.5:
            self.send_rsp(core, request, CoreRsp.RSP_WB_COMP)
            return
        action = lambda: self.send_rsp(core, request, CoreRsp.RSP_WB_COMP)
        self.spawn(self.later(action, self.rng.randrange(1, 40)))

    def upgrade_in_place(self, tag, core):
        """True when a CleanUnique is answered with RspComp after invalidating the others."""
        if tag.mode == DirMode.POOL:
            return core.index in self.pool[tag.payload]
        if tag.mode == DirMode.CLUSTER and "comp_under_cluster" in self.faults:
            return bool(tag.payload >> self.build.cluster_of(core.index) & 1)
        return False

    def upgrade(self, request, place, tag):
        core = self.cores[request.core]
        tracker = request.tracker
        others = self.covered(tag) - {core.index}
        if others:
            self.snoop(tracker, request.line, others, SnpOp.SNP_INVALIDATE)
            yield from self.wait(self.snoop_done(tracker, others))
            self.dirty_ack(tracker)
        self.set_dir(tag, DirMode.OWNER, core.index)
        self.commit(tracker, place, tag, hit=1, opcode=request.opcode, part=request.part)
        self.send_rsp(core, request, CoreRsp.RSP_COMP)
        yield from self.wait(lambda: request.compack is not None)

    def read(self, request):
        core = self.cores[request.core]
        place = self.find(request.line)
        if place is None:
            self.return_credit(request)
            yield from self.miss(request)
            return
        tag = self.tags[place]
        tracker = request.tracker
        bit = 1 << self.build.cluster_of(core.index)
        unique = request.opcode != CoreOp.READ_SHARED
        if (request.opcode == CoreOp.CLEAN_UNIQUE and tag.mode == DirMode.OWNER
                and tag.payload == core.index):
            self.send_rsp(core, request, CoreRsp.RSP_COMP)
            yield from self.wait(lambda: request.compack is not None)
            return
        if request.opcode == CoreOp.CLEAN_UNIQUE and self.upgrade_in_place(tag, core):
            yield from self.upgrade(request, place, tag)
            return
        others = self.covered(tag) - {core.index}
        if tag.mode == DirMode.OWNER and tag.payload == core.index:
            others = set()
        becomes_shared = False
        if unique:
            final = (DirMode.OWNER, core.index)
            resp = DataResp.DATA_UNIQUE
            opcode = SnpOp.SNP_INVALIDATE
        elif tag.mode == DirMode.CLUSTER:
            final = (DirMode.CLUSTER, tag.payload | (0 if "no_cluster_bit" in self.faults else bit))
            resp = DataResp.DATA_SHARED
            others = set()
        elif tag.mode == DirMode.POOL:
            final = (DirMode.POOL, tag.payload)
            resp = DataResp.DATA_SHARED
            others = set()
            self.pool[tag.payload].add(core.index)
        elif others:
            final = (DirMode.CLUSTER, (1 << self.build.cluster_of(tag.payload)) | bit)
            resp = DataResp.DATA_SHARED
            opcode = SnpOp.SNP_SHARED
            becomes_shared = True
        else:
            final = (DirMode.OWNER, core.index)
            resp = DataResp.DATA_SHARED if "shared_for_exclusive" in self.faults \
                else DataResp.DATA_EXCLUSIVE
        if not becomes_shared:
            self.return_credit(request)
        # A pool entry is taken only by the completion pass
        early_commit = self.rng.random() < 0.5 and not request.credit
        changed = (tag.mode, tag.payload) != final
        if early_commit and (changed or self.rng.random() < 0.3):
            self.set_dir(tag, *final)
            self.commit(tracker, place, tag, hit=1, opcode=request.opcode, part=request.part)
        if others:
            self.snoop(tracker, request.line, others, opcode)
            if "data_before_ack" not in self.faults:
                yield from self.wait(self.snoop_done(tracker, others))
                dirty = self.dirty_ack(tracker)
                if dirty is not None:
                    tag.data, tag.dirty = dirty, True
        vector = None
        if becomes_shared:
            index = self.take_entry(request, tag)
            if index is not None:
                vector = {core.index}
                if "pool_vector_drops_owner" not in self.faults:
                    vector.add(tag.payload)
                final = (DirMode.POOL, index)
        if not early_commit or tag.dirty and others:
            self.set_dir(tag, *final, vector=vector)
            self.commit(tracker, place, tag, hit=1, opcode=request.opcode, part=request.part)
        self.send_data(core, request, resp, tag.data)
        if "no_compack_wait" not in self.faults:
            yield from self.wait(lambda: request.compack is not None)
        if others and "data_before_ack" in self.faults:
            yield from self.wait(self.snoop_done(tracker, others))

    def miss(self, request):
        core = self.cores[request.core]
        tracker = request.tracker
        line = request.line
        set_index = self.build.set_of(line)
        resp = (DataResp.DATA_EXCLUSIVE if request.opcode == CoreOp.READ_SHARED
                else DataResp.DATA_UNIQUE)
        way = self.victim(line, request.part)
        if way is None:
            self.model.event(0, {"kind": EventKind.NO_ALLOC, "opcode": int(request.opcode),
                                 "req_part": request.part, "tracker": tracker, "set": set_index,
                                 "line_addr": line, "line_part": request.part})
            value = yield from self.read_memory(tracker, line)
            if request.opcode == CoreOp.READ_SHARED:
                resp = DataResp.DATA_SHARED
            self.send_data(core, request, resp, value, no_alloc=1)
            yield from self.wait(lambda: request.compack is not None)
            kind, data = request.compack
            if kind == Ack.COMP_ACK_DATA:
                yield from self.write_memory(line, data)
            return
        place = (set_index, way)
        old = self.tags.get(place)
        tag = Tag(line, request.part, DirMode.OWNER, core.index, None)
        if old is None and self.rng.random() < 0.5:
            # Keep the way reserved while the event port still shows it invalid
            self.reserved[place] = request.part
            tag.data = yield from self.read_memory(tracker, line)
            del self.reserved[place]
            self.tags[place] = tag
            self.commit(tracker, place, tag, alloc=1, opcode=request.opcode, part=request.part)
            self.send_data(core, request, resp, tag.data)
            yield from self.wait(lambda: request.compack is not None)
            return
        victim_first = old is not None and self.covered(old) and self.rng.random() < 0.5
        if old is not None:
            self.locks[old.line] = tracker
            holders = self.covered(old)
        if not victim_first:
            self.replace(place, tag, old)
            self.commit(tracker, place, tag, alloc=1, opcode=request.opcode, part=request.part)
        if old is not None:
            dirty = old.data if old.dirty else None
            if holders and "skip_victim_snoop" not in self.faults:
                self.snoop(tracker, old.line, holders, SnpOp.SNP_INVALIDATE)
                yield from self.wait(self.snoop_done(tracker, holders))
                dirty = self.dirty_ack(tracker) or dirty
            if dirty is not None and "drop_dirty_victim" not in self.faults:
                self.pending_writes.add(old.line)
                self.spawn(self.write_memory(old.line, dirty))
            del self.locks[old.line]
        if victim_first:
            self.replace(place, tag, old)
            self.commit(tracker, place, tag, alloc=1, opcode=request.opcode, part=request.part)
        tag.data = yield from self.read_memory(tracker, line)
        self.send_data(core, request, resp, tag.data)
        yield from self.wait(lambda: request.compack is not None)
