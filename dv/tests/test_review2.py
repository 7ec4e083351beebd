"""Cases of the second design review and of the review of the changes"""

import collections
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import MODIFIED, SHARED, Ack, CoreOp, DataResp, DirMode, Env, Err, Rsp, SnpOp, line_in  # noqa: E402
from env.build import LINE_SHIFT, PARTITIONS  # noqa: E402
from env.port import value  # noqa: E402
from env.streams import prepare_shared  # noqa: E402

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
CU = CoreOp.CLEAN_UNIQUE
WB = CoreOp.WRITE_BACK

SPLIT = [0, 0, 0, 0, 1, 1, 1, 1]


async def start(dut, seed, name, cluster_only=False):
    env = Env(dut, seed=seed, name=name)
    env.directed()

    # Keep shared lines under the cluster vector for the cases that test it
    async def no_pool():
        for part in range(PARTITIONS):
            await env.regs.set_partition(part, pool_quota=0)

    await env.bring_up(no_pool if cluster_only else None)
    return env


async def settle(env):
    """Wait until every CompAck and ack has reached the slices, so no line is in use."""
    await env.until(lambda: not env.busy() and not any(port.by_tracker for port in env.ports), 1000,
                    "every CompAck reaching the slices")


def present(env, line):
    return env.model.model.dir_state(line).present


def hold_snoops(env, slice_index, held):
    env.ports[slice_index].ready_probability["snp"] = 0.0 if held else 1.0


def snoop_waiting(env, slice_index, line, opcode=SnpOp.INVALIDATE):
    """True while the slice offers a snoop of the line on its snoop channel."""
    h = env.ports[slice_index].h
    return (value(h["snp_valid"]) == 1 and value(h["snp_addr"]) == line << LINE_SHIFT
            and value(h["snp_opcode"]) == opcode)


class WriteWatch:
    """AW transfers of every slice, by line."""

    def __init__(self, env):
        self.env = env
        self.writes = []
        env.cycle_hooks.append(self.step)

    def step(self):
        for port in self.env.ports:
            addr = value(port.axi["awaddr"])
            if value(port.h["axi_awvalid"]) == 1 and value(port.h["axi_awready"]) == 1 and addr is not None:
                self.writes.append((self.env.cycle, addr >> LINE_SHIFT))

    def of(self, line, since=0):
        return [cycle for cycle, written in self.writes if written == line and cycle >= since]


async def expect_in_memory(env, writes, line, since, what):
    """Wait for an AXI write of the line after a cycle and for memory to hold the newest value."""
    newest = env.golden.value(line)
    await env.until(lambda: writes.of(line, since), 2000, f"an AXI write of line {line:#x} ({what})")
    env.log.info("line %#x written to memory at cycle %d", line, writes.of(line, since)[0])
    await env.until(lambda: env.memory_line(line) == newest, 500, f"memory holding the newest value of {line:#x}")


@cocotb.test()
async def noalloc_unique_store(dut):
    """R1: a ReadUnique served no_alloc, and its CompAckData line reaches memory.

    Partition 1 is at its maximum of one line, with no own line in the set of
    the request, so the miss may not allocate. The core writes the line and
    returns it with CompAckData. The slice must write it to memory, checked on
    the AXI write channel, in memory and by a later read of another core.
    """
    env = Env(dut, seed=71, name="noalloc_unique")
    env.directed()
    env.core_part = SPLIT

    async def configure():
        await env.regs.set_partition(1, max_lines=1)

    await env.bring_up(configure)
    writes = WriteWatch(env)
    own, line = line_in(0, 850, 0), line_in(0, 851, 0)
    env.prefill([own, line])

    # Fill partition 1 to its maximum in another set
    await env.run(4, RS, own)
    occupancy = await env.regs.counter(0, 1, "occupancy")
    env.check(occupancy == 1, f"OCCUPANCY of partition 1 reads {occupancy}, 1 expected")

    # Read for a write where no way may be allocated
    txn = await env.run(5, RU, line)
    env.log.info("ReadUnique answered %s no_alloc %s at cycle %s", txn.resp, txn.no_alloc, txn.answered_at_port)
    env.check(txn.resp == DataResp.UNIQUE and txn.no_alloc,
              f"ReadUnique at the maximum answered {txn.resp} no_alloc {txn.no_alloc}; DataUnique with no_alloc expected")
    env.raise_errors()
    env.check(env.golden.writers.get(line) == 5, "core 5 did not write the no_alloc line")
    written = env.golden.value(line)

    # Check memory, then read the line from another partition
    await expect_in_memory(env, writes, line, txn.answered_at_port, "CompAckData of core 5")
    env.check(not present(env, line), "the no_alloc line is in the slice")
    reader = await env.run(1, RS, line)
    env.check(reader.data == written, "a later read did not return the line written with CompAckData")
    await env.finish()


