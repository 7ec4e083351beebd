"""Register access through the APB port, on the offsets of the C header"""

import re
from pathlib import Path

from .build import PARTITIONS, SLICES

HEADER = Path(__file__).resolve().parents[2] / "sw" / "include" / "kls_regs.h"
DEFINE = re.compile(r"^\s*#\s*define\s+(\w+)(\(([^)]*)\))?\s*(.*)$")
LITERAL = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b")
FIELDS = {
    "way_mask": ("KLS_PART_WAY_MASK", None),
    "min_lines": ("KLS_PART_LINES", "KLS_PART_LINES_MIN"),
    "max_lines": ("KLS_PART_LINES", "KLS_PART_LINES_MAX"),
    "reserved_trackers": ("KLS_PART_TRACKERS", "KLS_PART_TRACKERS_RESERVED"),
    "max_trackers": ("KLS_PART_TRACKERS", "KLS_PART_TRACKERS_MAX"),
    "reserved_entries": ("KLS_PART_ENTRIES", "KLS_PART_ENTRIES_RESERVED"),
    "max_entries": ("KLS_PART_ENTRIES", "KLS_PART_ENTRIES_MAX"),
    "weight": ("KLS_PART_WEIGHT", "KLS_PART_WEIGHT"),
    "pool_quota": ("KLS_PART_QUOTAS", "KLS_PART_QUOTAS_POOL"),
    "stash_quota": ("KLS_PART_QUOTAS", "KLS_PART_QUOTAS_STASH"),
    "stash_permit": ("KLS_PART_STASH_PERMIT", None),
}
MODEL_FIELDS = ("way_mask", "min_lines", "max_lines", "pool_quota", "stash_quota")


class Header:
    """Constants and address macros of the register header, evaluated as C would."""

    def __init__(self, path=HEADER):
        self.bodies = {}
        self.params = {}
        text = re.sub(r"/\*.*?\*/", "", path.read_text(), flags=re.S).replace("\\\n", " ")
        for line in text.splitlines():
            match = DEFINE.match(line)
            if not match or not match.group(4).strip():
                continue
            body = LITERAL.sub(r"\1", match.group(4).replace("(unsigned)", "")).strip()
            self.bodies[match.group(1)] = body
            if match.group(2) is not None:
                self.params[match.group(1)] = [name.strip() for name in match.group(3).split(",") if name.strip()]

    def __contains__(self, name):
        return name in self.bodies

    def value(self, name, *args):
        if name not in self.bodies:
            raise KeyError(f"the register header defines no {name}")
        scope = _Scope(self, dict(zip(self.params.get(name, []), args)))
        return int(eval(self.bodies[name], {"__builtins__": {}}, scope))  # noqa: S307


class _Scope(dict):
    def __init__(self, header, arguments):
        super().__init__()
        self.header = header
        self.arguments = arguments

    def __getitem__(self, name):
        if name in self.arguments:
            return self.arguments[name]
        if name in self.header.params:
            return lambda *args: self.header.value(name, *args)
        return self.header.value(name)


