"""ECC errors in the data buffer on each reader"""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import CoreOp, Env, Err, line_in  # noqa: E402
from env.build import LINE_SHIFT  # noqa: E402
from env.inject import buffer_slots, flip_buffer  # noqa: E402
from env.port import value  # noqa: E402
from env.streams import make_dirty  # noqa: E402

RS = CoreOp.READ_SHARED
EV = CoreOp.EVICT
TRACKERS = 48
ONE_WAY = 5


def buffer_codes():
    """Error codes of a corrected and an uncorrectable word in the data buffer."""
    corrected = getattr(Err, "BUF_CORRECTED", None)
    poisoned = getattr(Err, "BUF_POISONED", None)
    if corrected is None or poisoned is None:
        raise AssertionError("the error codes of the data buffer (BUF_CORRECTED, BUF_POISONED) are not in "
                             "dv/env/build.py")
    return corrected, poisoned


async def start(dut, seed, name, io=False, one_way=False):
    env = Env(dut, seed=seed, name=name)
    env.directed()
    if io:
        env.io.enable()

    async def configure():
        await env.regs.open_configuration()
        if one_way:
            await env.regs.set_partition(0, way_mask=1 << ONE_WAY)

    await env.bring_up(configure)
    if io:
        await env.io.wait_open()
    return env


def quiet(env):
    return (not any(core.txns for core in env.cores) and not env.ring and not env.io.busy()
            and all(port.idle() and not port.by_tracker for port in env.ports))


async def settle(env):
    await env.until(lambda: quiet(env), 5000, "every request and ack reaching the slices")
    await env.until(lambda: not any(state.writes for state in env.model.model.slices), 5000,
                    "a B response to every memory write")
    await env.cycles(10)


async def flip_later(env, slices, beat, word, bits):
    """Flip one word in each of some slots of slice 0 at the next falling edge."""
    await FallingEdge(env.dut.clk)
    for slot in slices:
        flip_buffer(env.dut, 0, slot, beat, word, bits)
    env.log.info("flipped %d bit(s) of word %d, beat %d, in buffer slots %s at cycle %d", bits, word, beat,
                 list(slices), env.cycle)


async def check_log(env, code, label):
    """The slice's error log holds a valid report with the code."""
    regs = env.regs
    word = await regs.read(regs.addr("KLS_SLICE_ERR", 0))
    logged = (word & regs.addr("KLS_SLICE_ERR_CODE_MASK")) >> regs.addr("KLS_SLICE_ERR_CODE_SHIFT")
    env.log.info("%s: SLICE_ERR reads %#010x, code %d", label, word, logged)
    env.check(bool(word & regs.addr("KLS_SLICE_ERR_VALID")) and logged == code,
              f"{label}: SLICE_ERR holds code {logged}, {int(code)} expected")


def expect(env, line, beat, bits, reports):
    """Tell the model and the golden values what the flip does to the line."""
    corrected, poisoned = buffer_codes()
    code = corrected if bits == 1 else poisoned
    env.model.model.expect_error(code, reports)
    if bits == 2:
        env.model.model.golden.poison(line, 1 << beat)
        env.expected_poison[line] = env.expected_poison.get(line, 0) | 1 << beat
    return code


async def miss_line_error(dut, bits, seed):
    """A word of a memory line flipped in its tracker's slot before the fill pass and the core data read."""
    env = await start(dut, seed, f"buffer_miss_{bits}")
    beat, word = 0, 1
    line = line_in(0, 321, 0)
    env.prefill([line])
    code = expect(env, line, beat, bits, 2)
    state = {"arid": None, "flipped": False}

    def watch():
        port = env.ports[0]
        h, axi = port.h, port.axi
        if value(h["axi_arvalid"]) == 1 and value(h["axi_arready"]) == 1 and \
                value(axi["araddr"]) >> LINE_SHIFT == line:
            state["arid"] = value(axi["arid"])
            state["beats"] = 0
        if state["arid"] is not None and value(h["axi_rvalid"]) == 1 and value(h["axi_rready"]) == 1 and \
                value(axi["rid"]) == state["arid"]:
            state["beats"] += 1

            # Beat 0 has reached its bank once beat 1 transfers, and the line is not complete yet
            if state["beats"] == 2 and not state["flipped"]:
                state["flipped"] = True
                cocotb.start_soon(flip_later(env, [state["arid"]], beat, word, bits))

    env.cycle_hooks.append(watch)
    txn = await env.run(1, RS, line)
    env.check(state["flipped"], "the memory read of the line was not seen, nothing was flipped")
    env.log.info("miss answered with poison %#x", txn.poison)
    env.check(txn.poison == (1 << beat if bits == 2 else 0), f"the miss returned poison {txn.poison:#x}")
    await env.until(lambda: env.errors_seen(code), 300, f"an error report with code {int(code)}")
    await env.run(1, EV, line)
    await settle(env)
    await check_log(env, code, "after the miss")

    # The fill wrote the line as read from the buffer
    hit = await env.run(2, RS, line)
    env.log.info("hit answered with poison %#x", hit.poison)
    env.check(hit.poison == (1 << beat if bits == 2 else 0), f"a hit after the fill returned poison {hit.poison:#x}")
    await env.finish()


