"""Random traffic from every core"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import Env, Traffic, line_in  # noqa: E402


def pool(sets, lines_per_set):
    """Lines of both slices in the given sets, numbered by tag."""
    return [line_in(slice_index, set_index, number)
            for slice_index in (0, 1) for set_index in sets for number in range(lines_per_set)]


async def run_random(env, lines, cycles, traffic, backpressure=None):
    await env.bring_up()
    env.prefill(lines)
    if backpressure is not None:
        for port in env.ports:
            port.ready_probability = {"rsp": backpressure, "data": backpressure, "snp": backpressure}
        for memory in env.memories:
            memory.set_backpressure(backpressure)
    env.log.info("random traffic on %d lines for %d cycles", len(lines), cycles)
    env.traffic = traffic
    for step in range(10):
        await env.cycles(cycles // 10)
        env.log.info("%d%%: %d requests completed", (step + 1) * 10, sum(core.completed for core in env.cores))
    await env.finish()


@cocotb.test()
async def random_all_cores(dut):
    """Every core reads, upgrades, writes and evicts at random, without backpressure."""
    env = Env(dut, seed=101, name="random")
    lines = pool((3, 200, 1023), 6)
    await run_random(env, lines, 20000, Traffic(lines, activity=0.2))


@cocotb.test()
async def random_backpressure(dut):
    """Random traffic with every outbound channel and the memory throttled."""
    env = Env(dut, seed=102, name="random_bp")
    lines = pool((9, 500), 6)
    await run_random(env, lines, 20000, Traffic(lines, activity=0.2), backpressure=0.5)


@cocotb.test()
async def random_hot_lines(dut):
    """Eight cores fight over four lines, with long and uneven ring delays."""
    env = Env(dut, seed=103, name="random_hot")
    env.delays = {"request": (1, 20), "ack": (1, 30), "data": (1, 30), "rsp": (1, 30), "snoop": (1, 30)}
    lines = pool((17,), 2)
    await run_random(env, lines, 20000, Traffic(lines, activity=0.3, unique=0.5, upgrade=0.2))


@cocotb.test()
async def random_set_conflicts(dut):
    """Sixteen lines per set against eight ways, so victims are chosen all the time."""
    env = Env(dut, seed=104, name="random_sets")
    lines = pool((40, 41), 16)
    await run_random(env, lines, 30000, Traffic(lines, activity=0.3))


@cocotb.test()
async def random_no_write_back(dut):
    """Random traffic in which modified lines leave a core only through snoops.

    Every other random test also sends WriteBacks; this one keeps running where
    a WriteBack fault would stop them, to reach the rest of the protocol.
    """
    env = Env(dut, seed=105, name="random_no_wb")
    lines = pool((3, 200, 1023), 8)
    await run_random(env, lines, 20000, Traffic(lines, activity=0.25, write_back=False))


@cocotb.test()
async def random_no_write_back_conflicts(dut):
    """Random traffic without WriteBacks on twelve lines per set, so victims are chosen all the time."""
    env = Env(dut, seed=106, name="random_no_wb_sets")
    lines = pool((60, 61), 12)
    await run_random(env, lines, 20000, Traffic(lines, activity=0.25, write_back=False))
