"""Cocotb environment of the build tops"""

from .build import (
    BUILD,
    CLUSTERS,
    CORES,
    PARTITIONS,
    SETS,
    SLICES,
    WAYS,
    Ack,
    CoreOp,
    DataResp,
    DirMode,
    Err,
    EventKind,
    Rsp,
    SnpOp,
    cluster_of,
)
from .core import EXCLUSIVE, MODIFIED, SHARED
from .env import Env, TestFailure, Traffic
from .slice_hash import line_in, slice_of

__all__ = [
    "BUILD", "CLUSTERS", "CORES", "PARTITIONS", "SETS", "SLICES", "WAYS", "Ack", "CoreOp", "DataResp",
    "DirMode", "Err", "EventKind", "Rsp", "SnpOp", "cluster_of", "EXCLUSIVE", "MODIFIED", "SHARED", "Env",
    "TestFailure", "Traffic", "line_in", "slice_of",
]
