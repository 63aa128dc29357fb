import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from avp_env import SYNC_EDGES, AvpTest, as_int
from avp_model import config as C
from avp_model import fields as F
from avp_sources import cycle_after

TIMEOUT_US = 2000
APB_LIMIT = 400

# Resets between the packer read of a region and its first word, as (first cycle low after T0, cycles low)
LATE_RESETS = ((176, 1), (176, 2), (177, 1))


class LookbackTest(AvpTest):
    async def pulse_reset(self, cycles):
        """Assert rst_n at the next rising edge and release it in the middle of the cycle after the given cycles."""
        clk = self.dut.clk
        await RisingEdge(clk)
        await Timer(1, unit="ps")
        self.dut.rst_n.value = 0
        await ClockCycles(clk, cycles)
        await FallingEdge(clk)
        await Timer(1, unit="ps")
        self.dut.rst_n.value = 1
        await ClockCycles(clk, SYNC_EDGES + 1)

    async def region_after_reset(self):
        done = len(self.scoreboard.results)
        await self.send_sync()
        await self.send_region([F.pack(40 + k, 0, 0, 0, 0) for k in range(12)], shuffle=False)
        await self.wait_regions(done + 1)
        await self.drain()


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class ResetBeforeFirstWord(LookbackTest):
    """A short reset between the packer read of a region and its first output word."""

    seed = 701

    async def body(self):
        board = self.scoreboard
        for offset, cycles in LATE_RESETS:
            done = len(board.results)
            await self.send_region([F.pack(10 + k, 0, 0, 0, 0) for k in range(12)], shuffle=False)
            await self.wait_regions(done + 1)
            t0 = board.results[-1].t0
            await cycle_after(self, t0 + offset - 1)
            self.logger.info(f"rst_n low from T0 + {offset} for {cycles} cycles, T0 {t0}")
            frames = board.frames_checked
            await self.pulse_reset(cycles)
            if board.frames_checked != frames:
                board.error(f"a frame of the region at T0 {t0} left the ports although reset came before it")

            # the next region must come out whole
            await self.region_after_reset()


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class ResetDuringRegisterRead(LookbackTest):
    """A register read whose master holds PSEL through a short reset in its setup or access cycle."""

    seed = 702

    async def held_read(self, address, access_first, cycles):
        dut, board = self.dut, self.scoreboard
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = 0
        dut.apb_pstrb.value = 0xF
        dut.apb_pprot.value = 0
        if access_first:
            await RisingEdge(dut.clk)
            dut.apb_penable.value = 1
        await Timer(1, unit="ps")
        dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            dut.apb_penable.value = 1
        await FallingEdge(dut.clk)
        await Timer(1, unit="ps")
        dut.rst_n.value = 1

        # the master waits for PREADY like any other
        for _ in range(APB_LIMIT):
            await FallingEdge(dut.clk)
            await Timer(1, unit="ps")
            if as_int(dut.apb_pready) == 1:
                value = as_int(dut.apb_prdata)
                break
        else:
            board.error(f"read of {address:#06x} held through reset did not complete")
            raise AssertionError("read held through reset did not complete")
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        return value

    async def body(self):
        board = self.scoreboard
        for access_first in (False, True):
            for cycles in (1, 2):
                done = len(board.results)
                await self.send_region([F.pack(10 + k, 0, 0, 0, 0) for k in range(12)], shuffle=False)
                await self.wait_regions(done + 1)
                value = await self.held_read(C.ID, access_first, cycles)
                phase = "access" if access_first else "setup"
                self.logger.info(f"ID read held through a {cycles}-cycle reset in its {phase} cycle: {value:#x}")
                if value != C.ID_VALUE:
                    board.error(f"ID read held through reset in its {phase} cycle returned {value:#x}, "
                                f"expected {C.ID_VALUE:#x}")
                await self.region_after_reset()
        await self.registers.read_checked(C.CNT0 + 4 * C.CNT_REGIONS)
