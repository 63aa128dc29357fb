import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from avp_env import DEFAULT_IVARS, DEFAULT_MEANS
from avp_coverage import median_zone
from avp_model import config as C
from avp_model import fields as F
from avp_model import floatpath
from avp_model import standard_cdf_table
from avp_sources import wait_until
from test_interface import ResetTest
from test_running import CTRL_AMODE, CTRL_PUMODE, RunningTest
from workload import frame

TIMEOUT_US = 3000
CTRL_BYPASS = 1
CTRL_MEDIAN = C.PUMODE_MEDIAN << C.PUMODE_SHIFT
CTRL_RESERVED = C.PUMODE_RESERVED << C.PUMODE_SHIFT
MEDMIN, MED_MEAN0, MED_IVAR0, MED_STAT, MED_COUNT = C.MEDMIN, C.MED_MEAN0, C.MED_IVAR0, C.MED_STAT, C.MED_COUNT
MEDMIN_RESET = C.SHADOW_RESET[C.MEDMIN]
CNT_RESERVED, CNT_FALLBACK = C.CNT_RESERVED_MODE, C.CNT_FALLBACK

# The readback registers change at the end of T0 + 129 and counter 31 counts in T0 + 129
MED_PUBLISH = 129
COUNTER_LAG = 2

# STIMULUS GEOMETRY
ZONE_ETA = (100, 450, 630, 900)  # inside zones 0 to 3 with the reset boundaries
ZONE_PHI = (-540, -180, 180, 540)
PV_PT = 800
PU_PT = 6
PU_Z0 = 300
SPREAD = (4, 9, 15, 23, 33, 45, 58, 70, 80, 86, 6, 12, 19, 28, 39, 51)  # distinct phi offsets
FULL_RUN = 10


def charged(pt, eta=0, phi=0, z0=0):
    return F.pack(pt, eta, phi, z0, F.ID_CHHAD)


def neutral(pt, eta=0, phi=0):
    return F.pack(pt, eta, phi, 0, F.ID_PHOTON)