async def write_data_error(dut, bits, seed):
    """A word of a victim line flipped in its writeback slot while the W reader is busy with two other lines.

    The W reader keeps up to two beats of each position, so two victims fill it
    behind a held W channel and the third victim's line waits in its slot.
    """
    env = await start(dut, seed, f"buffer_w_{bits}", one_way=True)
    beat, word = 2, 3
    victims = [line_in(0, 330 + number, 0) for number in range(3)]
    fills = [line_in(0, 330 + number, 1) for number in range(3)]
    env.prefill(victims + fills)
    await make_dirty(env, victims, [0])
    await settle(env)
    memory = env.memories[0]
    target = victims[-1]
    code = expect(env, target, beat, bits, 1)

    # Evict the victims one after another behind the held W channel
    memory.hold("w")
    for fill in fills:
        await env.run(1, RS, fill)
        await env.cycles(20)
    slots = buffer_slots(env.dut, 0)
    await flip_later(env, range(TRACKERS, slots), beat, word, bits)
    memory.hold("w", False)
    await settle(env)
    env.check(memory.write_lines >= len(victims), f"only {memory.write_lines} lines written")
    await env.until(lambda: env.errors_seen(code), 300, f"an error report with code {int(code)}")
    await check_log(env, code, "after the writes")
    stored = memory.stored_poison.get(target, 0)
    env.log.info("memory holds the third victim with poison %#x", stored)
    if bits == 1:
        env.check(env.memory_line(target) == env.golden.value(target) and stored == 0,
                  "the corrected victim did not reach memory unchanged")
    else:
        env.check(stored == 1 << beat, f"the third victim was written with WUSER {stored:#x}, {1 << beat:#x} expected")
    for line in victims[:-1]:
        env.check(env.memory_line(line) == env.golden.value(line) and not memory.stored_poison.get(line, 0),
                  f"victim {line:#x}, read before the flip, did not reach memory unchanged")
    await env.finish()


async def io_read_error(dut, bits, seed):
    """A word of a line flipped in an I/O read's slot while the I/O response is held by two other reads.

    The I/O reader keeps up to two beats of each position, so the first two
    reads fill it and the third read's line waits in its slot.
    """
    env = await start(dut, seed, f"buffer_io_{bits}", io=True)
    beat, word = 3, 0
    lines = [line_in(0, 340 + number, 0) for number in range(3)]
    env.prefill(lines)
    await env.wait([env.request(0, RS, line) for line in lines])
    for line in lines:
        await env.run(0, EV, line)
    await settle(env)
    corrected, poisoned = buffer_codes()
    code = corrected if bits == 1 else poisoned
    env.model.model.expect_error(code, 1)
    golden = env.model.model.golden
    data, _ = golden.current(lines[-1])
    if bits == 2:
        # Only this response carries the poisoned beat, the array copy stays good
        golden.poison(lines[-1], 1 << beat)
        env.expected_poison[lines[-1]] = 1 << beat

    # Hold the I/O response so that the third line waits in its slot
    env.io.rsp_ready = 0.0
    reads = [env.io.read(line, source=0) for line in lines]
    await env.cycles(60)
    await flip_later(env, range(TRACKERS), beat, word, bits)
    env.io.rsp_ready = 1.0
    await env.io.wait(reads, limit=2000)
    last = reads[-1]
    env.log.info("third I/O read: %s, poison %#x", last, last.poison)
    env.check(last.poison == (1 << beat if bits == 2 else 0), f"the third I/O read returned poison {last.poison:#x}")
    env.check(not any(read.poison for read in reads[:-1]), "an I/O read answered before the flip returned poison")
    await env.until(lambda: env.errors_seen(code), 300, f"an error report with code {int(code)}")
    await check_log(env, code, "after the I/O reads")
    if bits == 2:
        golden.store(lines[-1], data, 0)
        env.expected_poison.pop(lines[-1], None)
    again = await env.io.run_read(lines[-1], source=0)
    env.check(not again.poison, "a later I/O read of the line returned poison, the array copy was damaged")
    await env.finish()


@cocotb.test()
async def miss_line_single_bit(dut):
    """A single-bit error on a memory line in the buffer is corrected for the core and the fill."""
    await miss_line_error(dut, 1, 231)


@cocotb.test()
async def miss_line_double_bit(dut):
    """A double-bit error on a memory line in the buffer poisons that beat for the core and in the array."""
    await miss_line_error(dut, 2, 232)


@cocotb.test()
async def write_data_single_bit(dut):
    """A single-bit error on a victim line in the buffer is corrected on AXI W."""
    await write_data_error(dut, 1, 233)


@cocotb.test()
async def write_data_double_bit(dut):
    """A double-bit error on a victim line in the buffer goes to memory with WUSER set on that beat."""
    await write_data_error(dut, 2, 234)


@cocotb.test()
async def io_read_single_bit(dut):
    """A single-bit error on an I/O read line in the buffer is corrected in the response."""
    await io_read_error(dut, 1, 235)


@cocotb.test()
async def io_read_double_bit(dut):
    """A double-bit error on an I/O read line in the buffer poisons that beat of the response only."""
    await io_read_error(dut, 2, 236)
