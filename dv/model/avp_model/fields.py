import math

# BLOCK SIZES
LANES = 6
OUT_LANES = 2
NCH = 96
NNE = 48
KMAX = 64
NBR_MAX = 96
SLOTS = 48
ROWS = 16
COLS = 8
GROUPS = 3
BEATS = 12
BINS = 256
BIN_MAX = 4095
ZONES = 4
INTERVAL = 36
LATENCY = 180
OFIFO_DEPTH = 8
ENGINE_CYCLES_PER_REGION = ROWS * COLS * GROUPS * BEATS

MASK64 = (1 << 64) - 1
DATA_MASK = (1 << 58) - 1

# CANDIDATE WORD
PT_LSB, PT_W = 0, 16
ETA_LSB, ETA_W = 16, 12
PHI_LSB, PHI_W = 28, 12
Z0_LSB, Z0_W = 40, 10
ID_LSB, ID_W = 50, 3
QUAL_LSB, QUAL_W = 53, 5

ID_CHHAD, ID_ELE, ID_MU, ID_CHRSV = 0, 1, 2, 3
ID_PHOTON, ID_NEHAD = 4, 5

# OUTPUT TRAILER
FLG_CH_TRUNC = 32
FLG_NE_TRUNC = 33
FLG_CAPPED = 34
FLG_CRC = 35
FLG_REGNUM = 36
FLG_TIMEOUT = 37
FLG_BYPASS = 38
FLG_DROPPED = 39
FLG_LOST = 40
FLG_BP = 41

# UNITS
PT_GEV = 0.25
ANGLE_RAD = math.pi / 720.0


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def put(word, lsb, width, value):
    mask = ((1 << width) - 1) << lsb
    return (word & ~mask) | ((value << lsb) & mask)


def pack(pt, eta, phi, z0, ident, quality=0, reserved=0):
    word = pt & 0xFFFF
    word |= (eta & 0xFFF) << ETA_LSB
    word |= (phi & 0xFFF) << PHI_LSB
    word |= (z0 & 0x3FF) << Z0_LSB
    word |= (ident & 0x7) << ID_LSB
    word |= (quality & 0x1F) << QUAL_LSB
    word |= (reserved & 0x3F) << 58
    return word


class Candidate:
    """One input candidate word with its decoded fields."""

    __slots__ = ("word", "pt", "eta", "phi", "z0", "ident", "lane", "index")

    def __init__(self, word, lane=0, index=None):
        self.word = word & MASK64
        self.pt = field(word, PT_LSB, PT_W)
        self.eta = signed(field(word, ETA_LSB, ETA_W), ETA_W)
        self.phi = signed(field(word, PHI_LSB, PHI_W), PHI_W)
        self.z0 = signed(field(word, Z0_LSB, Z0_W), Z0_W)
        self.ident = field(word, ID_LSB, ID_W)
        self.lane = lane
        self.index = index

    @property
    def charged(self):
        return not (self.ident & 4)

    def __repr__(self):
        kind = "ch" if self.charged else "ne"
        return (f"Candidate({kind} idx={self.index} pt={self.pt} eta={self.eta} "
                f"phi={self.phi} z0={self.z0} lane={self.lane})")


def header_word(region_number, upper=0):
    return ((upper << 8) | (region_number & 0xFF)) & MASK64


def trailer_word(count_lane, count_region, count_pass, region_number, flags):
    word = region_number & 0xFF
    word |= (count_lane & 0xFF) << 8
    word |= (count_region & 0xFF) << 16
    word |= (count_pass & 0xFF) << 24
    for bit in flags:
        word |= 1 << bit
    return word


def decode_trailer(word):
    flags = {bit for bit in range(32, 42) if (word >> bit) & 1}
    return {
        "region": word & 0xFF,
        "lane_count": (word >> 8) & 0xFF,
        "region_count": (word >> 16) & 0xFF,
        "passed": (word >> 24) & 0xFF,
        "flags": flags,
    }
