# Reference model package

from .build import (FULL, SMALL, Ack, Build, CoreOp, CoreRsp, DataResp, DirMode, Err, EventKind,
                    IoOp, IoRsp, ReqOp, SnpOp, beats_of, build_by_name, line_from_beats, line_of)
from .cache import (ABSENT, NONE_STATE, CacheModel, DirState, StimulusError, Violation, clusters,
                    owner)
from .golden import GoldenMemory
from .payload import decode, encode, fields, width

__all__ = [
    "ABSENT", "FULL", "NONE_STATE", "SMALL", "Ack", "Build", "CacheModel", "CoreOp", "CoreRsp",
    "DataResp", "DirMode", "DirState", "Err", "EventKind", "GoldenMemory", "IoOp", "IoRsp", "ReqOp",
    "SnpOp", "StimulusError", "Violation", "beats_of", "build_by_name", "clusters", "decode", "encode",
    "fields", "line_from_beats", "line_of", "owner", "width",
]
