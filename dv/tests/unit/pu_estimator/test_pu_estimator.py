import random
import re
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

REPO_ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(REPO_ROOT / "dv" / "model"))

from avp_model import Record  # noqa: E402
from avp_model import estimator as E  # noqa: E402

TAGS = 8
LANES = 2
ZONES = 4
GROUPS = 3
PAIRS = 8

# Schedule offsets from H
ALPHA_AT = 75
SAMPLE_AT = 76
FOLD_AT = 120
WALPHA_AT = 122
USE_AT = 123
OPEN_BEFORE = 40
TIMEOUT_US = 1000


def include_params(name):
    text = (REPO_ROOT / "rtl" / "include" / name).read_text()
    return {key: int(value) for key, value in re.findall(r"localparam\s+integer\s+(\w+)\s*=\s*(\d+)\s*;", text)}


REC = include_params("avp_rec.vh")


def pack_record(record, mode=None):
    """Record word of the unit, with the pileup mode field set to mode when it is given."""
    value = int(record.bypass) << REC["AVP_REC_BYPASS"]
    value |= int(record.amode) << REC["AVP_REC_AMODE"]
    value |= (int(record.pumode) if mode is None else mode) << REC["AVP_REC_PUMODE"]
    value |= (record.k & 0x7F) << REC["AVP_REC_K"]
    value |= (record.cone2 & 0x7FFF) << REC["AVP_REC_CONE2"]
    value |= (record.floor2 & 0x7FFF) << REC["AVP_REC_FLOOR2"]
    for index, bound in enumerate(record.zone_bounds):
        value |= (bound & 0xFFF) << (REC["AVP_REC_ZB"] + REC["AVP_REC_ZB_W"] * index)
    for zone in range(ZONES):
        value |= (record.z0_windows[zone] & 0x3FF) << (REC["AVP_REC_ZWIN"] + REC["AVP_REC_ZWIN_W"] * zone)
        value |= (record.pu_means[zone] & 0xFFFF) << (REC["AVP_REC_MEAN"] + 16 * zone)
        value |= (record.pu_ivars[zone] & 0xFFFF) << (REC["AVP_REC_IVAR"] + 16 * zone)
        value |= (record.thresholds[zone] & 0xFFFF) << (REC["AVP_REC_THR"] + 16 * zone)
    value |= (record.est_shift & 0xF) << REC["AVP_REC_ESHIFT"]
    return value


def pack_status(number, bad):
    flags = {"crc": REC["AVP_RST_CRC"], "regnum": REC["AVP_RST_REGNUM_ERR"], "timeout": REC["AVP_RST_TIMEOUT"]}
    value = number & 0xFF
    if bad:
        value |= 1 << flags[bad]
    return value


def as_int(handle):
    try:
        return int(handle.value)
    except ValueError:
        return None


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def lanes_of(value, count, width, signed=False):
    words = [(value >> (width * i)) & ((1 << width) - 1) for i in range(count)]
    return [signed16(w) for w in words] if signed else words


@dataclass
class Region:
    record: Record
    spacing: int = 36
    bad: str = None
    samples: list = field(default_factory=list)  # (cycle offset, lane, zone, alpha)
    mode: int = None  # pileup mode field of the unit's record, from the model record when None
    h: int = None
    tag: int = None
    report: object = None


def sample_slots(rng, count, zone=None, alpha=None):
    """count samples on distinct (group, pair, lane) places of one region."""
    places = [(g, k, lane) for g in range(GROUPS) for k in range(PAIRS) for lane in range(LANES)]
    chosen = rng.sample(places, count)
    samples = []
    for g, k, lane in chosen:
        z = rng.randrange(ZONES) if zone is None else zone
        if alpha is None:
            a = int(rng.gauss(9000 if z < 2 else 4700, 2500))
            a = max(-32768, min(32767, a))
        elif callable(alpha):
            a = alpha(rng)
        else:
            a = alpha
        samples.append((12 * g + k, lane, z, a))
    return samples


def running(**changes):
    fields = dict(bypass=False, pumode=True, pu_means=(9000, 9000, 4700, 4700),
                  pu_ivars=(5350, 5350, 28000, 28000), est_shift=3)
    fields.update(changes)
    return Record(**fields)