@cocotb.test()
async def noalloc_clean_unique_store(dut):
    """R1: a CleanUnique served no_alloc, and its CompAckData line reaches memory.

    Core 5 (partition 1, at its maximum with no own line in the set) shares a
    line of partition 0. A miss of partition 0, whose way mask holds one way,
    replaces that line. Core 5 sends CleanUnique while the victim's SnpInvalidate
    is held at the port, so the upgrade finds the line gone and must get
    DataUnique with no_alloc. Its CompAckData must reach memory.
    """
    env = Env(dut, seed=72, name="noalloc_clean_unique")
    env.directed()
    env.core_part = SPLIT

    async def configure():
        await env.regs.set_partition(0, way_mask=1 << 3)
        await env.regs.set_partition(1, max_lines=1)

    await env.bring_up(configure)
    writes = WriteWatch(env)
    own, line, other = line_in(0, 860, 0), line_in(0, 861, 0), line_in(0, 861, 1)
    env.prefill([own, line, other])

    # Fill partition 1, then share a partition 0 line with core 5
    await env.run(4, RS, own)
    await env.run(0, RS, line)
    await env.run(5, RS, line)
    env.check(env.cores[5].state(line) == SHARED, f"core 5 holds the line in {env.cores[5].state(line)}, S expected")
    env.raise_errors()
    await settle(env)

    # Replace the shared line and upgrade it while the back-invalidation waits
    hold_snoops(env, 0, True)
    miss = env.request(2, RS, other, delay=1)
    await env.until(lambda: snoop_waiting(env, 0, line), 1000, "the SnpInvalidate of the replaced line")
    env.log.info("victim SnpInvalidate offered at cycle %d; core 5 sends CleanUnique", env.cycle)
    upgrade = env.request(5, CU, line, delay=1)
    await env.until(lambda: upgrade.accepted is not None, 200, "acceptance of the CleanUnique")
    await env.cycles(30)
    hold_snoops(env, 0, False)
    await env.wait([miss, upgrade], limit=5000)
    env.log.info("CleanUnique answered %s no_alloc %s, responses %s", upgrade.resp, upgrade.no_alloc,
                 [rsp.name for rsp in upgrade.rsps])
    env.check(upgrade.resp == DataResp.UNIQUE and upgrade.no_alloc,
              f"CleanUnique of a replaced line at the maximum answered {upgrade.resp} no_alloc "
              f"{upgrade.no_alloc} {upgrade.rsps}; DataUnique with no_alloc expected")
    env.raise_errors()
    written = env.golden.value(line)

    # Check memory, then read the line from another core
    await expect_in_memory(env, writes, line, upgrade.answered_at_port, "CompAckData of core 5")
    reader = await env.run(6, RS, line)
    env.check(reader.data == written, "a later read did not return the line written with CompAckData")
    await env.finish()


