import math

SUM_MAX = (1 << 40) - 1
ALPHA_ZERO_SUM = -32768
LN_C = math.log(0.0625 * (720.0 / math.pi) ** 2)


def round_half_up(value):
    return math.floor(value + 0.5)


def msb(value):
    return value.bit_length() - 1


def frac10(value):
    """The 10 bits below the leading one, zero-filled below bit 10."""
    top = msb(value)
    if top >= 10:
        return (value >> (top - 10)) & 0x3FF
    return (value << (10 - top)) & 0x3FF


# TABLES
RECIP = [min(round_half_up(2 ** 26 / (1024 + f)), 65535) for f in range(1024)]
PTAB = [round_half_up(1024 * ((p - 20) * math.log(2) + LN_C)) for p in range(40)]
LTAB = [round_half_up(1024 * math.log(1 + f / 1024)) for f in range(1024)]


# COARSE BINS AND DISTANCES
def eta_bin(eta):
    return (eta + 2048) // 120


def phi_bin(phi):
    return min(max((phi + 720) // 120, 0), 11)


def bins_adjacent(eta_a, phi_a, eta_b, phi_b):
    if abs(eta_bin(eta_a) - eta_bin(eta_b)) > 1:
        return False
    step = (phi_bin(phi_a) - phi_bin(phi_b)) % 12
    return step in (0, 1, 11)


def wrap_dphi(dphi):
    if dphi > 719:
        dphi -= 1440
    elif dphi < -720:
        dphi += 1440
    return dphi


def delta_r2(eta_r, phi_r, eta_c, phi_c):
    deta = min(abs(eta_r - eta_c), 255)
    dphi = min(abs(wrap_dphi(phi_r - phi_c)), 255)
    return deta * deta + dphi * dphi


# PAIR TERM
def pt2_code(pt):
    square = pt * pt
    if square < (1 << 16):
        return 0, square
    shift = msb(square) - 15
    return shift, square >> shift


def pair_term(pt, dr2f):
    shift, mant = pt2_code(pt)
    top = msb(dr2f)
    prod = mant * RECIP[frac10(dr2f)]
    k = shift - top + 4
    term = prod << k if k >= 0 else prod >> -k
    return min(term, SUM_MAX)


def pair_counts(row, column, cone2):
    """Row and column are (eta, phi, index) of valid operands."""
    if row[2] == column[2]:
        return False
    if not bins_adjacent(row[0], row[1], column[0], column[1]):
        return False
    return delta_r2(row[0], row[1], column[0], column[1]) < cone2


# LOG AND ALPHA
def alpha_of_sum(total):
    if total == 0:
        return ALPHA_ZERO_SUM
    return PTAB[msb(total)] + LTAB[frac10(total)]


# CHI-SQUARE AND CDF INDEX
def chi_square(alpha, mean, ivar):
    d = alpha - mean
    return d < 0, d * d * ivar


def cdf_index(negative, chi):
    if chi < (1 << 26):
        exponent, mant = 0, chi >> 21
    else:
        top = msb(chi)
        if top >= 41:
            exponent, mant = 15, 31
        else:
            exponent, mant = top - 25, (chi >> (top - 5)) & 31
    return (int(negative) << 9) | (exponent << 5) | mant


def code_interval(code):
    """Interval of chi-square values (real units) covered by a positive code."""
    exponent, mant = (code >> 5) & 15, code & 31
    if exponent == 0:
        low, high = mant * 2 ** -15, (mant + 1) * 2 ** -15
    else:
        scale = 2.0 ** (exponent - 11)
        low, high = scale * (1 + mant / 32), scale * (1 + (mant + 1) / 32)
    return low, high


def one_dof_cdf(x):
    return math.erf(math.sqrt(x / 2.0)) if x > 0 else 0.0


def standard_cdf_table():
    table = [0] * 1024
    for code in range(512):
        low, high = code_interval(code)
        table[code] = min(round_half_up(256 * one_dof_cdf(0.5 * (low + high))), 256)
    return table


# WEIGHT
def weighted_pt(pt, weight):
    return (pt * weight + 128) >> 8


def zone_of(eta, boundaries):
    magnitude = abs(eta)
    return sum(1 for bound in boundaries if magnitude >= bound)


def neutral_weight(alpha, in_cone, mean, ivar, table):
    if not in_cone:
        return 0, None
    negative, chi = chi_square(alpha, mean, ivar)
    index = cdf_index(negative, chi)
    return table[index], index
