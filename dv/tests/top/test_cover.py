import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from avp_env import AvpTest
from avp_model import config as C
from avp_model import fields as F
from avp_sources import BAD_FLAGS
from workload import frame

TIMEOUT_US = 2000
ACCESS_LIMIT = 1000


def charged(pt, eta=0, phi=0, z0=0):
    return F.pack(pt, eta, phi, z0, F.ID_CHHAD)


def neutral(pt, eta=0, phi=0):
    return F.pack(pt, eta, phi, 0, F.ID_PHOTON)


class ApbPins:
    """Drives the APB port directly, one transfer after another with no idle cycle."""

    def __init__(self, test):
        self.test = test
        self.dut = test.dut
        self.clk = test.dut.clk

    async def burst(self, accesses):
        master = self.test.bench.apb
        if not master.idle:
            await master.wait()
        # The master clears the bus one edge after its last transfer.
        await ClockCycles(self.clk, 2)
        return await self.drive(accesses)

    async def drive(self, accesses):
        dut = self.dut
        results = []
        for write, address, data in accesses:
            dut.apb_psel.value = 1
            dut.apb_penable.value = 0
            dut.apb_paddr.value = address
            dut.apb_pwrite.value = int(write)
            dut.apb_pwdata.value = data if write else 0
            await RisingEdge(self.clk)

            # Hold the access phase for as many wait states as the block takes.
            dut.apb_penable.value = 1
            for _ in range(ACCESS_LIMIT):
                await FallingEdge(self.clk)
                if str(dut.apb_pready.value) == "1":
                    break
            else:
                self.test.scoreboard.error(f"APB transfer to {address:#06x} got no pready")
            results.append((int(dut.apb_prdata.value) if not write else None, str(dut.apb_pslverr.value) == "1"))
            await RisingEdge(self.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        return results


# APB
async def check_burst(test, accesses):
    board = test.scoreboard
    start = board.cycle
    results = await ApbPins(test).burst(accesses)
    log = [entry for entry in board.apb_log if entry[0] > start]
    if len(log) != len(accesses):
        board.error(f"{len(accesses)} back-to-back transfers driven, {len(log)} completed")
        return
    for (write, address, _), (cycle, access, dut_result, model_result), result in zip(accesses, log, results):
        if access.address != address or access.write != write:
            board.error(f"transfer to {address:#06x} seen as {access.address:#06x}")
        elif not write and model_result[0] is not None and result[0] != model_result[0]:
            board.error(f"back-to-back read of {address:#06x} gave {result[0]:#x}, "
                        f"model {model_result[0]:#x}")


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class BackToBackApb(AvpTest):
    seed = 201

    async def body(self):
        registers = [
            (True, C.CTRL, (33 << 8) | 3),
            (False, C.CTRL, 0),
            (False, C.ID, 0),
            (True, C.THRESH0, 77),
            (True, C.THRESH0 + 4, 78),
            (False, C.THRESH0 + 4, 0),
            (False, C.THRESH0, 0),
            (True, 0x02C, 5),
            (False, 0x02C, 0),
            (True, C.ID, 9),
            (False, C.VERSION, 0),
        ]
        table = [
            (True, C.CDF0 + 4 * 9, 200),
            (False, C.CDF0 + 4 * 9, 0),
            (True, C.CDF0 + 4 * 10, 300),
            (True, C.CDF0 + 4 * 11, 17),
            (False, C.CDF0 + 4 * 10, 0),
            (False, C.CDF0 + 4 * 11, 0),
            (True, C.THRESH0 + 8, 5),
            (False, C.CDF0 + 4 * 9, 0),
            (True, C.CDF0 + 4 * 12, 1),
            (False, C.THRESH0 + 8, 0),
        ]
        commit = [
            (True, C.COMMIT, 1),
            (False, C.COMMIT, 0),
            (True, C.CTRL, (5 << 8) | 1),
            (False, C.STATUS, 0),
            (False, C.CTRL, 0),
        ]
        await check_burst(self, registers)
        await check_burst(self, table)
        await check_burst(self, commit)
        await self.registers.wait_commit()
        await self.send_region([charged(40 + k) for k in range(8)] + [neutral(30)])

        # the same transfers while regions flow
        self.bench.source_steady()
        for _ in range(3):
            await self.send_region([charged(20 + k, 3 * k, 2 * k) for k in range(12)])
        await check_burst(self, registers + table)
        await check_burst(self, commit)
        await self.drain()


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class BackToBackCounterClear(AvpTest):
    seed = 206

    async def body(self):
        words = [charged(40 + k) for k in range(8)]
        for _ in range(2):
            await self.send_region(words)
        await self.drain()

        # The design counts a completed region some cycles after its T0, so
        # counters are read here only once every region has drained.
        await check_burst(self, [(True, C.CNT0, 0), (False, C.CNT0, 0), (False, C.CNT0 + 4 * C.CNT_CH_KEPT, 0)])
        await self.send_region(words)
        await self.drain()
        await check_burst(self, [(False, C.STATUS, 0), (True, C.CNT0 + 4 * C.CNT_CH_KEPT, 0),
                                 (False, C.CNT0 + 4 * C.CNT_CH_KEPT, 0), (False, C.CNT0, 0)])


# STATUS AND ESTIMATE READS WHILE REGIONS FLOW
# The scoreboard keeps the last 64 transfers, so each burst stays below that.
BURST = 60


async def status_bursts(test, commits):
    for value in range(commits):
        await check_burst(test, [(True, C.CDF0, value), (True, C.COMMIT, 1)] + [(False, C.STATUS, 0)] * BURST)


async def read_at(test, address, first_access):
    """One read whose first access cycle is the given cycle, checked against the model."""
    board = test.scoreboard
    dut = test.dut
    master = test.bench.apb
    if not master.idle:
        await master.wait()
    await RisingEdge(dut.clk)
    if board.cycle > first_access - 2:
        board.error(f"read of {address:#06x} asked for cycle {first_access} in cycle {board.cycle}")
        return
    while board.cycle < first_access - 2:
        await RisingEdge(dut.clk)
    results = await ApbPins(test).drive([(False, address, 0)])
    started = board.first_access[-1][0]
    model_result = board.apb_log[-1][3]
    if started != first_access:
        board.error(f"read of {address:#06x} started its access in cycle {started}, not {first_access}")
    elif results[0][0] != model_result[0]:
        board.error(f"read of {address:#06x} at {first_access} gave {results[0][0]:#x}, model {model_result[0]:#x}")
    return model_result[0]


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class StatusWhileRegionsFlow(AvpTest):
    seed = 207

    async def traffic(self):
        for _ in range(40):
            await self.send_generated("typical")

    async def body(self):
        traffic = cocotb.start_soon(self.traffic())
        await status_bursts(self, 8)
        await traffic
        await self.drain()

        # LAST_OCC on each side of its load, with a different count in each region
        for count, offset in ((5, None), (9, 47), (13, 48)):
            done = len(self.scoreboard.results)
            await self.send_region([charged(30 + k) for k in range(count)])
            await self.wait_regions(done + 1)
            if offset is None:
                continue
            t0 = self.scoreboard.results[-1].t0
            value = await read_at(self, C.LAST_OCC, t0 + offset)
            self.logger.info(f"LAST_OCC read at T0 + {offset}: {value}")
            await self.drain()


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class StatusBackpressureFlag(AvpTest):
    seed = 209

    async def traffic(self):
        for _ in range(24):
            await self.send_generated("typical")

    async def body(self):
        await self.registers.write(C.BP_LIMIT, 2)
        await self.registers.write(C.COMMIT, 1)
        await self.registers.wait_commit()
        self.bench.sink_backpressure(0.4, self.seed)
        traffic = cocotb.start_soon(self.traffic())
        await status_bursts(self, 4)
        await traffic
        await self.drain()


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class EstimateReadAtFoldEnd(AvpTest):
    seed = 208

    async def traffic(self):
        for _ in range(20):
            await self.send_generated("typical")

    async def body(self):
        await self.registers.load_default_mode()
        await self.registers.write(C.CTRL, (64 << 8) | 4)
        await self.registers.write(C.COMMIT, 1)
        await self.registers.wait_commit()
        traffic = cocotb.start_soon(self.traffic())

        # reads every third cycle fall on each side of the fold slot ends
        start = self.scoreboard.cycle
        for address in (C.PU_RMEAN0, C.PU_RIVAR0, C.PU_RMEAN0, C.PU_RIVAR0):
            await check_burst(self, [(False, address, 0)] * BURST)
        end = self.scoreboard.cycle
        changes = [due for due, _ in self.scoreboard.model.estimator.changes if start < due < end]
        self.logger.info(f"{len(changes)} estimate changes during the reads")
        if not changes:
            self.scoreboard.error("no fold slot changed the estimate during the reads")
        await traffic
        await self.drain()


# MODES, OCCUPANCY AND SPACING
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class ModeOccupancySpacing(AvpTest):
    seed = 202

    async def set_mode(self, bypass, amode, pumode=0, k=64):
        await self.registers.write(C.CTRL, (k << 8) | (pumode << 2) | (amode << 1) | bypass)
        await self.registers.write(C.COMMIT, 1)
        await self.registers.wait_commit()

    async def then_wait(self, occupancy, gap):
        """Send a region, wait for its T0 and then gap cycles more."""
        done = len(self.scoreboard.results)
        if occupancy == "empty":
            await self.send_region([])
        else:
            await self.send_generated(occupancy)
        await self.wait_regions(done + 1)
        await ClockCycles(self.dut.clk, gap)

    async def body(self):
        await self.registers.load_default_mode(thresholds=(6, 6, 6, 6))
        self.bench.source_steady()
        for bypass, amode, pumode in [(1, 0, 0), (1, 1, 0), (0, 0, 0), (0, 1, 0), (0, 0, 1), (0, 1, 1)]:
            await self.set_mode(bypass, amode, pumode)

            # back to back, so each T0 waits for the 36-cycle rule
            await self.send_region([])
            for occupancy in ["quarter", "typical", "full", "overflow"]:
                await self.send_generated(occupancy)
            await self.drain()

            # a small list of neighbors, and one of exactly 96
            few = [charged(300 + k, 20 * k, 10 * k, 40) for k in range(5)]
            await self.send_region(few + [neutral(50, 10, 10), neutral(60, 30, 20)])
            primary = [charged(100 + k, 4 * k - 180, 3 * k - 140, 40) for k in range(96 - 36 * amode)]
            photons = [neutral(40 + j, 5 * j - 90, 4 * j - 70) for j in range(36 if amode else 20)]
            await self.send_region(primary + photons)

            # gaps after T0 for the two longer spacings
            await self.drain()
            for occupancy, gap in [("quarter", 40), ("typical", 30), ("empty", 150), ("quarter", 0)]:
                await self.then_wait(occupancy, gap)
            await self.drain()

        # PUMODE has no effect in bypass
        for amode in (0, 1):
            await self.set_mode(1, amode, pumode=1)
            await self.send_generated("typical")
            await self.drain()


# ERRORS AND RECOVERY
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class ErrorsTogether(AvpTest):
    seed = 203

    async def body(self):
        words = [charged(25 + k) for k in range(6)]
        start = len(self.scoreboard.results)
        await self.send_region(words, shuffle=False)

        # a CRC error and a number mismatch in one region
        number = self.number()
        self.number()
        await self.send(self.one_word_frames(number, words, {1: (number, True), 4: (number + 1, False)}))
        await self.send_region(words, shuffle=False)
        await self.drain()

        # a CRC error in a region closed by the watchdog
        await self.registers.write(C.WATCHDOG, 120)
        await self.registers.write(C.COMMIT, 1)
        await self.registers.wait_commit()
        number = self.number()
        frames = self.one_word_frames(number, words[:5], {0: (number, True)}) + [None]
        done = len(self.scoreboard.results)
        await self.send(frames)
        await self.wait_regions(done + 1)

        # lane 5 drops its late frame, then the lanes agree again
        await self.send([None] * 5 + [frame(number, [words[5]])])
        for _ in range(3):
            await self.send_region(words, shuffle=False)
        await self.drain()

        # a header behind the last region number is discarded
        await self.send([None, None, frame(self.next_number - 1, [words[2]]), None, None, None])
        for _ in range(2):
            await self.send_region(words, shuffle=False)
        await self.drain()
        await self.registers.counters([C.CNT_BAD, C.CNT_WATCHDOG, C.CNT_DISCARD, C.CNT_CRC0, C.CNT_CRC0 + 1,
                                       C.CNT_REGNUM0, C.CNT_REGNUM0 + 4])
        flags = [sorted(result.flags) for result in self.scoreboard.results]
        self.logger.info(f"region flags: {flags}")

        # flags and lanes of each region in the model, against the faults sent
        # Lane 4 is held once with the number one ahead, so the other lanes are held in the region after.
        clean = (set(), [], [])
        expected = [clean, ({F.FLG_CRC, F.FLG_REGNUM}, [1], [4]), ({F.FLG_REGNUM}, [], [0, 1, 2, 3, 5]), clean,
                    ({F.FLG_CRC, F.FLG_TIMEOUT}, [0], [])] + [clean] * 5
        results = self.scoreboard.results[start:]
        seen = [(result.flags & BAD_FLAGS, result.closed.crc_lanes, result.closed.regnum_lanes) for result in results]
        if seen != expected:
            self.scoreboard.error(f"bad flags, CRC lanes and number lanes per region {seen}, expected {expected}")


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class LaneMaskEntry(AvpTest):
    seed = 204

    async def commit_mask(self, mask):
        await self.registers.write(C.LANE_MASK, mask)
        await self.registers.write(C.COMMIT, 1)
        await self.registers.wait_commit()

    async def body(self):
        words = [charged(30 + k, 2 * k, 3 * k) for k in range(10)]
        await self.commit_mask(0x1B)
        for _ in range(2):
            await self.send_region(words, mask=0x1B)
        await self.drain()

        # lanes 2 and 5 enter and drop words up to their next tlast
        await self.commit_mask(0x3F)
        number = self.next_number - 1
        await self.send([None, None, frame(number, [words[0]]), None, None, frame(number, [words[1]])])
        for _ in range(3):
            await self.send_region(words)
        await self.drain()
        await self.registers.counters([C.CNT_DISCARD, C.CNT_BAD])


# WATCHDOG AT ITS TOP VALUE
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class WatchdogTopValue(AvpTest):
    seed = 205

    async def body(self):
        limit = 0xFFFF
        await self.registers.write(C.WATCHDOG, limit)
        await self.registers.write(C.COMMIT, 1)
        await self.registers.wait_commit()
        words = [charged(40 + k) for k in range(6)]
        await self.send_region(words, shuffle=False)
        await self.drain()

        # lane 5 stays silent, so only the watchdog closes the region
        number = self.number()
        done = len(self.scoreboard.results)
        await self.send(self.one_word_frames(number, words[:5]) + [None])
        await self.wait_regions(done + 1, limit=limit + 1000)
        closed = self.scoreboard.results[-1].closed
        self.logger.info(f"region opened in cycle {closed.open_cycle} closed in cycle {closed.t0}")
        if not closed.timeout or closed.t0 - closed.open_cycle != limit - 1:
            self.scoreboard.error(f"the model closed the region {closed.t0 - closed.open_cycle} cycles after "
                                  f"it opened, expected {limit - 1} by the watchdog")

        await self.send([None] * 5 + [frame(number, [words[5]])])
        for _ in range(2):
            await self.send_region(words, shuffle=False)
        await self.drain()
        await self.registers.counters([C.CNT_WATCHDOG, C.CNT_BAD])