@cocotb.test()
async def stale_writeback_cluster(dut):
    """R2: a queued WriteBack under a cluster vector must not overwrite newer data.

    Cores 0, 1 and 2 share cluster 0 and partition 0. Core 0 holds the line
    modified. Core 1's ReadUnique, core 2's ReadShared and core 0's WriteBack
    arrive in that order, so core 1 takes core 0's data and writes, core 2
    downgrades it to the cluster vector, and the WriteBack's data must be
    dropped. Later reads must return core 1's data. The second round delays
    core 0's pulled data.
    """
    env = await start(dut, 73, "stale_wb_cluster", cluster_only=True)
    for round_index, delay in enumerate((None, (120, 160))):
        line = line_in(round_index, 870 + round_index, 0)
        env.prefill([line])
        await env.run(0, RU, line)
        env.check(env.cores[0].state(line) == MODIFIED, "core 0 does not hold the line modified")
        stale = env.golden.value(line)
        await settle(env)

        # Queue the three requests in one partition
        env.cores[0].ack_delay = delay
        unique = env.request(1, RU, line, delay=1)
        shared = env.request(2, RS, line, delay=3)
        writeback = env.request(0, WB, line, delay=5)
        await env.wait([unique, shared, writeback], limit=5000)
        env.cores[0].ack_delay = None
        newest = env.golden.value(line)
        env.log.info("round %d: accepted at %d, %d, %d; WriteBack responses %s", round_index, unique.accepted,
                     shared.accepted, writeback.accepted, [rsp.name for rsp in writeback.rsps])
        env.check(unique.accepted < shared.accepted < writeback.accepted, "the requests did not arrive in order")
        env.check(unique.data == stale, "core 1's ReadUnique did not get core 0's modified data")
        env.check(env.golden.writers.get(line) == 1 and newest != stale, "core 1 did not write the line")
        env.check(shared.data == newest, "core 2's ReadShared did not get core 1's data")
        env.check(shared.resp == DataResp.SHARED, f"core 2's ReadShared answered {shared.resp}, DataShared expected")
        state = env.model.model.dir_state(line)
        env.check(state.mode == DirMode.CLUSTER, f"directory {state} after the three requests, cluster vector expected")
        env.check(writeback.rsps == [Rsp.PULL, Rsp.WB_COMP], f"WriteBack responses {writeback.rsps}")

        # Read the line again from the other cluster
        later = await env.run(5, RS, line)
        env.check(later.data != stale, "a later read returned core 0's stale WriteBack data")
        env.check(later.data == newest, "a later read did not return core 1's data")
        env.raise_errors()
    await env.finish()


@cocotb.test()
async def writeback_read_pull_order(dut):
    """R3: a WriteBack and a read of one line admitted back to back, in both orders.

    The pulled data (and the owner's snoop ack) come 150 to 200 cycles late.
    Both requests must complete within 3,000 cycles and the read must return
    the written data.
    """
    env = await start(dut, 74, "wb_read_order")
    round_index = 0
    for writeback_first in (True, False):
        for op, reader_core in ((RS, 6), (RU, 1)):
            line = line_in(round_index % 2, 880 + round_index, 0)
            round_index += 1
            env.prefill([line])
            await env.run(3, RU, line)
            written = env.golden.value(line)
            await settle(env)
            env.cores[3].ack_delay = (150, 200)
            if writeback_first:
                writeback = env.request(3, WB, line, delay=1)
                reader = env.request(reader_core, op, line, delay=2)
            else:
                reader = env.request(reader_core, op, line, delay=1)
                writeback = env.request(3, WB, line, delay=2)
            await env.wait([writeback, reader], limit=3000)
            env.cores[3].ack_delay = None
            first, second = (writeback, reader) if writeback_first else (reader, writeback)
            env.log.info("%s first, %s of core %d: accepted %d and %d, answered %s and %s", "WriteBack" if
                         writeback_first else "read", op.name, reader_core, first.accepted, second.accepted,
                         first.answered, second.answered)
            env.check(second.accepted - first.accepted == 1,
                      f"the requests were accepted {second.accepted - first.accepted} cycles apart, 1 intended")
            env.check(reader.data == written, f"{op.name} did not return the data of the WriteBack's owner")
            env.check(writeback.rsps == [Rsp.PULL, Rsp.WB_COMP], f"WriteBack responses {writeback.rsps}")
            env.raise_errors()
    await env.finish()


