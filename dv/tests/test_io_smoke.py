"""Directed I/O requests on the small build

These cases drive the I/O pins with a sender of their own and replace the reference model's calls with
a recorder of the event port. They check the I/O responses, the memory and the core reads against
values the test wrote.
"""

import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import CoreOp, Env, line_in  # noqa: E402
from env.build import EventKind  # noqa: E402

IO_WRITE = 0
IO_READ = 1
RSP_PULL = 0
RSP_COMP = 1
RSP_DATA = 2
BEAT_BITS = 256
BEAT_MASK = (1 << BEAT_BITS) - 1
LINE_SHIFT = 7


def value(handle):
    text = str(handle.value)
    return None if any(bit not in "01" for bit in text) else int(text, 2)


class IoSender:
    """Sends I/O requests and write beats on one slice and collects its I/O responses."""

    def __init__(self, env, slice_index):
        self.env = env
        self.slice = slice_index
        prefix = f"s{slice_index}_"
        self.h = {name: getattr(env.dut, prefix + name) for name in (
            "io_req_valid", "io_req_txn_id", "io_req_target_core", "io_req_target_core_valid",
            "io_req_target_part", "io_req_source_part", "io_req_addr", "io_req_opcode", "io_req_ready",
            "io_wdata_valid", "io_wdata_last", "io_wdata_poison", "io_wdata_data", "io_wdata_beat",
            "io_wdata_tracker", "io_wdata_ready",
            "io_rsp_valid", "io_rsp_last", "io_rsp_poison", "io_rsp_data", "io_rsp_beat", "io_rsp_tracker",
            "io_rsp_txn_id", "io_rsp_rsp", "io_rsp_ready")}
        self.requests = []
        self.presented = None
        self.beats = []
        self.presented_beat = None
        self.open = {}
        self.next_txn = 0
        self.last_rsp_cycle = None
        env.cycle_hooks.append(self.step)

    def send(self, opcode, line, part=0, data=0, poison=0):
        txn = {"txn_id": self.next_txn, "opcode": opcode, "line": line, "part": part, "data": data,
               "poison": poison, "rsps": [], "beats": [], "done": False, "beat_cycles": []}
        self.next_txn += 1
        self.requests.append(txn)
        self.open[txn["txn_id"]] = txn
        return txn

    def step(self):
        env = self.env
        h = self.h
        if env.in_reset:
            return
        # Sample the transfers of the edge that just passed
        if self.presented is not None and value(h["io_req_valid"]) == 1:
            ready = value(h["io_req_ready"]) or 0
            if (ready >> self.presented["part"]) & 1:
                env.progress()
                self.presented = None
        if self.presented_beat is not None and value(h["io_wdata_valid"]) == 1 and value(h["io_wdata_ready"]) == 1:
            env.progress()
            self.presented_beat = None
        if value(h["io_rsp_valid"]) == 1 and value(h["io_rsp_ready"]) == 1:
            env.progress()
            self._on_rsp()

        # Drive the next request and beat
        if self.presented is None and self.requests:
            self.presented = self.requests.pop(0)
            txn = self.presented
            h["io_req_txn_id"].value = txn["txn_id"]
            h["io_req_target_core"].value = txn.get("hint_core", 0)
            h["io_req_target_core_valid"].value = 1 if "hint_core" in txn else 0
            h["io_req_target_part"].value = txn.get("target", txn["part"])
            h["io_req_source_part"].value = txn["part"]
            h["io_req_addr"].value = txn["line"] << LINE_SHIFT
            h["io_req_opcode"].value = txn["opcode"]
        h["io_req_valid"].value = 1 if self.presented is not None else 0
        if self.presented_beat is None and self.beats:
            self.presented_beat = self.beats.pop(0)
            tracker, beat, data, poison = self.presented_beat
            h["io_wdata_tracker"].value = tracker
            h["io_wdata_beat"].value = beat
            h["io_wdata_data"].value = data
            h["io_wdata_poison"].value = poison
            h["io_wdata_last"].value = 1 if beat == 3 else 0
        h["io_wdata_valid"].value = 1 if self.presented_beat is not None else 0

    def _on_rsp(self):
        h = self.h
        check = self.env.check
        rsp = value(h["io_rsp_rsp"])
        txn = self.open.get(value(h["io_rsp_txn_id"]))
        if not check(txn is not None, f"slice {self.slice}: I/O response for unknown txn {value(h['io_rsp_txn_id'])}"):
            return
        tracker = value(h["io_rsp_tracker"])
        txn["rsps"].append(rsp)
        self.env.log.info("slice %d: I/O response %d for txn %d, tracker %d", self.slice, rsp, txn["txn_id"], tracker)
        if rsp == RSP_PULL:
            check(txn["opcode"] == IO_WRITE and txn["rsps"] == [RSP_PULL], f"IoRspPull out of turn for {txn['txn_id']}")
            for beat in txn.get("order", range(4)):
                data = (txn["data"] >> (BEAT_BITS * beat)) & BEAT_MASK
                self.beats.append((tracker, beat, data, (txn["poison"] >> beat) & 1))
        elif rsp == RSP_COMP:
            check(txn["opcode"] == IO_WRITE and txn["rsps"] == [RSP_PULL, RSP_COMP],
                  f"IoRspComp out of turn for {txn['txn_id']}")
            txn["done"] = True
        elif rsp == RSP_DATA:
            check(txn["opcode"] == IO_READ, f"IoRspData for the write {txn['txn_id']}")
            beat = value(h["io_rsp_beat"])
            check(beat == len(txn["beats"]), f"IoRspData beat {beat} where {len(txn['beats'])} was due")
            check(value(h["io_rsp_last"]) == (1 if beat == 3 else 0), f"IoRspData last bit wrong on beat {beat}")
            txn["beats"].append((value(h["io_rsp_data"]), value(h["io_rsp_poison"])))
            txn["beat_cycles"].append(self.env.cycle)
            if len(txn["beats"]) == 4:
                txn["done"] = True
        else:
            check(False, f"slice {self.slice}: I/O response kind {rsp}")

    def line_of(self, txn):
        line = 0
        poison = 0
        for beat, (data, bad) in enumerate(txn["beats"]):
            line |= data << (BEAT_BITS * beat)
            poison |= bad << beat
        return line, poison


