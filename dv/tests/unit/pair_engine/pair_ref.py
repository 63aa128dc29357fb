"""Integer reference of the pair arithmetic, from the Numeric formats section of the design."""

from dataclasses import dataclass

PHI_HALF = 720
PHI_FULL = 1440
COARSE = 120
PHI_BINS = 12
DIFF_CLAMP = 255
SUM_MAX = (1 << 40) - 1
TERM_SHIFT_OFS = 4


def eta_bin(eta):
    return (eta + 2048) // COARSE


def phi_bin(phi):
    return min(max((phi + PHI_HALF) // COARSE, 0), PHI_BINS - 1)


def pt2_code(pt):
    """pT squared as {shift[4:0], mant[15:0]}."""
    square = pt * pt
    if square < (1 << 16):
        shift = 0
        mant = square
    else:
        shift = square.bit_length() - 1 - 15
        mant = square >> shift
    return (shift << 16) | mant


def recip(frac):
    value = round((1 << 26) / (1024 + frac))
    return min(value, 65535)


@dataclass
class Operand:
    valid: bool
    eta: int
    phi: int
    idx: int
    pt: int = 0
    ebin: int = None
    pbin: int = None

    def __post_init__(self):
        if self.ebin is None:
            self.ebin = eta_bin(self.eta)
        if self.pbin is None:
            self.pbin = phi_bin(self.phi)


def bins_pass(row, col):
    if abs(row.ebin - col.ebin) > 1:
        return False
    return (row.pbin - col.pbin) % PHI_BINS in (0, 1, PHI_BINS - 1)


def distance2(row, col):
    deta = row.eta - col.eta
    dphi = row.phi - col.phi
    if dphi > PHI_HALF - 1:
        dphi -= PHI_FULL
    elif dphi < -PHI_HALF:
        dphi += PHI_FULL
    deta = min(abs(deta), DIFF_CLAMP)
    dphi = min(abs(dphi), DIFF_CLAMP)
    return deta * deta + dphi * dphi


def pair(row, col, cone2, floor2):
    """Return (term, in_cone) of one row operand against one column operand."""
    if not (row.valid and col.valid) or row.idx == col.idx or not bins_pass(row, col):
        return 0, False
    dr2 = distance2(row, col)
    if not dr2 < cone2:
        return 0, False
    dr2f = max(dr2, floor2, 1)
    msb = dr2f.bit_length() - 1
    frac = ((dr2f << 10) >> msb) & 0x3FF
    code = pt2_code(col.pt)
    mant = code & 0xFFFF
    shift = code >> 16
    prod = mant * recip(frac)
    k = shift - msb + TERM_SHIFT_OFS
    term = prod << k if k >= 0 else prod >> -k
    return min(term, SUM_MAX), True


def row_sum(terms):
    return min(sum(terms), SUM_MAX)
