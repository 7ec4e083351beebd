"""Races from the Ordering section of the specification"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import MODIFIED, CoreOp, DataResp, Env, Rsp, SnpOp, line_in  # noqa: E402

RS = CoreOp.READ_SHARED
RU = CoreOp.READ_UNIQUE
CU = CoreOp.CLEAN_UNIQUE
WB = CoreOp.WRITE_BACK
EV = CoreOp.EVICT


async def start(dut, seed, name):
    env = Env(dut, seed=seed, name=name)
    env.directed()
    await env.bring_up()
    return env


@cocotb.test()
async def two_cores_one_line(dut):
    """Two cores request one line together, in every pairing of ReadShared and ReadUnique."""
    env = await start(dut, 21, "two_cores")
    pairs = [(RS, RS), (RS, RU), (RU, RS), (RU, RU)]
    for number, (first_op, second_op) in enumerate(pairs):
        line = line_in(number % 2, 100 + number, 0)
        env.prefill([line])
        env.log.info("core 1 sends %s and core 6 sends %s to line %#x", first_op.name, second_op.name, line)
        first = env.request(1, first_op, line, delay=1)
        second = env.request(6, second_op, line, delay=2)
        await env.wait([first, second])
        env.check(first.accepted < second.accepted, "the requests did not arrive in the order sent")
        env.check(first.answered <= second.answered,
                  f"the second request was answered first ({first.answered} > {second.answered})")
        if second_op == RU:
            env.check(not env.cores[1].holds(line), "the first core kept the line after a later ReadUnique")
    await env.finish()


@cocotb.test()
async def snoop_before_write_back(dut):
    """A ReadUnique admitted before a WriteBack of the line: the owner answers with AckData."""
    env = await start(dut, 22, "snoop_then_wb")
    line = line_in(0, 300, 0)
    env.prefill([line])
    await env.run(2, RU, line)
    env.check(env.cores[2].state(line) == MODIFIED, "the writer does not hold the line modified")
    written = env.golden.value(line)
    reader = env.request(5, RU, line, delay=1)
    writeback = env.request(2, WB, line, delay=6)
    await env.wait([reader, writeback])
    env.check(reader.accepted < writeback.accepted, "the ReadUnique did not arrive first")
    env.check(reader.data == written, "the reader did not get the modified data")
    snoops = env.snoops(line)
    env.check([(msg.opcode, msg.targets) for msg in snoops] == [(SnpOp.INVALIDATE, [2])],
              f"snoops {snoops}, expected one SnpInvalidate of core 2")
    env.check(writeback.rsps == [Rsp.PULL, Rsp.WB_COMP], f"WriteBack responses {writeback.rsps}")
    await env.finish()


@cocotb.test()
async def write_back_before_read(dut):
    """A WriteBack admitted before a ReadShared: the data is written first and nobody is snooped."""
    env = await start(dut, 23, "wb_then_read")
    line = line_in(1, 301, 0)
    env.prefill([line])
    await env.run(3, RU, line)
    writeback = env.request(3, WB, line, delay=1)
    reader = env.request(4, RS, line, delay=3)
    await env.wait([reader, writeback])
    env.check(writeback.accepted < reader.accepted, "the WriteBack did not arrive first")
    env.check(reader.resp == DataResp.EXCLUSIVE, f"reader got {reader.resp}, DataExclusive expected")
    env.check(env.snoops(line) == [], f"snoops {env.snoops(line)} where the directory was none")
    await env.finish()


@cocotb.test()
async def snoop_before_evict(dut):
    """A ReadShared admitted before an Evict of the owner's clean line."""
    env = await start(dut, 24, "snoop_then_evict")
    line = line_in(0, 302, 0)
    env.prefill([line])
    await env.run(0, RS, line)
    reader = env.request(7, RS, line, delay=1)
    evict = env.request(0, EV, line, delay=6)
    await env.wait([reader, evict])
    env.check(reader.resp == DataResp.SHARED, f"reader got {reader.resp}, DataShared expected after SnpShared")
    env.check(evict.rsps == [Rsp.WB_COMP], f"Evict responses {evict.rsps}")
    await env.finish()


@cocotb.test()
async def two_upgrades(dut):
    """Two sharers send CleanUnique together: the second is invalidated and gets DataUnique."""
    env = await start(dut, 25, "two_upgrades")
    line = line_in(1, 303, 0)
    env.prefill([line])
    await env.run(0, RS, line)
    await env.run(4, RS, line)
    first = env.request(0, CU, line, delay=1)
    second = env.request(4, CU, line, delay=2)
    await env.wait([first, second])
    env.check(second.resp == DataResp.UNIQUE, f"second upgrade answered {second.resp} {second.rsps}, DataUnique expected")
    env.check(not env.cores[0].holds(line), "the first upgrader kept the line after the second's upgrade")
    await env.finish()


@cocotb.test()
async def read_behind_victim_write(dut):
    """A read of a dirty line just evicted from the slice waits for its write or takes its data."""
    env = await start(dut, 26, "victim_read")
    set_index = 304
    victim = line_in(0, set_index, 0)
    others = [line_in(0, set_index, number) for number in range(1, 12)]
    env.prefill([victim, *others])
    for memory in env.memories:
        memory.b_delay = (200, 300)
    await env.run(1, RU, victim)
    await env.run(1, WB, victim)
    env.log.info("filling set %d so the dirty line %#x is replaced", set_index, victim)
    number = 0
    while env.model.model.dir_state(victim).present:
        env.check(number < len(others), "eleven new lines in an eight-way set did not replace the dirty line")
        env.raise_errors()
        await env.run(2 + number % 6, RS, others[number])
        number += 1
    env.log.info("line %#x replaced after %d new lines; reading it back at once", victim, number)
    reader = await env.run(0, RS, victim)
    env.check(reader.data == env.golden.value(victim), "the re-read of the replaced dirty line returned stale data")
    await env.finish()
