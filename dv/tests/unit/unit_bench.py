import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CLOCK_NS = 10


def drive_inputs(dut, values):
    for name, value in values.items():
        getattr(dut, name).value = value


def zero_inputs(dut, names):
    for name in names:
        getattr(dut, name).value = 0


def report_errors(dut, errors, what, shown=10):
    for line in errors[:shown]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} {what}"


async def reset_at_falling_edge(dut, test_en):
    """Start the clock, hold rst_n low for three cycles and wait one more."""
    Clock(dut.clk, CLOCK_NS, unit="ns").start()
    dut.rst_n.value = 0
    test_en.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def enter_reset(dut, inputs, start_clock=True):
    """Drive the inputs and pull rst_n low, leaving the release to the caller."""
    if not start_clock:
        await RisingEdge(dut.clk)
    drive_inputs(dut, inputs)

    # A real falling edge, so the asynchronous reset acts before the first clock
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    if start_clock:
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
