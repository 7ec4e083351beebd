"""Cases found by the protocol models"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import SHARED, Ack, CoreOp, DataResp, DirMode, Env, EventKind, Rsp, SnpOp, line_in  # noqa: E402
from env.port import value  # noqa: E402

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
CU = CoreOp.CLEAN_UNIQUE
WB = CoreOp.WRITE_BACK

# Acceptance of the second read relative to the arrival of the first read's snoop
# ack, and the cycles before and after the completion EvCommit it must reach
ACK_CYCLES = 12
SWEEP = range(-8, 17)
BEFORE_COMMIT = -12
AFTER_COMMIT = 4


def quiet(env):
    """Nothing in flight at the ports or on the ring, and no line in use, apart from open requests."""
    return not env.ring and all(port.idle() and not port.by_tracker for port in env.ports)


async def settle(env):
    await env.until(lambda: not env.busy() and quiet(env), 1000, "every CompAck reaching the slices")


def report(env, findings):
    for finding in findings:
        env.log.info("finding: %s", finding)
    for finding in findings:
        env.check(False, finding)


@cocotb.test()
async def stale_writeback_ack(dut):
    """A core that keeps its written-back line answers a cluster snoop with the old data.

    Follows dv/tests/cases/model_stale_writeback_ack.txt. Core 4 plays the
    case's core 2, because core 2 sits in cluster 0 in this build. The pool
    quota of partition 0 is 0, so the shared line falls back to the cluster
    vector. Core 0 keeps line L after its pull until RspWbComp, which the
    ring holds until the CleanUnique of core 1 is answered. That answer must
    carry core 1's data, and the AckData of core 0 must be dropped.
    """
    env = Env(dut, seed=91, name="stale_wb_ack")
    env.directed()

    async def configure():
        await env.regs.set_partition(0, pool_quota=0)

    await env.bring_up(configure)
    line = line_in(0, 520, 0)
    env.prefill([line])
    keeper = env.cores[0]
    keeper.keep_after_pull = True

    # Hold RspWbComp for core 0 on the ring
    held = []
    deliver = env.deliver_rsp

    def deliver_rsp(msg):
        if msg.core == 0 and msg.rsp == Rsp.WB_COMP and not held:
            env.log.info("RspWbComp for core 0 held on the ring from cycle %d", env.cycle)
            held.append(msg)
            return
        deliver(msg)

    env.deliver_rsp = deliver_rsp

    # Step 1: core 0 reads L and writes A
    first = await env.run(0, RS, line)
    env.check(first.resp == DataResp.EXCLUSIVE, f"core 0's ReadShared answered {first.resp}, DataExclusive expected")
    old = keeper.store(line)
    env.raise_errors()

    # Step 2: core 0 writes L back, and the slice takes A
    writeback = env.request(0, WB, line, delay=1)
    await env.until(lambda: held, 2000, "RspWbComp of core 0's WriteBack")
    await env.until(lambda: quiet(env), 1000, "the pulled data reaching the slice")
    env.check(writeback.pulled, "core 0's WriteBack was completed without a pull")
    state = env.model.model.dir_state(line)
    env.check(state.present and state.mode == DirMode.NONE, f"line is {state} after the WriteBack, none expected")
    env.check(line in keeper.kept, "core 0 did not keep its written-back copy")

    # Step 3: core 1 reads L and writes B
    second = await env.run(1, RS, line)
    env.check(second.resp == DataResp.EXCLUSIVE, f"core 1's ReadShared answered {second.resp}, DataExclusive expected")
    env.check(second.data == old, "core 1's ReadShared did not return core 0's written-back data")
    newer = env.cores[1].store(line)
    await env.until(lambda: quiet(env), 1000, "core 1's CompAck")
    env.raise_errors()

    # Step 4: core 4 reads L, which goes to the cluster vector
    third = await env.run(4, RS, line)
    await env.until(lambda: quiet(env), 1000, "core 4's CompAck")
    env.check(third.resp == DataResp.SHARED and third.data == newer,
              f"core 4's ReadShared answered {third.resp}, DataShared with core 1's data expected")
    state = env.model.model.dir_state(line)
    env.check(state.mode == DirMode.CLUSTER and state.payload == 0b11,
              f"line is {state} after core 4's read, a vector of both clusters expected")
    env.check(env.cores[1].state(line) == SHARED, f"core 1 holds the line in {env.cores[1].state(line)}, S expected")
    env.raise_errors()

    # Step 5: core 1 upgrades, and core 0 answers the invalidation with A
    snoops_before = len(env.snoops(line))
    upgrade = await env.run(1, CU, line)
    snoops = env.snoops(line)[snoops_before:]
    env.log.info("CleanUnique answered %s %s; snoops %s; core 0 answered with its kept copy: %s", upgrade.resp,
                 [rsp.name for rsp in upgrade.rsps], [(msg.opcode.name, msg.targets) for msg in snoops],
                 keeper.stale_acks)
    env.check(any(msg.opcode == SnpOp.INVALIDATE and 0 in msg.targets for msg in snoops),
              "the CleanUnique did not snoop core 0, so the case was not reached")
    env.check(any(ack[1] == line for ack in keeper.stale_acks), "core 0 never answered with its old copy")
    env.check(upgrade.resp == DataResp.UNIQUE, f"core 1's CleanUnique answered {upgrade.resp}, DataUnique expected")
    env.check(upgrade.data == newer, "core 1's CleanUnique did not return its own data B"
                                     + (", it returned core 0's stale A" if upgrade.data == old else ""))
    env.raise_errors()

    # Step 6: release the RspWbComp
    env.deliver_rsp = deliver
    for msg in held:
        deliver(msg)
    await env.wait(writeback, limit=1000)
    await settle(env)

    # Read the line from the other cluster
    newest = env.golden.value(line)
    env.check(env.golden.writers.get(line) == 1, "core 1 did not write the line after its upgrade")
    later = await env.run(5, RS, line)
    env.check(later.data == newest, "a later read did not return core 1's newest data")
    env.check(later.data != old, "a later read returned core 0's stale data")
    await env.finish()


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


class CommitWatch:
    """Tag entries of every slice from the EvCommit events, with a check of the pool pointers."""

    def __init__(self, env):
        self.env = env
        self.entries = {}
        self.history = {}
        self.shared_pool = []
        env.cycle_hooks.append(self.step)

    def step(self):
        for port in self.env.ports:
            if value(port.h["event_valid"]) != 1:
                continue
            event = dict(zip(port.EVENT_FIELDS, (value(handle) for handle in port.event_handles)))
            if event["kind"] != EventKind.COMMIT:
                continue
            key = (port.index, event["set"], event["way"])
            self.entries[key] = event
            self.history.setdefault(event["line_addr"], []).append((self.env.cycle, event))
            if event["line_valid"] and event["dir_mode"] == DirMode.POOL:
                others = [other["line_addr"] for place, other in self.entries.items()
                          if place != key and place[0] == port.index and other["line_valid"]
                          and other["dir_mode"] == DirMode.POOL and other["dir"] == event["dir"]]
                if others:
                    self.shared_pool.append((self.env.cycle, port.index, event["dir"], event["line_addr"], others))

    def last(self, line):
        entries = self.history.get(line)
        return entries[-1][1] if entries else None

    def commits_since(self, line, cycle):
        return [(at, event) for at, event in self.history.get(line, []) if at >= cycle]


@cocotb.test()
async def pool_credit_between_s3_s4(dut):
    """A second ReadShared admitted while the first one's completion pass takes the only pool entry.

    Follows dv/tests/cases/model_pool_credit_between_s3_s4.txt, with a pool
    quota of one entry for partition 0. The ring takes one cycle each way, and
    core 1 acks its snoop 12 cycles after receiving it and sends ReadShared Y
    so that it arrives from 8 cycles before that ack to 16 after, which moves
    its admission across the completion pass of core 0's ReadShared X. Every
    offset must be met exactly, and the acceptances must reach from 12
    cycles before X's completion EvCommit to 4 after it. X must
    end under a pool pointer and Y under a cluster vector, no two lines may
    share a pool entry, and both reads must get DataShared with the newest
    data. Core 2 then takes X unique to free the entry for the next point.
    """
    env = Env(dut, seed=92, name="pool_credit")
    env.directed()
    env.features["pool"] = True
    env.model.model.pool_served = True

    async def configure():
        await env.regs.set_partition(0, pool_quota=1)

    await env.bring_up(configure)
    env.delays = {"request": (1, 1), "ack": (1, 1), "data": (1, 1), "rsp": (1, 1), "snoop": (1, 1)}
    env.cores[1].store_after_unique = 0.0
    watch = CommitWatch(env)
    arrivals = record_acks(env, 0)
    pool_findings = []
    distances = set()

    for number, offset in enumerate(SWEEP):
        set_index = 600 + number
        x, y = line_in(0, set_index, 0), line_in(0, set_index, 1)
        env.prefill([x, y])

        # Step 1: core 1 owns X, core 0 owns Y
        await env.wait([env.request(1, RU, x, delay=1), env.request(0, RS, y, delay=1)])
        await settle(env)

        # Steps 2 and 4: core 0 reads X; core 1 sends its read of Y when the snoop of X arrives
        core = env.cores[1]
        answer = core.on_snoop
        sent = {}

        def on_snoop(msg, core=core, answer=answer, x=x, y=y, offset=offset, sent=sent):
            answer(msg)
            if msg.line == x and "y" not in sent:
                sent["snoop"] = env.cycle
                sent["snoop_id"] = msg.snoop_id
                sent["y"] = core.issue(RS, y, delay=ACK_CYCLES + offset)

        core.on_snoop = on_snoop
        core.ack_delay = (ACK_CYCLES, ACK_CYCLES)
        start = env.cycle
        read_x = env.request(0, RS, x, delay=1)
        await env.until(lambda: "y" in sent, 2000, "the SnpShared of X at core 1")
        read_y = sent["y"]
        await env.wait([read_x, read_y], limit=3000)
        core.on_snoop = answer
        core.ack_delay = None
        await settle(env)

        # Place the acceptance of Y against the ack of core 1 and the completion pass of X
        acks = [at for at in arrivals.get((1, sent["snoop_id"], int(Ack.NO_DATA)), []) if at >= sent["snoop"]]
        met = read_y.accepted - acks[0] if acks else None
        done_x = [at for at, event in watch.commits_since(x, read_x.accepted) if event["dir_mode"] != DirMode.OWNER]
        distance = read_y.accepted - done_x[0] if done_x else None
        distances.add(distance)
        last_x, last_y = watch.last(x), watch.last(y)
        mode_x = DirMode(last_x["dir_mode"]).name if last_x else None
        mode_y = DirMode(last_y["dir_mode"]).name if last_y else None
        env.log.info("point %d: Y accepted at cycle %d, %s cycles after core 1's ack of X and %s cycles after "
                     "X's completion EvCommit; X under %s, Y under %s", number, read_y.accepted, met, distance,
                     mode_x, mode_y)
        env.check(met == offset, f"point {number}: Y accepted {met} cycles after core 1's ack, {offset} intended")
        env.check(bool(done_x), f"point {number}: no EvCommit of X's completion pass after cycle {start}")
        for name, txn in (("X", read_x), ("Y", read_y)):
            env.check(txn.resp == DataResp.SHARED,
                      f"point {number}: ReadShared {name} of core {txn.core} answered {txn.resp}, DataShared expected")
            env.check(txn.data == env.golden.value(txn.line), f"point {number}: ReadShared {name} got stale data")
        env.check(last_y is not None and last_y["dir_mode"] == DirMode.CLUSTER,
                  f"point {number}: Y ends under {mode_y}, a cluster vector expected")
        if last_x is None or last_x["dir_mode"] != DirMode.POOL:
            pool_findings.append(f"point {number}: X ends under {mode_x}, a pool pointer expected")
        used = await env.regs.counter(0, 0, "pool_used")
        if used != 1:
            pool_findings.append(f"point {number}: POOL_USED of partition 0 in slice 0 reads {used}, 1 expected")
        env.raise_errors()

        # Free the pool entry
        await env.run(2, RU, x)
        await settle(env)
        used = await env.regs.counter(0, 0, "pool_used")
        env.check(used == 0, f"point {number}: POOL_USED reads {used} after X went to core 2, 0 expected")

    # Check the reach of the sweep
    reached = sorted(distance for distance in distances if distance is not None)
    env.log.info("Y accepted at %s cycles from X's completion EvCommit", reached)
    env.check(reached and reached[0] <= BEFORE_COMMIT and reached[-1] >= AFTER_COMMIT,
              f"the sweep reached {reached} cycles from X's completion EvCommit, not {BEFORE_COMMIT} to "
              f"{AFTER_COMMIT}")
    for cycle, slice_index, entry, line, others in watch.shared_pool:
        env.check(False, f"cycle {cycle}: slice {slice_index} pool entry {entry} names line {line:#x} "
                         f"and lines {[hex(other) for other in others]}")
    report(env, pool_findings)
    await env.finish()
