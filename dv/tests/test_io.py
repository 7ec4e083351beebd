"""I/O requests and stashing on the small build"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import PARTITIONS, CoreOp, Env, Err, SnpOp, Traffic, line_in, slice_of  # noqa: E402
from env.build import IoOp  # noqa: E402
from env.streams import Stream, prepare_shared  # noqa: E402

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
SPLIT = [0, 0, 0, 0, 1, 1, 1, 1]


def line_stream(slice_index, first_set, sets, first_number):
    """Distinct lines of one slice, spread over a range of sets."""
    number = 0
    while True:
        yield line_in(slice_index, first_set + number % sets, first_number + number // sets)
        number += 1


async def start(dut, seed, name, configure=None, core_part=None):
    env = Env(dut, seed=seed, name=name)
    env.directed()
    env.io.enable()
    if core_part is not None:
        env.core_part = list(core_part)
    await env.bring_up(None if configure is None else lambda: configure(env))
    await env.io.wait_open()
    return env


def entry_of(env, line):
    """Shadow tag entry of a line from the event port, or None."""
    model = env.model.model
    state = model.slices[slice_of(line)]
    place = state.where.get(line)
    return None if place is None else (place[1], state.entries[place])


def stash_hints(env, line):
    return [snoop for snoop in env.snoops(line) if snoop.opcode == SnpOp.STASH_HINT]


def random_io(env, lines, write_share, hint_share):
    """Cycle hook that keeps up to 12 random IoWrites and IoReads of the lines open on each slice."""
    def io_traffic():
        if env.in_reset:
            return
        for port in env.io.ports:
            if len(port.queue) + len(port.open) < 12 and env.rng.random() < 0.5:
                line = env.rng.choice([line for line in lines if slice_of(line) == port.index])
                source = env.rng.randrange(PARTITIONS)
                if env.rng.random() < write_share:
                    target = env.rng.randrange(PARTITIONS)
                    core = env.rng.randrange(8) if env.rng.random() < hint_share else None
                    env.io.write(line, source=source, target=target, target_core=core)
                else:
                    env.io.read(line, source=source)
    return io_traffic


async def counters(env, slice_index, part):
    stashes = await env.regs.counter(slice_index, part, "stashes")
    memory = await env.regs.counter(slice_index, part, "stash_memory")
    env.log.info("slice %d partition %d: STASHES %d, STASH_MEMORY %d", slice_index, part, stashes, memory)
    return stashes, memory


async def settle(env):
    await env.until(lambda: not env.busy() and not any(port.by_tracker for port in env.ports), 2000,
                    "every request and ack reaching the slices")


@cocotb.test()
async def stash_hit_in_place(dut):
    """A permitted IoWrite to a line of the target in its mask updates the line in its own way."""
    async def configure(env):
        await env.regs.set_partition(0, stash_quota=2)

    env = await start(dut, 101, "stash_in_place", configure)
    line = line_in(0, 40, 0)
    env.prefill([line])
    await env.run(1, RS, line)
    await settle(env)
    way, _ = entry_of(env, line)
    env.log.info("line %#x sits in way %d, held by core 1", line, way)

    txn = await env.io.run_write(line, source=0, target=0)
    env.log.info("IoWrite %s", txn)
    env.check(txn.outcome == "stash" and not txn.dropped and txn.way == way,
              f"expected an update in place in way {way}, saw outcome {txn.outcome} in way {txn.way}, "
              f"dropped {txn.dropped}")
    invalidations = [snoop for snoop in env.snoops(line) if snoop.opcode == SnpOp.INVALIDATE]
    env.check(len(invalidations) == 1 and invalidations[0].targets == [1],
              f"expected one SnpInvalidate to core 1, saw {invalidations}")
    await settle(env)
    env.check(not env.cores[1].holds(line), "core 1 still holds the line after the stash")

    # A core read clears the stash bit and gets the written line
    await env.run(2, RS, line)
    await settle(env)
    _, entry = entry_of(env, line)
    env.check(not entry.stash, "the stash bit stayed set after a core read")
    env.check((await counters(env, 0, 0)) == (1, 0), "STASHES 1 and STASH_MEMORY 0 expected for partition 0")
    await env.finish()


@cocotb.test()
async def stash_hit_in_other_partition_way(dut):
    """A line held by partition 0 and stashed into partition 1 is dropped and allocated in 1's ways."""
    async def configure(env):
        await env.regs.set_partition(0, way_mask=0x0F, stash_permit=0b0011)
        await env.regs.set_partition(1, way_mask=0xF0, stash_quota=2)

    env = await start(dut, 102, "stash_other_way", configure, SPLIT)
    line = line_in(1, 41, 0)
    env.prefill([line])
    await env.run(0, RS, line)
    await settle(env)
    old_way, _ = entry_of(env, line)
    occupancy = await env.regs.counter(1, 0, "occupancy")

    txn = await env.io.run_write(line, source=0, target=1)
    await settle(env)
    env.log.info("IoWrite %s, way %s", txn, txn.way)
    env.check(txn.dropped and txn.outcome == "stash", f"expected drop and allocation, saw {txn}")
    placed = entry_of(env, line)
    env.check(placed is not None and placed[1].part == 1 and (0xF0 >> placed[0]) & 1,
              f"stashed line expected in a way of partition 1, saw {placed} (old way {old_way})")
    after = await env.regs.counter(1, 0, "occupancy")
    env.check(after == occupancy - 1, f"OCCUPANCY of partition 0 went from {occupancy} to {after}, one line less "
                                      f"expected")
    env.check((await counters(env, 1, 1)) == (1, 0), "STASHES 1 expected for partition 1")
    await env.finish()