class Registers:
    """Named register operations of the cache."""

    def __init__(self, env):
        self.env = env
        self.header = Header() if HEADER.is_file() else None

    def addr(self, name, *args):
        if self.header is None:
            self.env.check(False, f"register access impossible: {HEADER.name} is missing")
            self.env.raise_errors()
        try:
            return self.header.value(name, *args)
        except KeyError as error:
            self.env.check(False, f"register access impossible: {error}")
            self.env.raise_errors()
        return None

    async def write(self, addr, data):
        await self.env.apb.write(addr, data)

    async def read(self, addr):
        raw = await self.env.apb.read(addr)
        return int.from_bytes(raw, "little") if isinstance(raw, (bytes, bytearray)) else int(raw)

    # Global control

    async def enable(self):
        ctrl = self.addr("KLS_CTRL")
        value = await self.read(ctrl)
        self.env.log.info("setting CTRL.ENABLE at cycle %d", self.env.cycle)
        await self.write(ctrl, value | self.addr("KLS_CTRL_ENABLE"))

    async def check_init_done(self):
        status = await self.read(self.addr("KLS_STATUS"))
        expected = 0
        for index in range(SLICES):
            expected |= self.addr("KLS_STATUS_INIT_DONE", index)
            slice_status = await self.read(self.addr("KLS_SLICE_STATUS", index))
            self.env.check(slice_status & self.addr("KLS_SLICE_STATUS_INIT_DONE"),
                           f"SLICE_STATUS of slice {index} reads {slice_status:#x} after EvInitDone")
        self.env.log.info("STATUS reads %#x", status)
        self.env.check(status & expected == expected, f"STATUS reads {status:#x} after EvInitDone on every slice")

    # Partition configuration

    async def set_partition(self, part, **fields):
        """Change fields of a partition's registers and tell the model."""
        unknown = set(fields) - set(FIELDS)
        assert not unknown, f"unknown partition fields {unknown}"
        by_register = {}
        for name, value in fields.items():
            register, field = FIELDS[name]
            by_register.setdefault(register, []).append((field, value))
        for register, changes in by_register.items():
            addr = self.addr(register, part)
            word = await self.read(addr)
            for field, value in changes:
                if field is None:
                    word = value
                    continue
                mask = self.addr(field + "_MASK")
                shift = self.addr(field + "_SHIFT") if field + "_SHIFT" in self.header else 0
                word = (word & ~mask) | ((value << shift) & mask)
            await self.write(addr, word)
        self.env.log.info("partition %d: %s", part, ", ".join(f"{name} {value}" for name, value in fields.items()))
        model_fields = {name: value for name, value in fields.items() if name in MODEL_FIELDS}
        if model_fields:
            self.env.model.call("set_partition", part, **model_fields)
        if "stash_permit" in fields:
            self.env.model.call("set_stash_permit", part, fields["stash_permit"])

    async def open_configuration(self):
        """Let any partition use every tracker that is not kept for maintenance."""
        for part in range(PARTITIONS):
            await self.set_partition(part, reserved_trackers=0, max_trackers=47)

    # Maintenance commands

    async def send_maintenance(self, slice_index, op, set_index, way):
        """Write one maintenance command once the previous one has been taken."""
        cmd = self.addr("KLS_MAINT_CMD")
        go = self.addr("KLS_MAINT_CMD_GO")
        for _ in range(2000):
            if not await self.read(cmd) & go:
                break
        else:
            self.env.check(False, "MAINT_CMD.GO stayed set")
            self.env.raise_errors()
        await self.write(cmd, self.addr("KLS_MAINT_CMD_WORD", slice_index, op, set_index, way))
        self.env.model.call("maint_command", slice_index, op, set_index, way)

    async def collect_maintenance(self, slice_index):
        """Wait for the oldest maintenance response of a slice, read it and remove it."""
        status_addr = self.addr("KLS_SLICE_MAINT_STATUS", slice_index)
        valid = self.addr("KLS_SLICE_MAINT_STATUS_VALID")
        for _ in range(5000):
            if await self.read(status_addr) & valid:
                break
        else:
            self.env.check(False, f"no maintenance response from slice {slice_index}")
            self.env.raise_errors()
        low = await self.read(self.addr("KLS_SLICE_MAINT_RSP_LO", slice_index))
        high = await self.read(self.addr("KLS_SLICE_MAINT_RSP_HI", slice_index))
        await self.write(status_addr, valid)
        response = (high << 32) | low
        self.env.model.call("maint_response", slice_index, response)
        return response

    def served(self, response):
        return not (response >> 32) & self.addr("KLS_MAINT_RSP_HI_NOT_SERVED")

    async def delete(self, slice_index, set_index, way):
        """Delete a tag entry; return True when the slice ran the command."""
        await self.send_maintenance(slice_index, self.addr("KLS_MAINT_OP_DELETE"), set_index, way)
        served = self.served(await self.collect_maintenance(slice_index))
        self.env.log.info("delete slice %d set %d way %d: %s", slice_index, set_index, way,
                          "served" if served else "not served")
        return served

    # Counters

    async def counter(self, slice_index, part, name):
        return await self.read(self.addr(f"KLS_SLICE_{name.upper()}", slice_index, part))