class Chain:
    """Reads of one line by several cores, each arriving `offset` cycles before the CompAck ahead of it.

    A request is sent when the data of the one ahead leaves the slice. With a
    data delay of one cycle and a CompAck delay of `ack_cycles`, that CompAck
    reaches the slice ack_cycles + 2 cycles after the data, so the next request
    is sent to arrive `offset` cycles before it.
    """

    def __init__(self, env, line, steps, offset, ack_cycles, on_issue=None):
        self.env = env
        self.line = line
        self.steps = list(steps)
        self.offset = offset
        self.ack_cycles = ack_cycles
        self.on_issue = on_issue
        self.txns = []
        env.cycle_hooks.append(self.step)

    def start(self):
        core, op = self.steps.pop(0)
        self.txns.append(self.env.request(core, op, self.line, delay=1))

    def step(self):
        if not self.steps or self.txns[-1].answered_at_port is None:
            return
        core, op = self.steps.pop(0)
        if self.on_issue is not None:
            self.on_issue()
        self.txns.append(self.env.request(core, op, self.line, delay=self.ack_cycles + 1 - self.offset))

    def done(self):
        return not self.steps and all(txn.done.is_set() for txn in self.txns)

    def close(self):
        self.env.cycle_hooks.remove(self.step)


def record_acks(env, slice_index):
    """Note the arrival cycle of every ack and CompAck at one slice."""
    port = env.ports[slice_index]
    arrivals = {}
    deliver = port._on_ack

    def on_ack(core, ident, kind, data, poison, on_sent):
        arrivals.setdefault((core, ident, kind), []).append(env.cycle)
        deliver(core, ident, kind, data, poison, on_sent)

    port._on_ack = on_ack
    return arrivals


def chain_offsets(chain, arrivals):
    """Cycles from each request's acceptance to the CompAck of the request ahead of it."""
    offsets = []
    for ahead, txn in zip(chain.txns, chain.txns[1:]):
        cycles = [cycle for cycle in arrivals.get((ahead.core, ahead.tracker, int(Ack.COMP_ACK)), [])
                  if cycle >= ahead.answered_at_port]
        if cycles and txn.accepted is not None:
            offsets.append(cycles[0] - txn.accepted)
    return offsets


@cocotb.test()
async def retire_during_lookup(dut):
    """R4 and C3: same-line requests admitted while the request ahead retires.

    Eight cores read one line in a chain, each request arriving 0 to 9 cycles
    before the CompAck of the one ahead (so that every offset of 0 to 6 cycles
    after admission is met). The sweep runs with idle trackers, and again with
    46 trackers held by reads elsewhere, so the request ahead holds the last
    free tracker and the next one takes it as it retires. Every request must
    complete within 3,000 cycles, and every data response is checked against
    the newest value.
    """
    env = Env(dut, seed=75, name="retire_lookup")
    env.directed()
    await env.bring_up(env.regs.open_configuration)
    env.delays.update({"request": (1, 1), "data": (1, 1), "rsp": (1, 1), "snoop": (1, 1)})
    ack_cycles = 10
    arrivals = record_acks(env, 0)
    port = env.ports[0]
    light = [line_in(0, 200 + offset, 0) for offset in range(10)]
    full = [line_in(0, 220 + offset, 0) for offset in range(7)]
    env.prefill(light + full)
    await prepare_shared(env, light + full)

    async def sweep(lines, on_issue=None):
        seen = set()
        for offset, line in enumerate(lines):
            steps = [((offset + number) % 8, RU if number % 3 == 1 else RS) for number in range(8)]
            chain = Chain(env, line, steps, offset, ack_cycles, on_issue)
            chain.start()
            await env.until(chain.done, 3000, f"the chain of reads of line {line:#x} (offset {offset})")
            chain.close()
            offsets = chain_offsets(chain, arrivals)
            seen.update(offsets)
            env.log.info("line %#x: CompAck of the request ahead %s cycles after acceptance", line, offsets)
            env.raise_errors()
        return seen

    # Sweep with idle trackers
    for core in env.cores:
        core.ack_delay = (ack_cycles, ack_cycles)
    seen = await sweep(light)
    missing = sorted(set(range(7)) - seen)
    env.check(not missing, f"offsets {missing} between acceptance and the CompAck ahead were never met")

    # Hold 46 trackers with reads whose CompAcks wait 4,500 cycles
    background = [line_in(0, 300 + number, 0) for number in range(46)]
    env.prefill(background)
    for core in env.cores:
        core.ack_delay = (4500, 4500)
    held = [env.request(number % 8, RS, line) for number, line in enumerate(background)]
    await env.wait(held, limit=3000)
    for core in env.cores:
        core.ack_delay = (ack_cycles, ack_cycles)
    env.log.info("46 trackers held from cycle %d", env.cycle)

    # Sweep again with one tracker left
    in_use = []
    seen = await sweep(full, on_issue=lambda: in_use.append(len(port.by_tracker)))
    env.log.info("trackers in use when a chain request was sent: %d to %d", min(in_use), max(in_use))
    env.check(min(in_use) >= 47, f"only {min(in_use)} trackers in use during the loaded sweep, 47 intended")
    await env.finish()


