import random
import re
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

REPO_ROOT = Path(__file__).resolve().parents[4]

TAGS = 8
LANES = 2
ZONES = 4
GROUPS = 3
PAIRS = 8
SLOTS = 48

# Schedule offsets from H
ALPHA_AT = 75
SAMPLE_AT = 76
USE_AT = 124
OPEN_BEFORE = 40
TIMEOUT_US = 2000

MODE_FIXED, MODE_RUNNING, MODE_MEDIAN, MODE_RESERVED = range(4)


def include_params(name):
    text = (REPO_ROOT / "rtl" / "include" / name).read_text()
    return {key: int(value) for key, value in re.findall(r"localparam\s+integer\s+(\w+)\s*=\s*(\d+)\s*;", text)}


REC = include_params("avp_rec.vh")


# REFERENCE
def recip(frac):
    divisor = 1024 + frac
    return min((2 ** 27 + divisor) // (2 * divisor), 65535)


def zone_result(alphas, medmin, pu_mean, pu_ivar):
    """(mean, ivar, fallback) of one zone by the median rules."""
    n = len(alphas)
    if n == 0 or n < medmin:
        return pu_mean, pu_ivar, 1
    m = sorted(alphas)[(n - 1) // 2]
    s = sum(alphas)
    t = sum(a * a for a in alphas)
    v = t - 2 * m * s + n * m * m
    assert 0 <= v < 2 ** 38
    vc = max(v, n << 20)
    p = vc.bit_length() - 1
    frac = (vc >> (p - 10)) & 0x3FF
    ivar = min((n * recip(frac)) >> (p - 20), 65535)
    return m, ivar, 0


@dataclass
class Record:
    mode: int = MODE_MEDIAN
    bypass: bool = False
    medmin: int = 1
    pu_means: tuple = (9000, 9000, 4700, 4700)
    pu_ivars: tuple = (5350, 5350, 28000, 28000)

    @property
    def median(self):
        return self.mode == MODE_MEDIAN and not self.bypass

    def packed(self):
        value = int(self.bypass) << REC["AVP_REC_BYPASS"]
        value |= self.mode << REC["AVP_REC_PUMODE"]
        value |= (self.medmin & 0x3F) << REC["AVP_REC_MEDMIN"]
        for zone in range(ZONES):
            value |= (self.pu_means[zone] & 0xFFFF) << (REC["AVP_REC_MEAN"] + 16 * zone)
            value |= (self.pu_ivars[zone] & 0xFFFF) << (REC["AVP_REC_IVAR"] + 16 * zone)
        # Fields the unit does not read are filled, so that a wrong slice shows
        value |= 0x5A5A5 << REC["AVP_REC_THR"]
        return value


@dataclass
class Region:
    record: Record
    spacing: int = 36
    bad: str = None
    samples: list = field(default_factory=list)  # (cycle offset, lane, zone, alpha)
    h: int = None
    tag: int = None
    means: list = None
    ivars: list = None
    falls: list = None
    counts: list = None

    def expect(self):
        alphas = [[] for _ in range(ZONES)]
        for _, _, zone, alpha in self.samples:
            alphas[zone].append(alpha)
        results = [zone_result(alphas[z], self.record.medmin, self.record.pu_means[z], self.record.pu_ivars[z])
                   for z in range(ZONES)]
        self.means = [r[0] for r in results]
        self.ivars = [r[1] for r in results]
        self.falls = [r[2] for r in results]
        self.counts = [len(a) for a in alphas]


def median(**changes):
    return Record(**changes)


def places(rng, count):
    spots = [(g, k, lane) for g in range(GROUPS) for k in range(PAIRS) for lane in range(LANES)]
    return rng.sample(spots, count)


def samples_of(rng, zone_alphas):
    """Samples on distinct slots for the alphas of each zone."""
    flat = [(zone, alpha) for zone, alphas in zone_alphas.items() for alpha in alphas]
    return [(12 * g + k, lane, zone, alpha) for (g, k, lane), (zone, alpha) in zip(places(rng, len(flat)), flat)]


def random_samples(rng, count, zones=range(ZONES), spread=None):
    zone_alphas = {}
    for _ in range(count):
        zone = rng.choice(list(zones))
        if spread is None:
            alpha = rng.choice([rng.randint(-32768, 32767), int(rng.gauss(6000, 2500)), rng.choice([-32768, 32767])])
        else:
            alpha = rng.randint(*spread)
        zone_alphas.setdefault(zone, []).append(max(-32768, min(32767, alpha)))
    return samples_of(rng, zone_alphas)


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


def words(value, count, width, signed=False):
    out = [(value >> (width * i)) & ((1 << width) - 1) for i in range(count)]
    if signed:
        out = [w - (1 << width) if w >> (width - 1) else w for w in out]
    return out


def flat(values, width):
    value = 0
    for index, word in enumerate(values):
        value |= (word & ((1 << width) - 1)) << (width * index)
    return value


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.errors = []
        self.records = [0] * TAGS
        self.status = [0] * TAGS
        self.actions = {}
        self.windows = []
        self.events = {}
        self.readback = []
        self.next_tag = 0
        self.last_h = None
        self.noise = random.Random(99)
        self.checked = {"run": 0, "results": 0, "events": 0, "readback": 0}

    def error(self, text):
        if len(self.errors) < 50:
            self.errors.append(f"cycle {self.cycle}: {text}")
            self.dut._log.error(f"cycle {self.cycle}: {text}")

    def idle(self):
        dut = self.dut
        dut.sq_alpha_v.value = 0
        dut.sq_alpha_tag.value = self.noise.randrange(TAGS)
        dut.ps_v.value = 0
        dut.ps_tag.value = 0
        dut.ps_take.value = self.noise.randrange(4)
        dut.ps_alpha.value = self.noise.getrandbits(32)
        dut.ps_zone.value = self.noise.getrandbits(4)

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.md_test_en.value = 0
        Clock(dut.clk, 10, unit="ns").start()
        self.idle()
        dut.cfg_rec_flat.value = flat(self.records, REC["AVP_REC_W"])
        dut.sq_stat_flat.value = flat(self.status, REC["AVP_RST_W"])
        for _ in range(3):
            await FallingEdge(dut.clk)
            self.cycle += 1
        dut.rst_n.value = 1
        self.readback = [(self.cycle, ([0] * ZONES, [0xFFFF] * ZONES, [0] * ZONES, [0] * ZONES))]

    # SCHEDULE
    def at(self, cycle, action):
        self.actions.setdefault(cycle, []).append(action)

    def schedule(self, region):
        start = self.cycle + OPEN_BEFORE + 4
        h = start if self.last_h is None else max(start, self.last_h + region.spacing)
        region.h, region.tag = h, self.next_tag
        self.next_tag = (self.next_tag + 1) % TAGS
        self.last_h = h
        tag = region.tag
        region.expect()

        self.at(h - OPEN_BEFORE, lambda: self.write_record(tag, region.record.packed()))
        self.at(h, lambda: self.write_status(tag, pack_status(tag, region.bad)))
        self.at(h + ALPHA_AT, lambda: self.alpha(tag))
        by_offset = {}
        for offset, lane, zone, alpha in region.samples:
            by_offset.setdefault(offset, []).append((lane, zone, alpha))
        for g in range(GROUPS):
            for k in range(PAIRS):
                offset = 12 * g + k
                self.at(h + SAMPLE_AT + offset, lambda lanes=by_offset.get(offset, []): self.pair(tag, lanes))

        self.windows.append((h + USE_AT, region))
        if region.record.median and not region.bad:
            self.events[h + USE_AT] = region
            self.readback.append((h + USE_AT + 1, (region.means, region.ivars, region.falls, region.counts)))

    def write_record(self, tag, value):
        self.records[tag] = value
        self.dut.cfg_rec_flat.value = flat(self.records, REC["AVP_REC_W"])

    def write_status(self, tag, value):
        self.status[tag] = value
        self.dut.sq_stat_flat.value = flat(self.status, REC["AVP_RST_W"])

    def alpha(self, tag):
        self.dut.sq_alpha_v.value = 1
        self.dut.sq_alpha_tag.value = tag

    def pair(self, tag, lanes):
        # Lanes without the take bit carry noise, which must be ignored
        dut = self.dut
        take = 0
        alphas = [self.noise.getrandbits(16), self.noise.getrandbits(16)]
        zones = [self.noise.randrange(ZONES), self.noise.randrange(ZONES)]
        for lane, zone, alpha in lanes:
            take |= 1 << lane
            alphas[lane] = alpha & 0xFFFF
            zones[lane] = zone
        dut.ps_v.value = 1
        dut.ps_tag.value = tag
        dut.ps_take.value = take
        dut.ps_alpha.value = flat(alphas, 16)
        dut.ps_zone.value = flat(zones, 2)

    # CHECKS
    def check_results(self):
        dut = self.dut
        current = None
        for start, region in self.windows:
            if start <= self.cycle:
                current = region
        if current is None:
            run = as_int(dut.md_run)
            if run != 0:
                self.error(f"md_run {run} before the first region")
            return
        run = as_int(dut.md_run)
        self.checked["run"] += 1
        if run != int(current.record.median):
            self.error(f"md_run {run} for tag {current.tag}, expected {int(current.record.median)}")
            return
        if not current.record.median:
            return
        mean_bus, ivar_bus = as_int(dut.md_mean), as_int(dut.md_ivar)
        if mean_bus is None or ivar_bus is None:
            self.error(f"md_mean or md_ivar unknown for tag {current.tag}")
            return
        means = words(mean_bus, ZONES, 16, signed=True)
        ivars = words(ivar_bus, ZONES, 16)
        self.checked["results"] += 1
        if means != current.means or ivars != current.ivars:
            self.error(f"tag {current.tag}: md_mean {means} md_ivar {ivars}, expected {current.means} {current.ivars}")

    def check_event(self):
        dut = self.dut
        region = self.events.get(self.cycle)
        valid = as_int(dut.md_ev_v)
        if valid != int(region is not None):
            self.error(f"md_ev_v {valid}, expected {int(region is not None)}")
            return
        if region is not None:
            self.checked["events"] += 1
            fall = as_int(dut.md_ev_fall)
            if fall != sum(region.falls):
                self.error(f"md_ev_fall {fall} for tag {region.tag}, expected {sum(region.falls)}")

    def check_readback(self):
        dut = self.dut
        expected = [values for cycle, values in self.readback if cycle <= self.cycle][-1]
        read = [as_int(dut.md_rd_mean), as_int(dut.md_rd_ivar), as_int(dut.md_rd_fall), as_int(dut.md_rd_count)]
        if None in read:
            self.error("readback unknown")
            return
        got = (words(read[0], ZONES, 16, signed=True), words(read[1], ZONES, 16), words(read[2], ZONES, 1),
               words(read[3], ZONES, 6))
        self.checked["readback"] += 1
        if got != tuple(expected):
            self.error(f"readback {got}, expected {expected}")

    async def run(self, regions, tail=200):
        for region in regions:
            self.schedule(region)
        end = max(self.actions) + tail if self.actions else self.cycle + tail
        while self.cycle < end:
            await self.step()

    async def step(self):
        """Check the outputs of this cycle, then drive the inputs of the next."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.check_results()
        self.check_event()
        self.check_readback()
        self.idle()
        for action in self.actions.pop(self.cycle, []):
            action()

    def finish(self, events=1):
        self.dut._log.info(f"checked {self.checked}")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
        assert self.checked["readback"] and self.checked["events"] >= events


# TESTS
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_counts_and_ties(dut):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(21)
    odd = [rng.randint(-5000, 15000) for _ in range(7)]
    even = [rng.randint(-5000, 15000) for _ in range(8)]
    ties = [300, 300, -20, 300, 7000, -20, 300, 7000, 7000]
    regions = [
        Region(median(), samples=samples_of(rng, {0: odd, 1: even, 2: ties})),
        Region(median(), samples=samples_of(rng, {3: odd + even, 0: ties[:4], 1: [-32768, 32767]})),
        Region(median(), samples=samples_of(rng, {1: [32767] * 24 + [-32768] * 24})),
        Region(median(), samples=samples_of(rng, {2: [-32768] * 25 + [32767] * 23})),
        Region(median(), samples=samples_of(rng, {z: [-32768, 32767, 0] * 4 for z in range(ZONES)})),
    ]
    await bench.run(regions)
    bench.finish(events=5)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_equal_samples(dut):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(22)
    regions = [
        Region(median(), samples=samples_of(rng, {0: [4000] * 3, 1: [-12] * 5, 2: [0] * 6, 3: [32767] * 10})),
        Region(median(), samples=samples_of(rng, {0: [-32768] * 12, 1: [1] * 2, 2: [9] * 4, 3: [100] * 9})),
        Region(median(), samples=samples_of(rng, {0: [5000] * 47 + [5001]})),
        # one unit apart, so V sits just above and below the clamp
        Region(median(), samples=samples_of(rng, {0: [10, 11], 1: [10, 11, 11], 2: [0, 2048], 3: [0, 1024, 1024]})),
    ]
    await bench.run(regions)
    saturated = sum(ivar == 65535 for region in regions for ivar, fall in zip(region.ivars, region.falls) if not fall)
    dut._log.info(f"zones with a saturated inverse variance: {saturated}")
    assert saturated >= 6
    for n in (3, 5, 6, 10, 12):
        assert zone_result([77] * n, 1, 0, 0)[1] == 65535
    bench.finish(events=4)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_fallback(dut):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(23)
    edge = median(medmin=5, pu_means=(-32768, 32767, -1, 0), pu_ivars=(0, 1, 0xFFFF, 255))
    regions = [
        Region(median(), samples=samples_of(rng, {2: [1234]})),
        Region(edge, samples=samples_of(rng, {0: [100, 200, 300, 400], 1: [1, 2, 3, 4, 5], 2: [7] * 6})),
        Region(median(medmin=48), samples=samples_of(rng, {3: list(range(-4700, 4700, 200))[:47]})),
        Region(median(medmin=48), samples=samples_of(rng, {3: list(range(-4800, 4800, 200))})),
        Region(edge),
        Region(median(medmin=0), samples=samples_of(rng, {1: [5]})),
        Region(median(medmin=1)),
        Region(median(medmin=63), samples=random_samples(rng, 48)),
    ]
    await bench.run(regions)
    assert regions[1].falls == [1, 0, 0, 1] and regions[2].falls[3] == 1 and regions[3].falls[3] == 0
    bench.finish(events=8)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_back_to_back(dut):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(24)
    regions = [Region(median(medmin=rng.randint(1, 6)), spacing=36, samples=random_samples(rng, rng.randint(30, 48)))
               for _ in range(12)]
    regions += [Region(median(), spacing=36, samples=random_samples(rng, 48, zones=[z])) for z in range(ZONES)]
    await bench.run(regions)
    bench.finish(events=16)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_other_modes_and_bad_regions(dut):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(25)
    plan = [
        (None, median()), (None, median(mode=MODE_FIXED)), (None, median()), (None, median(mode=MODE_RUNNING)),
        (None, median(mode=MODE_RESERVED)), (None, median(bypass=True)), (None, median()), ("crc", median()),
        ("regnum", median()), ("timeout", median()), (None, median(mode=MODE_FIXED)), ("crc", median(mode=MODE_FIXED)),
        (None, median()), ("timeout", median()), (None, median(bypass=True)), (None, median()),
    ]
    regions = [Region(record, spacing=rng.choice([36, 36, 40, 61]), bad=bad, samples=random_samples(rng, 40))
               for bad, record in plan]
    await bench.run(regions)
    bench.finish(events=5)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_regions(dut):
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(26)
    regions = []
    for _ in range(150):
        roll = rng.random()
        mode = MODE_MEDIAN if roll < 0.8 else rng.choice([MODE_FIXED, MODE_RUNNING, MODE_RESERVED])
        record = median(mode=mode, bypass=rng.random() < 0.05, medmin=rng.choice([1, 1, 2, 3, 5, 8, 12, 48]),
                        pu_means=tuple(rng.randint(-32768, 32767) for _ in range(ZONES)),
                        pu_ivars=tuple(rng.randrange(1 << 16) for _ in range(ZONES)))
        spread = rng.choice([None, (-40, 40), (4000, 4100), (-32768, 32767)])
        zones = rng.choice([range(ZONES), [rng.randrange(ZONES)], [0, 3]])
        samples = random_samples(rng, rng.choice([0, 1, 2, rng.randint(0, 48), 48]), zones=zones, spread=spread)
        bad = rng.choice(["crc", "regnum", "timeout"]) if rng.random() < 0.08 else None
        regions.append(Region(record, spacing=rng.choice([36, 36, 36, 37, 45, 72, 130]), bad=bad, samples=samples))
    await bench.run(regions)
    bench.finish(events=50)