def record_model(env):
    """Replace the reference model's calls with a recorder of the event port."""
    events = []

    def call(name, *args, **kwargs):
        if name == "event":
            events.append(dict(args[1], cycle=env.cycle))
        return None

    env.model.call = call
    return events


def record_snoops(env, slice_index=0):
    """Record every snoop that slice sends, with its cycle."""
    port = env.ports[slice_index]
    snoops = []
    forward = port._on_snoop

    def on_snoop(msg):
        snoops.append((env.cycle, msg))
        forward(msg)

    port._on_snoop = on_snoop
    return snoops


def quiet_io_channels(env):
    """Keep the testbench's own I/O channel model, where there is one, off the I/O pins."""
    channels = getattr(env, "io", None)
    if channels is None:
        return
    channels.sample = lambda in_reset: None
    channels.drive = lambda in_reset: None
    channels.choosing = lambda: False
    channels.busy = lambda: False


async def start(dut, seed, name):
    env = Env(dut, seed=seed, name=name)
    env.features["stash"] = True
    quiet_io_channels(env)
    events = record_model(env)
    env.directed()
    await env.bring_up()
    return env, events, IoSender(env, 0)


async def wait_io(env, txn, limit=3000):
    await env.until(lambda: txn["done"], limit, f"I/O txn {txn['txn_id']}")


@cocotb.test()
async def io_write_to_memory_then_core_read(dut):
    """An IoWrite of an uncached line goes to memory, reports EvNoAlloc, and a core reads the new data."""
    env, events, io = await start(dut, 11, "io_write_memory")
    rng = random.Random(11)
    line = line_in(0, 21, 0)
    data = rng.getrandbits(1024)
    env.log.info("IoWrite of line %#x", line)
    txn = io.send(IO_WRITE, line, part=1, data=data)
    await wait_io(env, txn)
    env.golden.store(line, data, None)
    no_alloc = [event for event in events if event["kind"] == EventKind.NO_ALLOC]
    assert len(no_alloc) == 1, f"expected one EvNoAlloc, saw {len(no_alloc)}"
    assert no_alloc[0]["line_addr"] == line and no_alloc[0]["line_part"] == 1 and no_alloc[0]["opcode"] == 5, \
        f"EvNoAlloc fields {no_alloc[0]}"
    await env.until(lambda: env.memory_line(line) == data, 2000, "the I/O line reaching memory")
    read = await env.run(0, CoreOp.READ_SHARED, line)
    assert read.data == data, "the core read after the IoWrite returned other data"
    await env.drain()
    env.raise_errors()


