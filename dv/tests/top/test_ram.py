from collections import Counter

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from avp_env import DEFAULT_IVARS, DEFAULT_MEANS, AvpTest
from avp_model import config as C
from avp_model import fields as F
from avp_model import numeric as N

TIMEOUT_US = 2000

# CDF TABLES
# Entries hold 0 to 256, and bits 9:8 of the CDF index select the quarter of the table
QUARTER = 256
QUARTERS = 4
WEIGHT_LEVELS = 257
SECOND_TABLE_OFFSET = 32
REWRITE_STEP = 16

# Readback visits the four quarters at each low address in turn. A read at position p is followed by
# a write to the entry at p + 1, p + 2 or p + 3 (other quarters) or p + 4 or p + 8 (same quarter),
# which is read later in the same pass.
QUARTER_ORDER = (0, 2, 1, 3)
READ_ORDER = [quarter * QUARTER + low for low in range(QUARTER) for quarter in QUARTER_ORDER]
REWRITE_OFFSETS = (1, 4, 2, 8, 3)
READ_PATTERN = 16  # positions 0-7 back to back, 8-11 idle after, 12-15 write after
IDLE_GAPS = (2, 3, 4, 6)

# REGIONS FOR THE WEIGHT PATH
# Each zone has one PV charged and twelve neutrals in its cone (radius 91), displaced in phi
ZONE_ETAS = (150, -458, 630, -900)
ZONE_PHIS = (-540, -180, 180, 540)
NEUTRAL_OFFSETS = (2, 3, 4, 6, 8, 11, 16, 23, 32, 45, 64, 90)
FLOOR2 = 4  # reset value

# Charged pT, inverse variance and pivot of each zone. The zone mean lies between the alphas of the
# neutrals at the pivot offset and the next one, so the nearer neutrals are above it (quarters 0 and 1)
# and the farther below (quarters 2 and 3), while the inverse variance spreads the exponents.
WEIGHT_SETS = (
    ((40, 40, 40, 40), (1024, 4096, 256, 16384), (5, 5, 5, 5)),
    ((400, 100, 40, 200), (4096, 1024, 16384, 2048), (3, 7, 5, 8)),
)

# REGIONS FOR THE DELAY BUFFERS
FULL_CANDIDATES = 72
FULL_PT = 1000
REGION_PT_STEP = 80
BUFFER_TAGS = 4  # each lane buffer holds 32 rank pairs of four regions


