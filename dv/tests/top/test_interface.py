from collections import Counter

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiStreamFrame

from avp_env import SYNC_EDGES, AvpTest, as_int
from avp_model import config as C
from avp_model import fields as F
from avp_model import standard_cdf_table
from avp_sources import BAD_FLAGS, cycle_after, source_done, wait_until
from workload import frame

TIMEOUT_US = 2000
APB_LIMIT = 400

# The shadow bank is free again from S + 173 at the latest after a swap at the end of S
BANK_FREE = 173
# A table read reads the bank one access cycle after it is free and completes three cycles later
TABLE_READ_WAITS = 4
BEHIND_MAX = 8
# Counters 6 and 7 count in T0 + 47, and a read sees the events up to two cycles before its data is taken
CLASSIFY_COUNT = 47
COUNTER_LAG = 2


def charged(pt, eta=0, phi=0, z0=0):
    return F.pack(pt, eta, phi, z0, F.ID_CHHAD)


def one_word(number, upper=0):
    return [F.header_word(number, upper)]


class InterfaceTest(AvpTest):
    async def apb_by_hand(self, setup, address, write=False, data=0):
        """One transfer with its setup cycle in the given cycle. Returns the completing cycle, data and error."""
        dut, board = self.dut, self.scoreboard
        if board.cycle >= setup:
            board.error(f"transfer to {address:#06x} meant for setup cycle {setup} started late, in {board.cycle}")
            raise AssertionError("APB setup cycle already passed")
        await cycle_after(self, setup - 1)
        await RisingEdge(dut.clk)
        self.drive_setup(address, write, data)
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        return await self.complete(f"transfer to {address:#06x} set up in {setup}")

    def drive_setup(self, address, write, data):
        dut = self.dut
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = data
        dut.apb_pstrb.value = 0xF
        dut.apb_pprot.value = 0

    async def complete(self, what):
        dut, board = self.dut, self.scoreboard
        for _ in range(APB_LIMIT):
            await FallingEdge(dut.clk)
            await Timer(1, unit="ps")
            if as_int(dut.apb_pready) == 1:
                done = board.cycle
                data, error = as_int(dut.apb_prdata), as_int(dut.apb_pslverr)
                break
        else:
            board.error(f"{what} did not complete within {APB_LIMIT} cycles")
            raise AssertionError(f"{what} did not complete")
        await RisingEdge(dut.clk)
        self.release_bus()
        return done, data, error

    def release_bus(self):
        dut = self.dut
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0

    def first_access_after(self, cycle):
        accesses = [entry[0] for entry in self.scoreboard.first_access if entry[0] > cycle]
        return accesses[0] if accesses else None

    def model_read(self, address):
        _, model_result = self.registers.last_model(address)
        return None if model_result is None else model_result[0]

    async def commit(self, **writes):
        for address, value in writes.items():
            await self.registers.write(getattr(C, address), value)
        await self.registers.write(C.COMMIT, 1)
        await self.registers.wait_commit()

    def queue(self, lane, words):
        self.bench.sources[lane].send_nowait(AxiStreamFrame(list(words)))

    async def sampled_until(self, predicate, what, limit=20000):
        """Return just after the scoreboard has sampled the first cycle in which the predicate holds."""
        for _ in range(limit):
            await cycle_after(self, self.scoreboard.cycle + 1)
            if predicate():
                return self.scoreboard.cycle
        self.scoreboard.error(f"{what} did not happen within {limit} cycles")
        raise AssertionError(f"{what} did not happen within {limit} cycles")

    async def all_sent(self):
        await wait_until(self, lambda: all(source_done(source) for source in self.bench.sources), "sources idle")

    def region_frame(self, number):
        return frame(number % 256, [charged(self.rng.randint(5, 400))], upper=self.rng.getrandbits(56))

    # CHECKS
    def check_regions(self, start, expected):
        """Compare the model's regions from start, and every output lane's trailers, with (number, bad flags)."""
        board = self.scoreboard
        seen = [(result.number, result.flags & BAD_FLAGS) for result in board.results[start:]]
        self.logger.info(f"regions (number, bad flags) {seen}")
        if seen != expected:
            board.error(f"regions (number, bad flags) in the model {seen}, expected {expected}")
        for lane, sink in enumerate(self.bench.sinks):
            trailers = [sink.recv_nowait().tdata[-1] for _ in range(sink.count())]
            seen = [(word & 0xFF, {flag for flag in BAD_FLAGS if word >> flag & 1}) for word in trailers]
            self.logger.info(f"m{lane} trailers (number, flags) {seen}")
            if seen != expected:
                board.error(f"m{lane} trailers (number, bad flags) {seen}, expected {expected}")

    async def check_counters(self, counts):
        for index, count in counts:
            value = await self.registers.read_checked(C.CNT0 + 4 * index, f"counter {index}")
            if value != count:
                self.scoreboard.error(f"counter {index} reads {value}, expected {count}")