@cocotb.test()
async def io_read_of_modified_line(dut):
    """An IoRead of a line a core modified snoops the owner and returns its data on consecutive beats."""
    env, events, io = await start(dut, 12, "io_read_modified")
    line = line_in(0, 22, 0)
    env.prefill([line])
    await env.run(0, CoreOp.READ_UNIQUE, line)
    await env.cycles(50)
    newest = env.golden.value(line)
    assert newest != env.initial_value(line), "the core did not modify the line"
    env.log.info("IoRead of line %#x, modified by core 0", line)
    txn = io.send(IO_READ, line, part=2)
    await wait_io(env, txn)
    data, poison = io.line_of(txn)
    assert poison == 0, f"IoRead returned poison {poison:#x}"
    assert data == newest, "IoRead did not return the owner's modified data"
    cycles = txn["beat_cycles"]
    assert cycles == list(range(cycles[0], cycles[0] + 4)), f"IoRspData beats at cycles {cycles}"
    dirty = [event for event in events if event["kind"] == EventKind.COMMIT and event["line_addr"] == line
             and event["opcode"] == 6]
    assert dirty and dirty[-1]["line_dirty"] == 1 and dirty[-1]["dir_mode"] == 1, \
        f"the slice did not keep the ack data dirty under the owner: {dirty}"
    read = await env.run(1, CoreOp.READ_SHARED, line)
    assert read.data == newest, "a core read after the IoRead returned other data"
    second = io.send(IO_READ, line, part=2)
    await wait_io(env, second)
    assert io.line_of(second)[0] == env.golden.value(line), "the second IoRead returned other data"
    await env.drain()
    env.raise_errors()


@cocotb.test()
async def io_write_over_held_line(dut):
    """An IoWrite of a line a core holds modified invalidates it, drops its data and the slice copy, and writes memory."""
    env, events, io = await start(dut, 13, "io_write_held")
    rng = random.Random(13)
    line = line_in(0, 23, 0)
    env.prefill([line])
    await env.run(0, CoreOp.READ_UNIQUE, line)
    await env.cycles(50)
    assert env.golden.value(line) != env.initial_value(line), "core 0 did not modify the line"
    data = rng.getrandbits(1024)
    poison = 0b0100
    env.log.info("IoWrite of line %#x held by core 0, beat 2 poisoned", line)
    txn = io.send(IO_WRITE, line, part=0, data=data, poison=poison)
    await wait_io(env, txn)
    env.golden.store(line, data, None)
    env.expected_poison[line] = poison
    dropped = [event for event in events if event["kind"] == EventKind.COMMIT and event["line_addr"] == line
               and event["opcode"] == 5]
    assert dropped and dropped[-1]["line_valid"] == 0, \
        f"no EvCommit dropped the slice copy: {[event for event in events if event['kind'] == EventKind.COMMIT]}"
    read = await env.run(1, CoreOp.READ_SHARED, line)
    assert read.data & ~(BEAT_MASK << (2 * BEAT_BITS)) == data & ~(BEAT_MASK << (2 * BEAT_BITS)), \
        "the core read after the IoWrite returned other data"
    assert read.poison == poison, f"the core read returned poison {read.poison:#x}, not {poison:#x}"
    await env.drain()
    env.raise_errors()


@cocotb.test()
async def io_bad_opcode_and_write_data(dut):
    """Opcode 2 and write data for no waiting tracker are dropped and logged, and I/O still works."""
    env, events, io = await start(dut, 14, "io_malformed")
    line = line_in(0, 24, 0)
    io.send(2, line)
    io.beats.append((5, 0, 123, 0))
    await env.cycles(40)
    errors = [event["err"] for event in events if event["err"]]
    assert 11 in errors and 13 in errors, f"expected ErrBadOpcode and ErrBadWriteData, saw {errors}"
    txn = io.send(IO_READ, line)
    await wait_io(env, txn)
    assert io.line_of(txn)[0] == env.initial_value(line), "IoRead after malformed input returned other data"
    await env.drain()


def commits_of(events, line, opcode=None):
    return [event for event in events if event["kind"] == EventKind.COMMIT and event["line_addr"] == line
            and (opcode is None or event["opcode"] == opcode)]


@cocotb.test()
async def io_stash_with_hint(dut):
    """A permitted IoWrite stashes in the target's ways, hints the target core, and a core read clears the bit."""
    env, events, io = await start(dut, 15, "io_stash")
    snoops = record_snoops(env)
    rng = random.Random(15)
    await env.regs.set_partition(1, stash_permit=0b0100)
    await env.regs.set_partition(2, stash_quota=2)
    line = line_in(0, 25, 0)
    data = rng.getrandbits(1024)
    env.log.info("IoWrite of line %#x from partition 1 into partition 2, hint to core 5", line)
    txn = io.send(IO_WRITE, line, part=1, data=data)
    txn["target"] = 2
    txn["hint_core"] = 5
    await wait_io(env, txn)
    env.golden.store(line, data, None)
    await env.until(lambda: any(msg.opcode == 2 for _, msg in snoops), 500, "the StashHint")
    stashed = commits_of(events, line, 5)
    assert stashed and stashed[-1]["line_valid"] == 1 and stashed[-1]["line_stash"] == 1 \
        and stashed[-1]["line_part"] == 2 and stashed[-1]["line_dirty"] == 1 and stashed[-1]["dir_mode"] == 0 \
        and stashed[-1]["alloc"] == 0, \
        f"no EvCommit shows the stashed line: {stashed}"
    hint_cycle, hint = [(cycle, msg) for cycle, msg in snoops if msg.opcode == 2][0]
    assert hint.targets == 1 << 5 and hint.addr >> LINE_SHIFT == line, f"StashHint {hint}"
    assert hint_cycle > stashed[-1]["cycle"], "the StashHint came before the EvCommit of the stashed entry"
    assert not [event for event in events if event["kind"] == EventKind.NO_ALLOC], "the stash reported an EvNoAlloc"
    read = await env.run(5, CoreOp.READ_SHARED, line)
    assert read.data == data, "the target core read other data than the stash"
    assert commits_of(events, line, 0)[-1]["line_stash"] == 0, "the core read left the stash bit set"
    assert await env.regs.counter(0, 2, "stashes") == 1, "STASHES of the target does not read 1"
    assert await env.regs.counter(0, 2, "stash_memory") == 0, "STASH_MEMORY of the target is not 0"
    await env.drain()
    env.raise_errors()