@cocotb.test()
async def writeback_victim_race(dut):
    """C1: a WriteBack of a line that a miss replaces, with the victim's SnpInvalidate held at the port.

    Partition 0 allocates in one way only, so a miss to another line of the set
    must replace core 0's modified line. Core 0 sends its WriteBack when the
    SnpInvalidate is offered, and snp_ready stays low for a further 0 or 40
    cycles, or the miss and the WriteBack arrive back to back in both orders
    with the snoop channel held for 100 cycles. The last round holds the snoop
    400 cycles, past the memory latency. Whenever the line has left the slice,
    memory must hold core 0's data, and a later read must return it.
    """
    env = Env(dut, seed=76, name="wb_victim")
    env.directed()

    async def configure():
        await env.regs.set_partition(0, way_mask=1 << 5)

    await env.bring_up(configure)
    writes = WriteWatch(env)
    rounds = [("snoop offered", 0), ("snoop offered", 40), ("miss first", 100), ("WriteBack first", 100),
              ("snoop offered", 400)]
    for number, (order, hold) in enumerate(rounds):
        slice_index = number % 2
        set_index = 890 + number
        line, other = line_in(slice_index, set_index, 0), line_in(slice_index, set_index, 1)
        env.prefill([line, other])
        await env.run(0, RU, line)
        env.check(env.cores[0].state(line) == MODIFIED, "core 0 does not hold the line modified")
        written = env.golden.value(line)
        await settle(env)
        start = env.cycle

        # Race the WriteBack against the victim's back-invalidation
        hold_snoops(env, slice_index, True)
        if order == "snoop offered":
            miss = env.request(1, RS, other, delay=1)
            await env.until(lambda: snoop_waiting(env, slice_index, line), 1000, "the SnpInvalidate of the victim")
            writeback = env.request(0, WB, line, delay=1)
            await env.until(lambda: writeback.accepted is not None, 200, "acceptance of the WriteBack")
        elif order == "miss first":
            miss = env.request(1, RS, other, delay=1)
            writeback = env.request(0, WB, line, delay=2)
        else:
            writeback = env.request(0, WB, line, delay=1)
            miss = env.request(1, RS, other, delay=2)
        await env.cycles(hold)
        hold_snoops(env, slice_index, False)
        await env.wait([miss, writeback], limit=5000)

        # Compare with memory once the line has left the slice
        evicted = not present(env, line)
        env.log.info("round %d (%s, snoop held %d more cycles): miss no_alloc %s, line %s, WriteBack %s",
                     number, order, hold, miss.no_alloc, "replaced" if evicted else "kept",
                     [rsp.name for rsp in writeback.rsps])
        if order == "snoop offered":
            env.check(evicted, "the line whose SnpInvalidate was sent is still in the slice")
        if evicted:
            await expect_in_memory(env, writes, line, start, "the replaced modified line")
        reader = await env.run(2, RS, line)
        env.check(reader.data == written, "a later read did not return core 0's written data")
        env.raise_errors()
    await env.finish()


