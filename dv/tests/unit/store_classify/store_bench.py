import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from classify_ref import DATA_W

IDX_W = 8


def drive_store_writes(dut, store):
    """Drive the store write port from (bank, [(lane, address, word), ...]), or idle it for None."""
    enable = addresses = data = 0
    bank = 0
    if store is not None:
        bank, writes = store
        for lane, address, word in writes:
            enable |= 1 << lane
            addresses |= address << (IDX_W * lane)
            data |= word << (DATA_W * lane)
    dut.rx_st_we.value = enable
    dut.rx_st_addr.value = addresses
    dut.rx_st_data.value = data
    dut.rx_st_bank.value = bank


async def run_cycles(bench, inputs):
    """Reset with the inputs at zero, then check and drive the bench at every falling edge."""
    dut = bench.dut
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    for name in inputs:
        getattr(dut, name).value = 0
    bench.drive(-1)
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for cycle in range(bench.last_cycle):
        await FallingEdge(dut.clk)
        bench.check(cycle)
        bench.drive(cycle)
