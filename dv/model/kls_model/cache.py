# Transaction-level reference model of the cache

from collections import Counter
from dataclasses import dataclass, field

from .build import (BEATS_PER_LINE, Ack, CoreOp, CoreRsp, DataResp, DirMode, Err, EventKind,
                    ReqOp, SnpOp, build_by_name, line_from_beats, line_of)
from .checks import StimulusError, Violation
from .checks import checked as _checked
from .golden import GoldenMemory, same_line
from .maintenance import Maintenance
from .io import IoRules
from .payload import decode, fields

READS = (CoreOp.READ_SHARED, CoreOp.READ_UNIQUE, CoreOp.CLEAN_UNIQUE)
TRACKED_ERRORS = (Err.AXI_WRITE, Err.BAD_OPCODE, Err.BAD_ACK, Err.BAD_WRITE_DATA)


@dataclass(frozen=True)
class DirState:
    """Directory state of a line in a slice. ``present`` is False when the slice lacks it.

    A pool pointer carries the cores of its vector as the model tracks them
    (``vector``, None when the vector counts as every core) and the cores whose
    Evict or WriteBack may have cleared their bit already (``leaving``). Neither
    takes part in comparisons, because the event port shows only the index.
    """

    present: bool = False
    mode: int = DirMode.NONE
    payload: int = 0
    vector: frozenset = field(default=None, compare=False)
    leaving: frozenset = field(default=frozenset(), compare=False)

    def covered(self, build):
        """Cores that may hold the line under this state."""
        if not self.present or self.mode == DirMode.NONE:
            return frozenset()
        if self.mode == DirMode.OWNER:
            return frozenset([self.payload])
        if self.mode == DirMode.CLUSTER:
            cores = set()
            for cluster in range(build.clusters):
                if (self.payload >> cluster) & 1:
                    cores |= build.cluster_cores_of(cluster)
            return frozenset(cores)
        if self.vector is None:
            return frozenset(range(build.cores))
        return self.vector

    def required(self, build):
        """Cores that the slice must still snoop to invalidate the line."""
        if self.mode == DirMode.POOL and self.vector is not None:
            return self.vector - self.leaving
        return self.covered(build)

    def __str__(self):
        if not self.present:
            return "absent"
        if self.mode == DirMode.NONE:
            return "none"
        if self.mode == DirMode.OWNER:
            return f"owner {self.payload}"
        if self.mode == DirMode.CLUSTER:
            return f"clusters {self.payload:#x}"
        if self.payload is None:
            return "any pool entry"
        if self.vector is None:
            return f"pool {self.payload} (every core)"
        return f"pool {self.payload} cores {sorted(self.vector)}"


ABSENT = DirState()


def owner(core):
    return DirState(True, DirMode.OWNER, core)


def clusters(vector):
    return DirState(True, DirMode.CLUSTER, vector)


NONE_STATE = DirState(True, DirMode.NONE, 0)

# Any pool entry, as an allowed outcome where the entry index is the slice's choice
ANY_POOL = DirState(True, DirMode.POOL, None)


def matches(now, allowed):
    """True when a directory state is one of the allowed outcomes."""
    for state in allowed:
        if state.payload is None and state.mode == DirMode.POOL:
            if now.present and now.mode == DirMode.POOL:
                return True
        elif now == state:
            return True
    return False


@dataclass
class Entry:
    valid: bool = False
    line: int = 0
    part: int = 0
    dirty: bool = False
    stash: bool = False
    mode: int = DirMode.NONE
    payload: int = 0


@dataclass
class PoolEntry:
    """A pool entry in use: its line, the line's partition and the vector's cores."""

    line: int
    part: int
    cores: set
    bad: bool = False


@dataclass
class Record:
    """Directory state of a line just before a tracker first changed it."""

    tracker: int
    line: int
    prior: DirState
    created: int
    removed: bool = False
    alloc_part: int = None
    invalidated: set = field(default_factory=set)


@dataclass
class Snoop:
    snoop_id: int
    line: int
    opcode: int
    targets: frozenset
    sent: int
    acked: set = field(default_factory=set)
    victim: bool = False

    @property
    def done(self):
        return self.acked == set(self.targets)


@dataclass
class Request:
    seq: int
    core: int
    txn_id: int
    part: int
    opcode: int
    line: int
    arrived: int
    tracker: int = None
    prior: DirState = None
    effect: bool = False
    answered: bool = False
    no_alloc: bool = False
    resp: int = None
    pulled: bool = False
    wdata: bool = False
    no_way_seen: bool = False
    settled: bool = False
    no_alloc_events: int = 0


@dataclass
class PartConfig:
    way_mask: int
    min_lines: int
    max_lines: int
    pool_quota: int = None
    stash_quota: int = None


class SliceState:
    def __init__(self, build):
        self.entries = {}
        self.where = {}
        self.occupancy = [0] * build.partitions
        self.deleted = set()
        self.init_done = False
        self.requests = {}
        self.queued = {}
        self.bound = {}
        self.released = {}
        self.records = {}
        self.open_snoops = {}
        self.tracker_snoops = {}
        self.reads = {}
        self.writes = {}
        self.write_lines = {}
        self.write_data = []
        self.pool = {}
        self.freed = {}
        self.misses = [0] * build.partitions

    def entry(self, set_index, way):
        return self.entries.get((set_index, way), Entry())

    def state(self, line):
        place = self.where.get(line)
        if place is None:
            return ABSENT
        return self.dir_of(self.entries[place])

    def leaving(self, line):
        """Cores with an Evict or WriteBack of the line that has not retired yet."""
        return frozenset(request.core for request in self.requests.values()
                         if request.line == line
                         and request.opcode in (CoreOp.WRITE_BACK, CoreOp.EVICT))

    def dir_of(self, entry):
        """Directory state of a tag entry, with the tracked cores of its pool vector."""
        if not entry.valid:
            return ABSENT
        if entry.mode != DirMode.POOL:
            return DirState(True, entry.mode, entry.payload)
        held = self.pool.get(entry.payload)
        if held is None or held.line != entry.line or held.bad:
            return DirState(True, entry.mode, entry.payload)
        vector = frozenset(held.cores)
        return DirState(True, entry.mode, entry.payload, vector, self.leaving(entry.line) & vector)

    def pool_used(self, part):
        return sum(1 for held in self.pool.values() if held.part == part)