@cocotb.test()
async def contended_latency(dut):
    """Finding 16: the latency of a ReadShared hit that arrives right behind another to the same line.

    The figure is reported without a target. Both reads must complete and
    return the newest value. The ring delays are one cycle each way.
    """
    env = await start(dut, 77, "contended")
    lines = [line_in(number % 2, 940 + number, 0) for number in range(8)]
    env.prefill(lines)
    await prepare_shared(env, lines)
    env.delays = {"request": (1, 1), "ack": (1, 1), "data": (1, 1), "rsp": (1, 1), "snoop": (1, 1)}
    first_latency, second_latency = [], []
    for number, line in enumerate(lines):
        first = env.request(1 + number % 3, RS, line, delay=1)
        second = env.request(5 + number % 3, RS, line, delay=2)
        await env.wait([first, second], limit=2000)
        env.check(second.accepted - first.accepted == 1, "the two reads were not accepted back to back")
        for txn in (first, second):
            env.check(txn.data == env.golden.value(txn.line), f"core {txn.core} did not get the newest value")
        first_latency.append(first.answered_at_port - first.accepted)
        second_latency.append(second.answered_at_port - second.accepted)
        for core in (first.core, second.core):
            env.cores[core].drop(line)
    env.log.info("first read acceptance-to-data latency: %s cycles", first_latency)
    env.log.info("FIGURE contended hit latency: the second of two back-to-back ReadShared hits of one line "
                 "takes %d to %d cycles (mean %.1f) from acceptance to data, the first %d to %d cycles",
                 min(second_latency), max(second_latency), sum(second_latency) / len(second_latency),
                 min(first_latency), max(first_latency))
    await env.finish()


@cocotb.test()
async def malformed_compack(dut):
    """C8: a plain CompAck where a no_alloc DataUnique asks for CompAckData.

    The slice must not hang: a later request to the line completes. The
    specification names no error code for a CompAck of the wrong kind (its
    Errors section gives ErrBadAck for a CompAck that nothing waits for), so the
    error log is not checked here. The reference model has no rule for this
    ack either, so the test retires the request in the model itself and lets
    the model accept one ErrBadAck for it. The core writes nothing, so memory
    and the later read must still hold the old value.
    """
    env = Env(dut, seed=78, name="malformed_compack")
    env.directed()
    env.core_part = SPLIT

    async def configure():
        await env.regs.set_partition(1, max_lines=1)

    await env.bring_up(configure)
    own, line = line_in(1, 960, 0), line_in(1, 961, 0)
    env.prefill([own, line])
    await env.run(4, RS, own)
    old = env.golden.value(line)

    # Answer the no_alloc DataUnique of core 5 with a plain CompAck
    core = env.cores[5]
    answer = core.on_data
    sent = {}

    def on_data(msg):
        txn = core.txns.get(msg.txn_id)
        if txn is None or txn.line != line or not msg.no_alloc or sent:
            answer(msg)
            return
        txn.resp, txn.no_alloc, txn.tracker, txn.data, txn.answered = DataResp(msg.resp), True, msg.tracker, msg.data, env.cycle
        env.holders.drop(line, core.index)
        sent["ack"] = (core.index, msg.tracker)
        env.log.info("core 5 answers the no_alloc DataUnique (tracker %d) with a plain CompAck", msg.tracker)
        core._send_ack(line, msg.tracker, Ack.COMP_ACK, txn=txn)
        core._finish(txn, id_free=False)

    core.on_data = on_data

    # Keep the model out of the malformed ack, which it cannot follow
    bridge = env.model
    call = bridge.call
    arrived = {}

    def model_call(name, *args, **kwargs):
        if name == "snoop_ack" and "ack" in sent and not arrived:
            slice_index, ack = args
            if (ack["core"], ack["id"]) == sent["ack"] and ack["ack"] == Ack.COMP_ACK:
                arrived["cycle"] = env.cycle
                model = bridge.model
                request = model.slices[slice_index].bound.get(ack["id"])
                model.expected_errors[Err.BAD_ACK] += 1
                if request is not None:
                    model._retire(slice_index, request)
                return None
        return call(name, *args, **kwargs)

    bridge.call = model_call

    before = len(env.errors_seen(Err.BAD_ACK))
    txn = await env.run(5, RU, line)
    env.check(txn.no_alloc and txn.resp == DataResp.UNIQUE,
              f"ReadUnique at the maximum answered {txn.resp} no_alloc {txn.no_alloc}; the case needs no_alloc")
    env.raise_errors()
    await env.until(lambda: "cycle" in arrived, 200, "arrival of the plain CompAck")

    # Read the line from another core and partition
    reader = await env.run(1, RS, line, limit=3000)
    env.check(reader.data == old, "the line changed although the core returned no data")
    logged = env.errors_seen(Err.BAD_ACK)[before:]
    codes = sorted({event.err for port in env.ports for event in port.error_events})
    env.log.info("after the plain CompAck: %d ErrBadAck, error codes seen %s", len(logged), codes)
    if not logged:
        bridge.model.expected_errors[Err.BAD_ACK] -= 1
    await env.run(6, RU, line, limit=3000)
    await env.finish()


