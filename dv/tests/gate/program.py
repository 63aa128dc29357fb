import random
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO_ROOT / "dv" / "model"))
sys.path.insert(0, str(REPO_ROOT / "dv" / "tests" / "top"))

from avp_env import DEFAULT_IVARS, DEFAULT_MEANS  # noqa: E402
from avp_model import config as C  # noqa: E402
from avp_model import fields as F  # noqa: E402
from avp_model import standard_cdf_table  # noqa: E402
from workload import OCCUPANCY, RegionGenerator, frame  # noqa: E402

# Sizes of the testbench tables (avp_gate_tb.v)
MAX_BEATS = 8192
MAX_ACCESSES = 4096
MAX_CYCLES = 65536
NEVER = 0xFFFFFFFF
APB_WRITE, APB_READ, APB_END = 1, 2, 0xF
RESET_RELEASE = 5
SYNC_CYCLE = RESET_RELEASE + 4


class Program:
    """Stimulus of one testbench run: lane beats, APB accesses and sink ready, all on fixed cycles."""

    def __init__(self, seed):
        self.generator = RegionGenerator(seed)
        self.rng = random.Random(seed)
        self.next_number = 0
        self.beats = [[] for _ in range(F.LANES)]
        self.accesses = []
        self.ready = [0b11] * MAX_CYCLES
        self.stop_cycle = None
        self.notes = {}

    # INPUT LANES
    def number(self):
        number = self.next_number
        self.next_number = (number + 1) % 256
        return number

    def send(self, frames, cycle):
        for lane, words in enumerate(frames):
            if not words:
                continue
            for position, word in enumerate(words):
                self.beats[lane].append((cycle, position == len(words) - 1, word))

    def frames_of(self, words, shuffle=True):
        number = self.number()
        split = {lane: [] for lane in range(F.LANES)}
        for position, word in enumerate(words):
            lane = self.rng.randrange(F.LANES) if shuffle else position % F.LANES
            split[lane].append(word)
        return [frame(number, split[lane], upper=self.rng.getrandbits(56)) for lane in range(F.LANES)]

    def region(self, words, cycle, shuffle=True):
        self.send(self.frames_of(words, shuffle), cycle)

    def generated(self, occupancy, cycle, count=1, shuffle=True):
        for _ in range(count):
            self.region(self.generator.region(occupancy)["words"], cycle, shuffle)

    def sync(self):
        self.send([[0]] * F.LANES, SYNC_CYCLE)

    # REGISTERS
    def write(self, address, data, cycle=0):
        self.accesses.append((cycle, APB_WRITE, address, data & 0xFFFFFFFF))

    def read(self, address, cycle=0):
        self.accesses.append((cycle, APB_READ, address, 0))

    def load_default_mode(self, cycle=0, k=64, pumode=C.PUMODE_FIXED):
        for index, value in enumerate(standard_cdf_table()):
            self.write(C.CDF0 + 4 * index, value, cycle)
        for zone in range(4):
            self.write(C.PU_MEAN0 + 4 * zone, DEFAULT_MEANS[zone] & 0xFFFF, cycle)
            self.write(C.PU_IVAR0 + 4 * zone, DEFAULT_IVARS[zone], cycle)
            self.write(C.THRESH0 + 4 * zone, 0, cycle)
        self.write(C.CTRL, C.ctrl_word(pumode=pumode, k=k), cycle)
        self.write(C.COMMIT, 1, cycle)

    def load_median_mode(self, medmin, cycle=0, k=64):
        for address, data in C.median_mode_writes(medmin, k=k):
            self.write(address, data, cycle)
        self.write(C.COMMIT, 1, cycle)

    def read_median(self, cycle):
        for address in [C.MEDMIN, C.MED_STAT, C.MED_COUNT]:
            self.read(address, cycle)
        for zone in range(4):
            self.read(C.MED_MEAN0 + 4 * zone, cycle)
            self.read(C.MED_IVAR0 + 4 * zone, cycle)
        for index in [C.CNT_FALLBACK, C.CNT_RESERVED_MODE, C.CNT_REGIONS]:
            self.read(C.CNT0 + 4 * index, cycle)

    # SINK
    def backpressure(self, share, seed, first, last):
        rng = random.Random(seed)
        for cycle in range(first, last):
            self.ready[cycle] = sum(1 << lane for lane in range(F.OUT_LANES) if not rng.random() < share)

    # FILES
    def write_files(self, folder):
        folder.mkdir(parents=True, exist_ok=True)
        for lane, beats in enumerate(self.beats):
            if len(beats) >= MAX_BEATS:
                raise ValueError(f"lane {lane} has {len(beats)} beats, the testbench holds {MAX_BEATS - 1}")
        if len(self.accesses) >= MAX_ACCESSES:
            raise ValueError(f"{len(self.accesses)} APB accesses, the testbench holds {MAX_ACCESSES - 1}")
        if self.stop_cycle is None or self.stop_cycle >= MAX_CYCLES:
            raise ValueError(f"stop cycle {self.stop_cycle} is not below {MAX_CYCLES}")
        lines = []
        for lane, beats in enumerate(self.beats):
            lines.append(f"@{lane * MAX_BEATS:x}")
            for cycle, last, word in beats + [(NEVER, False, 0)]:
                lines.append(f"{(cycle << 68) | (int(last) << 64) | word:025x}")
        (folder / "beats.hex").write_text("\n".join(lines) + "\n")
        lines = [f"{(cycle << 52) | (kind << 48) | (address << 32) | data:021x}"
                 for cycle, kind, address, data in self.accesses + [(NEVER, APB_END, 0, 0)]]
        (folder / "accesses.hex").write_text("\n".join(lines) + "\n")
        (folder / "ready.hex").write_text("\n".join(f"{ready:x}" for ready in self.ready) + "\n")


