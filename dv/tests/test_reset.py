"""Reset at the ports"""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import Edge, ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from env import PARTITIONS, SLICES, CoreOp, DataResp, Env, Traffic, line_in, slice_of  # noqa: E402
from env.port import value  # noqa: E402

RS = CoreOp.READ_SHARED


def pool(sets, lines_per_set):
    return [line_in(slice_index, set_index, number)
            for slice_index in (0, 1) for set_index in sets for number in range(lines_per_set)]


async def reset_rounds(env, write_back):
    await env.bring_up()
    lines = pool((50, 51), 10)
    env.prefill(lines)
    for round_index in range(3):
        env.traffic = Traffic(lines, activity=0.3, write_back=write_back)
        await env.cycles(2500 + 700 * round_index)
        env.log.info("round %d: %d requests open when reset is asserted", round_index,
                     sum(len(core.txns) for core in env.cores))
        env.traffic = None
        await env.reset(cycles=5 + round_index, offset_ns=0.5 + round_index)
        await env.wait_init()
        await env.regs.enable()
        await env.until(lambda: all(port.first_open_cycle is not None for port in env.ports), 200,
                        "request ports opening after enable")
    env.traffic = Traffic(lines, activity=0.3, write_back=write_back)
    await env.cycles(3000)
    await env.finish()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Random traffic, reset in the middle of it three times, then traffic again on the same lines."""
    env = Env(dut, seed=41, name="reset_traffic")
    await reset_rounds(env, write_back=True)


@cocotb.test()
async def reset_mid_traffic_no_write_back(dut):
    """The same, with modified lines leaving the cores only through snoops.

    It reaches the resets where a WriteBack fault stops reset_mid_traffic first.
    """
    env = Env(dut, seed=46, name="reset_traffic_no_wb")
    await reset_rounds(env, write_back=False)


@cocotb.test()
async def reset_during_initialization(dut):
    """Reset asserted in the middle of the initialization sweep, then a normal bring-up."""
    env = Env(dut, seed=42, name="reset_init")
    await env.start()
    await env.cycles(500)
    env.check(not any(port.init_done for port in env.ports), "EvInitDone after 500 cycles, the sweep takes 1024")
    await env.reset(cycles=3)
    await env.wait_init()
    await env.regs.enable()
    await env.until(lambda: all(port.first_open_cycle is not None for port in env.ports), 200, "ports opening")
    line = line_in(1, 7, 0)
    env.prefill([line])
    txn = await env.run(2, RS, line)
    env.check(txn.resp == DataResp.EXCLUSIVE, f"{txn}: DataExclusive expected")
    await env.finish()


async def held_requests_open(env, lines):
    """Hold requests of every partition valid until the ports open; check they go in the first open cycle."""
    for port in env.ports:
        port.prefer_ready = 0.0
    env.prefill(lines)
    txns = [env.request(part, RS, line, part=part, delay=1)
            for part, line in zip(list(range(PARTITIONS)) * 2, lines)]
    await env.wait_init()
    env.check(all(txn.accepted is None for txn in txns), "a request was accepted before the enable bit was set")
    await env.cycles(30)
    env.check(all(txn.accepted is None for txn in txns), "a request was accepted before the enable bit was set")
    await env.regs.enable()
    await env.until(lambda: all(port.first_open_cycle is not None for port in env.ports), 200, "ports opening")
    for port in env.ports:
        mine = [txn for txn in txns if slice_of(txn.line) == port.index and txn.accepted is not None]
        head = min((txn.accepted for txn in mine), default=None)
        env.log.info("slice %d opened at cycle %d, first request accepted at %s", port.index,
                     port.first_open_cycle, head)
        env.check(head == port.first_open_cycle,
                  f"slice {port.index}: the held request was not accepted in the first open cycle "
                  f"({head} vs {port.first_open_cycle})")
    await env.wait(txns)
    for port in env.ports:
        port.prefer_ready = 0.7


@cocotb.test()
async def access_in_first_open_cycle(dut):
    """Requests held valid through initialization are accepted in the first cycle the ports open.

    The check runs after the reset at start and again after a reset in the middle of traffic.
    """
    env = Env(dut, seed=43, name="first_cycle")
    await env.start()
    await held_requests_open(env, [line_in(slice_index, 60 + part, 0)
                                   for slice_index in (0, 1) for part in range(PARTITIONS)])
    lines = pool((52,), 8)
    env.prefill(lines)
    env.traffic = Traffic(lines, activity=0.3, write_back=False)
    await env.cycles(1500)
    env.traffic = None
    env.log.info("reset in the middle of traffic, then held requests again")
    await env.reset(cycles=4, offset_ns=2.5)
    await held_requests_open(env, [line_in(slice_index, 70 + part, 0)
                                   for slice_index in (0, 1) for part in range(PARTITIONS)])
    await env.finish()


# Valid and ready outputs of a slice, and the ready that answers each valid input
SLICE_OUTPUTS = ("core_req_ready", "core_wdata_ready", "core_rsp_valid", "core_data_valid", "snp_valid",
                 "io_req_ready", "io_wdata_ready", "io_rsp_valid", "axi_awvalid", "axi_wvalid", "axi_bready",
                 "axi_arvalid", "axi_rready", "event_valid")
INPUT_HANDSHAKES = {"core_req_valid": "core_req_ready", "core_wdata_valid": "core_wdata_ready",
                    "io_req_valid": "io_req_ready", "io_wdata_valid": "io_wdata_ready",
                    "axi_rvalid": "axi_rready", "axi_bvalid": "axi_bready"}
OUTPUT_READIES = ("core_rsp_ready", "core_data_ready", "snp_ready", "io_rsp_ready")


class ResetWatch:
    """Samples every valid and ready output of every slice on both clock edges while rst_n is low."""

    def __init__(self, env):
        self.env = env
        self.samples = 0
        self.findings = {}
        self.accepted = {}
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await Edge(dut.clk)
            await ReadOnly()
            if value(dut.rst_n) != 0:
                continue
            self.samples += 1
            rising = value(dut.clk) == 1
            for index in range(SLICES):
                for name in SLICE_OUTPUTS:
                    level = value(getattr(dut, f"s{index}_{name}"))
                    if level != 0:
                        self._note(self.findings, f"s{index}_{name}", level)
                    # Judge a transfer at the falling edge, where the inputs hold their offered values
                    if rising:
                        continue
                    inputs = [valid for valid, ready in INPUT_HANDSHAKES.items() if ready == name]
                    for valid in inputs:
                        if value(getattr(dut, f"s{index}_{valid}")) == 1 and level:
                            self._note(self.accepted, f"s{index}_{valid}", level)
            for name in ("irq", "apb_pready"):
                level = value(getattr(dut, name))
                if level != 0:
                    self._note(self.findings, name, level)

    def _note(self, table, name, level):
        first = table.setdefault(name, [self.env.cycle, 0, level])
        first[1] += 1

    def report(self, what):
        """Fail on every output seen high and every transfer taken while reset was asserted."""
        env = self.env
        env.log.info("%s: %d samples with reset asserted, %d outputs seen high, %d inputs taken", what,
                     self.samples, len(self.findings), len(self.accepted))
        env.check(self.samples > 0, f"{what}: no sample was taken with reset asserted")
        for name, (cycle, count, level) in sorted(self.findings.items()):
            env.check(False, f"{what}: {name} is {level} while reset is asserted (first at cycle {cycle}, "
                             f"{count} samples)")
        for name, (cycle, count, level) in sorted(self.accepted.items()):
            env.check(False, f"{what}: a transfer on {name} was accepted while reset is asserted (first at cycle "
                             f"{cycle}, {count} cycles)")
        self.findings.clear()
        self.accepted.clear()
        self.samples = 0


async def offer_inputs(env, cycles):
    """Offer a transfer on every handshaked input channel of the slices for a number of cycles in reset.

    The valid inputs and the ready inputs of the core response, data, snoop and
    I/O response channels are driven high in the middle of each cycle, after the
    testbench has driven its idle values, and cleared again before reset is
    released. The AXI AW, W and AR ready inputs stay with the memory model.
    """
    dut = env.dut
    line = line_in(0, 90, 0)
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await Timer(1500, unit="ps")
        for index in range(SLICES):
            for name in (*INPUT_HANDSHAKES, *OUTPUT_READIES):
                getattr(dut, f"s{index}_{name}").value = 1
            getattr(dut, f"s{index}_core_req_addr").value = line << 7
            getattr(dut, f"s{index}_io_req_addr").value = line << 7
            getattr(dut, f"s{index}_axi_rlast").value = 1
    await RisingEdge(dut.clk)
    await Timer(1500, unit="ps")
    for index in range(SLICES):
        for name in (*INPUT_HANDSHAKES, *OUTPUT_READIES):
            getattr(dut, f"s{index}_{name}").value = 0
        for name in ("core_req_addr", "io_req_addr", "axi_rlast"):
            getattr(dut, f"s{index}_{name}").value = 0


@cocotb.test()
async def reset_outputs_low(dut):
    """Every valid and ready output stays low and no input is taken while reset is asserted.

    Reset is asserted from power-up and then twice in the middle of traffic,
    with memory reads in flight. In each reset a transfer is offered on every
    handshaked input channel for all but the last two cycles.
    """
    env = Env(dut, seed=44, name="reset_outputs")
    watch = ResetWatch(env)

    # Assert reset from power-up
    offered = cocotb.start_soon(offer_inputs(env, 14))
    await env.start(reset_cycles=16)
    await offered
    watch.report("reset from power-up")
    await env.wait_init()
    await env.regs.enable()
    await env.until(lambda: all(port.first_open_cycle is not None for port in env.ports), 200,
                    "request ports opening after enable")

    # Assert reset twice in the middle of traffic, with memory reads in flight
    lines = pool(range(53, 57), 12)
    env.prefill(lines)

    def reads_in_flight():
        return sum(len(queue) for memory in env.memories for queue in memory.ar_cycles.values())

    for round_index in range(2):
        env.traffic = Traffic(lines, activity=0.4, write_back=True)
        await env.cycles(1500 + 400 * round_index)
        await env.until(lambda: reads_in_flight() > 0, 1000, "a memory read in flight")
        writes = sum(len(memory.write_if.pending) for memory in env.memories)
        env.log.info("round %d: reset with %d memory reads and %d B responses outstanding", round_index,
                     reads_in_flight(), writes)
        env.traffic = None
        offered = cocotb.start_soon(offer_inputs(env, 8))
        await env.reset(cycles=10, offset_ns=0.5 + round_index)
        await offered
        watch.report(f"reset in traffic, round {round_index}")
        await env.wait_init()
        await env.regs.enable()
        await env.until(lambda: all(port.first_open_cycle is not None for port in env.ports), 200,
                        "request ports opening after enable")
    env.traffic = Traffic(lines, activity=0.3)
    await env.cycles(1500)
    await env.finish()
