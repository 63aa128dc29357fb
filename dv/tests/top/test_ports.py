import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiStreamFrame

from avp_env import SYNC_EDGES, AvpTest
from avp_model import config as C
from avp_model import fields as F
from avp_sources import lane_steps, play, wait_until
from workload import frame

TIMEOUT_US = 2000


def spread_evenly(test, number, words):
    split = [words[lane::F.LANES] for lane in range(F.LANES)]
    return [frame(number, part, upper=test.rng.getrandbits(56)) for part in split]


class PortTest(AvpTest):
    def full_regions(self, count):
        return [spread_evenly(self, self.number(), self.generator.region("full")["words"]) for _ in range(count)]

    def check_full_rate(self, first, count):
        """Every lane took one word a cycle, and T0 and latency follow the input buffer rule."""
        board = self.scoreboard
        results = board.results[first:first + count]
        if len(results) != count:
            board.error(f"{len(results)} of {count} full regions completed")
            return
        short = [lane for lane in range(F.LANES) if len(board.trailer_accepts[lane]) < count]
        if short:
            board.error(f"lanes {short} accepted fewer than {count} trailers")
            return
        t0 = [result.t0 for result in results]
        for position, result in enumerate(results):
            trailers = [board.trailer_accepts[lane][-count + position] for lane in range(F.LANES)]
            last = max(trailers)
            held = result.t0 - last
            expected = 0 if position == 0 else max(0, t0[position - 1] + F.INTERVAL - last)
            if held != expected:
                board.error(f"region {result.number}: T0 {result.t0} is {held} cycles after its last trailer "
                            f"was accepted, expected {expected}")
            self.logger.info(f"region {result.number}: last trailer accepted in {last}, T0 {result.t0}, "
                             f"latency from acceptance {F.LATENCY + held}")
        spacing = [b - a for a, b in zip(t0, t0[1:])]
        if any(step != F.INTERVAL for step in spacing):
            board.error(f"full regions on full-rate lanes ran at spacings {spacing}, expected {F.INTERVAL}")


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class FullRateLanes(PortTest):
    seed = 401

    async def body(self):
        await self.registers.load_default_mode()
        self.bench.source_steady()

        # one region alone, every lane streaming 26 words without a gap
        first = len(self.scoreboard.results)
        await play(self, self.full_regions(1))
        await self.drain()
        board = self.scoreboard
        for lane in range(F.LANES):
            header = board.header_accepts[lane][-1][0]
            trailer = board.trailer_accepts[lane][-1]
            if trailer - header != 25:
                board.error(f"s{lane}: 26 words took {trailer - header + 1} cycles, expected one a cycle")
        self.check_full_rate(first, 1)

        # back to back, the trailers wait in the buffers for the 36-cycle rule
        first = len(board.results)
        await play(self, self.full_regions(6))
        await self.drain()
        self.check_full_rate(first, 6)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class OutputThrottling(PortTest):
    seed = 402

    async def body(self):
        await self.registers.load_default_mode()
        self.bench.source_gaps(0.05, self.seed)
        for share in (0.1, 0.3, 0.6):
            self.bench.sink_backpressure(share, self.seed + int(share * 10))
            steps = lane_steps(self, self.next_number, 12, occupancy="typical")
            self.next_number = (self.next_number + 12) % 256
            await play(self, steps)
        await self.drain()
        await self.registers.counters([C.CNT_DROP0, C.CNT_DROP0 + 1, C.CNT_LOST0, C.CNT_LOST0 + 1,
                                       C.CNT_BP0, C.CNT_BP0 + 1])
        await self.registers.read_checked(C.STATUS)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class FirstCycleOnEveryPort(PortTest):
    seed = 403

    async def traffic_then_reset(self):
        self.bench.sink_backpressure(0.2, self.seed)
        steps = lane_steps(self, self.next_number, 6, occupancy="typical")
        self.next_number = (self.next_number + 6) % 256
        cocotb.start_soon(play(self, steps))
        receiver = self.scoreboard.model.receiver
        done = len(self.scoreboard.results)
        await wait_until(self, lambda: len(self.scoreboard.results) >= done + 2 and receiver.open,
                         "two regions and an open one")
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, 4)

    async def release(self):
        """Release reset and return at the rising edge that starts the first cycle after it."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        for _ in range(SYNC_EDGES):
            await RisingEdge(self.dut.clk)

    async def this_cycle(self):
        await FallingEdge(self.dut.clk)
        await Timer(1, unit="ps")
        if not self.scoreboard.live:
            self.scoreboard.error(f"cycle {self.scoreboard.cycle} is not the first cycle after reset")
        return self.scoreboard.cycle

    async def apb_first_cycle(self, write):
        """Drive one transfer by hand, its setup cycle the first cycle after reset."""
        dut = self.dut
        await self.release()
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = C.CTRL if write else C.ID
        dut.apb_pwdata.value = 0x2001
        first = await self.this_cycle()
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        for _ in range(20):
            await FallingEdge(dut.clk)
            if dut.apb_pready.value == 1:
                break
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        await ClockCycles(dut.clk, 2)
        board = self.scoreboard
        accesses = [cycle for cycle, _, _ in board.first_access if cycle > first]
        if not accesses or accesses[0] != first + 1:
            board.error(f"the transfer set up in cycle {first} had its first access cycle in {accesses[:1]}")
        if not [entry for entry in board.apb_log if entry[0] > first]:
            board.error("the transfer set up in the first cycle after reset did not complete")

    async def body(self):
        # an input word on every lane and an output tready low in the first cycle
        await self.traffic_then_reset()
        for sink in self.bench.sinks:
            sink.clear_pause_generator()
            sink.pause = True
        # Queue the frames on the sources directly. The driver waits for short source queues, which
        # cannot drain while rst_n is held low, so going through it would keep the block in reset.
        for source in self.bench.sources:
            source.send_nowait(AxiStreamFrame(frame(0x40, [F.pack(77, 0, 0, 0, 0)])))
        await self.release()
        first = await self.this_cycle()
        board = self.scoreboard
        for lane in range(F.LANES):
            if board.first_accepts[lane] != first:
                board.error(f"s{lane}: first word after reset accepted in {board.first_accepts[lane]}, "
                            f"expected the first cycle {first}")
        self.bench.sink_release()
        await self.drain()
        await self.send_region([F.pack(10 + k, 0, 0, 0, 0) for k in range(6)], shuffle=False)
        await self.drain()

        # an APB read, then an APB write, each set up in the first cycle after reset
        for write in (False, True):
            await self.traffic_then_reset()
            self.bench.sink_release()
            await self.apb_first_cycle(write)
            await self.drain()
            await self.send_sync()
            await self.send_region([F.pack(10 + k, 0, 0, 0, 0) for k in range(6)], shuffle=False)
            await self.drain()
        await self.registers.read_checked(C.CTRL)
        for index in (C.CNT_REGIONS, C.CNT_BAD, C.CNT_DISCARD):
            await self.registers.read_checked(C.CNT0 + 4 * index)
