# Message builder for the model self-tests

from kls_model import Ack, CacheModel, DirMode, EventKind, encode
from kls_model.build import BEATS_PER_LINE, beats_of


def pattern(line, version=0):
    """A recognizable line value: every 64-bit word carries the line and a version."""
    value = 0
    for word in range(16):
        value |= ((line << 20) | (version << 8) | word) << (64 * word)
    return value


class Bench:
    """Drives a CacheModel with packed payloads, as the testbench monitors would."""

    def __init__(self, build="small", **options):
        options.setdefault("initial", pattern)
        self.model = CacheModel(build, **options)
        self.build = self.model.build

    def init(self):
        for index in range(self.build.slices):
            self.model.event(index, encode("event", {"kind": EventKind.INIT_DONE}, self.build))

    def addr(self, line):
        return line << 7

    def req(self, core, txn, opcode, line, part=0, s=0):
        self.model.core_req(s, encode("core_req", {
            "txn_id": txn, "part": part, "core": core, "addr": self.addr(line),
            "opcode": opcode}, self.build))

    def commit(self, line, way, tracker, mode=DirMode.NONE, payload=0, part=0, dirty=0,
               alloc=0, hit=0, valid=1, req_part=None, opcode=0, stash=0, s=0, set_index=None):
        self.model.event(s, encode("event", {
            "kind": EventKind.COMMIT, "hit": hit, "alloc": alloc, "opcode": opcode,
            "req_part": part if req_part is None else req_part, "tracker": tracker,
            "set": self.build.set_of(line) if set_index is None else set_index, "way": way,
            "line_valid": valid, "line_addr": line, "line_part": part, "line_dirty": dirty,
            "line_stash": stash, "dir_mode": mode, "dir": payload}, self.build))

    def no_alloc(self, line, tracker, opcode, part, line_part=None, s=0):
        self.model.event(s, encode("event", {
            "kind": EventKind.NO_ALLOC, "opcode": opcode, "req_part": part, "tracker": tracker,
            "set": self.build.set_of(line), "line_addr": line,
            "line_part": part if line_part is None else line_part}, self.build))

    def error(self, code, s=0):
        self.model.event(s, encode("event", {"kind": EventKind.ERROR, "err": code}, self.build))

    def deleted(self, set_index, way, s=0):
        self.model.event(s, encode("event", {"kind": EventKind.DELETED, "set": set_index,
                                             "way": way}, self.build))

    def data(self, core, txn, tracker, resp, line, data=None, no_alloc=0, poison=None, s=0,
             event=True):
        # Report the read served without allocation first, as the slice does at its lookup
        request = self.model.slices[s].requests.get((core, txn))
        if no_alloc and event and request is not None:
            self.no_alloc(line, tracker, int(request.opcode), request.part, s=s)
        golden_data, golden_poison = self.model.golden.current(line)
        self.model.core_data(s, encode("core_data", {
            "poison": golden_poison if poison is None else poison,
            "data": golden_data if data is None else data, "tracker": tracker, "txn_id": txn,
            "core": core, "no_alloc": no_alloc, "resp": resp}, self.build))

    def rsp(self, core, txn, tracker, kind, s=0):
        self.model.core_rsp(s, encode("core_rsp", {
            "tracker": tracker, "txn_id": txn, "core": core, "rsp": kind}, self.build))

    def wdata(self, tracker, data, s=0):
        self.model.core_wdata(s, encode("core_wdata", {"data": data, "tracker": tracker},
                                        self.build))

    def snoop(self, snoop_id, targets, line, opcode, s=0, offset=0):
        mask = sum(1 << core for core in targets)
        self.model.snoop(s, encode("snp_req", {
            "snoop_id": snoop_id, "targets": mask, "addr": self.addr(line) | offset,
            "opcode": opcode}, self.build))

    def ack(self, ident, core, kind, data=0, s=0):
        self.model.snoop_ack(s, encode("snp_ack", {
            "data": data, "id": ident, "core": core, "ack": kind}, self.build))

    def acks(self, snoop_id, cores, s=0, dirty=None, line=None):
        for core in cores:
            if core == dirty:
                self.ack(snoop_id, core, Ack.ACK_DATA, self.model.golden.current(line)[0], s=s)
            else:
                self.ack(snoop_id, core, Ack.ACK_NO_DATA, s=s)

    def compack(self, tracker, core, data=None, s=0):
        kind = Ack.COMP_ACK if data is None else Ack.COMP_ACK_DATA
        self.ack(tracker, core, kind, data or 0, s=s)

    def ar(self, ident, line, s=0, length=3):
        self.model.axi_ar(s, encode("axi_ar", {"id": ident, "addr": self.addr(line),
                                               "len": length, "size": 5, "burst": 1},
                                    self.build))

    def r(self, ident, line, errors=0, s=0):
        for beat, value in enumerate(beats_of(self.model.golden.memory_value(line)[0])):
            self.model.axi_r(s, encode("axi_r", {
                "id": ident, "data": value, "resp": 2 if (errors >> beat) & 1 else 0,
                "last": int(beat == BEATS_PER_LINE - 1)}, self.build))

    def aw(self, ident, line, s=0):
        self.model.axi_aw(s, encode("axi_aw", {"id": ident, "addr": self.addr(line),
                                               "len": 3, "size": 5, "burst": 1}, self.build))

    def w(self, value, poison=0, strb=(1 << 32) - 1, s=0):
        for beat, part in enumerate(beats_of(value)):
            self.model.axi_w(s, encode("axi_w", {
                "data": part, "strb": strb, "last": int(beat == BEATS_PER_LINE - 1),
                "user": (poison >> beat) & 1}, self.build))

    def b(self, ident, resp=0, s=0):
        self.model.axi_b(s, encode("axi_b", {"id": ident, "resp": resp}, self.build))

    def write_line(self, ident, line, value, s=0):
        self.aw(ident, line, s=s)
        self.w(value, s=s)
        self.b(ident, s=s)

    # I/O channels

    def io_req(self, txn, opcode, line, source=0, target=0, target_core=None, s=0):
        self.model.io_req(s, encode("io_req", {
            "txn_id": txn, "target_core": target_core or 0,
            "target_core_valid": int(target_core is not None), "target_part": target,
            "source_part": source, "addr": self.addr(line), "opcode": opcode}, self.build))

    def io_rsp(self, txn, tracker, kind, beat=0, data=0, poison=0, s=0):
        self.model.io_rsp(s, encode("io_rsp", {
            "last": int(kind == 2 and beat == BEATS_PER_LINE - 1), "poison": poison,
            "data": data, "beat": beat, "tracker": tracker, "txn_id": txn, "rsp": kind},
            self.build))

    def io_wdata(self, tracker, value, poison=0, s=0):
        for beat, part in enumerate(beats_of(value)):
            self.model.io_wdata(s, encode("io_wdata", {
                "last": int(beat == BEATS_PER_LINE - 1), "poison": (poison >> beat) & 1,
                "data": part, "beat": beat, "tracker": tracker}, self.build))

    def io_read_data(self, txn, tracker, value, poison=0, s=0):
        for beat, part in enumerate(beats_of(value)):
            self.io_rsp(txn, tracker, 2, beat=beat, data=part, poison=(poison >> beat) & 1, s=s)