@cocotb.test()
async def denied_stash(dut):
    """Without the permission bit an IoWrite goes to memory, drops a slice copy and sends no StashHint."""
    async def configure(env):
        await env.regs.set_partition(1, stash_quota=2)

    env = await start(dut, 103, "denied_stash", configure, SPLIT)
    absent = line_in(0, 42, 0)
    present = line_in(0, 42, 1)
    env.prefill([absent, present])
    await env.run(0, RS, present)
    await settle(env)

    first = await env.io.run_write(absent, source=0, target=1, target_core=5)
    second = await env.io.run_write(present, source=0, target=1, target_core=5)
    await env.drain()
    for txn in (first, second):
        env.log.info("IoWrite %s", txn)
        env.check(txn.outcome == "memory", f"a denied stash was not sent to memory: {txn}")
        env.check(not stash_hints(env, txn.line), f"StashHint for a denied stash: {stash_hints(env, txn.line)}")
        env.check(env.memory_line(txn.line) == txn.data, f"memory does not hold the IoWrite data of {txn.line:#x}")
    env.check(second.dropped and entry_of(env, present) is None, "the slice kept its copy of a denied stash")
    env.check((await counters(env, 0, 1)) == (0, 2), "STASH_MEMORY 2 expected for partition 1")
    await env.finish()


@cocotb.test()
async def over_quota_stash(dut):
    """With a stash quota of 1 the second stashed line of a set goes to memory; in place stays allowed."""
    async def configure(env):
        await env.regs.set_partition(0, stash_quota=1)

    env = await start(dut, 104, "over_quota", configure)
    first = line_in(1, 43, 0)
    second = line_in(1, 43, 1)
    env.prefill([first, second])
    one = await env.io.run_write(first, source=0)
    two = await env.io.run_write(second, source=0)
    three = await env.io.run_write(first, source=0)
    for txn in (one, two, three):
        env.log.info("IoWrite %s", txn)
    env.check(one.outcome == "stash", f"first stash into an empty set: {one}")
    env.check(two.outcome == "memory", f"second stashed line over the quota of 1: {two}")
    env.check(three.outcome == "stash" and not three.dropped and three.way == one.way,
              f"update in place of the one stashed line: {three}")
    env.check((await counters(env, 1, 0)) == (2, 1), "STASHES 2 and STASH_MEMORY 1 expected")
    await env.finish()


@cocotb.test()
async def stash_over_dirty_owned_line(dut):
    """A stash over a line a core owns modified invalidates the core and drops its dirty data."""
    async def configure(env):
        await env.regs.set_partition(0, stash_quota=1)

    env = await start(dut, 105, "stash_over_dirty", configure)
    line = line_in(0, 44, 0)
    env.prefill([line])
    await env.run(2, RU, line)
    await settle(env)
    env.check(env.cores[2].state(line) == "M", f"core 2 holds the line in {env.cores[2].state(line)}, M expected")
    txn = await env.io.run_write(line, source=0)
    await settle(env)
    env.log.info("IoWrite %s", txn)
    env.check(txn.outcome == "stash", f"stash expected: {txn}")
    env.check(not env.cores[2].holds(line), "core 2 kept the line")
    reader = await env.run(3, RS, line)
    env.check(reader.data == txn.data, "a core read after the stash did not return the IoWrite data")
    await env.finish()