class CacheModel(IoRules):
    """Reference model of every slice of one build, fed with observed transfers.

    Call one method per transfer or event, in the order they happen. Within one
    clock cycle, report the event port first, then the cache's outputs, then its
    inputs. Payloads are dicts of field values or raw packed integers.
    """

    def __init__(self, build, initial=None, slice_of=None, raise_on_violation=True,
                 stash_served=False):
        self.build = build_by_name(build)
        self.initial = initial
        self.slice_of = slice_of
        self.raise_on_violation = raise_on_violation
        self.stash_served = stash_served
        self.cycle = None
        self.now = 0
        self.stats = Counter()
        self.violations = []
        self._found = []
        default = PartConfig((1 << self.build.ways) - 1, 0, self.build.sets * self.build.ways)
        self.part_cfgs = [[default] for _ in range(self.build.partitions)]
        self.injected = Counter()
        self._io_config_reset()
        self._reset_state()

    def _reset_state(self):
        self.golden = GoldenMemory(self.initial)
        self.slices = [SliceState(self.build) for _ in range(self.build.slices)]
        self.seq = 0
        self.expected_errors = Counter()
        self.seen_errors = Counter()
        self.axi_read_error_bursts = 0
        self.axi_read_error_beats = 0
        self.maint = Maintenance(self.build, self._check)
        self._io_reset()

    # Violation reporting

    def _flag(self, check, slice_index, line, text):
        violation = Violation(check, slice_index, line, text, self.cycle)
        self.violations.append(violation)
        self._found.append(violation)

    def _check(self, check, ok, slice_index, line, text):
        self.stats[check] += 1
        if not ok:
            self._flag(check, slice_index, line, text)
        return ok

    def _payload(self, name, payload):
        if isinstance(payload, dict):
            layout = fields(name, self.build)
            unknown = set(payload) - {field for field, _ in layout}
            if unknown:
                raise StimulusError(f"{name} has no field {sorted(unknown)}")
            result = {}
            for field, _ in layout:
                item = payload.get(field, 0)
                if item is None:
                    raise StimulusError(f"{name}.{field} is unknown (X or Z)")
                result[field] = int(item)
            return result
        return decode(name, payload, self.build)

    # Configuration

    def set_partition(self, part, way_mask=None, min_lines=None, max_lines=None,
                      pool_quota=None, stash_quota=None):
        """Record a partition's settings as the test programmed them.

        The previous settings stay acceptable until config_settled(), because an
        operation reads the configuration once and can still run on old values.
        """
        old = self.part_cfgs[part][0]
        new = PartConfig(
            old.way_mask if way_mask is None else way_mask,
            old.min_lines if min_lines is None else min_lines,
            old.max_lines if max_lines is None else max_lines,
            old.pool_quota if pool_quota is None else pool_quota,
            old.stash_quota if stash_quota is None else stash_quota)
        self.part_cfgs[part].insert(0, new)
        for index in range(self.build.slices):
            self._update_no_way(index)

    def config_settled(self):
        """Drop superseded partition settings once no operation can still use them."""
        for part in range(self.build.partitions):
            del self.part_cfgs[part][1:]
        self._io_settle()

    def add_deleted(self, slice_index, set_index, way):
        """Mark a tag entry deleted (the cache confirmed the deletion)."""
        self.slices[slice_index].deleted.add((set_index, way))

    def remove_deleted(self, slice_index, set_index, way):
        """Allow allocation of a tag entry again (the cache confirmed its restore)."""
        self.slices[slice_index].deleted.discard((set_index, way))

    def expect_error(self, code, count=1):
        """Declare errors the testbench injects (ECC faults and the like)."""
        self.injected[Err(code)] += count

    @_checked
    def reset(self, initial=None):
        """Forget every request, tag and memory write. Call it with the cache reset.

        The memory model must be reset too; ``initial`` gives its content after
        the reset (default: the content given at construction).
        """
        if initial is not None:
            self.initial = initial
        self._reset_state()
        default = PartConfig((1 << self.build.ways) - 1, 0, self.build.sets * self.build.ways)
        self.part_cfgs = [[default] for _ in range(self.build.partitions)]
        self._io_config_reset()

    # Queries

    def dir_state(self, line):
        """DirState of a line from the event shadow, looking in every slice."""
        for state in self.slices:
            if line in state.where:
                return state.state(line)
        return ABSENT

    def predict(self, core, opcode, line):
        """Outcome of a request if it took effect on the line's directory state now.

        Returns (responses, snoop opcode or None, snoop targets, directory state
        after the response). ``responses`` holds ("data", DataResp) or
        ("rsp", CoreRsp) pairs. WriteBack and Evict return RspWbComp and the state
        they leave.
        """
        prior = self.dir_state(line)
        opcode = CoreOp(opcode)
        if opcode in (CoreOp.WRITE_BACK, CoreOp.EVICT):
            after = NONE_STATE if prior == owner(core) else prior
            return {("rsp", CoreRsp.RSP_WB_COMP)}, None, frozenset(), after
        probe = Request(0, core, 0, 0, opcode, line, 0)
        probe.prior = prior
        responses, snoop_op, targets, finals = self._expected(probe)
        return responses, snoop_op, targets, finals[0]

    def occupancy(self, slice_index, part):
        return self.slices[slice_index].occupancy[part]

    def pool_used(self, slice_index, part):
        """Pool entries that lines of a partition hold in a slice, from the EvCommit events."""
        return self.slices[slice_index].pool_used(part)

    def pool_vector(self, slice_index, line):
        """Cores of the pool vector of a line as the model tracks them, or None."""
        state = self.slices[slice_index].state(line)
        if not state.present or state.mode != DirMode.POOL:
            return None
        return state.covered(self.build)

    def pool_quota(self, part):
        """The largest pool quota of a partition that an operation may still use."""
        default = self.build.pool_entries // self.build.partitions
        return max(default if cfg.pool_quota is None else cfg.pool_quota
                   for cfg in self.part_cfgs[part])

    def entry(self, slice_index, set_index, way):
        return self.slices[slice_index].entry(set_index, way)

    def open_requests(self, slice_index=None):
        indices = range(self.build.slices) if slice_index is None else [slice_index]
        return [request for index in indices for request in self.slices[index].requests.values()]

    # Maintenance commands and counters

    @_checked
    def maint_command(self, slice_index, op, set_index, way):
        """A maintenance command that MAINT_CMD accepted for a slice."""
        self.maint.command(self, slice_index, op, set_index, way)

    @_checked
    def maint_response(self, slice_index, word):
        """The oldest maintenance response of a slice, read and removed."""
        return self.maint.response(self, slice_index, word)

    def declare_corrected(self, slice_index, set_index, way):
        """A corrected tag, data or pool error that the testbench caused at a set and way."""
        self.maint.declare_corrected(self, slice_index, set_index, way)

    def maint_refuses(self, slice_index):
        """True when a MAINT_CMD write with GO for the slice must end with PSLVERR."""
        return self.maint.refuses(slice_index)

    def counter(self, slice_index, part, name):
        """HITS, MISSES, STASHES or STASH_MEMORY as the events count them."""
        return self.maint.counter(slice_index, part, name)

    def counter_written(self, slice_index, part, name, value):
        self.maint.counter_written(slice_index, part, name, value)

    # Golden store

    @_checked
    def store(self, line, data, poison=0):
        """A core wrote a line: ``data`` is the whole 1024-bit line after the store."""
        self.golden.store(line, data, poison)

    # Core request channel

    @_checked
    def core_req(self, slice_index, payload):
        """A request transferred on core_req (valid and its partition's ready high)."""
        request = self._payload("core_req", payload)
        state = self.slices[slice_index]
        line = line_of(request["addr"])
        self._check("reset", state.init_done, slice_index, line,
                    "request accepted before EvInitDone")
        if request["opcode"] > CoreOp.EVICT:
            self.expected_errors[Err.BAD_OPCODE] += 1
            return
        if self.slice_of is not None and self.slice_of(line) != slice_index:
            raise StimulusError(f"line {line:#x} sent to slice {slice_index}")
        key = (request["core"], request["txn_id"])
        if key in state.requests or key in state.queued:
            raise StimulusError(f"core {key[0]} reused txn_id {key[1]} while outstanding")
        self.seq += 1
        entry = Request(self.seq, request["core"], request["txn_id"], request["part"],
                        CoreOp(request["opcode"]), line, self.now)
        state.requests[key] = entry
        self._update_no_way(slice_index)

    # Responses

    def _request(self, slice_index, core, txn_id, kind):
        state = self.slices[slice_index]
        request = state.requests.get((core, txn_id)) or state.queued.get((core, txn_id))
        self._check("protocol", request is not None, slice_index, None,
                    f"{kind} to core {core} txn {txn_id} matches no outstanding request")
        return request

    def _bind(self, slice_index, request, tracker):
        state = self.slices[slice_index]
        if request.tracker is not None:
            self._check("protocol", request.tracker == tracker, slice_index, request.line,
                        f"tracker changed from {request.tracker} to {tracker} within a request")
            return
        self._tracker_reused(slice_index, tracker)
        self._io_tracker_reused(slice_index, tracker)
        other = state.bound.get(tracker)
        self._check("protocol", other is None, slice_index, request.line,
                    f"tracker {tracker} answers core {request.core} while it still holds "
                    f"line {other.line if other else 0:#x} of core {other.core if other else 0}")
        released = state.released.get(tracker, -1)
        for key, record in list(state.records.items()):
            if record.tracker != tracker or record.created > released:
                continue
            if record.removed:
                pending = record.prior.required(self.build) - record.invalidated
                self._check("snoop", not pending, slice_index, record.line,
                            f"tracker {tracker} reused before its victim was invalidated in "
                            f"cores {sorted(pending)}")
            del state.records[key]
        for snoop in state.tracker_snoops.get(tracker, []):
            if snoop.sent <= released:
                self._check("snoop", snoop.done, slice_index, snoop.line,
                            f"tracker {tracker} reused while its snoop awaits acks")
        state.tracker_snoops[tracker] = [snoop for snoop in state.tracker_snoops.get(tracker, [])
                                         if snoop.sent > released]
        request.tracker = tracker
        state.bound[tracker] = request

    def _take_effect(self, slice_index, request, late_evict=False):
        state = self.slices[slice_index]
        record = state.records.get((request.tracker, request.line))
        request.prior = record.prior if record is not None else state.state(request.line)
        self._settle_writes(slice_index, request.line, request)
        for other in list(state.requests.values()):
            if other is request or other.line != request.line:
                continue
            earlier = other.part == request.part and other.seq < request.seq
            if other.opcode == CoreOp.EVICT and not other.effect:
                if earlier:
                    self._settle_silent_evict(
                        slice_index, other, request.prior, "order",
                        f"{request.opcode.name} of core {request.core} met {request.prior}, so "
                        f"the earlier EVICT of core {other.core} in partition {other.part} "
                        f"had not taken effect")
                continue
            # An Evict that shows no change may have retired before the other request
            self._check("order", late_evict or not other.effect, slice_index, request.line,
                        f"{request.opcode.name} of core {request.core} took effect while "
                        f"{other.opcode.name} of core {other.core} had not retired")
            if earlier:
                self._check("order", other.effect, slice_index, request.line,
                            f"{request.opcode.name} of core {request.core} overtook the earlier "
                            f"{other.opcode.name} of core {other.core} in partition {request.part}")
        if record is not None and record.alloc_part is not None:
            self._check("outcome", record.alloc_part == request.part, slice_index, request.line,
                        f"line allocated for partition {record.alloc_part}, request from "
                        f"partition {request.part}")
        request.effect = True

    def _own_snoops(self, slice_index, request):
        state = self.slices[slice_index]
        released = state.released.get(request.tracker, -1)
        start = max(request.arrived, released)
        return [snoop for snoop in state.tracker_snoops.get(request.tracker, [])
                if snoop.line == request.line and snoop.sent > start and not snoop.victim]

    def _expected(self, request):
        """Expected (responses, snoop opcode, snoop targets, allowed final states) of a request.

        A line that becomes shared may take a pool entry or the cluster vector,
        because the pool credit of the request is not visible at the ports.
        """
        build = self.build
        prior = request.prior
        core = request.core
        bit = 1 << build.cluster_of(core)
        free = (not prior.present or prior.mode == DirMode.NONE
                or (prior.mode == DirMode.OWNER and prior.payload == core))
        if request.opcode == CoreOp.READ_SHARED:
            if free:
                return {("data", DataResp.DATA_EXCLUSIVE)}, None, frozenset(), (owner(core),)
            if prior.mode == DirMode.CLUSTER:
                return ({("data", DataResp.DATA_SHARED)}, None, frozenset(),
                        (clusters(prior.payload | bit),))
            if prior.mode == DirMode.POOL:
                return {("data", DataResp.DATA_SHARED)}, None, frozenset(), (prior,)
            if prior.mode == DirMode.OWNER:
                other = 1 << build.cluster_of(prior.payload)
                return ({("data", DataResp.DATA_SHARED)}, SnpOp.SNP_SHARED,
                        frozenset([prior.payload]), (clusters(other | bit), ANY_POOL))
        else:
            if request.opcode == CoreOp.CLEAN_UNIQUE and prior == owner(core):
                return {("rsp", CoreRsp.RSP_COMP)}, None, frozenset(), (owner(core),)
            others = prior.covered(build) - {core}
            snoop_op = SnpOp.SNP_INVALIDATE if others else None
            # Only a good pool vector with the requester's bit names it exactly
            if (request.opcode == CoreOp.CLEAN_UNIQUE and prior.mode == DirMode.POOL
                    and prior.vector is not None and core in prior.vector):
                return {("rsp", CoreRsp.RSP_COMP)}, snoop_op, others, (owner(core),)
            return {("data", DataResp.DATA_UNIQUE)}, snoop_op, others, (owner(core),)
        return set(), None, frozenset(), (prior,)

    def _check_snoops(self, slice_index, request, opcode, targets, waiting=True):
        state = self.slices[slice_index]
        line = request.line
        snoops = self._own_snoops(slice_index, request)
        sent = frozenset().union(*[snoop.targets for snoop in snoops]) if snoops else frozenset()
        # A core whose Evict or WriteBack was still open may have left the pool vector
        required = targets - request.prior.leaving
        expected = (f"{sorted(targets)}" if required == targets
                    else f"{sorted(required)} and maybe {sorted(targets - required)}")
        self._check("snoop", required <= sent <= targets, slice_index, line,
                    f"{request.opcode.name} of core {request.core} on {request.prior}: snooped "
                    f"{sorted(sent)}, expected {expected}")
        for snoop in snoops:
            self._check("snoop", snoop.opcode == opcode, slice_index, line,
                        f"{request.opcode.name} on {request.prior} sent "
                        f"{SnpOp(snoop.opcode).name}, expected "
                        f"{SnpOp(opcode).name if opcode is not None else 'no snoop'}")
        if not waiting:
            return
        waiting = [snoop for snoop in state.open_snoops.values()
                   if snoop.line == line and not snoop.done]
        self._check("order", not waiting, slice_index, line,
                    f"response to core {request.core} left before every snoop ack of the line "
                    f"arrived (missing {[sorted(set(s.targets) - s.acked) for s in waiting]})")

    def _check_final(self, slice_index, request, finals, present):
        state = self.slices[slice_index]
        line = request.line
        now = state.state(line)
        if not present:
            self._check("outcome", not now.present, slice_index, line,
                        f"no_alloc response but the slice holds the line ({now})")
            return
        self._check("outcome", matches(now, finals), slice_index, line,
                    f"{request.opcode.name} of core {request.core} on {request.prior}: directory "
                    f"is {now} at the response, expected {' or '.join(map(str, finals))}")
        if not request.prior.present and now.present:
            part = state.entries[state.where[line]].part
            self._check("outcome", part == request.part, slice_index, line,
                        f"line allocated to partition {part}, requester partition "
                        f"{request.part}")

    @_checked
    def core_data(self, slice_index, payload):
        """A data response transferred on core_data."""
        data = self._payload("core_data", payload)
        state = self.slices[slice_index]
        request = self._request(slice_index, data["core"], data["txn_id"], "data response")
        if request is None:
            return
        line = request.line
        if not self._check("protocol", request.opcode in READS and not request.answered,
                           slice_index, line,
                           f"data response to {request.opcode.name} of core {request.core}"
                           + (" twice" if request.answered else "")):
            return
        # Judge the response against the state the request met
        self._bind(slice_index, request, data["tracker"])
        self._take_effect(slice_index, request)
        responses, snoop_op, targets, final = self._expected(request)
        # A ReadShared served without allocation is answered DataShared (Outcomes)
        if data["no_alloc"] and request.opcode == CoreOp.READ_SHARED and not request.prior.present:
            responses = {("data", int(DataResp.DATA_SHARED))}
        kind = ("data", data["resp"])
        names = sorted(DataResp(code).name if tag == "data" else CoreRsp(code).name
                       for tag, code in responses)
        self._check("outcome", kind in responses, slice_index, line,
                    f"{request.opcode.name} of core {request.core} on {request.prior} answered "
                    f"{DataResp(data['resp']).name if data['resp'] < 3 else data['resp']}, "
                    f"expected {names}")
        no_alloc = bool(data["no_alloc"])
        if request.prior.present:
            self._check("outcome", not no_alloc, slice_index, line,
                        "no_alloc set on a line the slice holds")
        elif no_alloc:
            if not request.no_way_seen:
                request.no_way_seen = self._no_way(slice_index, line, request.part)
            self._check("outcome", request.no_way_seen, slice_index, line,
                        f"no_alloc for partition {request.part} although an invalid way of "
                        f"its mask stood free throughout the request")
        # Check snoops, resulting directory and data
        self._check_snoops(slice_index, request, snoop_op, targets)
        self._check_final(slice_index, request, final, not no_alloc)
        self._check_not_snooped(slice_index, request)
        if not no_alloc:
            self._join_pool(slice_index, line, request.core)
        golden_data, golden_poison = self.golden.current(line)
        self._check("golden", same_line(data["data"], data["poison"], golden_data, golden_poison),
                    slice_index, line,
                    f"data to core {request.core} is not the newest value (version "
                    f"{self.golden.version(line)}, poison {golden_poison:#x}, got poison "
                    f"{data['poison']:#x}, {self._beat_diff(data['data'], golden_data)})")
        # Check the EvNoAlloc of a read served without allocation, and count the miss
        self._check("event", request.no_alloc_events == int(no_alloc), slice_index, line,
                    f"{request.opcode.name} of core {request.core} answered with no_alloc "
                    f"{int(no_alloc)} after {request.no_alloc_events} EvNoAlloc events")
        if not request.prior.present:
            state.misses[request.part] += 1
        request.answered = True
        request.no_alloc = no_alloc
        request.resp = data["resp"]
        self._io_core_read(slice_index, request)

    def _check_not_snooped(self, slice_index, request):
        state = self.slices[slice_index]
        for snoop in state.open_snoops.values():
            if snoop.line == request.line and request.core in snoop.targets:
                self._check("order", request.core in snoop.acked, slice_index, request.line,
                            f"response to core {request.core} while its snoop ack is due")

    @staticmethod
    def _beat_diff(data, golden):
        beats = [beat for beat in range(BEATS_PER_LINE)
                 if ((data ^ golden) >> (256 * beat)) & ((1 << 256) - 1)]
        return f"beats {beats} differ"

    @_checked
    def core_rsp(self, slice_index, payload):
        """A dataless response (RspComp, RspPull, RspWbComp) transferred on core_rsp."""
        rsp = self._payload("core_rsp", payload)
        state = self.slices[slice_index]
        kind = rsp["rsp"]
        request = self._request(slice_index, rsp["core"], rsp["txn_id"], "response")
        if request is None:
            return
        line = request.line
        if not self._check("protocol", kind <= CoreRsp.RSP_WB_COMP, slice_index, line,
                           f"unknown response code {kind}"):
            return
        kind = CoreRsp(kind)
        if kind == CoreRsp.RSP_COMP:
            if not self._check("protocol", request.opcode in READS and not request.answered,
                               slice_index, line,
                               f"RspComp to {request.opcode.name} of core {request.core}"):
                return
            self._bind(slice_index, request, rsp["tracker"])
            self._take_effect(slice_index, request)
            responses, snoop_op, targets, final = self._expected(request)
            self._check("outcome", ("rsp", CoreRsp.RSP_COMP) in responses, slice_index, line,
                        f"{request.opcode.name} of core {request.core} on {request.prior} "
                        f"answered RspComp")
            self._check_snoops(slice_index, request, snoop_op, targets)
            self._check_final(slice_index, request, final, True)
            self._check_not_snooped(slice_index, request)
            request.answered = True
            request.resp = None
        elif kind == CoreRsp.RSP_PULL:
            if not self._check("protocol", request.opcode == CoreOp.WRITE_BACK
                               and not request.pulled, slice_index, line,
                               f"RspPull to {request.opcode.name} of core {request.core}"
                               + (" twice" if request.pulled else "")):
                return
            self._bind(slice_index, request, rsp["tracker"])
            self._take_effect(slice_index, request)
            request.pulled = True
        else:
            if not self._check("protocol", request.opcode in (CoreOp.WRITE_BACK, CoreOp.EVICT),
                               slice_index, line,
                               f"RspWbComp to {request.opcode.name} of core {request.core}"):
                return
            tracker = rsp["tracker"]
            if request.settled:
                self._check("protocol", request.tracker in (None, tracker), slice_index, line,
                            f"RspWbComp carries tracker {tracker}, the {request.opcode.name} "
                            f"used tracker {request.tracker}")
                del state.queued[(request.core, request.txn_id)]
                return
            if request.opcode == CoreOp.WRITE_BACK:
                self._check("protocol", request.wdata, slice_index, line,
                            "RspWbComp before the pulled write data arrived")
            if request.opcode == CoreOp.EVICT and self._tracker_used(slice_index, tracker,
                                                                     request.arrived):
                # The Evict retired before this tracker went to another request
                for other in state.requests.values():
                    if (other.line == line and other.part == request.part
                            and other.seq < request.seq):
                        self._check("order", other.effect, slice_index, line,
                                    f"EVICT of core {request.core} overtook the earlier "
                                    f"{other.opcode.name} of core {other.core} in partition "
                                    f"{request.part}")
                self._settle_silent_evict(slice_index, request, state.state(line), "outcome",
                                          f"EVICT by the owner left owner {request.core}, "
                                          f"expected none")
                del state.queued[(request.core, request.txn_id)]
                return
            self._bind(slice_index, request, tracker)
            late = not request.effect
            if late:
                self._take_effect(slice_index, request, late_evict=True)
            self._settle(slice_index, request, late)
            del state.queued[(request.core, request.txn_id)]

    # Retirement of WriteBack and Evict

    def _may_have_retired(self, request):
        """A WriteBack can retire once its data arrived, before its RspWbComp transfers."""
        return (request.opcode == CoreOp.WRITE_BACK and request.effect and request.wdata
                and not request.settled)

    def _settle(self, slice_index, request, late=False):
        """Check the outcome of a retired WriteBack or Evict and free its tracker."""
        state = self.slices[slice_index]
        line = request.line
        prior = request.prior
        now = state.state(line)
        if prior == owner(request.core):
            self._check("outcome", now == NONE_STATE, slice_index, line,
                        f"{request.opcode.name} by the owner left {now}, expected none")
            if request.opcode == CoreOp.WRITE_BACK and now.present:
                dirty = state.entries[state.where[line]].dirty
                self._check("outcome", dirty, slice_index, line,
                            "WriteBack by the owner left the line clean")
        elif prior.present and prior.mode == DirMode.POOL:
            # The commit that emptied the vector was checked when it came
            self._check("outcome", now == prior or now == NONE_STATE, slice_index, line,
                        f"{request.opcode.name} of core {request.core} on {prior} changed "
                        f"the directory to {now}")
        else:
            self._check("outcome", now == prior, slice_index, line,
                        f"{request.opcode.name} of core {request.core} on {prior} changed "
                        f"the directory to {now}")
        # An Evict that changed nothing may have retired before the snoops now open
        self._check_snoops(slice_index, request, None, frozenset(), waiting=not late)
        self._retire(slice_index, request)
        request.settled = True
        state.queued[(request.core, request.txn_id)] = request
        self._leave_pool(slice_index, request)

    def _settle_silent_evict(self, slice_index, request, seen, check, text):
        """Retire an Evict that committed nothing, given the state it must have met."""
        state = self.slices[slice_index]
        self._check(check, seen != owner(request.core), slice_index, request.line, text)
        request.effect = True
        request.prior = seen
        request.settled = True
        del state.requests[(request.core, request.txn_id)]
        state.queued[(request.core, request.txn_id)] = request
        self._leave_pool(slice_index, request)

    # Pool vectors

    def _join_pool(self, slice_index, line, core):
        """A core received the line while it is under a good pool vector."""
        state = self.slices[slice_index]
        place = state.where.get(line)
        if place is None or state.entries[place].mode != DirMode.POOL:
            return
        held = state.pool.get(state.entries[place].payload)
        if held is not None and held.line == line and not held.bad:
            held.cores.add(core)

    def _leave_pool(self, slice_index, request):
        """A retired Evict or WriteBack has cleared its core from a good pool vector."""
        state = self.slices[slice_index]
        place = state.where.get(request.line)
        if place is None or state.entries[place].mode != DirMode.POOL:
            return
        held = state.pool.get(state.entries[place].payload)
        if held is not None and held.line == request.line and not held.bad:
            held.cores.discard(request.core)

    def _settle_writes(self, slice_index, line, cause=None):
        """Retire the WriteBacks of a line that another operation shows to be done."""
        for request in list(self.slices[slice_index].requests.values()):
            if request is not cause and request.line == line and self._may_have_retired(request):
                self._settle(slice_index, request)

    def _tracker_used(self, slice_index, tracker, since):
        """True when the ports show another operation on the tracker after ``since``."""
        state = self.slices[slice_index]
        if state.bound.get(tracker) is not None or tracker in state.reads:
            return True
        if state.released.get(tracker, -1) > since:
            return True
        if any(snoop.sent > since for snoop in state.tracker_snoops.get(tracker, [])):
            return True
        return any(record.tracker == tracker and record.created > since
                   for record in state.records.values())

    def _tracker_reused(self, slice_index, tracker):
        request = self.slices[slice_index].bound.get(tracker)
        if request is not None and self._may_have_retired(request):
            self._settle(slice_index, request)

    def _retire(self, slice_index, request):
        state = self.slices[slice_index]
        del state.requests[(request.core, request.txn_id)]
        tracker = request.tracker
        if state.bound.get(tracker) is request:
            del state.bound[tracker]
        self._release_tracker(slice_index, tracker, request.line)

    def _release_tracker(self, slice_index, tracker, line):
        """Free a tracker's records of removed lines and its finished snoops."""
        state = self.slices[slice_index]
        state.released[tracker] = self.now
        # Later uses of the tracker within this call count as after the release
        self.now += 1
        for key, record in list(state.records.items()):
            if record.tracker != tracker:
                continue
            pending = record.prior.required(self.build) - record.invalidated
            if record.line == line or not record.removed or not pending:
                del state.records[key]
        state.tracker_snoops[tracker] = [snoop for snoop in state.tracker_snoops.get(tracker, [])
                                         if not snoop.done]

    # Core inputs

    @_checked
    def core_wdata(self, slice_index, payload):
        """Write data transferred on core_wdata."""
        wdata = self._payload("core_wdata", payload)
        state = self.slices[slice_index]
        request = state.bound.get(wdata["tracker"])
        if (request is None or request.opcode != CoreOp.WRITE_BACK or not request.pulled
                or request.wdata):
            self.expected_errors[Err.BAD_WRITE_DATA] += 1
            return
        request.wdata = True

    @_checked
    def snoop_ack(self, slice_index, payload):
        """A snoop ack, CompAck or CompAckData transferred on snp_ack."""
        ack = self._payload("snp_ack", payload)
        state = self.slices[slice_index]
        kind = Ack(ack["ack"])
        core = ack["core"]
        # Match a snoop ack to its snoop
        if kind in (Ack.ACK_NO_DATA, Ack.ACK_DATA) and self._io_hint_ack(slice_index, ack):
            return
        if kind in (Ack.ACK_NO_DATA, Ack.ACK_DATA):
            snoop = state.open_snoops.get(ack["id"])
            if snoop is None or core not in snoop.targets or core in snoop.acked:
                self.expected_errors[Err.BAD_ACK] += 1
                return
            snoop.acked.add(core)
            if snoop.opcode == SnpOp.SNP_INVALIDATE:
                for record in state.records.values():
                    if record.line == snoop.line and record.tracker == snoop.snoop_id:
                        record.invalidated.add(core)
            if snoop.done:
                del state.open_snoops[snoop.snoop_id]
                for key, record in list(state.records.items()):
                    if (record.removed and record.line == snoop.line
                            and not record.prior.required(self.build) - record.invalidated
                            and state.bound.get(record.tracker) is None):
                        del state.records[key]
            return
        # Match a CompAck to its request and retire it
        request = state.bound.get(ack["id"])
        if (request is None or request.core != core or not request.answered):
            self.expected_errors[Err.BAD_ACK] += 1
            return
        wants_data = request.no_alloc and request.opcode != CoreOp.READ_SHARED
        if wants_data != (kind == Ack.COMP_ACK_DATA):
            raise StimulusError(f"core {core} answered {request.opcode.name} "
                                f"(no_alloc {int(request.no_alloc)}) with {kind.name}")
        self._retire(slice_index, request)

    # Snoops

    @_checked
    def snoop(self, slice_index, payload):
        """A snoop transferred on snp."""
        snp = self._payload("snp_req", payload)
        state = self.slices[slice_index]
        line = line_of(snp["addr"])
        targets = frozenset(core for core in range(self.build.cores)
                            if (snp["targets"] >> core) & 1)
        self._check("payload", snp["addr"] & 0x7F == 0, slice_index, line,
                    f"snoop address {snp['addr']:#x} has offset bits set")
        self._check("snoop", targets, slice_index, line, "snoop with no target")
        allowed = (SnpOp.SNP_INVALIDATE, SnpOp.SNP_SHARED, SnpOp.STASH_HINT)
        if not self.stash_served:
            allowed = allowed[:2]
        self._check("snoop", snp["opcode"] in allowed, slice_index, line,
                    f"snoop opcode {snp['opcode']} is not sent by this build")
        if self.slice_of is not None:
            self._check("payload", self.slice_of(line) == slice_index, slice_index, line,
                        "snoop on a slice that does not own the line")
        if snp["opcode"] == SnpOp.STASH_HINT:
            self._io_hint(slice_index, snp, line, targets)
            return
        self._tracker_reused(slice_index, snp["snoop_id"])
        self._settle_writes(slice_index, line)
        # Check the targets against every core the line may still have
        previous = state.open_snoops.get(snp["snoop_id"])
        self._check("snoop", previous is None, slice_index, line,
                    f"second snoop with id {snp['snoop_id']} while the first awaits acks")
        covered = self._may_hold(slice_index, line)
        self._check("snoop", targets <= covered, slice_index, line,
                    f"snoop to cores {sorted(targets - covered)} that the directory "
                    f"({state.state(line)}) does not cover")
        for request in state.requests.values():
            if request.line == line and request.answered and request.core in targets:
                self._flag("order", slice_index, line,
                           f"snoop to core {request.core} between its data response and "
                           f"its CompAck")
        # Mark an invalidation of a replaced line as a victim snoop
        snoop = Snoop(snp["snoop_id"], line, snp["opcode"], targets, self.now)
        record = state.records.get((snoop.snoop_id, line))
        if record is not None and record.removed:
            snoop.victim = True
            self._check("snoop", snoop.opcode == SnpOp.SNP_INVALIDATE, slice_index, line,
                        "a replaced line was snooped with SnpShared")
        state.open_snoops[snoop.snoop_id] = snoop
        state.tracker_snoops.setdefault(snoop.snoop_id, []).append(snoop)
        self._update_no_way(slice_index)

    def _may_hold(self, slice_index, line):
        state = self.slices[slice_index]
        cores = set(state.state(line).covered(self.build))
        for record in state.records.values():
            if record.line == line:
                cores |= record.prior.covered(self.build) - record.invalidated
        return frozenset(cores)

    # Event port

    @_checked
    def event(self, slice_index, payload):
        """One cycle of the event port (kind none with err 0 may be skipped)."""
        event = self._payload("event", payload)
        state = self.slices[slice_index]
        kind = event["kind"]
        self._check("payload", kind <= EventKind.NO_ALLOC, slice_index, None,
                    f"unknown event kind {kind}")
        if event["err"]:
            self._error_event(slice_index, event["err"])
            if event["err"] == Err.POOL_FATAL:
                self._pool_fatal(slice_index, event["err_set"], event["err_way"])
        elif kind == EventKind.ERROR:
            self._flag("payload", slice_index, None, "EvError with error code 0")
        self.maint.event(self, slice_index, event)
        if kind == EventKind.INIT_DONE:
            self._check("reset", not state.init_done, slice_index, None,
                        "second EvInitDone without a reset")
            state.init_done = True
            state.entries.clear()
            state.where.clear()
            state.occupancy = [0] * self.build.partitions
        elif kind == EventKind.COMMIT:
            self._commit(slice_index, event)
        elif kind == EventKind.NO_ALLOC:
            self._no_alloc_event(slice_index, event)
            self._io_no_alloc(slice_index, event)
        elif kind == EventKind.DELETED:
            place = (event["set"], event["way"])
            state.deleted.add(place)
            old = state.entries.get(place)
            if old is not None and old.valid:
                self._delete(slice_index, place, old, event["tracker"])

    def _delete(self, slice_index, place, old, tracker):
        """Take a deleted entry out of the shadow.

        An uncorrectable tag entry keeps its occupancy and its pool entry until reset,
        and its holders are not invalidated, so it leaves no record to check.
        """
        state = self.slices[slice_index]
        del state.entries[place]
        if self.maint.is_fatal(slice_index, place):
            if state.where.get(old.line) == place:
                del state.where[old.line]
            return
        self._remove(slice_index, place, old, tracker)
        held = state.pool.get(old.payload) if old.mode == DirMode.POOL else None
        if held is not None and held.line == old.line:
            del state.pool[old.payload]

    def _no_alloc_event(self, slice_index, event):
        """An EvNoAlloc of a core read names an open read of the line that the slice does not hold."""
        state = self.slices[slice_index]
        line = event["line_addr"]
        self._check("payload", self.build.set_of(line) == event["set"], slice_index, line,
                    f"EvNoAlloc set {event['set']}, the line's set is {self.build.set_of(line)}")
        if event["opcode"] not in READS:
            return
        self._check("payload", event["line_part"] == event["req_part"], slice_index, line,
                    f"EvNoAlloc of a core read charges partition {event['line_part']}, "
                    f"requester partition {event['req_part']}")
        self._check("outcome", not state.state(line).present, slice_index, line,
                    "EvNoAlloc for a line the slice holds")
        reads = [request for request in state.requests.values()
                 if request.line == line and request.part == event["req_part"]
                 and request.opcode == event["opcode"] and not request.answered
                 and request.no_alloc_events == 0]
        if self._check("event", bool(reads), slice_index, line,
                       f"EvNoAlloc of {CoreOp(event['opcode']).name} for partition "
                       f"{event['req_part']} matches no open request"):
            min(reads, key=lambda request: request.seq).no_alloc_events += 1

    def _pool_fatal(self, slice_index, set_index, way):
        """The pool vector of the tag entry at the error's location counts as every core."""
        state = self.slices[slice_index]
        entry = state.entry(set_index, way)
        if not entry.valid or entry.mode != DirMode.POOL:
            return
        held = state.pool.get(entry.payload)
        if held is not None and held.line == entry.line:
            held.bad = True

    def _error_event(self, slice_index, code):
        if code > max(Err):
            self._flag("payload", slice_index, None, f"unknown error code {code}")
            return
        code = Err(code)
        self.seen_errors[code] += 1
        if code in TRACKED_ERRORS:
            self._check("error-log", self.seen_errors[code] <= self.expected_errors[code],
                        slice_index, None, f"{code.name} reported without a cause")
        elif code == Err.AXI_READ:
            self._check("error-log", self.seen_errors[code] <= self.axi_read_error_beats,
                        slice_index, None, "ErrAxiRead reported without an R error")
        else:
            self._check("error-log", self.seen_errors[code] <= self.injected[code],
                        slice_index, None, f"{code.name} reported but none was injected")

    def _remove(self, slice_index, place, old, tracker):
        state = self.slices[slice_index]
        for request in state.requests.values():
            if request.line == old.line and request.effect:
                self._flag("outcome", slice_index, old.line,
                           f"line replaced while {request.opcode.name} of core {request.core} "
                           f"still uses it")
        if state.where.get(old.line) == place:
            del state.where[old.line]
        state.occupancy[old.part] -= 1
        record = state.records.get((tracker, old.line))
        if record is None:
            record = Record(tracker, old.line, state.dir_of(old), self.now)
            state.records[(tracker, old.line)] = record
        record.removed = True
        for snoop in state.tracker_snoops.get(tracker, []):
            if snoop.line == old.line:
                snoop.victim = True
                self._check("snoop", snoop.opcode == SnpOp.SNP_INVALIDATE, slice_index,
                            old.line, "a replaced line was snooped with SnpShared")
                if snoop.opcode == SnpOp.SNP_INVALIDATE:
                    record.invalidated |= snoop.acked

    def _commit(self, slice_index, event):
        build = self.build
        state = self.slices[slice_index]
        self._check("reset", state.init_done, slice_index, None, "EvCommit before EvInitDone")
        set_index, way, tracker = event["set"], event["way"], event["tracker"]
        place = (set_index, way)
        if not self._check("payload", way < build.ways, slice_index, None,
                           f"EvCommit to way {way} of a {build.ways}-way slice"):
            return
        new = Entry(bool(event["line_valid"]), event["line_addr"], event["line_part"],
                    bool(event["line_dirty"]), bool(event["line_stash"]), event["dir_mode"],
                    event["dir"])
        line = new.line if new.valid else None
        old = state.entry(set_index, way)
        self._settle_before_commit(slice_index, event, old, new)
        evict = self._evict_of(slice_index, event, old, new)
        self._check_release(slice_index, event, old, new)
        if new.valid:
            self._check("payload", build.set_of(new.line) == set_index, slice_index, line,
                        f"line committed to set {set_index}, its set is "
                        f"{build.set_of(new.line)}")
            self._check("payload", new.part < build.partitions, slice_index, line,
                        f"line partition {new.part} out of range")
            self._check_dir_payload(slice_index, new)
            elsewhere = state.where.get(new.line)
            self._check("outcome", elsewhere is None or elsewhere == place, slice_index, line,
                        f"line in way {way} and in way {elsewhere[1] if elsewhere else 0}")
        # Check an allocation against the partition rules
        placed = new.valid and (not old.valid or old.line != new.line)
        if placed:
            # A line that a bad map row found in its way stays, and only a new line is flagged
            self._check("deleted", place not in state.deleted, slice_index, line,
                        f"deleted entry set {set_index} way {way} holds a line")
            # A stash is placed by a fill pass, which reports alloc clear
            alloc = int(event["opcode"] != ReqOp.IO_WRITE)
            self._check("payload", event["alloc"] == alloc and event["hit"] == 0, slice_index, line,
                        f"new line in way {way} reported with alloc {event['alloc']} "
                        f"hit {event['hit']}")
            part = self._io_alloc_part(slice_index, event)
            self._check("occupancy", new.part == part, slice_index, line,
                        f"line allocated for partition {part} is marked partition {new.part}")
            reason = self._alloc_reason(slice_index, set_index, way, part, old, new.line)
            self._check("occupancy", reason is None, slice_index, line, reason or "")
        if old.valid and (not new.valid or old.line != new.line):
            self._remove(slice_index, place, old, tracker)
        if old.valid and not new.valid:
            state.freed[place] = self.now
        # Remember the state a tracker found, then update the shadow
        if new.valid:
            record_key = (tracker, new.line)
            prior = state.dir_of(old) if old.valid and old.line == new.line else ABSENT
            if record_key not in state.records and prior != state.dir_of(new):
                state.records[record_key] = Record(tracker, new.line, prior, self.now)
            if placed:
                state.records[record_key].alloc_part = event["req_part"]
                state.occupancy[new.part] += 1
                top = max(cfg.max_lines for cfg in self.part_cfgs[new.part])
                self._check("occupancy", state.occupancy[new.part] <= top, slice_index, line,
                            f"partition {new.part} holds {state.occupancy[new.part]} lines, "
                            f"maximum {top}")
            elif old.part != new.part:
                self._flag("occupancy", slice_index, line,
                           f"line changed partition from {old.part} to {new.part}")
                state.occupancy[old.part] -= 1
                state.occupancy[new.part] += 1
            self._pool_commit(slice_index, event, old, new)
            state.entries[place] = new
            state.where[new.line] = place
            self._check_quotas(slice_index, set_index, new)
        else:
            self._pool_commit(slice_index, event, old, new)
            state.entries.pop(place, None)
        if evict is not None:
            self._bind(slice_index, evict, tracker)
            self._take_effect(slice_index, evict)
            self._settle(slice_index, evict)
        self._io_commit(slice_index, event, old, new)
        self._update_no_way(slice_index)

    def _settle_before_commit(self, slice_index, event, old, new):
        """Retire the WriteBacks that a commit of another operation shows to be done."""
        state = self.slices[slice_index]
        tracker = event["tracker"]
        lines = {entry.line for entry in (old, new) if entry.valid}
        for request in list(state.requests.values()):
            if not self._may_have_retired(request):
                continue
            own = (request.tracker == tracker and request.line in lines
                   and event["opcode"] == CoreOp.WRITE_BACK)
            if not own and (request.line in lines or request.tracker == tracker):
                self._settle(slice_index, request)

    def _evict_of(self, slice_index, event, old, new):
        """The Evict that this commit carries out, if any.

        That is an Evict of the owner, or an Evict that empties a pool vector.
        """
        if event["opcode"] != CoreOp.EVICT or not old.valid:
            return None
        if not new.valid or new.line != old.line:
            return None
        state = self.slices[slice_index]
        if old.mode == DirMode.OWNER:
            cores = {old.payload}
        elif old.mode == DirMode.POOL and new.mode == DirMode.NONE:
            held = state.pool.get(old.payload)
            cores = held.cores if held is not None and held.line == old.line else set()
        else:
            return None

        # Requests of one partition take effect in arrival order, so the Evict that empties the
        # vector is the last of its partition. The earlier ones cleared their bits without a commit.
        candidates = [request for request in state.requests.values()
                      if request.opcode == CoreOp.EVICT and request.line == old.line
                      and request.core in cores and request.part == event["req_part"]
                      and not request.effect]
        return max(candidates, key=lambda request: request.seq, default=None)

    def _check_release(self, slice_index, event, old, new):
        """An Evict or WriteBack may only clear an owner pointer or empty a pool vector."""
        if event["opcode"] not in (CoreOp.EVICT, CoreOp.WRITE_BACK):
            return
        if not (old.valid and new.valid and old.line == new.line):
            return
        if (old.mode, old.payload) == (new.mode, new.payload):
            return
        if new.mode == DirMode.NONE and old.mode in (DirMode.OWNER, DirMode.POOL):
            return
        state = self.slices[slice_index]
        self._flag("outcome", slice_index, new.line,
                   f"{CoreOp(event['opcode']).name} changed {state.dir_of(old)} to "
                   f"{state.dir_of(new)}")

    def _pool_commit(self, slice_index, event, old, new):
        """Free and take pool entries as a commit shows them, and check the pool rules."""
        state = self.slices[slice_index]
        build = self.build
        same = old.valid and new.valid and old.line == new.line
        old_pool = old.valid and old.mode == DirMode.POOL
        new_pool = new.valid and new.mode == DirMode.POOL
        opcode = event["opcode"]
        name = CoreOp(opcode).name if opcode <= CoreOp.EVICT else f"opcode {opcode}"
        if same and old_pool and new_pool and old.payload == new.payload:
            return
        line = new.line if new.valid else old.line

        # Free the entry of the old state
        if old_pool:
            held = state.pool.get(old.payload)
            if held is not None and held.line == old.line:
                if same and new.mode == DirMode.NONE and opcode == ReqOp.IO_WRITE:
                    pass
                elif same and new.mode == DirMode.NONE:
                    remaining = set(held.cores) - state.leaving(line)
                    self._check("outcome", opcode in (CoreOp.EVICT, CoreOp.WRITE_BACK)
                                and not held.bad and not remaining, slice_index, line,
                                f"{name} emptied pool entry {old.payload} while "
                                + ("its vector counts as every core" if held.bad else
                                   f"cores {sorted(remaining)} were still in it"))
                elif same and new.mode != DirMode.OWNER:
                    self._flag("outcome", slice_index, line,
                               f"{name} changed pool entry {old.payload} to "
                               f"{state.dir_of(new)}")
                del state.pool[old.payload]

        # Take the entry of the new state
        if not new_pool:
            return
        index = new.payload
        if not self._check("payload", index < build.pool_entries, slice_index, line,
                           f"pool index {index} out of range ({build.pool_entries} entries)"):
            return
        other = state.pool.get(index)
        self._check("outcome", other is None, slice_index, line,
                    f"pool entry {index} taken while line {other.line if other else 0:#x} "
                    f"still uses it")
        becomes_shared = same and old.mode == DirMode.OWNER and opcode == CoreOp.READ_SHARED
        self._check("outcome", becomes_shared, slice_index, line,
                    f"{name} put the line under pool entry {index} from "
                    f"{state.dir_of(old) if same else ABSENT}; only a ReadShared that snoops "
                    f"an owner makes a line shared")
        cores = {old.payload} if same and old.mode == DirMode.OWNER else set()
        state.pool[index] = PoolEntry(line, new.part, cores)
        used = state.pool_used(new.part)
        quota = self.pool_quota(new.part)
        self._check("occupancy", used <= quota, slice_index, line,
                    f"partition {new.part} took pool entry {index} and uses {used} entries, "
                    f"quota {quota}")

    def _check_dir_payload(self, slice_index, entry):
        build = self.build
        if entry.mode == DirMode.OWNER:
            self._check("payload", entry.payload < build.cores, slice_index, entry.line,
                        f"owner pointer {entry.payload} out of range")
        elif entry.mode == DirMode.CLUSTER:
            self._check("payload", entry.payload >> build.clusters == 0, slice_index, entry.line,
                        f"cluster vector {entry.payload:#x} names a missing cluster")

    def _check_quotas(self, slice_index, set_index, entry):
        state = self.slices[slice_index]
        cfgs = self.part_cfgs[entry.part]
        if entry.stash:
            self._check("payload", self.stash_served, slice_index, entry.line,
                        "stashed line while stashing is not served")
            quotas = [cfg.stash_quota for cfg in cfgs if cfg.stash_quota is not None]
            if quotas:
                count = sum(1 for (other_set, _), other in state.entries.items()
                            if other_set == set_index and other.valid and other.stash
                            and other.part == entry.part)
                self._check("occupancy", count <= max(quotas), slice_index, entry.line,
                            f"partition {entry.part} has {count} stashed lines in set "
                            f"{set_index}, quota {max(quotas)}")

    def _alloc_reason(self, slice_index, set_index, way, part, old, line):
        """Why an allocation breaks the rules under every recent setting, or None."""
        state = self.slices[slice_index]
        reasons = []
        misses = self._misses_in_flight(slice_index, line)
        fills = [parts for other, parts in misses.items() if self.build.set_of(other) == set_index]
        growth = sum(1 for parts in misses.values() if part in parts)
        since = min([request.arrived for request in state.requests.values() if request.line == line]
                    + [request.arrived for request in self.open_io(slice_index) if request.line == line]
                    + [self.now])
        for cfg in self.part_cfgs[part]:
            if not (cfg.way_mask >> way) & 1:
                reasons.append(f"way {way} is outside way mask {cfg.way_mask:#x} of "
                               f"partition {part}")
                continue
            at_max = state.occupancy[part] >= cfg.max_lines
            if at_max:
                if not (old.valid and old.part == part):
                    taken = f"a line of partition {old.part}" if old.valid else "an invalid way"
                    reasons.append(f"partition {part} at its maximum {cfg.max_lines} took "
                                   f"{taken}")
                    continue
                return None
            # Misses of the partition in flight may already count against its maximum
            if old.valid and old.part == part and state.occupancy[part] + growth >= cfg.max_lines:
                return None
            if old.valid:
                # A way freed after the request arrived may postdate its victim choice
                free = [other for other in range(self.build.ways)
                        if other != way and (cfg.way_mask >> other) & 1
                        and (set_index, other) not in state.deleted
                        and not state.entry(set_index, other).valid
                        and state.freed.get((set_index, other), -1) < since]
                if free and not self._all_taken(slice_index, set_index, free, fills):
                    reasons.append(f"replaced a valid line while way {free[0]} was invalid "
                                   f"and no miss in flight could hold it")
                    continue
                if old.part != part:
                    floor = min(other.min_lines for other in self.part_cfgs[old.part])
                    if state.occupancy[old.part] <= floor:
                        reasons.append(f"replaced a line of partition {old.part} at or below "
                                       f"its minimum {floor}")
                        continue
            return None
        return "; ".join(reasons)

    def _no_way(self, slice_index, line, part):
        """True when no allowed invalid way of the line's set is surely free now.

        Every valid line counts as possibly in use, because the ports show a line's
        use only approximately (a tracker can keep its line a while after the
        CompAck). An invalid way counts as free unless a miss in flight may have
        chosen it, since the fill that shows the choice comes after the memory read.
        """
        state = self.slices[slice_index]
        if line in state.where:
            return False
        set_index = self.build.set_of(line)
        misses = self._misses_in_flight(slice_index, line)
        fills = [parts for other, parts in misses.items() if self.build.set_of(other) == set_index]
        growth = sum(1 for parts in misses.values() if part in parts)
        for cfg in self.part_cfgs[part]:
            # Misses of the partition in flight may already count against its maximum
            if state.occupancy[part] + growth >= cfg.max_lines:
                continue
            free = [way for way in range(self.build.ways)
                    if (cfg.way_mask >> way) & 1 and (set_index, way) not in state.deleted
                    and not state.entry(set_index, way).valid]
            if not self._all_taken(slice_index, set_index, free, fills):
                return False
        return True

    def _misses_in_flight(self, slice_index, line):
        """Lines other than ``line`` that the slice lacks and that open requests may allocate.

        A core read and an I/O write of one line can both be open, and either may allocate
        it, so each line maps to every partition whose ways it may take.
        """
        state = self.slices[slice_index]
        misses = {}
        for request in state.requests.values():
            if (request.opcode in READS and request.line != line
                    and request.line not in state.where
                    and not (request.answered and request.no_alloc)):
                misses.setdefault(request.line, set()).add(request.part)
        for fill in self._io_fills(slice_index, line):
            misses.setdefault(fill.line, set()).add(fill.part)
        return misses

    def _all_taken(self, slice_index, set_index, ways, fills):
        """True when each way can go to a different fill, given as the partitions it may use."""
        state = self.slices[slice_index]
        usable = []
        for parts in fills:
            mask = 0
            for part in parts:
                for cfg in self.part_cfgs[part]:
                    mask |= cfg.way_mask
            usable.append({way for way in ways
                           if (mask >> way) & 1 and (set_index, way) not in state.deleted})
        assigned = {}

        # Match ways to fills along augmenting paths
        def place(way, visited):
            for index, allowed in enumerate(usable):
                if way in allowed and index not in visited:
                    visited.add(index)
                    if index not in assigned or place(assigned[index], visited):
                        assigned[index] = way
                        return True
            return False

        return all(place(way, set()) for way in ways)

    def _update_no_way(self, slice_index):
        state = self.slices[slice_index]
        for request in state.requests.values():
            if (request.opcode in READS and not request.no_way_seen and not request.answered
                    and self._no_way(slice_index, request.line, request.part)):
                request.no_way_seen = True
        self._io_update_no_way(slice_index)

    # Private cache holders

    @_checked
    def check_holders(self, line, holders):
        """Check the directory against the cores that hold a line now.

        ``holders`` maps core to its state ('M', 'E' or 'S'), or is an iterable of
        cores. A core that still owes an ack to a SnpInvalidate of the line, or
        that the line's state before an unfinished operation covered, is excused.
        """
        holding = set(holders)
        if not holding:
            return
        found = [index for index, state in enumerate(self.slices) if line in state.where]
        if self.slice_of is not None:
            slice_index = self.slice_of(line)
        elif found:
            slice_index = found[0]
        else:
            slice_index = None
        if slice_index is None:
            candidates = [index for index, state in enumerate(self.slices)
                          if any(record.line == line for record in state.records.values())]
            slice_index = candidates[0] if candidates else 0
        state = self.slices[slice_index]
        now = state.state(line)
        covered = now.covered(self.build)
        excused = self._may_hold(slice_index, line) - covered
        for snoop in state.open_snoops.values():
            if snoop.line == line and snoop.opcode == SnpOp.SNP_INVALIDATE:
                excused |= set(snoop.targets) - snoop.acked
        stray = holding - covered - excused
        self._check("directory", not stray, slice_index, line,
                    f"cores {sorted(stray)} hold the line but the directory is {now}")
        if now.present and now.mode == DirMode.OWNER:
            others = holding - {now.payload} - excused
            self._check("directory", not others, slice_index, line,
                        f"owner pointer to core {now.payload} but cores {sorted(others)} "
                        f"also hold the line")

    # Memory port

    def _axi_address(self, slice_index, kind, fields):
        line = line_of(fields["addr"])
        ok = (fields["len"] == 3 and fields["size"] == 5 and fields["burst"] == 1
              and fields["addr"] & 0x7F == 0)
        self._check("memory", ok, slice_index, line,
                    f"{kind} len {fields['len']} size {fields['size']} burst {fields['burst']} "
                    f"addr {fields['addr']:#x} is not one aligned line burst")
        self._check("memory", fields["id"] < self.build.trackers, slice_index, line,
                    f"{kind} id {fields['id']} out of range")
        if self.slice_of is not None:
            self._check("memory", self.slice_of(line) == slice_index, slice_index, line,
                        f"{kind} for a line of slice {self.slice_of(line)}")
        return line

    @_checked
    def axi_ar(self, slice_index, payload):
        """A read address transferred on AR."""
        fields = self._payload("axi_ar", payload)
        state = self.slices[slice_index]
        line = self._axi_address(slice_index, "AR", fields)
        self._tracker_reused(slice_index, fields["id"])
        self._check("memory", line not in state.write_lines, slice_index, line,
                    "read issued while a write of the line awaits its B response")
        self._check("memory", fields["id"] not in state.reads, slice_index, line,
                    f"second read with id {fields['id']} in flight")
        state.reads[fields["id"]] = [line, 0, 0]

    @_checked
    def axi_r(self, slice_index, payload):
        """A read data beat transferred on R."""
        fields = self._payload("axi_r", payload)
        state = self.slices[slice_index]
        read = state.reads.get(fields["id"])
        if read is None:
            raise StimulusError(f"R beat with id {fields['id']} and no read in flight")
        line, beat, errors = read
        if fields["resp"] != 0:
            errors |= 1 << beat
            self.axi_read_error_beats += 1
        beat += 1
        read[1], read[2] = beat, errors
        if beat == BEATS_PER_LINE or fields["last"]:
            del state.reads[fields["id"]]
            if errors:
                self.axi_read_error_bursts += 1
                self.golden.poison(line, errors)

    @_checked
    def axi_aw(self, slice_index, payload):
        """A write address transferred on AW."""
        fields = self._payload("axi_aw", payload)
        state = self.slices[slice_index]
        line = self._axi_address(slice_index, "AW", fields)
        self._check("memory", line not in state.write_lines, slice_index, line,
                    "second write of a line in flight")
        self._check("memory", fields["id"] not in state.writes, slice_index, line,
                    f"write id {fields['id']} reused before its B response")
        state.writes[fields["id"]] = line
        state.write_lines[line] = fields["id"]
        early = [item for item in state.write_data if item[0] is None]
        if early:
            early[0][0] = line
            self._write_done(slice_index, early[0])
        else:
            state.write_data.append([line, []])

    @_checked
    def axi_w(self, slice_index, payload):
        """A write data beat transferred on W (it may come before its AW)."""
        fields = self._payload("axi_w", payload)
        state = self.slices[slice_index]
        pending = [item for item in state.write_data if len(item[1]) < BEATS_PER_LINE]
        if not pending:
            pending = [[None, []]]
            state.write_data.append(pending[0])
        item = pending[0]
        line, beats = item
        beats.append(fields)
        self._check("memory", fields["strb"] == (1 << 32) - 1, slice_index, line,
                    f"WSTRB {fields['strb']:#x} is not all ones")
        self._check("memory", bool(fields["last"]) == (len(beats) == BEATS_PER_LINE),
                    slice_index, line, f"WLAST {fields['last']} on beat {len(beats) - 1}")
        self._write_done(slice_index, item)

    def _write_done(self, slice_index, item):
        line, beats = item
        if line is None or len(beats) < BEATS_PER_LINE:
            return
        self.slices[slice_index].write_data.remove(item)
        data = line_from_beats([beat["data"] for beat in beats])
        poison = sum(beat["user"] << index for index, beat in enumerate(beats))
        error = self.golden.memory_write(line, data, poison)
        self._check("golden", error is None, slice_index, line, error or "")

    @_checked
    def axi_b(self, slice_index, payload):
        """A write response transferred on B."""
        fields = self._payload("axi_b", payload)
        state = self.slices[slice_index]
        line = state.writes.pop(fields["id"], None)
        if line is None:
            raise StimulusError(f"B response with id {fields['id']} and no write in flight")
        del state.write_lines[line]
        if fields["resp"] != 0:
            self.expected_errors[Err.AXI_WRITE] += 1

    # End of test

    @_checked
    def finish(self, memory=None, holders=None):
        """Check the quiet cache at the end of a test and return every violation.

        ``memory(line)`` returns the memory model's line (default: the model's own
        view from the writes it saw). ``holders(line)`` returns the cores holding
        a line with their states; without it an owner pointer is taken as a
        possible holder of modified data.
        """
        for index, state in enumerate(self.slices):
            for request in state.requests.values():
                self._flag("quiescence", index, request.line,
                           f"{request.opcode.name} of core {request.core} txn "
                           f"{request.txn_id} never completed")
            for request in state.queued.values():
                self._flag("quiescence", index, request.line,
                           f"{request.opcode.name} of core {request.core} txn "
                           f"{request.txn_id} retired but its RspWbComp never transferred")
            for snoop in state.open_snoops.values():
                self._flag("quiescence", index, snoop.line,
                           f"snoop {snoop.snoop_id} still waits for cores "
                           f"{sorted(set(snoop.targets) - snoop.acked)}")
            self._check("quiescence", not state.writes and not state.write_data, index, None,
                        "memory writes still in flight")
            self._check("quiescence", not state.reads, index, None,
                        "memory reads still in flight")
            for record in state.records.values():
                if record.removed:
                    pending = record.prior.required(self.build) - record.invalidated
                    self._check("snoop", not pending, index, record.line,
                                f"replaced line never invalidated in cores {sorted(pending)}")
        self._io_finish()
        # Compare the error log with its causes
        for code in TRACKED_ERRORS:
            self._check("error-log", self.seen_errors[code] == self.expected_errors[code],
                        None, None, f"{code.name} reported {self.seen_errors[code]} times, "
                        f"expected {self.expected_errors[code]}")
        self._check("error-log", self.seen_errors[Err.AXI_READ] >= self.axi_read_error_bursts,
                    None, None, f"ErrAxiRead reported {self.seen_errors[Err.AXI_READ]} times for "
                    f"{self.axi_read_error_bursts} failed reads")
        # Find the newest value of every written line
        for line in sorted(self.golden.lines()):
            newest = self.golden.current(line)
            if memory is not None:
                match = same_line(memory(line), newest[1], *newest)
            else:
                stored = self.golden.memory_value(line)
                match = same_line(*stored, *newest)
            if match:
                self.stats["quiescence"] += 1
                continue
            kept = False
            for state in self.slices:
                place = state.where.get(line)
                if place is not None and state.entries[place].dirty:
                    kept = True
                elif place is not None and holders is None:
                    kept = kept or state.entries[place].mode == DirMode.OWNER
            if holders is not None:
                kept = kept or any(value == "M" for value in dict(holders(line)).values())
            self._check("quiescence", kept, None, line,
                        "the newest value is neither in memory nor in a dirty copy")
        self.maint.finish(self)
        return list(self.violations)