def quarter_table(offset):
    """Weights that differ from both neighbors and from the other three quarters at the same low address."""
    return [(index % QUARTER + 64 * (index // QUARTER) + offset) % WEIGHT_LEVELS for index in range(C.CDF_ENTRIES)]


def zone_alpha(pt, offset):
    return N.alpha_of_sum(N.pair_term(pt, max(offset * offset, FLOOR2)))


class RamTest(AvpTest):
    # TABLE ACCESS
    async def write_table(self, table, order):
        for index in order:
            self.bench.apb.write_nowait(C.CDF0 + 4 * index, table[index])
        await self.bench.apb.wait()
        return list(table)

    async def read_entry(self, expected, index):
        bank = self.scoreboard.model.config.active_bank ^ 1
        value = await self.registers.read(C.CDF0 + 4 * index)
        self.entries_read.add((bank, index))
        if value != expected[index]:
            self.scoreboard.error(f"CDF entry {index} of bank {bank} (quarter {index // QUARTER}) reads {value}, "
                                  f"written {expected[index]}")

    async def read_back(self, expected, rewrite=False):
        for position, index in enumerate(READ_ORDER):
            await self.read_entry(expected, index)
            kind = position % READ_PATTERN
            if kind >= 12 and rewrite:
                offset = REWRITE_OFFSETS[(position // 4) % len(REWRITE_OFFSETS)]
                if position + offset < len(READ_ORDER):
                    target = READ_ORDER[position + offset]
                    expected[target] = (expected[target] + REWRITE_STEP) % WEIGHT_LEVELS
                    await self.registers.write(C.CDF0 + 4 * target, expected[target])
            elif kind >= 8:
                # The master drops psel on the first of these edges, so there is at least one idle cycle
                await ClockCycles(self.dut.clk, IDLE_GAPS[kind % 4])

    # CONFIGURATION
    async def load_zones(self, means, ivars):
        for zone in range(F.ZONES):
            await self.registers.write(C.PU_MEAN0 + 4 * zone, means[zone] & 0xFFFF)
            await self.registers.write(C.PU_IVAR0 + 4 * zone, ivars[zone])
            await self.registers.write(C.THRESH0 + 4 * zone, 0)
        await self.registers.write(C.CTRL, F.KMAX << 8)

    async def commit(self):
        await self.registers.write(C.COMMIT, 1)
        await self.registers.wait_commit()
        await self.registers.read_checked(C.STATUS)
        self.logger.info(f"bank {self.scoreboard.model.config.active_bank} active after the commit")


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class CdfEveryEntry(RamTest):
    seed = 1301

    async def body(self):
        self.entries_read = set()
        first = quarter_table(0)
        second = quarter_table(SECOND_TABLE_OFFSET)

        # first table, written in index order
        kept = await self.write_table(first, range(C.CDF_ENTRIES))
        await self.read_back(kept, rewrite=True)
        await self.load_zones(DEFAULT_MEANS, DEFAULT_IVARS)
        await self.commit()

        # second table into the other bank, written from the top down while regions weigh with the first
        traffic = cocotb.start_soon(self.send_generated("typical", count=4))
        table = await self.write_table(second, reversed(range(C.CDF_ENTRIES)))
        await self.read_back(table, rewrite=True)
        await traffic
        await self.drain()
        await self.commit()

        # first bank again after two swaps, beside regions on the second
        traffic = cocotb.start_soon(self.send_generated("typical", count=4))
        await self.read_back(kept)
        await traffic

        for bank in range(2):
            read = sum(1 for entry in self.entries_read if entry[0] == bank)
            self.logger.info(f"bank {bank}: {read} of {C.CDF_ENTRIES} entries read back")
            if read != C.CDF_ENTRIES:
                self.scoreboard.error(f"only {read} of the {C.CDF_ENTRIES} entries of bank {bank} were read back")


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class CdfQuartersBothLanes(RamTest):
    seed = 1302

    def weight_region(self, charged_pt):
        charged = [F.pack(charged_pt[zone], ZONE_ETAS[zone], ZONE_PHIS[zone], 0, F.ID_CHHAD)
                   for zone in range(F.ZONES)]

        # Rotating the zones from step to step puts each zone's neutrals on even and odd slots
        neutrals = [None] * (F.ZONES * len(NEUTRAL_OFFSETS))
        for step, offset in enumerate(NEUTRAL_OFFSETS):
            sign = 1 if step % 2 else -1
            for zone in range(F.ZONES):
                ident = F.ID_NEHAD if zone % 2 else F.ID_PHOTON
                word = F.pack(60 + 4 * step + zone, ZONE_ETAS[zone], ZONE_PHIS[zone] + sign * offset, 0, ident)
                neutrals[F.ZONES * step + (zone + step) % F.ZONES] = word
        return charged + neutrals

    async def body(self):
        board = self.scoreboard
        start = len(board.results)
        for offset in (0, SECOND_TABLE_OFFSET):
            await self.write_table(quarter_table(offset), range(C.CDF_ENTRIES))
            for charged_pt, ivars, pivots in WEIGHT_SETS:
                means = [(zone_alpha(pt, NEUTRAL_OFFSETS[pivot]) + zone_alpha(pt, NEUTRAL_OFFSETS[pivot + 1])) // 2
                         for pt, pivot in zip(charged_pt, pivots)]
                await self.load_zones(means, ivars)
                await self.commit()
                await self.send_region(self.weight_region(charged_pt), shuffle=False)
                await self.drain()

        # quarters reached by bank and weight lane, slot j being on lane j mod 2
        reached = Counter()
        for result in board.results[start:]:
            expected = F.ZONES * (1 + len(NEUTRAL_OFFSETS))
            if result.count != expected:
                board.error(f"region {result.number} sent {result.count} candidates, expected {expected}")
            for slot, neutral in enumerate(result.neutrals):
                if neutral.cdf_code is not None:
                    reached[(result.record.cdf_bank, slot % 2, neutral.cdf_code // QUARTER)] += 1
        for bank in range(2):
            for lane in range(2):
                counts = [reached[(bank, lane, quarter)] for quarter in range(QUARTERS)]
                self.logger.info(f"bank {bank} weight lane {lane}: neutrals per quarter {counts}")
                missing = [quarter for quarter in range(QUARTERS) if not counts[quarter]]
                if missing:
                    board.error(f"bank {bank} weight lane {lane}: no neutral reached quarters {missing}")


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class DelayBufferFullRegions(RamTest):
    seed = 1303

    def full_region(self, region):
        words = []
        for position in range(FULL_CANDIDATES):
            ident = F.ID_CHHAD if position % 9 < 5 else F.ID_PHOTON
            pt = FULL_PT + REGION_PT_STEP * region + position
            words.append(F.pack(pt, self.rng.randint(-2048, 2047), self.rng.randint(-720, 719),
                                self.rng.randint(-512, 511), ident, self.rng.getrandbits(5)))
        self.rng.shuffle(words)
        return words

    async def send_full(self, count):
        for _ in range(count):
            await self.send_region(self.full_region(self.regions_sent), shuffle=False)
            self.regions_sent += 1

    def drops(self):
        counters = self.scoreboard.model.config.counters
        return [counters[C.CNT_DROP0 + lane] for lane in range(F.OUT_LANES)]

    async def body(self):
        board = self.scoreboard
        self.regions_sent = 0
        self.bench.source_steady()

        # every entry of both buffers, four regions in a row at full rate
        start = len(board.results)
        words = board.words_checked
        await self.send_full(BUFFER_TAGS)
        await self.drain()
        sent = [result.count for result in board.results[start:]]
        checked = board.words_checked - words
        self.logger.info(f"full rate: candidates sent per region {sent}, {checked} words checked")
        if sent != [F.KMAX] * BUFFER_TAGS or checked != BUFFER_TAGS * (F.KMAX + F.OUT_LANES):
            board.error(f"full-rate regions sent {sent} candidates and {checked} words were checked, expected "
                        f"{F.KMAX} per region and {BUFFER_TAGS * (F.KMAX + F.OUT_LANES)} words")

        # random backpressure, words held in the output FIFOs
        self.bench.sink_backpressure(0.1, self.seed)
        await self.send_full(BUFFER_TAGS)
        await self.drain()
        self.logger.info(f"random backpressure: words dropped per lane so far {self.drops()}")

        # both lanes stopped in the middle of a frame
        done = len(board.results)
        await self.send_full(2)
        await self.wait_regions(done + 1)
        await ClockCycles(self.dut.clk, F.LATENCY + 8)
        for sink in self.bench.sinks:
            sink.pause = True
        await ClockCycles(self.dut.clk, 40)
        self.bench.sink_release()
        await self.send_full(2)
        await self.drain()
        self.logger.info(f"stall: words dropped per lane {self.drops()}")
        await self.registers.counters([C.CNT_DROP0, C.CNT_DROP0 + 1, C.CNT_LOST0, C.CNT_LOST0 + 1])