def fixed(**changes):
    return running(pumode=False, **changes)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.model = E.Estimator()
        self.errors = []
        self.records = [0] * TAGS
        self.status = [0] * TAGS
        self.actions = {}
        self.windows = []
        self.checked = {"pe": 0, "rd": 0, "folds": 0}
        self.next_tag = 0
        self.last_h = None
        self.expect_rd = self.model.visible

    def error(self, text):
        if len(self.errors) < 50:
            self.errors.append(f"cycle {self.cycle}: {text}")
            self.dut._log.error(f"cycle {self.cycle}: {text}")

    def idle(self):
        dut = self.dut
        dut.sq_alpha_v.value = 0
        dut.sq_alpha_tag.value = 0
        dut.sq_fold_v.value = 0
        dut.sq_fold_tag.value = 0
        dut.sq_walpha_v.value = 0
        dut.sq_walpha_tag.value = 0
        dut.ps_v.value = 0
        dut.ps_tag.value = 0
        dut.ps_take.value = 0
        dut.ps_alpha.value = 0
        dut.ps_zone.value = 0

    def flat(self, words, width):
        value = 0
        for index, word in enumerate(words):
            value |= (word & ((1 << width) - 1)) << (width * index)
        return value

    async def start(self):
        dut = self.dut
        # Reset is held from time zero, so that a four-state run starts no checker on X
        dut.rst_n.value = 0
        dut.pe_test_en.value = 0
        Clock(dut.clk, 10, unit="ns").start()
        self.idle()
        dut.cfg_rec_flat.value = self.flat(self.records, REC["AVP_REC_W"])
        dut.sq_stat_flat.value = self.flat(self.status, REC["AVP_RST_W"])
        await self.reset()

    async def reset(self, cycles=3):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.idle()
        self.actions = {}
        self.windows = []
        self.model.reset()
        self.expect_rd = self.model.visible
        self.last_h = None
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.check_rd()

    # SCHEDULE
    def at(self, cycle, action):
        self.actions.setdefault(cycle, []).append(action)

    def schedule(self, region):
        """Place a region's strobes and samples, and advance the model by one region."""
        start = self.cycle + OPEN_BEFORE + 4
        h = start if self.last_h is None else max(start, self.last_h + region.spacing)
        region.h, region.tag = h, self.next_tag
        self.next_tag = (self.next_tag + 1) % TAGS
        self.last_h = h
        tag = region.tag

        self.at(h - OPEN_BEFORE, lambda: self.write_record(tag, pack_record(region.record, region.mode)))
        self.at(h, lambda: self.write_status(tag, pack_status(region.tag, region.bad)))
        self.at(h + ALPHA_AT, lambda: self.strobe("alpha", tag))
        self.at(h + FOLD_AT, lambda: self.strobe("fold", tag))
        self.at(h + WALPHA_AT, lambda: self.strobe("walpha", tag))
        by_offset = {}
        for offset, lane, zone, alpha in region.samples:
            by_offset.setdefault(offset, []).append((lane, zone, alpha))
        for g in range(GROUPS):
            for k in range(PAIRS):
                offset = 12 * g + k
                self.at(h + SAMPLE_AT + offset, lambda lanes=by_offset.get(offset, []): self.pair(tag, lanes))

        taken = [(zone, alpha) for _, _, zone, alpha in region.samples]
        region.report = self.model.region(region.record, bool(region.bad), taken, t0=h - E.SLOT_START)
        self.windows.append((h + USE_AT, region))
        if region.report.folded:
            self.checked["folds"] += 1

    def write_record(self, tag, value):
        self.records[tag] = value
        self.dut.cfg_rec_flat.value = self.flat(self.records, REC["AVP_REC_W"])

    def write_status(self, tag, value):
        self.status[tag] = value
        self.dut.sq_stat_flat.value = self.flat(self.status, REC["AVP_RST_W"])

    def strobe(self, name, tag):
        getattr(self.dut, f"sq_{name}_v").value = 1
        getattr(self.dut, f"sq_{name}_tag").value = tag

    def pair(self, tag, lanes):
        # Lanes without the take bit still carry an alpha, which must be ignored
        dut = self.dut
        take, alphas, zones = 0, [self.rng_noise(), self.rng_noise()], [0, 0]
        for lane, zone, alpha in lanes:
            take |= 1 << lane
            alphas[lane] = alpha & 0xFFFF
            zones[lane] = zone
        dut.ps_v.value = 1
        dut.ps_tag.value = tag
        dut.ps_take.value = take
        dut.ps_alpha.value = self.flat(alphas, 16)
        dut.ps_zone.value = self.flat(zones, 2)

    def rng_noise(self):
        return (self.cycle * 40503) & 0xFFFF

    # CHECKS
    def check_pe(self):
        dut = self.dut
        current = None
        for start, region in self.windows:
            if start <= self.cycle:
                current = region
        if current is None:
            return
        report = current.report
        run = as_int(dut.pe_run)
        if run != int(report.use_estimate):
            self.error(f"pe_run {run} for region tag {current.tag}, expected {int(report.use_estimate)}")
            return
        self.checked["pe"] += 1
        if report.use_estimate:
            mean_bus, ivar_bus = as_int(dut.pe_mean), as_int(dut.pe_ivar)
            if mean_bus is None or ivar_bus is None:
                self.error(f"pe_mean or pe_ivar is unknown with pe_run high for tag {current.tag}")
                return
            means = lanes_of(mean_bus, ZONES, 16, signed=True)
            ivars = lanes_of(ivar_bus, ZONES, 16)
            if tuple(means) != tuple(report.means) or tuple(ivars) != tuple(report.ivars):
                self.error(f"pe_mean {means} pe_ivar {ivars} for tag {current.tag}, "
                           f"expected {list(report.means)} {list(report.ivars)}")

    def check_rd(self):
        mean_bus, ivar_bus = as_int(self.dut.pe_rd_mean), as_int(self.dut.pe_rd_ivar)
        if mean_bus is None or ivar_bus is None:
            self.error("pe_rd_mean or pe_rd_ivar is unknown")
            return
        means = tuple(lanes_of(mean_bus, ZONES, 16, signed=True))
        ivars = tuple(lanes_of(ivar_bus, ZONES, 16))
        self.checked["rd"] += 1
        if (means, ivars) != self.expect_rd:
            self.error(f"pe_rd {list(means)} {list(ivars)}, expected {list(self.expect_rd[0])} "
                       f"{list(self.expect_rd[1])}")

    async def run(self, regions, tail=200, stop=None):
        for region in regions:
            self.schedule(region)
        end = max(self.actions) + tail if self.actions else self.cycle + tail
        if stop is not None:
            end = self.cycle + stop
        while self.cycle < end:
            await self.step()

    async def step(self):
        """Sample the outputs of this cycle, then drive the inputs of the next."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.model.step(self.cycle - 1)
        self.expect_rd = self.model.visible
        self.check_rd()
        self.check_pe()
        self.idle()
        for action in self.actions.pop(self.cycle, []):
            action()

    def finish(self):
        self.dut._log.info(f"checked {self.checked}")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
        assert self.checked["pe"] and self.checked["rd"]


# TESTS
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_values(dut):
    bench = Bench(dut)
    await bench.start()
    for _ in range(10):
        await bench.step()
    if int(dut.pe_run.value) != 0:
        bench.error("pe_run is set after reset")
    bench.checked["pe"] += 1
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_fold_limits(dut):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(11)
    regions = [
        Region(running(), samples=sample_slots(rng, 1, zone=0, alpha=9100)),
        Region(running(), samples=sample_slots(rng, 48, zone=1)),
        Region(running(est_shift=0), samples=sample_slots(rng, 48, zone=2, alpha=-32768)),
        Region(running(est_shift=0), samples=sample_slots(rng, 48, zone=3, alpha=32767)),
        Region(running(est_shift=15), samples=sample_slots(rng, 6, zone=2, alpha=-32768)),
        Region(running(est_shift=0), samples=sample_slots(rng, 6, zone=0, alpha=32767)),
        # identical samples put the variance below the floor, one alpha unit apart sits on it
        Region(running(est_shift=0), samples=sample_slots(rng, 20, zone=1, alpha=4000)),
        Region(running(est_shift=0), samples=sample_slots(rng, 1, zone=3, alpha=0)),
        Region(running(est_shift=15), samples=sample_slots(rng, 48)),
        Region(running(est_shift=1), samples=sample_slots(rng, 0)),
        Region(running(est_shift=2), samples=sample_slots(rng, 24, alpha=lambda r: r.choice([-32768, 32767]))),
    ]
    await bench.run(regions)

    # restart with the record at the ends of its fields
    extremes = running(pu_means=(-32768, 32767, 0, -1), pu_ivars=(0, 1, 255, 0xFFFF), est_shift=15)
    await bench.run([Region(fixed()), Region(extremes, samples=sample_slots(rng, 8)),
                     Region(extremes, samples=sample_slots(rng, 8)), Region(extremes, samples=sample_slots(rng, 3)),
                     Region(extremes)])
    clamped = sum(any(r.report.clamped) for r in regions)
    dut._log.info(f"regions with a clamped variance: {clamped}")
    assert clamped >= 3
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_variance_floor(dut):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(12)
    # Two samples 1.0 apart have a variance of exactly 0.25, and +-1024 of exactly 1.0
    pair_low = [(0, 0, 0, 5000), (1, 0, 0, 6024)]
    pair_exact = [(0, 0, 0, 5000), (1, 0, 0, 7048)]
    regions = [Region(running(est_shift=0), samples=pair_low), Region(running(est_shift=0), samples=pair_exact),
               Region(running(est_shift=0), samples=pair_exact), Region(running(est_shift=0), samples=pair_low),
               Region(running(est_shift=0), samples=sample_slots(rng, 4, zone=0, alpha=-7))]
    await bench.run(regions)
    flags = [r.report.clamped[0] for r in regions]
    dut._log.info(f"zone 0 clamp per region: {flags}")
    assert flags[0] and not flags[1]
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_restart_and_use_rule_with_gaps(dut):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(13)
    regions = []
    for spacing, record in [(36, fixed()), (36, running()), (90, running()), (36, running()), (200, running()),
                            (37, fixed()), (36, running(pu_means=(100, 200, 300, 400))), (36, running()),
                            (150, running()), (36, running(bypass=True)), (36, running()), (300, running()),
                            (36, running()), (36, running())]:
        regions.append(Region(record, spacing=spacing, samples=sample_slots(rng, rng.randrange(0, 49))))
    await bench.run(regions)
    used = [int(r.report.use_estimate) for r in regions]
    dut._log.info(f"regions using the estimate: {used}")
    assert used == [0, 0, 0, 1, 1, 0, 0, 0, 1, 0, 0, 0, 1, 1]
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_bad_regions(dut):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(14)
    plan = [("crc", fixed()), ("crc", running()), (None, running()), (None, running()), ("regnum", running()),
            (None, running()), ("timeout", running()), ("timeout", running()), (None, running()),
            (None, fixed()), ("timeout", running(pu_means=(1, 2, 3, 4))), (None, running()), (None, running())]
    regions = [Region(record, bad=bad, samples=sample_slots(rng, 20)) for bad, record in plan]
    await bench.run(regions)
    skipped = sum(1 for r in regions if r.report.running and not r.report.folded)
    assert skipped == 5 and regions[10].report.restart
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_samples_outside_running_regions(dut):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(15)
    regions = [Region(running(), samples=sample_slots(rng, 10))]
    for record in [fixed(), running(bypass=True), running(), running(), fixed(), running(), running(), running()]:
        regions.append(Region(record, samples=sample_slots(rng, 30, alpha=-32768)))
    await bench.run(regions)
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_median_and_reserved_modes(dut):
    """A region in the median or the reserved mode is not running, so the running region after it restarts."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(18)
    plan = [(None, running()), (None, running()), (None, running()), (2, fixed()), (None, running()),
            (None, running()), (None, running()), (3, fixed()), (None, running()), (None, running()),
            (None, running()), (None, running())]
    regions = [Region(record, mode=mode, spacing=rng.choice([36, 50]), samples=sample_slots(rng, 24))
               for mode, record in plan]
    await bench.run(regions)
    used = [int(r.report.use_estimate) for r in regions]
    restarts = [index for index, r in enumerate(regions) if r.report.restart]
    dut._log.info(f"regions using the estimate: {used}, restarts at {restarts}")
    assert used == [0, 0, 1, 0, 0, 0, 1, 0, 0, 0, 1, 1] and restarts == [0, 4, 8]
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_regions(dut):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(16)
    regions = []
    for _ in range(160):
        roll = rng.random()
        record = fixed() if roll < 0.08 else running(bypass=True) if roll < 0.12 else running(
            pu_means=tuple(rng.randint(-32768, 32767) if rng.random() < 0.1 else rng.randint(3000, 12000)
                           for _ in range(ZONES)),
            pu_ivars=tuple(rng.choice([0, 255, 0xFFFF, rng.randrange(1 << 16)]) for _ in range(ZONES)),
            est_shift=rng.choice([0, 1, 2, 3, 4, 7, 15]))
        spacing = rng.choice([36, 36, 36, 37, 50, 72, 110])
        bad = rng.choice(["crc", "regnum", "timeout"]) if rng.random() < 0.1 else None
        regions.append(Region(record, spacing=spacing, bad=bad, samples=sample_slots(rng, rng.randrange(0, 49))))
    await bench.run(regions)
    dut._log.info(f"use estimate in {sum(r.report.use_estimate for r in regions)} of {len(regions)} regions")
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_in_a_run(dut):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(17)
    # reset while region 4 is between its samples and its fold slot, and region 5 is open
    first = [Region(running(), samples=sample_slots(rng, 30)) for _ in range(6)]
    for region in first:
        bench.schedule(region)
    await bench.run([], stop=first[4].h + 110 - bench.cycle)
    await bench.reset()
    await bench.run([Region(running(pu_means=(1000, 2000, 3000, 4000)), samples=sample_slots(rng, 30))
                     for _ in range(4)])
    bench.finish()