@cocotb.test()
async def io_stash_quota_and_denial(dut):
    """Stashes stop at the quota, update in place under it, and a denied stash goes to memory."""
    env, events, io = await start(dut, 16, "io_stash_quota")
    rng = random.Random(16)
    await env.regs.set_partition(1, stash_permit=0b0100)
    await env.regs.set_partition(2, stash_quota=2)
    lines = [line_in(0, 26, number) for number in range(4)]
    values = {}

    async def io_write(line, source):
        data = rng.getrandbits(1024)
        txn = io.send(IO_WRITE, line, part=source, data=data)
        txn["target"] = 2
        await wait_io(env, txn)
        env.golden.store(line, data, None)
        values[line] = data

    for line in lines[:3]:
        await io_write(line, 1)
    stashed = [line for line in lines[:3] if commits_of(events, line, 5)
               and commits_of(events, line, 5)[-1]["line_stash"] == 1]
    assert stashed == lines[:2], f"stashed lines {[hex(line) for line in stashed]}, expected the first two"
    memory = [event for event in events if event["kind"] == EventKind.NO_ALLOC]
    assert len(memory) == 1 and memory[0]["line_addr"] == lines[2] and memory[0]["line_part"] == 2, \
        f"the write over the quota did not go to memory: {memory}"

    # Update a stashed line in place: the other stashed line keeps the set under the quota
    before = len(commits_of(events, lines[0], 5))
    await io_write(lines[0], 1)
    update = commits_of(events, lines[0], 5)[before:]
    assert len(update) == 1 and update[0]["hit"] == 1 and update[0]["alloc"] == 0 \
        and update[0]["line_stash"] == 1, f"no in-place update: {update}"

    # A source without permission writes memory and drops the stashed copy
    await io_write(lines[1], 0)
    assert commits_of(events, lines[1], 5)[-1]["line_valid"] == 0, "the denied write kept the slice copy"
    assert await env.regs.counter(0, 2, "stash_memory") == 2, "STASH_MEMORY of the target does not read 2"
    assert await env.regs.counter(0, 2, "stashes") == 3, "STASHES of the target does not read 3"
    for line in lines[:3]:
        read = await env.run(0, CoreOp.READ_SHARED, line)
        assert read.data == values[line], f"a core read of line {line:#x} returned other data"
    await env.drain()
    env.raise_errors()


@cocotb.test()
async def io_write_beats_out_of_place(dut):
    """Beats sent out of order land at their counted place, poisoned, and are logged."""
    env, events, io = await start(dut, 17, "io_beats_out_of_place")
    rng = random.Random(17)
    line = line_in(0, 27, 0)
    data = rng.getrandbits(1024)
    txn = io.send(IO_WRITE, line, part=3, data=data)
    txn["order"] = [0, 2, 1, 3]
    await wait_io(env, txn)
    beats = [(data >> (BEAT_BITS * beat)) & BEAT_MASK for beat in range(4)]
    written = sum(beats[beat] << (BEAT_BITS * place) for place, beat in enumerate(txn["order"]))
    env.golden.store(line, written, None)
    env.expected_poison[line] = 0b0110
    errors = [event["err"] for event in events if event["err"]]
    assert errors.count(13) == 2, f"expected two ErrBadWriteData reports, saw {errors}"
    read = await env.run(0, CoreOp.READ_SHARED, line)
    assert read.poison == 0b0110, f"the misplaced beats read back with poison {read.poison:#x}, not 0x6"
    for place in (0, 3):
        assert (read.data >> (BEAT_BITS * place)) & BEAT_MASK == beats[place], f"beat {place} changed"
    await env.drain()
    env.raise_errors()