@cocotb.test()
async def noalloc_read_counted(dut):
    """C7: reads served no_alloc report EvNoAlloc and count as misses.

    Partition 1 is held at its maximum of one line, so a ReadShared and a
    ReadUnique into sets without an own line are served no_alloc. Each must
    report one EvNoAlloc with the requester's partition, and MISSES of
    partition 1 must equal the misses that the reference model counted.
    """
    env = Env(dut, seed=73, name="noalloc_counted")
    env.directed()
    env.core_part = SPLIT

    async def configure():
        await env.regs.set_partition(1, max_lines=1)

    await env.bring_up(configure)
    own, shared, unique = line_in(0, 860, 0), line_in(0, 861, 0), line_in(0, 862, 0)
    env.prefill([own, shared, unique])

    # Fill partition 1 to its maximum, then miss twice where no way may be allocated
    await env.run(4, RS, own)
    for core, op, line in ((5, RS, shared), (6, RU, unique)):
        txn = await env.run(core, op, line)
        env.log.info("%s of core %d answered %s no_alloc %s", op.name, core, txn.resp, txn.no_alloc)
        env.check(txn.no_alloc, f"{op.name} of {line:#x} at the maximum was allocated")
    await settle(env)
    env.raise_errors()

    # Check the events against the requests
    events = env.ports[0].no_alloc_events
    env.log.info("EvNoAlloc events: %s", [str(event) for event in events])
    seen = sorted((event.opcode, event.line_addr) for event in events)
    env.check(seen == sorted([(int(RS), shared), (int(RU), unique)]),
              f"EvNoAlloc events name {seen}, expected the ReadShared of {shared:#x} and the ReadUnique of {unique:#x}")
    for event in events:
        env.check(event.req_part == 1 and event.line_part == 1 and event.set == event.line_addr & 0x3FF
                  and not event.line_valid and not event.hit and not event.alloc,
                  f"EvNoAlloc fields wrong: {event}")

    # Compare the counters with the model
    expected = env.model.model.slices[0].misses
    for part in range(PARTITIONS):
        misses = await env.regs.counter(0, part, "misses")
        env.log.info("slice 0 partition %d: MISSES %d, model %d", part, misses, expected[part])
        env.check(misses == expected[part], f"MISSES of partition {part} reads {misses}, model counts {expected[part]}")
    env.check(expected[1] == 3, f"the model counts {expected[1]} misses of partition 1, the case makes 3")
    await env.finish()