# CDF BANK AFTER A SWAP
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class ShadowBankFreeAfterSwap(InterfaceTest):
    """Table writes right after a swap at T0 of the last of four back-to-back full regions."""

    seed = 601

    async def swap_then_write(self, offset):
        board = self.scoreboard
        config = board.model.config
        self.bench.source_steady()
        done = len(board.results)
        for _ in range(4):
            words = self.generator.region("full")["words"]
            number = self.number()
            self.send_now([frame(number, words[lane::F.LANES], upper=self.rng.getrandbits(56))
                           for lane in range(F.LANES)])
        receiver = board.model.receiver
        await wait_until(self, lambda: len(board.results) == done + 3 and receiver.open, "the fourth region open")
        await self.registers.write(C.COMMIT, 1)
        if not receiver.open or not (config.requested or config.pending):
            board.error("the COMMIT write did not stay pending over the fourth region")
        # the swap is known in the sample of the cycle before S, in time to set up a transfer in S
        await self.sampled_until(lambda: config.pending_until is not None, "the bank swap")
        swap = config.pending_until
        last_t0 = board.results[-1].t0
        if len(board.results) != done + 4 or swap != last_t0 + 1:
            board.error(f"swap at the end of {swap}, expected the cycle after the fourth region's T0 {last_t0}")
        if config.status_bank is None:
            board.error(f"the commit at the end of {swap} did not swap the banks")

        index = self.rng.randrange(C.CDF_ENTRIES)
        first = swap + offset
        done_cycle, _, error = await self.apb_by_hand(first - 1, C.CDF0 + 4 * index, True, self.table[index])
        seen = self.first_access_after(first - 2)
        bound = max(first + 1, swap + BANK_FREE + 1)
        self.logger.info(f"swap at the end of {swap}: table write with first access S + {offset} "
                         f"completed in S + {done_cycle - swap}, bound S + {bound - swap}")
        if seen != first:
            board.error(f"table write had its first access cycle in {seen}, meant for {first}")
        if error:
            board.error(f"table write in S + {offset} was refused")
        if done_cycle > bound:
            board.error(f"table write with first access S + {offset} completed in S + {done_cycle - swap}, "
                        f"after the bank was free from S + {BANK_FREE}")
        if offset >= BANK_FREE and done_cycle != first + 1:
            board.error(f"table write with first access S + {offset}, on a free bank, completed in "
                        f"S + {done_cycle - swap}, expected S + {offset + 1}")
        await self.registers.read_checked(C.STATUS)
        await self.drain()

    def send_now(self, frames):
        for lane, words in enumerate(frames):
            self.queue(lane, words)

    async def body(self):
        self.table = standard_cdf_table()
        await self.registers.load_default_mode(table=self.table)

        # both banks hold the same table, so every swap below leaves a defined table in force
        for index, value in enumerate(self.table):
            self.bench.apb.write_nowait(C.CDF0 + 4 * index, value)
        await self.bench.apb.wait()
        self.logger.info(f"both banks loaded in cycle {self.scoreboard.cycle}")
        await self.registers.read_checked(C.STATUS)

        # the busiest case, then the last access cycle that may wait and the first that may not
        for offset in (1, BANK_FREE - 1, BANK_FREE):
            await self.swap_then_write(offset)