def primaries(zone):
    eta, phi = ZONE_ETA[zone], ZONE_PHI[zone]
    return [charged(PV_PT, eta, phi, 0), charged(PV_PT // 2, eta, phi + 30, 0)]


def pileup(zone, offsets):
    """PU charged at the given phi offsets from the zone's PV charged. Equal offsets give equal alphas."""
    eta, phi = ZONE_ETA[zone], ZONE_PHI[zone]
    return [charged(PU_PT, eta, phi + offset, PU_Z0) for offset in offsets]


def neutrals(zone, count):
    eta, phi = ZONE_ETA[zone], ZONE_PHI[zone]
    return [neutral(30 + 11 * k, eta + (k % 3) * 4 - 4, phi - 10 - 13 * k) for k in range(count)]


def zone_region(offsets, neutral_count=3, zones=range(F.ZONES)):
    """PV charged and neutrals in the given zones, then the PU charged of each zone in arrival order.

    offsets maps a zone to the phi offsets of its PU charged. Every other listed zone gets no sample.
    """
    words = []
    for zone in zones:
        words += primaries(zone) + neutrals(zone, neutral_count)
    for zone, zone_offsets in sorted(offsets.items()):
        words += pileup(zone, zone_offsets)
    return words


def slot_region(rng, neutral_count, charged_count=F.NCH):
    """Four zone clusters with the PU charged interleaved over the zones, so every zone gets slots."""
    words = []
    for zone in range(F.ZONES):
        words += primaries(zone) + neutrals(zone, neutral_count // F.ZONES)
    words += [neutral(40, ZONE_ETA[0], ZONE_PHI[0] + 20)] * (neutral_count % F.ZONES)
    spare = charged_count - 2 * F.ZONES
    for position in range(spare):
        zone = position % F.ZONES
        words += pileup(zone, [rng.choice(SPREAD) * rng.choice([-1, 1])])
    return words


def pumode_of(record):
    return int(record.pumode)


def median_region(result):
    return result.record.median


# BASE
class MedianTest(RunningTest, ResetTest):
    """Median-mode helpers on top of the running-estimate and reset helpers."""

    def build_phase(self):
        super().build_phase()
        self.medmin = MEDMIN_RESET
        self.fallbacks = 0
        self.last_median = None

    async def load_median_mode(self, medmin=None, means=DEFAULT_MEANS, ivars=DEFAULT_IVARS, k=64, amode=False,
                               thresholds=(0, 0, 0, 0)):
        for index, value in enumerate(standard_cdf_table()):
            self.bench.apb.write_nowait(C.CDF0 + 4 * index, value)
        self.write_constants(means, ivars, thresholds=thresholds)
        if medmin is not None:
            await self.write_medmin(medmin)
        await self.set_mode(CTRL_MEDIAN | (CTRL_AMODE if amode else 0), k)

    async def write_medmin(self, value):
        await self.registers.write(MEDMIN, value)
        field = value & 0x3F
        self.medmin = min(max(field, C.MEDMIN_MIN), C.MEDMIN_MAX)

    async def set_medmin(self, value):
        await self.write_medmin(value)
        await self.registers.write(C.COMMIT, 1)
        await self.registers.wait_commit()

    # EXPECTED RESULTS FROM THE MEDIAN RULE
    def expected_median(self, result, medmin=None):
        """(means, ivars, status, counts) of a median region from the model's samples and the median rule."""
        medmin = self.medmin if medmin is None else medmin
        record = result.record
        means, ivars, status, counts = [], [], 0, 0
        for zone in range(F.ZONES):
            alphas = [alpha for sample_zone, alpha in result.samples if sample_zone == zone]
            outcome = median_zone(alphas, medmin, record.pu_means[zone], record.pu_ivars[zone])
            means.append(outcome.mean)
            ivars.append(outcome.ivar)
            status |= int(outcome.fallback) << zone
            counts |= len(alphas) << (8 * zone)
        return means, ivars, status, counts

    def note_regions(self, results, medmin=None):
        """Track what the readback registers and counter 31 must show after these regions."""
        for result in results:
            if not median_region(result):
                continue
            expected = self.expected_median(result, medmin)
            report = result.median
            modelled = (list(report.means), list(report.ivars),
                        sum(int(bit) << zone for zone, bit in enumerate(report.fallback)),
                        sum(count << (8 * zone) for zone, count in enumerate(report.counts)))
            if modelled != expected:
                self.scoreboard.error(f"region {result.number}: the model gives (means, ivars, status, counts) "
                                      f"{modelled}, the median rule {expected}")
            if not result.bad:
                self.last_median = expected
                self.fallbacks += bin(expected[2]).count("1")

    async def read_median(self):
        means = [C.signed16(await self.registers.read_checked(MED_MEAN0 + 4 * zone, f"MED_MEAN{zone}"))
                 for zone in range(F.ZONES)]
        ivars = [await self.registers.read_checked(MED_IVAR0 + 4 * zone, f"MED_IVAR{zone}")
                 for zone in range(F.ZONES)]
        status = await self.registers.read_checked(MED_STAT, "MED_STAT")
        counts = await self.registers.read_checked(MED_COUNT, "MED_COUNT")
        return means, ivars, status, counts

    async def check_median(self, label):
        """Read the readback registers and counter 31, and hold them to the median rule."""
        seen = await self.read_median()
        want = self.last_median or ([0] * F.ZONES, [0xFFFF] * F.ZONES, 0, 0)
        if tuple(seen) != tuple(want):
            self.scoreboard.error(f"{label}: readback (means, ivars, status, counts) {seen}, the median rule "
                                  f"gives {want}")
        count = await self.registers.read_checked(C.CNT0 + 4 * CNT_FALLBACK, "counter 31")
        if count != self.fallbacks:
            self.scoreboard.error(f"{label}: counter 31 reads {count}, {self.fallbacks} zones fell back")
        return seen

    async def region_checked(self, words, label, **options):
        """Send one region, let it pass, and check the readback registers."""
        done = len(self.scoreboard.results)
        await self.send_region(words, **options)
        await self.drain()
        results = self.scoreboard.results[done:]
        self.note_regions(results)
        await self.check_median(label)
        return results

    def long_lane_frames(self, words, length):
        """One lane carries length candidates and the others share the rest, so T0 follows that lane."""
        number = self.number()
        split = [list(words[:length])] + [[] for _ in range(F.LANES - 1)]
        for position, word in enumerate(words[length:]):
            split[1 + position % (F.LANES - 1)].append(word)
        return [frame(number, part, upper=self.rng.getrandbits(56)) for part in split]

    async def full_rate(self, regions):
        """Send the regions back to back, one word a cycle on every lane, and check the spacing and latency."""
        board = self.scoreboard
        self.bench.source_steady()
        self.bench.sink_release()
        done, checks = len(board.results), board.latency_checked
        for words in regions:
            await self.send_region(words, shuffle=False)
        await self.drain()
        results = board.results[done:]
        spacing = [b.t0 - a.t0 for a, b in zip(results, results[1:])]
        self.logger.info(f"T0 spacing {spacing}, {board.latency_checked - checks} latency checks")
        if len(results) != len(regions) or spacing[1:] != [F.INTERVAL] * (len(spacing) - 1):
            board.error(f"{len(results)} of {len(regions)} regions, T0 spacing {spacing}, expected "
                        f"{F.INTERVAL} after the first")
        if board.latency_checked - checks != F.OUT_LANES * len(regions):
            board.error(f"{board.latency_checked - checks} latency checks for {len(regions)} regions on "
                        f"{F.OUT_LANES} lanes")
        return results


# COUNTS, TIES AND THE CLAMP
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class MedianCountsAndTies(MedianTest):
    seed = 401

    async def body(self):
        await self.load_median_mode(medmin=4)
        cases = [
            ("odd, even, ties, equal", {0: SPREAD[:5], 1: SPREAD[:6], 2: [9, 9, 33, 33, 33, 70, 70], 3: [23] * 4}),
            ("even, ties across the sign, equal, odd",
             {0: SPREAD[:8], 1: [-20, 20, -40, 40, -40, 60, 9, -9, 80], 2: [15] * 4, 3: SPREAD[3:8]}),
            ("median inside a run of equal alphas",
             {0: [9, 23, 23, 23, 58, 70], 1: [9, 23, 23, 23, 58], 2: [33, 33, 9, 9], 3: [45, 4, 45, 4, 45]}),
            ("two samples and twenty-two",
             {0: [15, 58], 1: [(k % 16) * 5 + 4 for k in range(22)], 2: [6] * 4, 3: SPREAD[:6]}),
        ]
        for label, offsets in cases:
            await self.region_checked(zone_region(offsets, neutral_count=2), label)
            self.logger.info(f"{label}: readback {self.last_median}")

        # the same regions back to back, at 36 cycles and with one long lane
        self.bench.source_steady()
        for _, offsets in cases:
            await self.send_region(zone_region(offsets, neutral_count=2), shuffle=False)
        for _, offsets in cases:
            words = zone_region(offsets, neutral_count=2)
            await self.send(self.long_lane_frames(words, min(45, len(words))))
        await self.drain()
        self.note_regions(self.scoreboard.results[-2 * len(cases):])
        await self.check_median("back to back")


# INVERSE VARIANCE SATURATION
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class MedianEqualSamples(MedianTest):
    seed = 402

    async def body(self):
        await self.load_median_mode(medmin=1)
        for count in (1, 2, 3, 4, 5, 6, 7, 10, 12):
            offsets = {0: [15] * count, 1: [9] * min(count, 5), 2: SPREAD[:4], 3: [33] * (13 - count)}
            await self.region_checked(zone_region(offsets), f"{count} equal samples in zone 0")
            self.logger.info(f"{count} equal samples: IVAR {self.last_median[1]}")
            if self.last_median[1][0] != 0xFFFF:
                self.scoreboard.error(f"{count} equal samples give IVAR {self.last_median[1][0]} by the median "
                                      f"rule, expected 65535 (samples {self.scoreboard.results[-1].samples})")


# THE FOLD AND THE NEXT REGIONS' SAMPLES
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RunningBackToBack(MedianTest):
    seed = 403

    async def run(self, spacing, count=12):
        board = self.scoreboard
        self.bench.source_steady()
        await self.set_mode(CTRL_PUMODE)
        done = len(board.results)
        for _ in range(count):
            words = slot_region(self.rng, neutral_count=20, charged_count=64)
            if spacing == F.INTERVAL:
                await self.send_region(words, shuffle=False)
            else:
                await self.send(self.long_lane_frames(words, spacing - 2))
        await self.drain()
        results = board.results[done:]
        gaps = [b.t0 - a.t0 for a, b in zip(results, results[1:])]
        self.logger.info(f"running regions at T0 spacing {gaps}")
        if len(results) != count or any(gap != spacing for gap in gaps[1:]):
            board.error(f"running regions at spacing {gaps}, expected {spacing} after the first")
        self.check_used(results, [0, 0] + [1] * (count - 2), f"back to back at {spacing}")
        if any(not result.samples for result in results):
            board.error(f"a region at spacing {spacing} had no samples")
        await self.read_estimate()

        # one fixed region ends the run
        await self.set_mode(0)
        await self.send_region(slot_region(self.rng, neutral_count=20, charged_count=64))
        await self.drain()

    async def body(self):
        await self.load_running_mode(shift=1)
        await self.run(F.INTERVAL)
        await self.run(47)


# SAMPLE COUNTS AND MEDMIN
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class MedianSampleCounts(MedianTest):
    seed = 404

    async def body(self):
        await self.load_median_mode()
        await self.check_median("reset values")
        await self.region_checked(zone_region({0: [23], 1: SPREAD[:3], 2: SPREAD[:4]}),
                                  "one, MEDMIN - 1, MEDMIN and no samples")
        await self.set_medmin(1)
        await self.region_checked(zone_region({0: [23], 1: [-45], 2: SPREAD[:2]}), "MEDMIN 1")
        await self.set_medmin(6)
        await self.region_checked(zone_region({0: SPREAD[:5], 1: SPREAD[:6], 2: SPREAD[:7], 3: [9]}), "MEDMIN 6")

        # MEDMIN 48 with 47 and 48 samples
        await self.set_medmin(C.MEDMIN_MAX)
        await self.region_checked(zone_region({1: [SPREAD[k % 10] for k in range(47)]}, neutral_count=0,
                                              zones=[1]) + neutrals(1, 1), "47 samples, MEDMIN 48")
        await self.region_checked(zone_region({1: [SPREAD[k % 10] for k in range(48)]}, neutral_count=0,
                                              zones=[1]), "48 samples, MEDMIN 48")
        await self.set_medmin(0)
        await self.region_checked(zone_region({3: [23]}), "MEDMIN written as 0")


# NO SAMPLES
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class MedianNoSamples(MedianTest):
    seed = 405

    async def body(self):
        await self.load_median_mode(medmin=1)
        full = []
        for zone in range(F.ZONES):
            full += primaries(zone) + neutrals(zone, 12)
        full += pileup(0, SPREAD) + pileup(2, SPREAD)
        await self.region_checked(full, "48 neutrals, every slot taken")
        await self.region_checked([neutral(50, ZONE_ETA[zone], ZONE_PHI[zone] + k) for zone in range(4)
                                   for k in range(3)], "no charged")
        await self.region_checked([], "empty region")
        await self.region_checked(self.generator.region("full")["words"], "generated full region")
        await self.region_checked(self.generator.region("overflow")["words"], "truncated region")


# ONE ZONE
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class MedianOneZone(MedianTest):
    seed = 406

    async def body(self):
        await self.load_median_mode(medmin=3)
        for zone in range(F.ZONES):
            await self.region_checked(zone_region({zone: SPREAD[:7]}, neutral_count=4), f"samples in zone {zone}")
        await self.region_checked(zone_region({2: SPREAD[:9]}, neutral_count=4, zones=[2]), "one zone alone")


# MODE CHANGES
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class MedianModeChanges(MedianTest):
    seed = 407

    async def sequence(self, gap):
        board = self.scoreboard
        await self.load_median_mode(medmin=2)
        await self.set_mode(0)
        self.bench.source_steady()
        start = len(board.results)

        async def traffic():
            for position in range(22):
                if position % 4 == 3:
                    words = self.generator.region("full")["words"]
                else:
                    words = slot_region(self.rng, neutral_count=12, charged_count=48)
                await self.send_region(words, gap=gap, shuffle=False)

        stream = cocotb.start_soon(traffic())
        # fixed, median, running, median
        for closed, bits in [(3, CTRL_MEDIAN), (8, CTRL_PUMODE), (14, CTRL_MEDIAN)]:
            await self.registers.write(C.CTRL, (64 << 8) | bits)
            await self.commit_in_region(start + closed)
            await self.registers.wait_commit()
        await stream
        await self.drain()
        results = board.results[start:]
        modes = [pumode_of(result.record) for result in results]
        gaps = [b.t0 - a.t0 for a, b in zip(results, results[1:])]
        self.logger.info(f"pileup modes {modes}, T0 spacing {gaps}")
        if modes != [0] * 4 + [2] * 5 + [1] * 6 + [2] * 7:
            board.error(f"pileup modes {modes}")
        self.check_used(results, [0] * 9 + [0, 0, 1, 1, 1, 1] + [0] * 7, f"mode changes with gap {gap}")
        if not gap and any(gap_ > F.INTERVAL for gap_ in gaps):
            board.error(f"traffic had an idle gap: {gaps}")
        self.note_regions(results)
        await self.read_estimate()
        await self.check_median(f"after the mode changes with gap {gap}")

        # a running region after the median ones restarts from its own record
        self.write_constants(means=(7000, 7200, 5000, 4500), ivars=(4000, 9000, 20000, 300), shift=2)
        await self.set_mode(CTRL_PUMODE)
        await self.region_checked(slot_region(self.rng, neutral_count=12, charged_count=48), "restart")
        restart = board.results[-1]
        means, ivars = await self.read_estimate()
        if not restart.estimate.restart:
            board.error("the running region after median regions did not restart")
        return means, ivars

    async def body(self):
        await self.sequence(0)
        await self.reset()
        self.fallbacks, self.last_median, self.medmin = 0, None, MEDMIN_RESET
        await self.sequence(150)


# BAD AND BYPASS REGIONS
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class MedianBadAndBypass(MedianTest):
    seed = 408

    async def body(self):
        board = self.scoreboard
        await self.load_median_mode(medmin=2)
        good = {0: SPREAD[:5], 1: SPREAD[:2], 2: [23] * 3}
        await self.region_checked(zone_region(good), "good median region")

        # CRC error on lane 3
        frames = self.frames_of(zone_region({0: SPREAD[5:], 1: [4], 3: SPREAD[:6]}))
        frames[3] = frame(self.next_number - 1, frames[3][1:-1], corrupt=True)
        done = len(board.results)
        await self.send(frames)
        await self.drain()
        bad = board.results[done]
        if not bad.bad or F.FLG_CRC not in bad.flags or not bad.samples:
            board.error(f"the CRC region had flags {sorted(bad.flags)} and {len(bad.samples)} samples")
        await self.check_median("after a bad median region")

        # bypass with the median pileup mode, also in the charged plus neutral mode
        await self.set_mode(CTRL_MEDIAN | CTRL_BYPASS)
        await self.region_checked(zone_region({0: SPREAD[:9], 3: SPREAD[:3]}), "bypass")
        await self.set_mode(CTRL_MEDIAN | CTRL_BYPASS | CTRL_AMODE)
        await self.region_checked(zone_region({2: SPREAD[:4]}), "bypass, charged plus neutral")
        await self.set_mode(CTRL_MEDIAN)
        await self.region_checked(zone_region({1: SPREAD[:8], 3: [9, 9]}), "median after bypass")

        # the charged plus neutral mode, where the neutrals are neighbors of the PU slots too
        await self.set_mode(CTRL_MEDIAN | CTRL_AMODE)
        await self.region_checked(zone_region({0: SPREAD[:6], 1: [23] * 5, 2: SPREAD[4:7]}, neutral_count=5),
                                  "median, charged plus neutral")


# RESERVED PUMODE
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class ReservedPumode(MedianTest):
    seed = 409

    async def body(self):
        board = self.scoreboard
        await self.load_median_mode()
        await self.set_mode(CTRL_RESERVED)
        value = await self.registers.read_checked(C.CTRL, "CTRL")
        if (value >> 2) & 3 != 3:
            board.error(f"CTRL reads {value:#x} after a write of PUMODE 3")
        expected = 0
        for _ in range(3):
            await self.region_checked(zone_region({0: SPREAD[:6], 2: SPREAD[:5]}), "PUMODE 3")
            expected += 1

        # bad, bypass and charged plus neutral regions with PUMODE 3
        frames = self.frames_of(zone_region({1: SPREAD[:5]}))
        frames[0] = frame(self.next_number - 1, frames[0][1:-1], corrupt=True)
        await self.send(frames)
        await self.drain()
        await self.set_mode(CTRL_RESERVED | CTRL_BYPASS)
        await self.send_region(self.generator.region("typical")["words"])
        await self.drain()
        await self.set_mode(CTRL_RESERVED | CTRL_AMODE)
        await self.send_region(zone_region({3: SPREAD[:5]}))
        await self.drain()
        await self.set_mode(CTRL_RESERVED | CTRL_AMODE | CTRL_BYPASS)
        await self.send_region(zone_region({0: SPREAD[:5]}))
        await self.drain()
        expected += 4
        reserved = [result for result in board.results if pumode_of(result.record) == 3]
        if len(reserved) != expected or any(result.pileup for result in reserved):
            board.error(f"{len(reserved)} regions held PUMODE 3, and "
                        f"{sum(bool(result.pileup) for result in reserved)} of them filled pileup slots")
        count = await self.registers.read_checked(C.CNT0 + 4 * CNT_RESERVED, "counter 30")
        if count != expected:
            board.error(f"counter 30 reads {count}, {expected} regions held PUMODE 3")
        await self.check_median("after PUMODE 3 regions")

        # a running region after PUMODE 3 is a first running region
        await self.set_mode(CTRL_PUMODE)
        await self.send_generated("typical", count=3)
        await self.drain()
        self.check_used(board.results[-3:], [0, 0, 1], "running after PUMODE 3")
        await self.read_estimate()
        await self.registers.counters([CNT_RESERVED, CNT_FALLBACK])


# REGISTERS AND THEIR TIMING
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class MedianRegisters(MedianTest):
    seed = 410

    async def first_cycle_transfer(self, address, write=False, data=0):
        """Reset, then a transfer set up in the first cycle after reset. Returns its data and error."""
        await self.drain()
        await RisingEdge(self.dut.clk)
        await self.assert_reset()
        first = await self.release()
        self.drive_setup(address, write, data)
        await RisingEdge(self.dut.clk)
        self.dut.apb_penable.value = 1
        done, value, error = await self.complete(f"transfer to {address:#06x} in the first cycle after reset")
        if done != first + 2:
            self.scoreboard.error(f"transfer to {address:#06x} set up in the first cycle after reset {first} "
                                  f"completed in {done}, expected {first + 2}")
        await self.send_sync()
        self.fallbacks, self.last_median, self.medmin = 0, None, MEDMIN_RESET
        return value, error

    async def read_at(self, offset, address, label):
        """A read whose first access cycle is T0 + offset of the region that completes next."""
        board = self.scoreboard
        done = len(board.results)
        await wait_until(self, lambda: len(board.results) > done, "the region's T0")
        t0 = board.results[done].t0
        _, value, error = await self.apb_by_hand(t0 + offset - 1, address)
        model = self.model_read(address)
        if value != model or error:
            board.error(f"{label} read at T0 + {offset}: {value} (pslverr {error}), model {model}")
        return value

    async def body(self):
        board = self.scoreboard

        # reset values
        for address, reset in [(MEDMIN, MEDMIN_RESET), (MED_STAT, 0), (MED_COUNT, 0),
                               *[(MED_MEAN0 + 4 * zone, 0) for zone in range(4)],
                               *[(MED_IVAR0 + 4 * zone, 0xFFFF) for zone in range(4)],
                               (C.CNT0 + 4 * CNT_RESERVED, 0), (C.CNT0 + 4 * CNT_FALLBACK, 0)]:
            value = await self.registers.read_checked(address)
            if value != reset:
                board.error(f"register {address:#06x} reads {value:#x} after reset, expected {reset:#x}")

        # MEDMIN storing rule
        for data in (0, 1, 2, 4, 47, 48, 49, 63, 64, 0x45, 0xFFFFFFC5, 0xFFFFFFFF):
            await self.write_medmin(data)
            value = await self.registers.read_checked(MEDMIN, "MEDMIN")
            if value != self.medmin:
                board.error(f"MEDMIN reads {value} after a write of {data:#x}, expected {self.medmin}")

        # the readback registers and counters 30 and 31 refuse writes
        for address in (MED_MEAN0, MED_IVAR0 + 12, MED_STAT, MED_COUNT):
            await self.registers.write(address, 0x1234)
            await self.registers.read_checked(address)
        await self.registers.write(C.CNT0 + 4 * CNT_FALLBACK, 0)

        # read timing of the readback registers and counter 31
        await self.load_median_mode(medmin=2)
        cases = [
            (MED_PUBLISH, MED_IVAR0, "MED_IVAR0", {0: [15] * 5, 1: SPREAD[:3]}),
            (MED_PUBLISH + 1, MED_IVAR0, "MED_IVAR0", {0: SPREAD[:4], 2: SPREAD[:5]}),
            (MED_PUBLISH, MED_STAT, "MED_STAT", {1: SPREAD[:5]}),
            (MED_PUBLISH + 1, MED_STAT, "MED_STAT", {0: SPREAD[:5], 3: [9]}),
            (MED_PUBLISH, MED_COUNT, "MED_COUNT", {2: SPREAD[:8], 3: [9, 9]}),
            (MED_PUBLISH + 1, MED_MEAN0 + 4, "MED_MEAN1", {1: SPREAD[3:9]}),
            (MED_PUBLISH + COUNTER_LAG - 1, C.CNT0 + 4 * CNT_FALLBACK, "counter 31", {0: SPREAD[:3]}),
            (MED_PUBLISH + COUNTER_LAG, C.CNT0 + 4 * CNT_FALLBACK, "counter 31", {3: SPREAD[:3]}),
        ]
        for offset, address, label, offsets in cases:
            before = self.last_median
            fallbacks = self.fallbacks
            await self.send_region(zone_region(offsets))
            value = await self.read_at(offset, address, label)
            await self.drain()
            self.note_regions(board.results[-1:])
            if address == C.CNT0 + 4 * CNT_FALLBACK:
                new = offset >= MED_PUBLISH + COUNTER_LAG
                want = self.fallbacks if new else fallbacks
            else:
                new = offset > MED_PUBLISH
                values = self.last_median if new else before
                want = self.readback_word(values, address)
            if value != want:
                board.error(f"{label} read at T0 + {offset}: {value:#x}, expected {want:#x} "
                            f"({'after' if new else 'before'} the region)")
            await self.check_median(f"after the {label} read at T0 + {offset}")

        # a write and a read in the first cycle after reset
        value, error = await self.first_cycle_transfer(MEDMIN, True, 37)
        self.medmin = 37
        stored = await self.registers.read_checked(MEDMIN, "MEDMIN")
        if error or stored != 37:
            board.error(f"MEDMIN write in the first cycle after reset: pslverr {error}, reads {stored}")
        await self.load_median_mode(medmin=2)
        await self.region_checked(zone_region({0: SPREAD[:5]}), "before the second reset")
        value, error = await self.first_cycle_transfer(MED_IVAR0 + 8)
        if error or value != 0xFFFF or value != self.model_read(MED_IVAR0 + 8):
            board.error(f"MED_IVAR2 read in the first cycle after reset: {value} (pslverr {error})")
        value, error = await self.first_cycle_transfer(MED_STAT)
        if error or value != 0:
            board.error(f"MED_STAT read in the first cycle after reset: {value} (pslverr {error})")
        await self.check_median("after reset")

    @staticmethod
    def readback_word(values, address):
        means, ivars, status, counts = values or ([0] * F.ZONES, [0xFFFF] * F.ZONES, 0, 0)
        if address == MED_STAT:
            return status
        if address == MED_COUNT:
            return counts
        if MED_MEAN0 <= address < MED_MEAN0 + 16:
            return means[(address - MED_MEAN0) // 4] & 0xFFFF
        return ivars[(address - MED_IVAR0) // 4]


# LATENCY AT FULL OCCUPANCY
class FullRateLatency(MedianTest):
    """Back-to-back full regions in one mode, each with its first word at exactly T0 + 180."""

    mode = 0

    def regions(self):
        regions = [self.generator.region("full")["words"] for _ in range(FULL_RUN)]
        if self.mode & (CTRL_PUMODE | CTRL_MEDIAN):
            # full charged with PU slots in every zone between the generated regions
            regions[1::2] = [slot_region(self.rng, neutral_count=24) for _ in regions[1::2]]
        return regions

    async def body(self):
        if self.mode & CTRL_MEDIAN:
            await self.load_median_mode(medmin=3)
        else:
            await self.load_running_mode()
        await self.set_mode(self.mode)
        results = await self.full_rate(self.regions())
        self.note_regions(results)
        if self.mode & CTRL_MEDIAN and not self.mode & CTRL_BYPASS:
            await self.check_median("after the full regions")
        if self.mode == CTRL_PUMODE:
            await self.read_estimate()


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class FullRateLatencyFixed(FullRateLatency):
    seed = 411
    mode = 0


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class FullRateLatencyRunning(FullRateLatency):
    seed = 412
    mode = CTRL_PUMODE


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class FullRateLatencyMedian(FullRateLatency):
    seed = 413
    mode = CTRL_MEDIAN


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class FullRateLatencyBypass(FullRateLatency):
    seed = 414
    mode = CTRL_BYPASS


# HOLDING FIFO AND ALPHA DELAY BUFFER
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class FullRegionsBypass(MedianTest):
    """Every kept candidate passes in bypass, 96 charged and 48 neutrals in every region."""

    seed = 416

    async def body(self):
        await self.set_mode(CTRL_BYPASS)
        regions = [self.generator.candidates(F.NCH, F.NNE) for _ in range(12)]
        results = await self.full_rate(regions)
        if any(result.passed != F.NCH + F.NNE for result in results):
            self.scoreboard.error(f"passed counts {[result.passed for result in results]}")


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class FullSlotsMedian(MedianTest):
    """Every row slot taken, 24 neutrals and 24 PU charged with a sample in every region."""

    seed = 417

    async def body(self):
        await self.load_median_mode(medmin=2)
        regions = [slot_region(self.rng, neutral_count=24) for _ in range(12)]
        results = await self.full_rate(regions)
        slots = [len(result.neutrals) + len(result.pileup) for result in results]
        if slots != [F.SLOTS] * len(results):
            self.scoreboard.error(f"row slots taken {slots}, expected {F.SLOTS} in every region")
        self.note_regions(results)
        await self.check_median("after the full regions")


# ACCURACY
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class MedianAccuracy(MedianTest):
    seed = 415

    async def body(self):
        await self.load_median_mode(medmin=3)
        for occupancy in ["full", "typical", "pileup", "quarter", "power", "pileup"] * 6:
            await self.send_generated(occupancy)
        await self.drain()
        board = self.scoreboard
        shares = board.output_accuracy()
        zones = [fallback for result in board.results if result.median is not None
                 for fallback in result.median.fallback]
        own = zones.count(False)
        text = (f"weight share {shares['weight_share']:.4f}, alpha share {shares['alpha_share']:.4f} "
                f"over {shares['neutrals']} output neutrals ({shares['in_cone']} with neighbors), "
                f"{shares['not_sent']} neutrals not sent, worst weight {shares['worst_weight'] * 256:.2f}/256, "
                f"worst alpha {shares['worst_alpha']:.4f}, {own} of {len(zones)} zones on their own median")
        self.logger.info(f"median mode: {text}")
        print(f"MEDIAN ACCURACY {text}")
        for label, own_zones in (("every neutral", False), ("zones on their own median", True)):
            modelled = floatpath.accuracy(board.results, median_zones=own_zones)
            self.logger.info(f"model weights, {label}: weight share {modelled['weight_share']:.4f}, alpha share "
                             f"{modelled['alpha_share']:.4f} over {modelled['neutrals']} neutrals")
        if not shares["neutrals"] or not shares["in_cone"] or not own:
            board.error(f"median-mode accuracy not measured: {text}")
        elif shares["weight_share"] < 0.99 or shares["alpha_share"] < 0.99:
            board.error(f"median-mode accuracy below 99%: {text}")


# ACCURACY ON THE ZONES' OWN MEDIANS
# Every region lies at eta 240 to 560 and the zone boundaries split it in four. The outer zones are the
# wider ones, because fewer of their PU charged have a PV charged in the cone.
DENSE_ETA = 400
DENSE_BOUNDS = (330, 400, 470)
DENSE_REGIONS = 90
DENSE_MEDMIN = 3
OWN_SHARE = 0.9
LEAST_SENT = 1000


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class MedianOwnAccuracy(MedianTest):
    seed = 418

    def own_zones(self, results):
        """Zones on their own median, by the floating-point path's sample count and by the model."""
        floating = modelled = 0
        for result in results:
            medmin = min(max(result.record.medmin, 1), F.SLOTS)
            for zone in range(F.ZONES):
                floating += floatpath.zone_alphas(result, zone).size >= medmin
            modelled += result.median.fallback.count(False)
        return floating, modelled

    async def body(self):
        board = self.scoreboard
        for index, bound in enumerate(DENSE_BOUNDS):
            self.bench.apb.write_nowait(C.ZONE_B0 + 4 * index, bound)
        await self.load_median_mode(medmin=DENSE_MEDMIN)
        done = len(board.results)
        for _ in range(DENSE_REGIONS):
            await self.send_region(self.generator.region("dense", center_eta=DENSE_ETA)["words"])
        await self.drain()
        results = board.results[done:]
        self.note_regions(results)
        await self.check_median("after the dense regions")

        # zones and counter 31
        good = [result for result in results if result.median is not None and not result.bad]
        zones = F.ZONES * len(good)
        floating, modelled = self.own_zones(good)
        counted = await self.registers.read_checked(C.CNT0 + 4 * CNT_FALLBACK, "counter 31")
        if len(good) != DENSE_REGIONS:
            board.error(f"{len(good)} good median regions of {DENSE_REGIONS} sent")
        if floating != modelled or counted != zones - modelled:
            board.error(f"zones on their own median: {floating} by the floating-point path, {modelled} by the "
                        f"model, and counter 31 reads {counted} of {zones} zones fallen back")

        # accuracy
        shares = board.output_accuracy()
        text = (f"weight share {shares['weight_share']:.4f}, alpha share {shares['alpha_share']:.4f} "
                f"over {shares['neutrals']} output neutrals ({shares['in_cone']} with neighbors), "
                f"{shares['not_sent']} neutrals not sent, worst weight {shares['worst_weight'] * 256:.2f}/256, "
                f"worst alpha {shares['worst_alpha']:.4f}, {modelled} of {zones} zones on their own median "
                f"({floating} by the floating-point path), counter 31 {counted}")
        self.logger.info(f"median mode, own medians: {text}")
        print(f"MEDIAN OWN ACCURACY {text}")
        modelled_shares = floatpath.accuracy(results, median_zones=True)
        self.logger.info(f"model weights, zones on their own median: weight share "
                         f"{modelled_shares['weight_share']:.4f}, alpha share {modelled_shares['alpha_share']:.4f} "
                         f"over {modelled_shares['neutrals']} neutrals")
        if shares["neutrals"] < LEAST_SENT or not shares["in_cone"] or modelled < OWN_SHARE * zones:
            board.error(f"median accuracy on own medians not measured: {text}")
        elif shares["weight_share"] < 0.99 or shares["alpha_share"] < 0.99:
            board.error(f"median-mode accuracy on own medians below 99%: {text}")
