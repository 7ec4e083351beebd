"""Error reports of several units in the same cycle: event port, error log and dropped count"""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import Ack, CoreOp, DataResp, Env, Err, line_in  # noqa: E402

RS = CoreOp.READ_SHARED
CODES = (Err.BAD_OPCODE, Err.BAD_ACK, Err.BAD_WRITE_DATA)
SLICE = 0
QUEUE_DEPTH = 8  # interface specification, section Errors


def raw_request_at(env, core, line, opcode, due):
    """Send a request with an unknown opcode, presented from a given cycle on."""
    txn = env.send_raw_request(core, line, opcode)
    port = env.ports[SLICE]
    entry = next(item for item in port.requests if item[2] is txn)
    port.requests.remove(entry)
    port.requests.append((due, entry[1], txn, entry[3]))
    return txn


def seen(env, code):
    return sum(1 for event in env.ports[SLICE].error_events if event.err == code)


async def read_log(env):
    regs = env.regs
    count = await regs.read(regs.addr("KLS_SLICE_ERR_COUNT", SLICE))
    dropped = await regs.read(regs.addr("KLS_SLICE_ERR_DROPPED", SLICE))
    return count & regs.addr("KLS_SLICE_ERR_COUNT_MASK"), dropped & regs.addr("KLS_SLICE_ERR_DROPPED_MASK")


async def quiet(env, cycles=60, limit=2000):
    """Wait until the slice has reported no error for a number of cycles."""
    port = env.ports[SLICE]
    last, still = len(port.error_events), 0
    for _ in range(limit):
        await env.cycles(1)
        if len(port.error_events) == last:
            still += 1
            if still >= cycles:
                return
        else:
            last, still = len(port.error_events), 0
    env.check(False, f"error reports still arrive after {limit} cycles")


@cocotb.test()
async def same_cycle_reports(dut):
    """A bad opcode, a bad ack and bad write data at every offset within two cycles of each other.

    The three come from the ingress, the directory and the trackers. At some offsets their reports
    meet in one cycle. Every report must reach the event port and the error log, and none may be
    dropped, because three reports fit the queue.
    """
    env = Env(dut, seed=91, name="same_cycle_errors")
    env.directed()
    await env.bring_up()
    line = line_in(SLICE, 930, 0)
    env.prefill([line])
    count_before, dropped_before = await read_log(env)
    env.log.info("before: SLICE_ERR_COUNT %d, SLICE_ERR_DROPPED %d", count_before, dropped_before)

    rounds = 0
    for ack_shift in range(-2, 3):
        for wdata_shift in range(-2, 3):
            before = {code: seen(env, code) for code in CODES}
            base = env.cycle + 4
            txn = raw_request_at(env, 1, line, 6, base)
            port = env.ports[SLICE]
            port.send_ack(2, 9, Ack.COMP_ACK, 0, 0, base + ack_shift - env.cycle, line)
            port.send_write_data(3, 21, 0x5A5A, 0, base + wdata_shift - env.cycle)
            await env.until(lambda: all(seen(env, code) > before[code] for code in CODES), 200,
                            f"three error reports with ack shift {ack_shift} and write-data shift {wdata_shift}")
            env.check(txn.accepted is not None, "request with an unknown opcode not accepted")
            env.release_raw(txn)
            rounds += 1
    await quiet(env)

    for code in CODES:
        env.check(seen(env, code) == rounds, f"{code.name} reported {seen(env, code)} times, {rounds} sent")
    count, dropped = await read_log(env)
    env.log.info("after %d rounds: SLICE_ERR_COUNT %d, SLICE_ERR_DROPPED %d", rounds, count, dropped)
    env.check(count - count_before == 3 * rounds, f"SLICE_ERR_COUNT grew by {count - count_before}, "
              f"{3 * rounds} errors were reported")
    env.check(dropped == dropped_before, f"SLICE_ERR_DROPPED grew by {dropped - dropped_before} "
              "with three reports at a time")
    txn = await env.run(1, RS, line)
    env.check(txn.resp == DataResp.EXCLUSIVE, f"read after the errors answered {txn.resp}")
    await env.finish()


@cocotb.test()
async def overflow_counted(dut):
    """Three units report in every cycle for a while, so the queue fills.

    Every report is either sent on the event port and logged, or counted in SLICE_ERR_DROPPED.
    The register gives the total only, so the test checks the total against the reports that the
    reference model expects, and then lets the model expect those that arrived.
    """
    env = Env(dut, seed=92, name="error_overflow")
    env.directed()
    await env.bring_up()
    line = line_in(SLICE, 931, 0)
    env.prefill([line])
    model = env.model.model
    expected_before = {code: model.expected_errors[code] for code in CODES}
    seen_before = {code: seen(env, code) for code in CODES}
    count_before, dropped_before = await read_log(env)

    # Offer a bad opcode, a bad ack and bad write data in every cycle
    cycles = 24
    base = env.cycle + 4
    port = env.ports[SLICE]
    txns = []
    for step in range(cycles):
        txns.append(raw_request_at(env, step % 4, line, 5 + step % 3, base + step))
        port.send_ack(2, 7 + step % 5, Ack.NO_DATA, 0, 0, base + step - env.cycle, line)
        port.send_write_data(3, 20 + step % 5, step, 0, base + step - env.cycle)
    await env.until(lambda: all(txn.accepted is not None for txn in txns), 400, "acceptance of every request")
    await quiet(env)
    for txn in txns:
        env.release_raw(txn)

    offered = sum(model.expected_errors[code] - expected_before[code] for code in CODES)
    arrived = {code: seen(env, code) - seen_before[code] for code in CODES}
    count, dropped = await read_log(env)
    env.log.info("%d reports offered, %s arrived, SLICE_ERR_COUNT %d, SLICE_ERR_DROPPED %d", offered,
                 {code.name: number for code, number in arrived.items()}, count - count_before,
                 dropped - dropped_before)
    env.check(offered >= 2 * cycles, f"only {offered} reports offered in {cycles} cycles")
    env.check(sum(arrived.values()) + dropped - dropped_before == offered,
              f"{sum(arrived.values())} reports arrived and {dropped - dropped_before} were counted as dropped, "
              f"{offered} were offered")
    env.check(count - count_before == sum(arrived.values()),
              f"SLICE_ERR_COUNT grew by {count - count_before}, {sum(arrived.values())} reports arrived")
    env.check(dropped > dropped_before, f"no report dropped, although {offered} came in {cycles} cycles to a "
              f"queue of {QUEUE_DEPTH} that sends one per cycle")
    for code in CODES:
        env.check(arrived[code] <= model.expected_errors[code] - expected_before[code],
                  f"more {code.name} reports than causes")
        model.expected_errors[code] = expected_before[code] + arrived[code]

    # Clearing the log clears the dropped count
    regs = env.regs
    await regs.write(regs.addr("KLS_SLICE_ERR", SLICE), regs.addr("KLS_SLICE_ERR_VALID"))
    count, dropped = await read_log(env)
    env.check(count == 0 and dropped == 0, f"after clearing the log: SLICE_ERR_COUNT {count}, "
              f"SLICE_ERR_DROPPED {dropped}")
    txn = await env.run(1, RS, line)
    env.check(txn.resp == DataResp.EXCLUSIVE, f"read after the errors answered {txn.resp}")
    await env.finish()