@cocotb.test()
async def noalloc_unique_bound(dut):
    """C6: no-allocate unique reads hold at most four writeback entries per partition, seven in all.

    Partitions 1 and 2 are held at their maximum of one line, so their
    ReadUniques are served no_alloc and each takes a writeback entry until the
    last write beat of its CompAckData line has gone to memory. Memory holds
    WREADY low most of the time, so the entries stay taken. Partition 1 floods
    the slice with such reads while partition 0 misses into sets of dirty lines
    (evictions) and partition 2 makes no-allocate reads of its own. At no time
    may more than four answered no-allocate reads of one partition, or seven of
    both, wait for their last write beat. Every request must complete, and the
    reference model checks every response.
    """
    limit, total_limit = 4, 7
    env = Env(dut, seed=74, name="noalloc_bound")
    env.directed()
    env.core_part = [0, 0, 2, 2, 1, 1, 1, 1]

    async def configure():
        await env.regs.open_configuration()
        await env.regs.set_partition(1, max_lines=1)
        await env.regs.set_partition(2, max_lines=1)

    await env.bring_up(configure)
    dirty_sets = range(880, 884)
    dirty = [line_in(0, set_index, number) for set_index in dirty_sets for number in range(8)]
    flood = [line_in(0, 900 + number % 60, number // 60) for number in range(48)]
    others = [line_in(0, 970 + number, 0) for number in range(16)]
    victims = [line_in(0, set_index, 8 + number) for set_index in dirty_sets for number in range(6)]
    env.prefill(dirty + flood + others + victims + [line_in(0, 960, 0), line_in(0, 961, 0)])

    # Fill partitions 1 and 2 to their maximum, and make dirty lines of partition 0
    await env.run(4, RS, line_in(0, 960, 0))
    await env.run(2, RS, line_in(0, 961, 0))
    await env.wait([env.request(number % 2, RU, line) for number, line in enumerate(dirty)])
    await env.wait([env.request(number % 2, WB, line) for number, line in enumerate(dirty)])
    await settle(env)

    # Watch the memory writes of the no-allocate lines until their last beat
    memory = env.memories[0]
    port = env.ports[0]
    written = collections.deque()
    waiting = {1: set(), 2: set()}
    peak = {1: 0, 2: 0, "total": 0}
    counted = set()
    flood_txns, other_txns = [], []

    def step():
        if value(port.h["axi_awvalid"]) == 1 and value(port.h["axi_awready"]) == 1:
            written.append(value(port.axi["awaddr"]) >> LINE_SHIFT)
        if value(port.h["axi_wvalid"]) == 1 and value(port.h["axi_wready"]) == 1 and value(port.axi["wlast"]) == 1:
            line = written.popleft()
            for lines in waiting.values():
                lines.discard(line)
        for part, txns in ((1, flood_txns), (2, other_txns)):
            for txn in txns:
                if txn.no_alloc and txn.answered_at_port is not None and id(txn) not in counted:
                    counted.add(id(txn))
                    waiting[part].add(txn.line)
            peak[part] = max(peak[part], len(waiting[part]))
        peak["total"] = max(peak["total"], len(waiting[1]) + len(waiting[2]))

    env.cycle_hooks.append(step)

    # Open WREADY for a few cycles in every 128
    async def slow_writes():
        while True:
            memory.hold("w")
            await env.cycles(120)
            memory.hold("w", False)
            await env.cycles(8)

    throttle = cocotb.start_soon(slow_writes())

    # Flood from partition 1 beside evictions of partition 0 and reads of partition 2
    start = env.cycle
    for number, line in enumerate(flood):
        flood_txns.append(env.request(4 + number % 4, RU, line))
    await env.cycles(100)
    evictions = [env.request(number % 2, RS, line) for number, line in enumerate(victims)]
    other_txns.extend(env.request(2 + number % 2, RU, line) for number, line in enumerate(others))
    await env.wait(evictions + other_txns, 20000)
    side_done = env.cycle - start
    await env.wait(flood_txns, 40000)
    throttle.cancel()
    memory.hold("w", False)
    await settle(env)
    env.raise_errors()

    # Check the bound and the progress of the other partitions
    no_alloc = sum(txn.no_alloc for txn in flood_txns)
    env.log.info("partition 1: %d of %d ReadUniques no_alloc, at most %d waiting for their last write beat (limit %d)",
                 no_alloc, len(flood_txns), peak[1], limit)
    env.log.info("partition 2: %d of %d ReadUniques no_alloc, at most %d waiting; both partitions at most %d "
                 "(limit %d); partitions 0 and 2 done after %d cycles", sum(txn.no_alloc for txn in other_txns),
                 len(other_txns), peak[2], peak["total"], total_limit, side_done)
    env.check(no_alloc == len(flood_txns), "a ReadUnique of partition 1 was allocated although it is at its maximum")
    env.check(all(txn.no_alloc for txn in other_txns), "a ReadUnique of partition 2 was allocated at its maximum")
    env.check(peak[1] <= limit and peak[2] <= limit,
              f"partitions 1 and 2 held {peak[1]} and {peak[2]} writeback entries, limit {limit}")
    env.check(peak["total"] <= total_limit, f"partitions 1 and 2 held {peak['total']} entries together, limit {total_limit}")
    env.check(peak[1] >= limit and peak["total"] >= total_limit,
              f"the flood never reached the limits ({peak[1]}, {peak['total']}), so the case tests nothing")
    await env.finish()
