import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CYCLES = 400
OUTPUTS = ("launch_q", "gated_q", "count_q", "capture_q")
TIMEOUT_US = 100


class GateModel:
    """Registers of the testbench, one step per rising clock edge."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.en_q = 0
        self.state = dict.fromkeys(OUTPUTS, 0)

    def edge(self, en, test_en, din):
        state = dict(self.state)
        if self.en_q or test_en:
            state["gated_q"] = self.state["launch_q"]
            state["count_q"] = (self.state["count_q"] + 1) & 0xFF
        state["launch_q"] = din
        state["capture_q"] = self.state["gated_q"]
        self.en_q = en
        self.state = state


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def gated_registers(dut):
    """Random enables, scan enable and resets against the cycle model."""
    rng = random.Random(5)
    model = GateModel()
    trace = []
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.en.value = 0
    dut.test_en.value = 0
    dut.din.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    for cycle in range(CYCLES):
        reset = 20 < cycle % 150 < 23
        en = int(rng.random() < 0.4)
        test_en = int(rng.random() < 0.05)
        din = rng.getrandbits(8)
        dut.rst_n.value = int(not reset)
        dut.en.value = en
        dut.test_en.value = test_en
        dut.din.value = din
        if reset:
            model.reset()
        await FallingEdge(dut.clk)
        if not reset:
            model.edge(en, test_en, din)
        got = {name: int(getattr(dut, name).value) for name in OUTPUTS}
        trace.append(f"{cycle} " + " ".join(f"{got[name]:02x}" for name in OUTPUTS))
        assert got == model.state, f"cycle {cycle}: {got}, expected {model.state}"

    trace_file = os.environ.get("CLOCK_GATE_TRACE")
    if trace_file:
        with open(trace_file, "w") as handle:
            handle.write("\n".join(trace) + "\n")
