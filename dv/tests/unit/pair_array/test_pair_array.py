import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "pair_engine"))

from pair_ref import SUM_MAX, Operand, pair, pt2_code, row_sum  # noqa: E402

ROWS = 16
COLS = 8
LATENCY = 14
SUM_W = 40
SEED = 0x5EED02
TIMEOUT_US = 100


def pack(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (i * width)
    return word


def unpack(word, width, count):
    return [(word >> (i * width)) & ((1 << width) - 1) for i in range(count)]


class Beat:
    def __init__(self, rows, cols, cone2, floor2, row_en, array_en, tag=0, group=0, beat=0):
        self.rows = rows
        self.cols = cols
        self.cone2 = cone2
        self.floor2 = floor2
        self.row_en = row_en
        self.array_en = array_en
        self.tag = tag
        self.group = group
        self.beat = beat
        self.first = beat == 0
        self.last = beat == 11

    def expected(self):
        sums = []
        incone = []
        for r, row in enumerate(self.rows):
            if self.array_en and self.row_en[r]:
                results = [pair(row, col, self.cone2, self.floor2) for col in self.cols]
                sums.append(row_sum(term for term, _ in results))
                incone.append(any(hit for _, hit in results))
            else:
                sums.append(0)
                incone.append(False)
        return sums, incone


def drive(dut, beat):
    valid = beat is not None
    dut.bc_beat_v.value = int(valid)
    if not valid:
        return
    dut.bc_tag.value = beat.tag
    dut.bc_group.value = beat.group
    dut.bc_beat.value = beat.beat
    dut.bc_first.value = int(beat.first)
    dut.bc_last.value = int(beat.last)
    dut.bc_row_v.value = pack([int(o.valid) for o in beat.rows], 1)
    dut.bc_row_eta.value = pack([o.eta for o in beat.rows], 12)
    dut.bc_row_phi.value = pack([o.phi for o in beat.rows], 12)
    dut.bc_row_ebin.value = pack([o.ebin for o in beat.rows], 6)
    dut.bc_row_pbin.value = pack([o.pbin for o in beat.rows], 4)
    dut.bc_row_idx.value = pack([o.idx for o in beat.rows], 8)
    dut.bc_col_v.value = pack([int(o.valid) for o in beat.cols], 1)
    dut.bc_col_eta.value = pack([o.eta for o in beat.cols], 12)
    dut.bc_col_phi.value = pack([o.phi for o in beat.cols], 12)
    dut.bc_col_ebin.value = pack([o.ebin for o in beat.cols], 6)
    dut.bc_col_pbin.value = pack([o.pbin for o in beat.cols], 4)
    dut.bc_col_idx.value = pack([o.idx for o in beat.cols], 8)
    dut.bc_col_pt2.value = pack([pt2_code(o.pt) for o in beat.cols], 21)
    dut.bc_cone2.value = beat.cone2
    dut.bc_floor2.value = beat.floor2
    dut.pw_row_en.value = pack([int(e) for e in beat.row_en], 1)
    dut.pw_array_en.value = int(beat.array_en)


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.ar_test_en.value = 0
    dut.bc_beat_v.value = 0
    dut.pw_row_en.value = 0
    dut.pw_array_en.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_beats(dut, schedule, reset_at=None, reset_len=3):
    """Drive a list of beats (None for an idle cycle) and check every output beat.

    A reset at reset_at drops the beats in flight; the schedule must be idle while reset is held.
    """
    await reset(dut)
    pending = []
    errors = 0
    seen = 0
    for cycle in range(len(schedule) + LATENCY + 2):
        await FallingEdge(dut.clk)
        in_reset = reset_at is not None and reset_at <= cycle < reset_at + reset_len
        if int(dut.ar_v.value):
            if not pending:
                raise AssertionError(f"ar_v at cycle {cycle} with no beat in flight")
            start, beat, (sums, incone) = pending.pop(0)
            assert cycle - start == LATENCY, f"beat of cycle {start} came out after {cycle - start} cycles"
            assert int(dut.ar_tag.value) == beat.tag
            assert int(dut.ar_group.value) == beat.group
            assert int(dut.ar_first.value) == int(beat.first)
            assert int(dut.ar_last.value) == int(beat.last)
            got_sums = unpack(int(dut.ar_row_sum.value), SUM_W, ROWS)
            got_incone = [bool(b) for b in unpack(int(dut.ar_row_incone.value), 1, ROWS)]
            seen += 1
            for r in range(ROWS):
                if got_sums[r] != sums[r] or got_incone[r] != incone[r]:
                    errors += 1
                    if errors <= 10:
                        dut._log.error(
                            "beat of cycle %d row %d: got %d/%d, expected %d/%d",
                            start,
                            r,
                            got_sums[r],
                            got_incone[r],
                            sums[r],
                            incone[r],
                        )
        # Reset goes on at this falling edge, after the outputs of the first half cycle are seen
        dut.rst_n.value = 0 if in_reset else 1
        if in_reset:
            pending = []
        beat = schedule[cycle] if cycle < len(schedule) else None
        drive(dut, beat)
        if beat is not None:
            assert not in_reset, "a beat in the schedule falls inside the reset"
            pending.append((cycle, beat, beat.expected()))
    assert not pending, f"{len(pending)} beats never came out"
    assert errors == 0, f"{errors} row results differ"
    return seen


def random_pt(rng):
    return rng.choice([rng.randint(0, 400), rng.randint(0, 4000), rng.randint(0, 65535)])


def cluster(rng, count, center_eta, center_phi, spread, first_idx):
    ops = []
    for i in range(count):
        phi = center_phi + rng.randint(-spread, spread)
        phi = (phi + 720) % 1440 - 720
        eta = max(-2048, min(2047, center_eta + rng.randint(-spread, spread)))
        ops.append(Operand(rng.random() > 0.1, eta, phi, (first_idx + i) % 144, random_pt(rng)))
    return ops


def random_beat(rng, tag, group, beat_no):
    center_eta = rng.randint(-1500, 1500)
    center_phi = rng.randint(-720, 719)
    spread = rng.choice([30, 100, 250])
    rows = cluster(rng, ROWS, center_eta, center_phi, spread, 96)
    cols = cluster(rng, COLS, center_eta, center_phi, spread, rng.randint(90, 100))
    cone2 = rng.choice([8281, 14400, rng.randint(1, 14400)])
    floor2 = rng.choice([0, 4, rng.randint(0, 200)])
    row_en = [rng.random() > 0.2 for _ in range(ROWS)]
    array_en = rng.random() > 0.1
    return Beat(rows, cols, cone2, floor2, row_en, array_en, tag, group, beat_no)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_beats(dut):
    rng = random.Random(SEED)
    schedule = []
    for region in range(8):
        for group in range(3):
            for beat_no in range(12):
                schedule.append(random_beat(rng, region % 8, group, beat_no))
        for _ in range(rng.choice([0, 0, 3])):
            schedule.append(None)
    seen = await run_beats(dut, schedule)
    assert seen == 8 * 36
    results = [beat.expected() for beat in schedule if beat is not None]
    sums = [s for beat_sums, _ in results for s in beat_sums]
    assert sum(1 for s in sums if 0 < s < SUM_MAX) > len(sums) // 4


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def row_sum_saturation(dut):
    rng = random.Random(SEED + 1)
    schedule = []
    # Every term saturates on its own
    rows = [Operand(True, 0, 0, 96 + r) for r in range(ROWS)]
    cols = [Operand(True, 0, 0, c, 65535) for c in range(COLS)]
    schedule.append(Beat(rows, cols, 8281, 0, [True] * ROWS, True))
    # Terms near 2^38, whose sum of eight passes 2^40
    cols = [Operand(True, 1, 1, c, 65535) for c in range(COLS)]
    schedule.append(Beat(rows, cols, 32767, 16384, [True] * ROWS, True))
    # Mixed, some rows just below saturation
    for _ in range(20):
        cols = [
            Operand(True, rng.randint(-3, 3), rng.randint(-3, 3), c, rng.randint(30000, 65535)) for c in range(COLS)
        ]
        schedule.append(Beat(rows, cols, 32767, rng.randint(8000, 32767), [True] * ROWS, True))
    await run_beats(dut, schedule)
    sums, _ = schedule[1].expected()
    assert all(s == SUM_MAX for s in sums)
    term, _ = pair(rows[0], schedule[1].cols[0], 32767, 16384)
    assert term < SUM_MAX


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def gated_rows_give_zero(dut):
    rng = random.Random(SEED + 2)
    schedule = []
    for n in range(60):
        beat = random_beat(rng, n % 8, 0, n % 12)
        beat.row_en = [rng.random() > 0.7 for _ in range(ROWS)]
        beat.array_en = n % 5 != 0
        schedule.append(beat)
        if n % 7 == 0:
            schedule.append(None)
    await run_beats(dut, schedule)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def latency_is_fourteen(dut):
    rng = random.Random(SEED + 3)
    beat = random_beat(rng, 5, 2, 11)
    beat.row_en = [True] * ROWS
    beat.array_en = True
    schedule = [None] * 5 + [beat] + [None] * 20
    seen = await run_beats(dut, schedule)
    assert seen == 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reset_in_traffic(dut):
    rng = random.Random(SEED + 4)
    first = [random_beat(rng, 1, n // 12, n % 12) for n in range(20)]
    second = [random_beat(rng, 2, n // 12, n % 12) for n in range(36)]
    # Reset while the first beats are still in the engines, then a full region after it
    schedule = first + [None] * 4 + second
    reset_at = len(first) + 1
    seen = await run_beats(dut, schedule, reset_at=reset_at)
    before = sum(1 for start in range(len(first)) if start + LATENCY <= reset_at)
    assert seen == before + len(second)
