"""Unit tests of the slot accumulators and the log unit against the local reference."""

import pathlib
import random
import sys

import cocotb
from cocotb.triggers import FallingEdge

import ref_accum_log as ref

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))

from unit_bench import report_errors, reset_at_falling_edge, zero_inputs  # noqa: E402

SUM_W = 40
REGION_SPACING = 36
TIMEOUT_US = 100


def to_signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def random_row_sum(rng, mode):
    if mode == "small":
        return rng.randrange(1 << rng.randint(1, 24))
    if mode == "large":
        return rng.randrange(1 << rng.randint(24, 38))
    if mode == "huge":
        return rng.randrange(1 << 38, 1 << SUM_W)
    return rng.randrange(1 << rng.randint(1, SUM_W))


def make_group(rng, mode="mixed", enable_prob=0.8, incone_prob=0.7):
    """Twelve beats of (row sums, in-cone bits). A gated row delivers zeros."""
    row_used = [rng.random() < enable_prob for _ in range(ref.ROWS)]
    beats = []
    for _ in range(ref.BEATS):
        sums = []
        incone = []
        for row in range(ref.ROWS):
            if not row_used[row] or rng.random() < 0.3:
                sums.append(0)
                incone.append(0)
                continue
            # The array gives a non-zero row sum only with a pair in the cone
            hit = rng.random() < incone_prob
            sums.append(0 if not hit or rng.random() < 0.1 else random_row_sum(rng, mode))
            incone.append(int(hit))
        beats.append((sums, incone))
    return beats


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.drive = {}
        self.expected = {}
        self.observed = {}

    def idle(self):
        zero_inputs(self.dut, ("sq_acc_v", "sq_acc_tag", "ar_v", "ar_tag", "ar_group", "ar_first", "ar_last",
                               "ar_row_sum", "ar_row_incone"))

    async def reset(self):
        self.idle()
        await reset_at_falling_edge(self.dut, self.dut.al_test_en)

    def add_region(self, start, tag, groups):
        """Schedule the 36 beats of a region from cycle start and record the expected alphas."""
        for group, beats in enumerate(groups):
            for beat, (sums, incone) in enumerate(beats):
                cycle = start + ref.BEATS * group + beat
                assert cycle not in self.drive
                self.drive[cycle] = (tag, group, beat == 0, beat == ref.BEATS - 1, sums, incone)
            last = start + ref.BEATS * group + ref.BEATS - 1
            for pair, alpha0, alpha1, incone0, incone1 in ref.group_alphas(beats):
                cycle = last + ref.LOG_LATENCY + pair
                self.expected[cycle] = (tag, group, pair, alpha0, alpha1, incone0, incone1)

    def apply(self, cycle):
        dut = self.dut
        if cycle not in self.drive:
            self.idle()
            return
        tag, group, first, last, sums, incone = self.drive[cycle]
        flat_sum = 0
        flat_incone = 0
        for row in range(ref.ROWS):
            flat_sum |= sums[row] << (row * SUM_W)
            flat_incone |= incone[row] << row
        dut.sq_acc_v.value = int(first and group == 0)
        dut.sq_acc_tag.value = tag
        dut.ar_v.value = 1
        dut.ar_tag.value = tag
        dut.ar_group.value = group
        dut.ar_first.value = int(first)
        dut.ar_last.value = int(last)
        dut.ar_row_sum.value = flat_sum
        dut.ar_row_incone.value = flat_incone

    def sample(self, cycle):
        dut = self.dut
        if not dut.al_v.value.is_resolvable:
            self.observed[cycle] = "X"
            return
        if int(dut.al_v.value) != 1:
            return
        alpha = int(dut.al_alpha.value)
        incone = int(dut.al_incone.value)
        self.observed[cycle] = (
            int(dut.al_tag.value),
            int(dut.al_group.value),
            int(dut.al_pair.value),
            to_signed(alpha & 0xFFFF, 16),
            to_signed(alpha >> 16, 16),
            incone & 1,
            incone >> 1,
        )

    async def run(self):
        end = max(list(self.drive) + list(self.expected)) + 4
        while self.cycle <= end:
            await FallingEdge(self.dut.clk)
            self.sample(self.cycle)
            self.apply(self.cycle)
            self.cycle += 1

    def check(self):
        errors = []
        for cycle in sorted(set(self.expected) | set(self.observed)):
            want = self.expected.get(cycle)
            got = self.observed.get(cycle)
            if want != got:
                errors.append(f"cycle {cycle}: expected {want}, got {got}")
        report_errors(self.dut, errors, "mismatching output cycles")
        self.dut._log.info(f"{len(self.expected)} alpha pairs matched")


async def run_regions(dut, regions, gaps):
    bench = Bench(dut)
    await bench.reset()
    start = 2
    for index, groups in enumerate(regions):
        bench.add_region(start, index % 8, groups)
        start += REGION_SPACING + gaps[index]
    await bench.run()
    bench.check()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_regions(dut):
    """Random sums and gating, back-to-back and spaced regions."""
    rng = random.Random(501)
    regions = [[make_group(rng) for _ in range(ref.GROUPS)] for _ in range(16)]
    gaps = [0 if rng.random() < 0.5 else rng.randint(1, 20) for _ in regions]
    await run_regions(dut, regions, gaps)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_saturation(dut):
    """Sums of large terms saturate at 2^40 - 1."""
    rng = random.Random(502)
    regions = [[make_group(rng, mode="huge", enable_prob=1.0) for _ in range(ref.GROUPS)] for _ in range(4)]
    saturated = sum(
        total == ref.SUM_MAX for groups in regions for beats in groups for total in ref.group_slots(beats)[0]
    )
    assert saturated > 0, "stimulus produced no saturated slot"
    await run_regions(dut, regions, [0] * len(regions))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_load_at_first_beat(dut):
    """A fully gated region after a full one gives zero sums, alpha -32768 and no in-cone slot."""
    rng = random.Random(503)
    full = [make_group(rng, mode="large", enable_prob=1.0, incone_prob=1.0) for _ in range(ref.GROUPS)]
    gated = [make_group(rng, enable_prob=0.0) for _ in range(ref.GROUPS)]
    partial = [make_group(rng, enable_prob=0.5, incone_prob=0.5) for _ in range(ref.GROUPS)]
    regions = [full, gated, full, partial, gated]
    await run_regions(dut, regions, [0, 5, 0, 0, 0])
    pairs = [pair for groups in (gated,) for beats in groups for pair in ref.group_alphas(beats)]
    assert all(p[1] == ref.ALPHA_ZERO and p[2] == ref.ALPHA_ZERO and p[3] == 0 and p[4] == 0 for p in pairs)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_single_terms(dut):
    """One nonzero term per slot over every leading-one position and the first and last beat."""
    rng = random.Random(504)
    regions = []
    for _ in range(3):
        groups = []
        for _ in range(ref.GROUPS):
            beats = [([0] * ref.ROWS, [0] * ref.ROWS) for _ in range(ref.BEATS)]
            for row in range(ref.ROWS):
                beat = rng.choice([0, ref.BEATS - 1, rng.randrange(ref.BEATS)])
                msb = rng.randrange(SUM_W)
                beats[beat][0][row] = (1 << msb) | rng.randrange(1 << msb) if msb else 1
                beats[beat][1][row] = 1
            groups.append(beats)
        regions.append(groups)
    await run_regions(dut, regions, [3, 0, 0])