@cocotb.test()
async def stash_hint_target(dut):
    """A StashHint goes to target_core exactly when a stash had target_core_valid."""
    async def configure(env):
        await env.regs.set_partition(0, stash_quota=4)

    env = await start(dut, 106, "stash_hint", configure)
    with_target = line_in(0, 45, 0)
    without = line_in(0, 45, 1)
    denied = line_in(0, 45, 2)
    env.prefill([with_target, without, denied])
    hinted = await env.io.run_write(with_target, source=0, target_core=6)
    plain = await env.io.run_write(without, source=0)
    memory = await env.io.run_write(denied, source=0, target=2, target_core=6)
    await settle(env)
    for txn in (hinted, plain, memory):
        env.log.info("IoWrite %s: %d StashHints", txn, len(stash_hints(env, txn.line)))
    hints = stash_hints(env, with_target)
    env.check(len(hints) == 1 and hints[0].targets == [6], f"one StashHint to core 6 expected, saw {hints}")
    commit = min((event.cycle for event in env.commit_log.get(with_target, []) if event.line_stash), default=None)
    env.check(hints and commit is not None and hints[0].cycle > commit,
              f"StashHint at {hints[0].cycle if hints else None} not after the stash commit at {commit}")
    env.check(not stash_hints(env, without), "StashHint without target_core_valid")
    env.check(memory.outcome == "memory" and not stash_hints(env, denied), f"StashHint or stash of {memory}")
    await env.finish()


@cocotb.test()
async def io_read_owned_dirty(dut):
    """An IoRead of a line a core owns modified snoops the owner and returns its data; the owner stays."""
    env = await start(dut, 107, "io_read_dirty")
    line = line_in(1, 46, 0)
    env.prefill([line])
    await env.run(1, RU, line)
    await settle(env)
    dirty = env.golden.value(line)
    txn = await env.io.run_read(line, source=0)
    await settle(env)
    env.log.info("IoRead %s", txn)
    env.check(txn.data == dirty, "IoRead did not return the owner's modified data")
    shared = [snoop for snoop in env.snoops(line) if snoop.opcode == SnpOp.SHARED]
    env.check(len(shared) == 1 and shared[0].targets == [1], f"one SnpShared to core 1 expected, saw {shared}")
    state = env.model.model.dir_state(line)
    _, entry = entry_of(env, line)
    env.check(state.mode == 1 and state.payload == 1, f"owner pointer to core 1 expected after the IoRead, saw {state}")
    env.check(entry.dirty, "the slice copy is not dirty after taking the owner's data")
    await env.finish()


@cocotb.test()
async def malformed_io_input(dut):
    """I/O opcodes 2 and 3 and write data nobody pulled are dropped and logged, and I/O goes on."""
    env = await start(dut, 108, "malformed_io")
    line = line_in(0, 47, 0)
    env.prefill([line])
    bad = [env.io.raw_request(2, line, 0), env.io.raw_request(3, line, 1)]
    await env.io.wait(bad, 500)
    env.io.raw_write_data(0, tracker=40)
    await env.cycles(100)
    opcodes = env.errors_seen(Err.BAD_OPCODE)
    data = env.errors_seen(Err.BAD_WRITE_DATA)
    env.log.info("logged: %d ErrBadOpcode, %d ErrBadWriteData", len(opcodes), len(data))
    env.check(len(opcodes) == 2, f"2 ErrBadOpcode expected, {len(opcodes)} logged")
    env.check(len(data) == 4, f"4 ErrBadWriteData expected (one per beat), {len(data)} logged")

    # A beat with a wrong beat field is kept at its place, poisoned
    misplaced = await env.io.run_write(line, source=0, misplaced={1: 2}, limit=3000)
    read = await env.io.run_read(line, source=1, limit=3000)
    env.log.info("IoWrite with beat 1 sent as beat 2: %s; IoRead poison %#x", misplaced, read.poison)
    env.check(read.poison == 0b0010, f"IoRead returned poison {read.poison:#x}, beat 1 poisoned expected")
    env.check(len(env.errors_seen(Err.BAD_WRITE_DATA)) == 5, "the misplaced beat was not logged as ErrBadWriteData")

    # Ordinary I/O goes on
    write = await env.io.run_write(line, source=0, limit=3000)
    read = await env.io.run_read(line, source=1, limit=3000)
    env.check(read.data == write.data and read.poison == 0, "IoRead after the malformed input did not return the "
                                                            "IoWrite data")
    await env.finish()


