"""Build geometry and encodings"""

import enum
import os

# Geometry of each build, as in the configuration constants of kls_pkg
GEOMETRY = {
    "small": {"slices": 2, "ways": 8, "cores": 8, "partitions": 4},
    "full": {"slices": 8, "ways": 16, "cores": 32, "partitions": 16},
}

# Testbench tops that run a build with other configuration fields, as their harness sets them
VARIANTS = {"small_window": ("small", {"suspect_tick_shift": 8})}


def selected_build():
    """Build under test and its changed fields: KLS_TB_BUILD, else the top (kls_tb_<build>)."""
    name = os.environ.get("KLS_TB_BUILD")
    if not name:
        top = os.environ.get("COCOTB_TOPLEVEL", "kls_tb_small")
        name = top.removeprefix("kls_tb_")
    name, changes = VARIANTS.get(name, (name, {}))
    if name not in GEOMETRY:
        raise RuntimeError(f"no geometry for build '{name}'; known builds: {', '.join(GEOMETRY)}")
    return name, changes


BUILD, BUILD_CHANGES = selected_build()
SLICES = GEOMETRY[BUILD]["slices"]
WAYS = GEOMETRY[BUILD]["ways"]
SETS = 1024
CORES = GEOMETRY[BUILD]["cores"]
CLUSTER_CORES = 4
CLUSTERS = CORES // CLUSTER_CORES
PARTITIONS = GEOMETRY[BUILD]["partitions"]
TRACKERS = 48
INGRESS_ENTRIES = 64

LINE_BYTES = 128
LINE_SHIFT = 7
BEATS = 4
BEAT_BITS = 256
BEAT_BYTES = BEAT_BITS // 8
LINE_BITS = LINE_BYTES * 8
LINE_MASK = (1 << LINE_BITS) - 1
BEAT_MASK = (1 << BEAT_BITS) - 1
ADDR_BITS = 48
LINE_ADDR_BITS = ADDR_BITS - LINE_SHIFT
SET_BITS = 10
SET_MASK = SETS - 1
TXN_IDS = 256

# Clock of the simulation. The nominal 3.125 ns does not split into two whole
# picosecond halves, so the testbench runs at 4 ns and counts cycles only.
CLOCK_NS = 4


class CoreOp(enum.IntEnum):
    READ_SHARED = 0
    READ_UNIQUE = 1
    CLEAN_UNIQUE = 2
    WRITE_BACK = 3
    EVICT = 4


class Rsp(enum.IntEnum):
    COMP = 0
    PULL = 1
    WB_COMP = 2


class DataResp(enum.IntEnum):
    SHARED = 0
    EXCLUSIVE = 1
    UNIQUE = 2


class SnpOp(enum.IntEnum):
    INVALIDATE = 0
    SHARED = 1
    STASH_HINT = 2


class Ack(enum.IntEnum):
    NO_DATA = 0
    DATA = 1
    COMP_ACK = 2
    COMP_ACK_DATA = 3


class ReqOp(enum.IntEnum):
    READ_SHARED = 0
    READ_UNIQUE = 1
    CLEAN_UNIQUE = 2
    WRITE_BACK = 3
    EVICT = 4
    IO_WRITE = 5
    IO_READ = 6
    DELETE = 7


class IoOp(enum.IntEnum):
    WRITE = 0
    READ = 1


class IoRsp(enum.IntEnum):
    PULL = 0
    COMP = 1
    DATA = 2


class DirMode(enum.IntEnum):
    NONE = 0
    OWNER = 1
    CLUSTER = 2
    POOL = 3


class EventKind(enum.IntEnum):
    NONE = 0
    COMMIT = 1
    DELETED = 2
    ERROR = 3
    INIT_DONE = 4
    NO_ALLOC = 5


class Err(enum.IntEnum):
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


def cluster_of(core):
    return core // CLUSTER_CORES


def cluster_cores(cluster):
    return range(cluster * CLUSTER_CORES, (cluster + 1) * CLUSTER_CORES)


def line_of(addr):
    return addr >> LINE_SHIFT


def set_of(line):
    return line & SET_MASK


def tag_of(line):
    return line >> SET_BITS


def beat_of(data, beat):
    return (data >> (beat * BEAT_BITS)) & BEAT_MASK
