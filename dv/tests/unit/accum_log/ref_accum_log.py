"""Slot sums and alpha of the accumulators and log unit, written from the design description."""

import math

ROWS = 16
GROUPS = 3
BEATS = 12
SUM_MAX = (1 << 40) - 1
ALPHA_ZERO = -32768
LOG_LATENCY = 6  # last beat of a group to its pair 0

SCALE = 0.0625 * (720.0 / math.pi) ** 2


def exponent_log(msb):
    return math.floor(1024.0 * ((msb - 20) * math.log(2.0) + math.log(SCALE)) + 0.5)


def mantissa_log(frac):
    return math.floor(1024.0 * math.log(1.0 + frac / 1024.0) + 0.5)


def alpha(total):
    if total == 0:
        return ALPHA_ZERO
    msb = total.bit_length() - 1
    frac = ((total << 10) >> msb) & 0x3FF
    return exponent_log(msb) + mantissa_log(frac)


def group_slots(beats):
    """Sums and in-cone bits of one group from its twelve beats of (row sums, row in-cone bits)."""
    sums = [0] * ROWS
    incone = [0] * ROWS
    for beat, (row_sums, row_incone) in enumerate(beats):
        for row in range(ROWS):
            if beat == 0:
                sums[row] = row_sums[row]
                incone[row] = row_incone[row]
            else:
                sums[row] = min(sums[row] + row_sums[row], SUM_MAX)
                incone[row] |= row_incone[row]
    return sums, incone


def group_alphas(beats):
    """Output pairs of one group as (pair, alpha0, alpha1, incone0, incone1)."""
    sums, incone = group_slots(beats)
    pairs = []
    for pair in range(ROWS // 2):
        lane0 = 2 * pair
        lane1 = 2 * pair + 1
        pairs.append((pair, alpha(sums[lane0]), alpha(sums[lane1]), incone[lane0], incone[lane1]))
    return pairs
