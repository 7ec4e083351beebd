# Build parameters and encodings

from dataclasses import dataclass
from enum import IntEnum

LINE_BYTES = 128
LINE_OFFSET_BITS = 7
BEAT_BITS = 256
BEATS_PER_LINE = 4
LINE_BITS = BEAT_BITS * BEATS_PER_LINE
AXI_ID_BITS = 6
ADDR_BITS = 48
LINE_ADDR_BITS = ADDR_BITS - LINE_OFFSET_BITS


def clog2_min1(value):
    return max(1, (value - 1).bit_length())


@dataclass(frozen=True)
class Build:
    """Geometry of one build, as in the configuration constants of kls_pkg."""

    name: str
    slices: int
    ways: int
    sets: int
    cores: int
    cluster_cores: int
    partitions: int
    pool_entries: int
    trackers: int
    txn_id_bits: int = 8
    suspect_tick_shift: int = 16

    @property
    def clusters(self):
        return self.cores // self.cluster_cores

    @property
    def core_bits(self):
        return clog2_min1(self.cores)

    @property
    def part_bits(self):
        return clog2_min1(self.partitions)

    @property
    def way_bits(self):
        return clog2_min1(self.ways)

    @property
    def set_bits(self):
        return clog2_min1(self.sets)

    @property
    def tracker_bits(self):
        return clog2_min1(self.trackers)

    @property
    def dir_bits(self):
        return max(self.core_bits, self.clusters, clog2_min1(self.pool_entries))

    def set_of(self, line):
        return line & (self.sets - 1)

    def cluster_of(self, core):
        return core // self.cluster_cores

    def cluster_cores_of(self, cluster):
        first = cluster * self.cluster_cores
        return set(range(first, first + self.cluster_cores))


FULL = Build("full", slices=8, ways=16, sets=1024, cores=32, cluster_cores=4,
             partitions=16, pool_entries=1024, trackers=48)
SMALL = Build("small", slices=2, ways=8, sets=1024, cores=8, cluster_cores=4,
              partitions=4, pool_entries=256, trackers=48)
BUILDS = {"full": FULL, "small": SMALL}


def build_by_name(build):
    if isinstance(build, Build):
        return build
    return BUILDS[build]


def line_of(addr):
    """Line address (byte address bits [47:7]) of a byte address."""
    return (addr >> LINE_OFFSET_BITS) & ((1 << LINE_ADDR_BITS) - 1)


def beats_of(line_data):
    mask = (1 << BEAT_BITS) - 1
    return [(line_data >> (BEAT_BITS * beat)) & mask for beat in range(BEATS_PER_LINE)]


def line_from_beats(beats):
    value = 0
    for beat, data in enumerate(beats):
        value |= (data & ((1 << BEAT_BITS) - 1)) << (BEAT_BITS * beat)
    return value


class CoreOp(IntEnum):
    READ_SHARED = 0
    READ_UNIQUE = 1
    CLEAN_UNIQUE = 2
    WRITE_BACK = 3
    EVICT = 4


class CoreRsp(IntEnum):
    RSP_COMP = 0
    RSP_PULL = 1
    RSP_WB_COMP = 2


class DataResp(IntEnum):
    DATA_SHARED = 0
    DATA_EXCLUSIVE = 1
    DATA_UNIQUE = 2


class SnpOp(IntEnum):
    SNP_INVALIDATE = 0
    SNP_SHARED = 1
    STASH_HINT = 2


class Ack(IntEnum):
    ACK_NO_DATA = 0
    ACK_DATA = 1
    COMP_ACK = 2
    COMP_ACK_DATA = 3


class ReqOp(IntEnum):
    READ_SHARED = 0
    READ_UNIQUE = 1
    CLEAN_UNIQUE = 2
    WRITE_BACK = 3
    EVICT = 4
    IO_WRITE = 5
    IO_READ = 6
    DELETE = 7


class IoOp(IntEnum):
    IO_WRITE = 0
    IO_READ = 1


class IoRsp(IntEnum):
    IO_RSP_PULL = 0
    IO_RSP_COMP = 1
    IO_RSP_DATA = 2


class DirMode(IntEnum):
    NONE = 0
    OWNER = 1
    CLUSTER = 2
    POOL = 3


class EventKind(IntEnum):
    NONE = 0
    COMMIT = 1
    DELETED = 2
    ERROR = 3
    INIT_DONE = 4
    NO_ALLOC = 5


class Err(IntEnum):
    NONE = 0
    TAG_CORRECTED = 1
    TAG_FATAL = 2
    DATA_CORRECTED = 3
    DATA_POISONED = 4
    POOL_CORRECTED = 5
    POOL_FATAL = 6
    MAP_CORRECTED = 7
    MAP_FATAL = 8
    AXI_READ = 9
    AXI_WRITE = 10
    BAD_OPCODE = 11
    BAD_ACK = 12
    BAD_WRITE_DATA = 13
    SUSPECT_FULL = 14
    SUSPECT_DELETE = 15
