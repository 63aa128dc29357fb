"""Unit tests of avp_power: row enables, whole-array shutdown and engine-cycle counts."""

import random

import cocotb
from cocotb.triggers import Timer

ROWS = 16
COLS = 8
TIMEOUT_US = 100


def expected(beat, rows, cols):
    row_en = rows if beat and cols else 0
    return row_en, int(row_en != 0), COLS * bin(row_en).count("1"), beat


async def check(dut, beat, rows, cols):
    dut.bc_beat_v.value = beat
    dut.bc_row_v.value = rows
    dut.bc_col_v.value = cols
    await Timer(1, unit="ns")
    row_en, array_en, eng_inc, arr_inc = expected(beat, rows, cols)
    assert int(dut.pw_row_en.value) == row_en, f"rows {rows:#x} cols {cols:#x} beat {beat}"
    assert int(dut.pw_array_en.value) == array_en
    assert int(dut.pw_eng_inc.value) == eng_inc
    assert int(dut.pw_arr_inc.value) == arr_inc


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_row_enables(dut):
    """Rows are on only for a valid beat with at least one valid column."""
    for beat, rows, cols in [(0, 0xFFFF, 0xFF), (1, 0xFFFF, 0), (1, 0, 0xFF), (1, 0xFFFF, 0x01), (1, 0x8001, 0x80)]:
        await check(dut, beat, rows, cols)
    rng = random.Random(501)
    for _ in range(500):
        await check(dut, rng.randrange(2), rng.randrange(1 << ROWS), rng.choice([0, rng.randrange(1 << COLS)]))
