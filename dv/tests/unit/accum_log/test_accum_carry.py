import random
import cocotb
import test_accum_log as base
import ref_accum_log as ref

TOP = 1 << 40
HALF = 1 << 20
TIMEOUT_US = 100


def carry_group(seed):
    rng = random.Random(seed)
    beats = [([0] * ref.ROWS, [1] * ref.ROWS) for _ in range(ref.BEATS)]
    def put(row, beat, value):
        beats[beat][0][row] = value
    put(0, 0, TOP - HALF - 1); put(0, 11, 2)          # carry pending at read, no saturation
    put(1, 0, TOP - 1); put(1, 11, 1)                 # carry pending at read, saturates
    put(2, 0, TOP - 1); put(2, 10, 1)                 # carry of beat 10 overflows the high half
    put(3, 0, TOP - 1); put(3, 11, TOP - 1)           # high half overflows
    for beat in range(ref.BEATS):                     # carry on every beat
        put(4, beat, HALF - 1)
        put(5, beat, (HALF - 1) | ((rng.randrange(HALF)) << 20))
    put(6, 0, HALF - 1); put(6, 11, 1)                # exactly 2^20
    put(7, 11, TOP - HALF); put(7, 10, HALF)          # reaches 2^40 only with the last carry
    put(8, 0, TOP - HALF); put(8, 11, HALF - 1)       # 2^40 - 1, no saturation
    put(9, 0, (7 << 20) | (HALF - 1)); put(9, 11, 1)  # last carry moves the leading one to bit 23
    for row in range(10, ref.ROWS):
        for beat in range(ref.BEATS):
            put(row, beat, rng.randrange(TOP) >> rng.randint(0, 8))
    return beats


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_carry_cases(dut):
    regions = [[carry_group(10 * r + g) for g in range(ref.GROUPS)] for r in range(3)]
    await base.run_regions(dut, regions, [0, 0, 0])