# RESET AND APB
class ResetTest(InterfaceTest):
    async def assert_reset(self):
        """Assert rst_n just after the scoreboard has sampled the current cycle."""
        await Timer(1, unit="ps")
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, 4)

    async def release(self):
        """Release reset and return at the rising edge that starts the first cycle after it."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        for _ in range(SYNC_EDGES):
            await RisingEdge(self.dut.clk)
        return self.scoreboard.cycle + 1

    async def held_through_reset(self, address, write=False, data=0, hold=True):
        """Set up a transfer, assert reset in its first access cycle and hold or drop it through reset."""
        dut, board = self.dut, self.scoreboard
        await RisingEdge(dut.clk)
        self.drive_setup(address, write, data)
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        await FallingEdge(dut.clk)
        await self.assert_reset()
        if not hold:
            self.release_bus()
        first = await self.release()
        if not hold:
            await ClockCycles(dut.clk, 4)
            return first, None, None, None
        done, value, error = await self.complete(f"transfer to {address:#06x} held through reset")
        self.logger.info(f"transfer to {address:#06x} held through reset completed in {done}, "
                         f"first cycle after reset {first}")
        # An access phase held through reset completes after the one wait state, counted from the first cycle
        if done != first + 1:
            board.error(f"transfer to {address:#06x} held through reset completed in {done}, expected {first + 1}, "
                        f"one wait state after the first cycle after reset ({first})")
        return first, done, value, error


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class ResetDuringTransfer(ResetTest):
    seed = 602

    async def traffic(self):
        done = len(self.scoreboard.results)
        await self.send_region([charged(10 + k) for k in range(6)], shuffle=False)
        await self.wait_regions(done + 1)

    async def body(self):
        board = self.scoreboard
        written = 0x0701

        # a write dropped by its master in reset changes nothing
        await self.traffic()
        await self.held_through_reset(C.CTRL, True, written, hold=False)
        value = await self.registers.read_checked(C.CTRL)
        if value != C.SHADOW_RESET[C.CTRL]:
            board.error(f"CTRL reads {value:#x} after a write abandoned in reset, expected the reset value")
        await self.send_sync()

        # a write held through reset completes after it and acts on the reset state
        await self.traffic()
        _, _, _, error = await self.held_through_reset(C.CTRL, True, written)
        if error:
            board.error("CTRL write held through reset was refused")
        value = await self.registers.read_checked(C.CTRL)
        if value != written:
            board.error(f"CTRL reads {value:#x} after a write of {written:#x} held through reset")
        await self.send_sync()

        # a read held through reset returns the cleared counter
        await self.traffic()
        await ClockCycles(self.dut.clk, 10)
        before = await self.registers.read_checked(C.CNT0 + 4 * C.CNT_REGIONS)
        if not before:
            board.error("the region counter is zero before the reset")
        _, _, value, error = await self.held_through_reset(C.CNT0 + 4 * C.CNT_REGIONS)
        expected = self.model_read(C.CNT0 + 4 * C.CNT_REGIONS)
        if value != 0 or value != expected or error:
            board.error(f"counter read held through reset returned {value} (pslverr {error}), expected 0, "
                        f"model {expected}")
        await self.send_sync()
        await self.traffic()


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class ResetWithCommitPending(ResetTest):
    seed = 603

    async def body(self):
        board = self.scoreboard
        config = board.model.config

        # bank 1 in force, so reset has a bank to return from
        await self.registers.write(C.CDF0 + 4 * 3, 40)
        await self.registers.write(C.COMMIT, 1)
        await self.registers.wait_commit()

        # a commit pending over a region that waits for lane 5
        changes = {C.CTRL: 0x0501, C.LANE_MASK: 0x1F, C.WATCHDOG: 0x80, C.EST_SHIFT: 5}
        for address, value in changes.items():
            await self.registers.write(address, value)
        await self.registers.write(C.CDF0 + 4 * 9, 60)
        await self.send([frame(self.number(), [charged(20 + lane)]) for lane in range(5)] + [None])
        receiver = board.model.receiver
        await wait_until(self, lambda: receiver.open, "the region opening")
        await self.registers.write(C.COMMIT, 1)
        status = await self.registers.read_checked(C.STATUS)
        if status & 0xF != 0xF or not config.pending:
            board.error(f"STATUS {status:#x} before reset, expected pending, open, bank 1 and table written")

        await RisingEdge(self.dut.clk)
        await self.assert_reset()
        first = await self.release()

        # a read set up in the first cycle after reset
        self.drive_setup(C.STATUS, False, 0)
        await RisingEdge(self.dut.clk)
        self.dut.apb_penable.value = 1
        done, status, error = await self.complete("STATUS read set up in the first cycle after reset")
        if self.first_access_after(first - 1) != first + 1 or done != first + 2:
            board.error(f"STATUS read set up in {first} had its first access in {self.first_access_after(first - 1)} "
                        f"and completed in {done}")
        if status != self.model_read(C.STATUS) or status & 0xF or error:
            board.error(f"STATUS reads {status:#x} (pslverr {error}) in the first cycle after reset, "
                        f"bits 3:0 must be clear")

        # shadow registers and COMMIT at their reset values
        for address in [C.COMMIT, *changes]:
            value = await self.registers.read_checked(address)
            expected = 0 if address == C.COMMIT else C.SHADOW_RESET[address]
            if value != expected:
                board.error(f"register {address:#06x} reads {value:#x} after reset, expected {expected:#x}")

        # the configuration in force is the reset one: six lanes in bypass with K = 64
        await self.send_sync()
        for sink in self.bench.sinks:
            sink.clear()
        await self.send_region([charged(30 + k) for k in range(12)], shuffle=False)
        await self.drain()
        for lane, sink in enumerate(self.bench.sinks):
            trailers = [sink.recv_nowait().tdata[-1] for _ in range(sink.count())]
            if len(trailers) != 1 or not trailers[0] >> F.FLG_BYPASS & 1 or (trailers[0] >> 16) & 0xFF != 12:
                board.error(f"m{lane} trailers {[hex(word) for word in trailers]} after reset, expected one "
                            f"bypass frame with all 12 candidates")
        await self.registers.read_checked(C.STATUS)


# DISCARDED FRAMES
class DiscardWatch:
    """Count cycles of counter 9 as the model schedules them, summed per cycle."""

    def __init__(self, test):
        self.test = test
        self.events = []
        self.taken = 0

    async def run(self):
        board = self.test.scoreboard
        seen = Counter()
        while True:
            await cycle_after(self.test, board.cycle + 1)
            now = Counter(when for when, index, _ in board.model.config.scheduled if index == C.CNT_DISCARD)
            fresh = now - seen
            for when in sorted(fresh):
                self.events.append((when, fresh[when]))
            seen = now

    def next(self):
        event = self.events[self.taken]
        self.taken += 1
        return event


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class DiscardCounterCauses(InterfaceTest):
    """Every cause and non-cause of counter 9, each read in or just before the first cycle that shows it."""

    seed = 604
    watchdog = 60

    async def expect_discard(self, count, offset, what):
        """Wait for the next count cycle K of the model and read counter 9 with its data taken in K + offset."""
        board = self.scoreboard
        watch = self.watch
        await self.sampled_until(lambda: len(watch.events) > watch.taken, f"counter 9 event of {what}")
        when, amount = watch.next()
        if amount != count:
            board.error(f"{what}: the model counts {amount} discarded frames in {when}, expected {count}")
        self.discarded += count
        shown = self.discarded if offset >= 2 else self.discarded - count
        await self.check_counter(when + offset - 1, f"{what}, read at K + {offset}", shown)

    async def check_counter(self, setup, what, expected):
        board = self.scoreboard
        _, value, _ = await self.apb_by_hand(setup, C.CNT0 + 4 * C.CNT_DISCARD)
        model = self.model_read(C.CNT0 + 4 * C.CNT_DISCARD)
        self.logger.info(f"counter 9 {what}: {value}, model {model}, expected {expected}")
        if self.first_access_after(setup - 1) != setup + 1:
            board.error(f"counter 9 read {what} had its first access in {self.first_access_after(setup - 1)}")
        if value != model or value != expected:
            board.error(f"counter 9 {what} reads {value}, model {model}, expected {expected}")

    async def no_discard(self, what):
        await ClockCycles(self.dut.clk, 8)
        if len(self.watch.events) > self.watch.taken:
            self.scoreboard.error(f"{what}: the model counted {self.watch.events[self.watch.taken:]}")
        await self.check_counter(self.scoreboard.cycle + 2, what, self.discarded)

    async def pause_in_frame(self, lane, words):
        source = self.bench.sources[lane]
        self.queue(lane, words)
        await wait_until(self, lambda: self.scoreboard.in_frame[lane], f"lane {lane} taking a header")
        source.pause = True

    def words(self, count=1):
        return [charged(self.rng.randint(5, 400), self.rng.randint(-300, 300), self.rng.randint(-700, 700))
                for _ in range(count)]

    def region_frame(self, number, count=1):
        return frame(number, self.words(count), upper=self.rng.getrandbits(56))

    async def reset(self, cycles=4, sync=True):
        await super().reset(cycles, sync=False)

    async def body(self):
        board = self.scoreboard
        self.discarded = 0
        self.bench.source_steady()
        self.watch = DiscardWatch(self)
        cocotb.start_soon(self.watch.run())

        # after reset, lane 0 alone, then the other five together
        self.queue(0, one_word(0))
        await self.expect_discard(1, 1, "reset discard on lane 0")
        for lane in range(1, F.LANES):
            self.queue(lane, self.region_frame(0, 2))
        await self.expect_discard(5, 2, "reset discard on lanes 1 to 5")
        await self.commit(WATCHDOG=self.watchdog)

        # behind headers: a one-word frame on lane 3, a repeated frame on lane 4
        frames = [[self.region_frame(number) for number in range(3)] for _ in range(F.LANES)]
        frames[3].insert(1, one_word(0, 0x5A))
        frames[4].insert(2, frames[4][1])
        for lane, queued in enumerate(frames):
            for words in queued:
                self.queue(lane, words)
        await self.expect_discard(1, 1, "one-word frame behind on lane 3")
        await self.expect_discard(1, 2, "repeated frame behind on lane 4")
        await self.all_sent()
        await self.wait_regions(3)

        # a watchdog close with lanes 1 to 3 inside their frames
        cut = {lane: self.region_frame(3, 6) for lane in (1, 2, 3)}
        for lane in range(F.LANES):
            if lane in cut:
                await self.pause_in_frame(lane, cut[lane])
            else:
                self.queue(lane, self.region_frame(3))
        await self.wait_regions(4)
        if F.FLG_TIMEOUT not in board.results[-1].flags:
            board.error("region 3 was not closed by the watchdog")
        for lane, offset in ((1, 1), (2, 2)):
            self.bench.sources[lane].pause = False
            await self.expect_discard(1, offset, f"rest of the cut frame on lane {lane}")

        # lane 3 leaves the mask inside its cut frame, and lane 5 with it
        await self.commit(LANE_MASK=0x17)
        self.bench.sources[3].pause = False
        self.queue(3, self.region_frame(4))
        self.queue(5, self.region_frame(4))
        await self.all_sent()
        await self.no_discard("after the tlast of lane 3 and whole frames left lanes outside the mask")
        for lane in (0, 1, 2, 4):
            self.queue(lane, self.region_frame(4))
        await self.wait_regions(5)

        # lanes 3 and 5 enter the mask and discard their next frames
        await self.commit(LANE_MASK=0x3F)
        for lane in (0, 1, 2, 4):
            self.queue(lane, self.region_frame(5))
        for lane, offset in ((3, 1), (5, 2)):
            self.queue(lane, self.region_frame(5, 3))
            self.queue(lane, self.region_frame(5))
            await self.expect_discard(1, offset, f"frame after mask entry on lane {lane}")
        await self.drain()

        numbers = [(result.number, result.bad) for result in board.results]
        self.logger.info(f"regions (number, bad): {numbers}")
        if [number for number, _ in numbers] != list(range(6)):
            board.error(f"regions {numbers}, expected 0 to 5")
        if self.watch.taken != len(self.watch.events):
            board.error(f"the model counted more discards than the test made: {self.watch.events[self.watch.taken:]}")
        await self.registers.counters([C.CNT_DISCARD, C.CNT_WATCHDOG, C.CNT_REGIONS])


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class DiscardCounterBehindWindow(InterfaceTest):
    """Behind headers across the window of BEHIND_MAX frames and its widening by the lateness count."""

    seed = 606
    watchdog = 60
    lane = 3

    async def expect_count(self, regions, expected, what):
        await self.wait_regions(regions)
        await ClockCycles(self.dut.clk, 10)
        value = await self.registers.read_checked(C.CNT0 + 4 * C.CNT_DISCARD, f"counter 9 {what}")
        expected += self.baseline
        self.logger.info(f"counter 9 {what}: {value}, expected {expected}")
        if value != expected:
            self.scoreboard.error(f"counter 9 {what} reads {value}, expected {expected}")

    async def body(self):
        board = self.scoreboard
        lane = self.lane
        await self.commit(WATCHDOG=self.watchdog)
        start = len(board.results)
        for sink in self.bench.sinks:
            sink.clear()
        self.baseline = await self.registers.read_checked(C.CNT0 + 4 * C.CNT_DISCARD)
        if self.baseline != F.LANES:
            board.error(f"counter 9 reads {self.baseline} after the discards of reset, expected {F.LANES}")

        # d = -BEHIND_MAX before frame 4, d = -2 before frame 6
        for other in range(F.LANES):
            if other != lane:
                for number in range(10):
                    self.queue(other, self.region_frame(number))
        for number in (0, 1, 2, 3, 4 - 8, 4, 5 - 2, 5):
            self.queue(lane, self.region_frame(number))
        await self.expect_count(start + 6, 2, "after d = -8 and d = -2 with m = 0")

        # region 6 closed without the lane, so m = 1: its late frame 6 and then d = -9 are behind
        await self.wait_regions(start + 7)
        if F.FLG_TIMEOUT not in board.results[-1].flags:
            board.error("region 6 was not closed by the watchdog")
        for number in (6, 7 - 9, 7):
            self.queue(lane, self.region_frame(number))
        await self.expect_count(start + 8, 4, "after the late frame and d = -9 with m = 1")

        # d = -9 with m = 0 is taken into region 8, and the lane's own frame 8 is then behind
        for number in (8 - 9, 8, 9):
            self.queue(lane, self.region_frame(number))
        await self.expect_count(start + 10, 5, "after d = -9 with m = 0")
        await self.drain()

        expected = [(number, {F.FLG_TIMEOUT} if number == 6 else {F.FLG_REGNUM} if number == 8 else set())
                    for number in range(10)]
        self.check_regions(start, expected)
        await self.check_counters(((C.CNT_BAD, 2), (C.CNT_REGNUM0 + lane, 1), (C.CNT_WATCHDOG, 1)))


# REGION NUMBER AT A LANE MASK COMMIT
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RegionNumberAtMaskCommit(InterfaceTest):
    """The only clean frame of a region comes from lane 5, which leaves the mask by a commit at that T0."""

    seed = 605
    base = 0x50

    async def masked_at_t0(self, number, corrupt_number, lane5_first):
        """Lanes 0 to 4 fail their CRC, lane 5 sends a clean frame and leaves the mask at the region's T0.

        Lane 5 streams on with a frame numbered far from the others, whose header waits in its buffer at T0
        and is dropped once the lane is outside the mask.
        """
        board = self.scoreboard
        receiver = board.model.receiver
        config = board.model.config
        corrupt = [frame(corrupt_number, [charged(40 + lane)], corrupt=True) for lane in range(5)]
        clean = frame(number, [charged(45)])
        following = frame(number + 0x40, [charged(46)])
        if lane5_first:
            self.queue(5, clean)
            self.queue(5, following)
        else:
            for lane, words in enumerate(corrupt):
                self.queue(lane, words)
        await wait_until(self, lambda: receiver.open, "the region opening")
        await self.registers.write(C.LANE_MASK, 0x1F)
        await self.registers.write(C.COMMIT, 1)
        if not (receiver.open and (config.requested or config.pending)):
            board.error("the commit is not pending over the region")
        if lane5_first:
            for lane, words in enumerate(corrupt):
                self.queue(lane, words)
        else:
            self.queue(5, clean)
            self.queue(5, following)
        await self.registers.wait_commit()

    def region(self, number, lanes=range(5)):
        for lane in lanes:
            self.queue(lane, frame(number, [charged(50 + lane)]))

    async def body(self):
        board = self.scoreboard
        start = len(board.results)
        for sink in self.bench.sinks:
            sink.clear()
        n = self.base

        # R invalid after reset, lane 5 delivers last
        await self.masked_at_t0(n, n - 0x40, lane5_first=False)

        # R takes the number of lane 5 at T0, and the commit drops it because no lane left in the mask is
        # aligned yet, so the jump of five on the other lanes is taken as after reset and the region is good
        self.region(n + 5)
        self.region(n + 6)
        await self.all_sent()
        await self.wait_regions(start + 3)

        # R valid and lanes 0 to 4 aligned by region n + 6, so R keeps the number of lane 5 after the commit.
        # Lane 5 delivers first, two ahead of E.
        await self.commit(LANE_MASK=0x3F)
        self.queue(5, frame(n + 7, [charged(60)], corrupt=True))
        self.region(n + 7, range(F.LANES))
        await self.all_sent()
        await self.wait_regions(start + 4)
        await self.masked_at_t0(n + 10, n + 8, lane5_first=True)
        self.region(n + 11)
        self.region(n + 12)
        await self.drain()

        expected = [(n, {F.FLG_CRC}), (n + 5, set()), (n + 6, set()), (n + 7, set()),
                    (n + 10, {F.FLG_CRC, F.FLG_REGNUM}), (n + 11, set()), (n + 12, set())]
        self.check_regions(start, expected)
        await self.registers.counters([C.CNT_BAD, C.CNT_CRC0, C.CNT_REGNUM0, C.CNT_DISCARD])


# TABLE READ ACROSS A SWAP
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class TableReadAcrossSwap(InterfaceTest):
    """Table reads with their first access cycle in the swap cycle S and just after it."""

    seed = 607
    watchdog = 60
    missing_lane = 5

    async def load_table(self, table):
        for index, value in enumerate(table):
            self.bench.apb.write_nowait(C.CDF0 + 4 * index, value)
        await self.bench.apb.wait()

    async def body(self):
        board = self.scoreboard
        config = board.model.config
        receiver = board.model.receiver
        self.bench.source_steady()

        # bank 1 in force with the standard table, bank 0 loaded with halved weights
        active_table = standard_cdf_table()
        shadow_table = [value // 2 for value in active_table]
        await self.registers.write(C.WATCHDOG, self.watchdog)
        await self.registers.load_default_mode(table=active_table)
        await self.load_table(shadow_table)
        index = self.rng.choice([i for i in range(C.CDF_ENTRIES) if active_table[i] != shadow_table[i]])

        # two full regions, then one that the watchdog closes because lane 5 sends nothing
        done = len(board.results)
        for step in range(3):
            words = self.generator.region("full")["words"]
            number = self.number()
            for lane in range(F.LANES):
                if step < 2 or lane != self.missing_lane:
                    self.queue(lane, frame(number, words[lane::F.LANES], upper=self.rng.getrandbits(56)))
        await wait_until(self, lambda: len(board.results) == done + 2 and receiver.open, "the third region open")
        opened, previous_t0 = receiver.open_cycle, receiver.last_t0
        await self.registers.write(C.COMMIT, 1)
        if not receiver.open or not (config.requested or config.pending):
            board.error("the COMMIT write did not stay pending over the third region")

        # The close is known from the opening cycle, early enough to set up the read in S - 1.
        t0 = max(opened + self.watchdog - 1, previous_t0 + F.INTERVAL)
        swap = t0 + 1
        done_cycle, value, error = await self.apb_by_hand(swap - 1, C.CDF0 + 4 * index)
        first = self.first_access_after(swap - 2)
        closed = board.results[-1]
        if len(board.results) != done + 3 or closed.t0 != t0 or F.FLG_TIMEOUT not in closed.flags:
            board.error(f"the third region closed in {closed.t0}, expected a watchdog close in {t0}")
        if config.status_bank is not None or config.active_bank != 0:
            board.error(f"bank {config.active_bank} active after the commit, expected bank 0")
        if first != swap:
            board.error(f"table read had its first access cycle in {first}, meant for S = {swap}")

        # A read with its first access in S takes the shadow bank of S, which becomes active, and finds it free
        self.logger.info(f"swap at the end of {swap}: table read of entry {index} with first access S + "
                         f"{first - swap} completed in S + {done_cycle - swap} with {value}, entries "
                         f"{active_table[index]} (active before the swap) and {shadow_table[index]}")
        if error or value != shadow_table[index]:
            board.error(f"table read of entry {index} in the swap cycle returned {value} (pslverr {error}), expected "
                        f"{shadow_table[index]} from the shadow bank of that cycle, not {active_table[index]}")
        if done_cycle != first + TABLE_READ_WAITS:
            board.error(f"table read with first access in S completed in S + {done_cycle - swap}, expected "
                        f"S + {TABLE_READ_WAITS} with a free bank")

        # The next read takes the new shadow bank, which the regions in flight still read
        setup = done_cycle + 1
        done_cycle, value, error = await self.apb_by_hand(setup, C.CDF0 + 4 * index)
        first = self.first_access_after(setup)
        bound = swap + BANK_FREE + TABLE_READ_WAITS
        self.logger.info(f"table read of entry {index} with first access S + {first - swap} completed in "
                         f"S + {done_cycle - swap} with {value}, bound S + {bound - swap}")
        if error or value != active_table[index]:
            board.error(f"table read of entry {index} after the swap returned {value} (pslverr {error}), expected "
                        f"{active_table[index]} from the bank active before the swap, not {shadow_table[index]}")
        if not first + TABLE_READ_WAITS <= done_cycle <= bound:
            board.error(f"table read with first access S + {first - swap} completed in S + {done_cycle - swap}, "
                        f"expected S + {first - swap + TABLE_READ_WAITS} to S + {bound - swap}")
        await self.registers.read_checked(C.STATUS)
        await self.drain()


# LATENESS AT A CLOSE WITH A HELD HEADER
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class HeldHeaderKeepsLateness(InterfaceTest):
    """A watchdog close raises m on a lane that sent nothing and not on a lane that holds a header."""

    seed = 608
    watchdog = 60
    holder = 1
    absent = 4

    async def body(self):
        board = self.scoreboard
        holder, absent = self.holder, self.absent
        others = [lane for lane in range(F.LANES) if lane not in (holder, absent)]
        await self.commit(WATCHDOG=self.watchdog)
        start = len(board.results)
        for sink in self.bench.sinks:
            sink.clear()
        baseline = await self.registers.read_checked(C.CNT0 + 4 * C.CNT_DISCARD)

        # regions 0 to 3 on every lane
        for lane in range(F.LANES):
            for number in range(4):
                self.queue(lane, self.region_frame(number))
        await self.wait_regions(start + 4)

        # E = 4: lane 1 holds 5 once, lane 4 sends nothing, the others take 6
        self.queue(holder, self.region_frame(5))
        for lane in others:
            self.queue(lane, self.region_frame(6))
        await self.wait_regions(start + 5)
        closed = board.results[-1].closed
        if not closed.timeout or closed.headers.get(holder) != 5 or absent in closed.headers:
            board.error(f"region {closed.number} closed with timeout {closed.timeout} and headers {closed.headers}, "
                        f"expected a watchdog close with lane {holder} holding 5 and nothing from lane {absent}")

        # E = 7 after the close: d = -9 is taken on the holder and behind on the absent lane
        late = (7 - BEHIND_MAX - 1) % 256
        for number in (4, late, 7, 8, 9):
            self.queue(absent, self.region_frame(number))
        for number in (late, 7, 8, 9):
            self.queue(holder, self.region_frame(number))
        for lane in others:
            for number in (7, 8, 9):
                self.queue(lane, self.region_frame(number))
        await self.drain()

        expected = [(0, set()), (1, set()), (2, set()), (3, set()), (6, {F.FLG_REGNUM, F.FLG_TIMEOUT}),
                    (7, {F.FLG_REGNUM}), (8, set()), (9, set())]
        self.check_regions(start, expected)

        # held 5 and then 7 on lane 1, the late 4 and d = -9 on lane 4
        await self.check_counters(((C.CNT_DISCARD, baseline + 4), (C.CNT_REGNUM0 + holder, 2),
                                   (C.CNT_REGNUM0 + absent, 0), (C.CNT_WATCHDOG, 1), (C.CNT_BAD, 2)))


# COUNTERS 6 AND 7 ON BAD REGIONS
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class PileupCountersOnBadRegions(InterfaceTest):
    """Counters 6 and 7 count regions with a CRC error, read one cycle before and in the first cycle that shows them."""

    seed = 609

    def region_words(self):
        rng = self.rng

        def candidate(z0, identity):
            return F.pack(rng.randint(8, 200), rng.randint(-300, 300), rng.randint(-700, 700), z0, identity)

        # 50 PV charged and 48 neutrals exceed the 96 neighbor entries
        words = [candidate(rng.randint(-6, 6), F.ID_CHHAD) for _ in range(50)]
        words += [candidate(200, F.ID_CHHAD) for _ in range(10)]
        words += [candidate(0, F.ID_PHOTON) for _ in range(48)]
        rng.shuffle(words)
        return words

    async def body(self):
        board = self.scoreboard
        await self.registers.load_default_mode(amode=True)
        for index in (C.CNT_PV, C.CNT_CAPPED):
            await self.registers.write(C.CNT0 + 4 * index, 0)
        start = len(board.results)

        for step, (index, offset) in enumerate([(C.CNT_PV, 1), (C.CNT_PV, 2), (C.CNT_CAPPED, 1),
                                                (C.CNT_CAPPED, 2)]):
            done = len(board.results)
            words = self.region_words()
            number = self.number()
            corrupt = step % F.LANES
            for lane in range(F.LANES):
                self.queue(lane, frame(number, words[lane::F.LANES], upper=self.rng.getrandbits(56),
                                       corrupt=lane == corrupt))
            await self.wait_regions(done + 1)
            result = board.results[-1]
            if not result.bad or F.FLG_CRC not in result.flags or not result.pv or not result.capped:
                board.error(f"region {result.number}: flags {sorted(result.flags)}, {len(result.pv)} PV charged, "
                            f"capped {result.capped}, expected a CRC error with PV charged and a capped list")

            # read data taken in T0 + 48, which must not show the region, or in T0 + 49, which must
            taken = result.t0 + CLASSIFY_COUNT + offset
            _, value, _ = await self.apb_by_hand(taken - 1, C.CNT0 + 4 * index)
            model = self.model_read(C.CNT0 + 4 * index)
            counted = [item for item in board.results[start:] if item.t0 + CLASSIFY_COUNT <= taken - COUNTER_LAG]
            expected = sum(len(item.pv) if index == C.CNT_PV else int(item.capped) for item in counted)
            self.logger.info(f"counter {index} read at T0 + {CLASSIFY_COUNT + offset} of region {result.number}: "
                             f"{value}, model {model}, expected {expected}")
            if self.first_access_after(taken - 2) != taken:
                board.error(f"counter {index} read had its first access in {self.first_access_after(taken - 2)}, "
                            f"meant for {taken}")
            if value != model or value != expected:
                board.error(f"counter {index} read at T0 + {CLASSIFY_COUNT + offset} of bad region {result.number} "
                            f"reads {value}, model {model}, expected {expected}")
        await self.drain()
        await self.registers.counters([C.CNT_PV, C.CNT_CAPPED, C.CNT_BAD, C.CNT_REGIONS])


# COMMIT WRITE AS A COMMIT TAKES EFFECT
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class CommitWriteAsCommitTakesEffect(InterfaceTest):
    """A COMMIT write that completes one cycle before, in and one cycle after the cycle in which a commit pending
    over a region takes effect, with the next region opening in the cycle after that region's T0."""

    seed = 610
    after_t0 = 1  # a commit pending at T0 takes effect at the end of T0 + 1
    poll_limit = 40

    def region(self):
        number = self.number()
        for lane in range(F.LANES):
            words = [charged(self.rng.randint(5, 400)) for _ in range(2)]
            self.queue(lane, frame(number, words, upper=self.rng.getrandbits(56)))

    async def meet(self, offset, k):
        board = self.scoreboard
        config = board.model.config
        receiver = board.model.receiver

        # first commit pending over the second of three back-to-back regions
        await self.registers.write(C.CTRL, k << 8 | 1)
        done = len(board.results)
        for _ in range(3):
            self.region()
        await wait_until(self, lambda: len(board.results) == done + 1 and receiver.open, "the second region open")
        await self.registers.write(C.COMMIT, 1)
        if not receiver.open or not (config.pending or config.requested):
            board.error("the first COMMIT write did not stay pending over the second region")

        # The second region's last trailers are held until 36 cycles after the first T0, so its T0 is known here.
        t0 = board.results[-1].t0 + F.INTERVAL
        written = t0 + self.after_t0 + offset
        done_cycle, _, error = await self.apb_by_hand(written - 2, C.COMMIT, True, 1)
        if done_cycle != written or error:
            board.error(f"second COMMIT write completed in {done_cycle} (pslverr {error}), meant for {written}")

        # pending state and a shadow write while the third region is open
        shown = []
        await self.registers.read_checked(C.COMMIT)
        shown.append((board.first_access[-1][0], self.model_read(C.COMMIT)))
        await self.registers.read_checked(C.STATUS)
        setup = board.cycle + 2
        _, _, refused = await self.apb_by_hand(setup, C.CTRL, True, (k + 20) << 8 | 1)
        _, model_result = self.registers.last_model(C.CTRL)
        model_refused = model_result is not None and model_result[1]
        if model_result is None or refused != int(model_refused):
            board.error(f"CTRL write set up in {setup}: pslverr {refused}, model {model_result}")
        for _ in range(self.poll_limit):
            await self.registers.read_checked(C.COMMIT)
            shown.append((board.first_access[-1][0], self.model_read(C.COMMIT)))
            await self.registers.read_checked(C.STATUS)
            if not self.model_read(C.COMMIT):
                break
        else:
            board.error(f"COMMIT still reads pending {self.poll_limit} reads after the second write")

        # the case as the model gives it
        await self.wait_regions(done + 3)
        second, third = board.results[done + 1], board.results[done + 2]
        pending = [cycle for cycle, value in shown if value]
        self.logger.info(f"offset {offset}: second T0 {second.t0}, third region open in {third.closed.open_cycle} "
                         f"with T0 {third.t0}, COMMIT write completed in {done_cycle}, CTRL write pslverr "
                         f"{refused}, model COMMIT reads (first access, value) {shown}")
        if second.t0 != t0 or third.closed.open_cycle != t0 + 1:
            board.error(f"second region T0 {second.t0} and third opening cycle {third.closed.open_cycle}, "
                        f"meant for {t0} and {t0 + 1}")
        if (offset >= 0) != bool(pending and model_refused):
            board.error(f"offset {offset}: the model shows COMMIT pending in {pending} and CTRL refused "
                        f"{model_refused}, where the interface note gives a new commit only for offsets 0 and 1")
        if pending and max(pending) > third.t0 + self.after_t0:
            board.error(f"COMMIT reads pending in {max(pending)}, after the third region's commit at {third.t0}")

    async def body(self):
        self.bench.source_steady()
        for offset, k in ((-1, 3), (0, 4), (1, 5)):
            await self.meet(offset, k)
        await self.drain()
        await self.registers.read_checked(C.STATUS)