@cocotb.test()
async def stash_into_deleted_ways(dut):
    """A stash into a set whose target ways are all deleted goes to memory."""
    async def configure(env):
        await env.regs.set_partition(0, way_mask=0x0F, stash_quota=4)
        await env.regs.set_partition(1, way_mask=0xF0)

    env = await start(dut, 109, "stash_deleted", configure, SPLIT)
    set_index = 48
    for way in range(4):
        served = await env.regs.delete(0, set_index, way)
        env.check(served, f"deletion of set {set_index} way {way} was not served")
        env.raise_errors()
    lines = [line_in(0, set_index, number) for number in range(3)]
    env.prefill(lines)
    txns = [await env.io.run_write(line, source=0, target_core=2) for line in lines]
    await env.drain()
    for txn in txns:
        env.log.info("IoWrite %s", txn)
        env.check(txn.outcome == "memory", f"stash into deleted ways: {txn}")
        env.check(not stash_hints(env, txn.line), f"StashHint for a line that went to memory ({txn})")
    env.check((await counters(env, 0, 0)) == (0, 3), "STASH_MEMORY 3 expected")
    await env.finish()


@cocotb.test()
async def stash_flood_beside_hits(dut):
    """A partition with no reserved trackers floods denied stashes and writebacks.

    The other partitions' hits and dirty misses must each be answered within 3000 cycles.
    """
    bound = 3000

    async def configure(env):
        await env.regs.set_partition(3, reserved_trackers=0)

    env = await start(dut, 110, "stash_flood", configure, [0, 0, 0, 0, 1, 1, 3, 3])
    hot = [line_in(0, set_index, 0) for set_index in range(500, 524)]
    env.prefill(hot)
    await prepare_shared(env, hot, first=0, second=4)
    env.delays.update({"data": (1, 2), "ack": (1, 2), "rsp": (1, 2)})

    hits = Stream(env, cores=[0, 1], outstanding=8, lines=hot)
    fresh = (line_in(0, 600 + number % 8, 1 + number // 8) for number in range(100000))
    misses = Stream(env, cores=[2, 3, 4], outstanding=2, fresh=fresh, op=RU, drop=False)
    flood_lines = (line_in(number % 2, 700 + (number // 2) % 64, 1 + number // 128) for number in range(100000))
    io_lines = [line_stream(slice_index, 800, 64, 1) for slice_index in (0, 1)]

    def flood():
        if env.in_reset:
            return
        for core in (6, 7):
            model = env.cores[core]
            for line in [line for line, entry in model.lines.items() if entry[0] == "M"]:
                if model.can_issue(CoreOp.WRITE_BACK, line) and model.outstanding() < 8:
                    model.issue(CoreOp.WRITE_BACK, line)
            if model.outstanding() < 4:
                line = next(flood_lines)
                env.prefill([line])
                model.issue(RU, line)
        for port in env.io.ports:
            if len(port.queue) + len(port.open) < 24:
                line = next(io_lines[port.index])
                env.prefill([line])
                env.io.write(line, source=3, target=0)

    env.cycle_hooks.append(flood)
    hits.start()
    misses.start()
    await env.cycles(6000)
    env.cycle_hooks.remove(flood)
    hits.stop()
    misses.stop()
    await env.drain()
    waits = [txn.answered - txn.issued for txn in hits.txns + misses.txns if txn.answered is not None]
    flooded = sum(1 for txn in env.io.txns if txn.outcome == "memory")
    env.log.info("FIGURE stash flood: %d hits, %d dirty misses, %d denied stashes; longest wait %d cycles (bound %d)",
                 len(hits.txns), len(misses.txns), flooded, max(waits, default=0), bound)
    env.check(len(hits.txns) > 100 and len(misses.txns) > 20,
              f"only {len(hits.txns)} hits and {len(misses.txns)} misses issued")
    env.check(flooded > 100, f"only {flooded} denied stashes went to memory")
    env.check(max(waits, default=0) < bound, f"a request waited {max(waits)} cycles beside the flood (bound {bound})")
    await env.finish(sweep=False)


@cocotb.test()
async def reset_with_io_in_flight(dut):
    """Reset with I/O transfers in flight; an I/O request held valid goes in the first cycle the port opens."""
    async def configure(env):
        for part in range(PARTITIONS):
            await env.regs.set_partition(part, stash_quota=1)

    env = Env(dut, seed=111, name="reset_io")
    env.io.enable()
    await env.bring_up(lambda: configure(env))
    await env.io.wait_open()
    lines = [line_in(slice_index, 49, number) for slice_index in (0, 1) for number in range(6)]
    env.prefill(lines)
    env.io.backpressure()
    env.traffic = Traffic(lines, activity=0.2)

    def io_traffic():
        for port in env.io.ports:
            if not env.in_reset and len(port.queue) + len(port.open) < 8:
                line = env.rng.choice([line for line in lines if slice_of(line) == port.index])
                if env.rng.random() < 0.5:
                    env.io.write(line, source=env.rng.randrange(PARTITIONS))
                else:
                    env.io.read(line, source=env.rng.randrange(PARTITIONS))

    env.cycle_hooks.append(io_traffic)
    await env.cycles(1500)

    # Reset in the cycle after an I/O request is taken
    # With eight requests open a port can stay quiet for tens of cycles, so a reset at a fixed
    # cycle may find no I/O transfer close before it.
    def accepted():
        return sum(1 for txn in env.io.txns if txn.accepted is not None)

    before = accepted()
    await env.until(lambda: accepted() > before, 2000, "an I/O request accepted before the reset")
    taken = max((txn for txn in env.io.txns if txn.accepted is not None), key=lambda txn: txn.accepted)
    in_flight = sum(len(port.open) for port in env.io.ports)
    pulled = sum(1 for port in env.io.ports for txn in port.open.values() if txn.pulled is not None)
    oldest = min((txn.accepted for port in env.io.ports for txn in port.open.values()), default=None)
    env.log.info("reset with %d I/O requests open (%d pulled, oldest accepted at cycle %s), one taken at cycle %d "
                 "on slice %d", in_flight, pulled, oldest, taken.accepted, taken.slice)
    env.check(in_flight > 0, "no I/O request was in flight at the reset")
    env.cycle_hooks.remove(io_traffic)
    env.traffic = None
    await env.reset(cycles=5, offset_ns=1.5)

    # Hold one I/O request per slice valid through initialization
    held = [env.io.read(line_in(slice_index, 50, 0), source=slice_index) for slice_index in (0, 1)]
    await env.wait_init()
    await env.cycles(20)
    env.check(all(txn.accepted is None for txn in held), "an I/O request was accepted before the enable bit")
    await configure(env)
    await env.regs.enable()
    await env.io.wait_open()
    for port, txn in zip(env.io.ports, held):
        env.log.info("slice %d opened its I/O port at cycle %d; held request accepted at %s", port.index,
                     port.first_open_cycle, txn.accepted)
        env.check(txn.accepted == port.first_open_cycle,
                  f"slice {port.index}: held I/O request accepted at {txn.accepted}, port opened at "
                  f"{port.first_open_cycle}")
    await env.io.wait(held)
    env.cycle_hooks.append(io_traffic)
    env.traffic = Traffic(lines, activity=0.2)
    await env.cycles(1500)
    env.cycle_hooks.remove(io_traffic)
    await env.finish()


@cocotb.test()
async def random_core_and_io(dut):
    """Random core traffic beside random IoWrite and IoRead with small stash quotas and backpressure."""
    quotas = [1, 2, 1, 0]
    permits = [0b0011, 0b0110, 0b0100, 0b1001]

    async def configure(env):
        for part in range(PARTITIONS):
            await env.regs.set_partition(part, stash_quota=quotas[part], stash_permit=permits[part])
        await env.regs.set_partition(0, way_mask=0x0F)
        await env.regs.set_partition(1, way_mask=0x3C)

    env = Env(dut, seed=112, name="random_io")
    env.io.enable()
    env.core_part = [0, 0, 1, 1, 2, 2, 3, 3]
    await env.bring_up(lambda: configure(env))
    await env.io.wait_open()
    lines = [line_in(slice_index, set_index, number)
             for slice_index in (0, 1) for set_index in (51, 52) for number in range(12)]
    env.prefill(lines)
    env.io.backpressure()
    env.io.report_every = 100
    env.traffic = Traffic(lines, activity=0.25)

    # Send stashes, some with a hint, and reads
    io_traffic = random_io(env, lines, write_share=0.65, hint_share=0.5)
    env.cycle_hooks.append(io_traffic)
    await env.cycles(5000)
    env.cycle_hooks.remove(io_traffic)
    writes = [txn for txn in env.io.txns if txn.opcode == IoOp.WRITE]
    env.log.info("I/O: %d writes (%d stashed, %d to memory), %d reads", len(writes),
                 sum(txn.outcome == "stash" for txn in writes), sum(txn.outcome == "memory" for txn in writes),
                 len(env.io.txns) - len(writes))
    env.check(sum(txn.outcome == "stash" for txn in writes) > 20, "fewer than 20 stashes in the random test")
    env.check(sum(txn.outcome == "memory" for txn in writes) > 20, "fewer than 20 I/O writes went to memory")
    await env.finish()