# WORKLOADS
def signoff(seed=102):
    """The test of the top level: several occupancies and evenly spread full regions in default mode, then median
    regions."""
    program = Program(seed)
    program.sync()
    program.load_default_mode(cycle=SYNC_CYCLE + 20)

    # three regions of each occupancy, lanes at random, 5% sink backpressure
    start = 5000
    program.backpressure(0.05, seed, start, start + 1500)
    for occupancy in ["full", "typical", "quarter"]:
        program.generated(occupancy, start, count=3)

    # back-to-back full regions, evenly spread
    start += 1500
    program.notes["even_from"] = start
    program.notes["even_regions"] = 6
    for _ in range(6):
        program.region(program.generator.region("full")["words"], start, shuffle=False)

    # empty regions between full ones
    start += 800
    for _ in range(4):
        program.region(program.generator.region("full")["words"], start, shuffle=False)
        program.region([], start)

    # counters and identifier, after the last region has left
    reads = start + 1000
    program.read(C.ID, reads)
    program.read(C.STATUS, reads)
    for index in [C.CNT_REGIONS, C.CNT_BAD, C.CNT_CH_KEPT, C.CNT_NE_KEPT, C.CNT_CH_TRUNC]:
        program.read(C.CNT0 + 4 * index, reads)

    # median mode, then a MEDMIN field of 0, which is stored as 1
    start = reads + 200
    program.notes["median_regions"] = sum(len(occupancies) for _, occupancies in MEDIAN_PHASES)
    for medmin, occupancies in MEDIAN_PHASES:
        program.load_median_mode(medmin, cycle=start)
        start += 200
        for occupancy in occupancies:
            program.generated(occupancy, start)
        reads = start + 200 + len(occupancies) * 2 * F.INTERVAL
        program.read_median(reads)
        start = reads + 100
    program.stop_cycle = start + 100
    return program


# Generated regions lie in one or two eta zones, so every median region has
# zones without samples, which fall back. Full regions fill every row slot
# with neutrals and leave no slot to the PU charged.
MEDIAN_PHASES = [
    (6, ["quarter", "typical", "quarter", "full", "typical", "quarter", "typical"]),
    (0, ["quarter", "typical", "quarter"]),
]


# A generated full region has about 36 primary-vertex charged, which leaves
# most of the 96 neighbor entries unwritten. The warm-up therefore opens with
# one region for each neighbor buffer whose charged all sit at z0 = 0.
CROWDED_REGIONS = 2


def crowded(words):
    return [word if F.Candidate(word).ident & 4 else F.put(word, F.Z0_LSB, F.Z0_W, 0) for word in words]


POWER_MODES = {"default": C.PUMODE_FIXED, "median": C.PUMODE_MEDIAN}


def power(occupancy, first_cycle, warmup, regions, stop_cycle, seed=202, mode="default"):
    """Default mode, or the median mode with the reset MEDMIN, then one region every interval from first_cycle,
    lanes evenly loaded.

    The first warmup regions are full whatever the occupancy and come from the
    same seed, so every occupancy starts its own regions from the same state.
    """
    program = Program(seed)
    program.sync()
    program.load_default_mode(cycle=SYNC_CYCLE + 20, pumode=POWER_MODES[mode])
    for index in range(warmup + regions):
        if index < CROWDED_REGIONS:
            words = crowded(program.generator.region("full")["words"])
        else:
            words = program.generator.region("full" if index < warmup else occupancy)["words"]
        program.region(words, first_cycle + index * F.INTERVAL, shuffle=False)
    program.stop_cycle = stop_cycle
    return program
