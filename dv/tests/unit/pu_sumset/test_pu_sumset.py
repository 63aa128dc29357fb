import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

REPO_ROOT = Path(__file__).resolve().parents[4]
TIMEOUT_US = 2000


def include_params(*names):
    params = {}
    for name in names:
        text = (REPO_ROOT / "rtl" / "include" / name).read_text()
        for key, value in re.findall(r"localparam\s+integer\s+(\w+)\s*=\s*(\d+)\s*;", text):
            params[key] = int(value)
    return params


P = include_params("avp_params.vh", "avp_num.vh")
SETS = 2
LANES = P["AVP_OUT_LANES"]
ZONES = P["AVP_ZONES"]
ALPHA_W = P["AVP_ALPHA_W"]
N_W = P["AVP_PE_N_W"]
S_W = P["AVP_PE_S_W"]
T_W = P["AVP_PE_T_W"]
SQ_W = 2 * ALPHA_W
DN_W = (LANES).bit_length()
T_LO = T_W // 2
T_HI = T_W - T_LO
CARRY_W = (LANES).bit_length()
ALPHA_MIN = -(1 << (ALPHA_W - 1))
ALPHA_MAX = (1 << (ALPHA_W - 1)) - 1


def square_low(alpha):
    return (alpha * alpha) & ((1 << T_LO) - 1)


SAME = object()  # split count on the alpha sum controls

# Alphas whose squares have the largest lower halves, to drive the carry
CARRY_ALPHAS = sorted(range(ALPHA_MIN, ALPHA_MAX + 1), key=square_low)[-8:]


class Samples:
    """Samples of one cycle, (alpha, zone) or None for each lane."""

    def __init__(self, lanes=None):
        self.lanes = list(lanes) if lanes else [None] * LANES

    @classmethod
    def random(cls, rng, density=0.7):
        return cls([(rng.randint(ALPHA_MIN, ALPHA_MAX), rng.randrange(ZONES)) if rng.random() < density else None
                    for _ in range(LANES)])

    def in_zone(self, zone):
        return [sample[0] for sample in self.lanes if sample is not None and sample[1] == zone]

    def dn(self):
        return sum(len(self.in_zone(zone)) << (zone * DN_W) for zone in range(ZONES))

    def ds(self):
        width = ALPHA_W + 1
        return sum((sum(self.in_zone(zone)) & ((1 << width) - 1)) << (zone * width) for zone in range(ZONES))

    def sq(self):
        value = 0
        for lane, sample in enumerate(self.lanes):
            if sample is not None:
                alpha, zone = sample
                value |= (alpha * alpha) << ((lane * ZONES + zone) * SQ_W)
        return value


class Zone:
    """One zone of one set. None stands for a value not yet defined."""

    def __init__(self):
        self.count = 0
        self.alpha_sum = None
        self.low = None
        self.high = None
        self.carry = 0
        self.exact = None  # square sum since the last clear, as an integer

    def clear(self):
        self.count = 0
        self.alpha_sum = 0
        self.low = 0
        self.high = 0
        self.carry = 0
        self.exact = 0

    def add_count(self, alphas):
        self.count = (self.count + len(alphas)) % (1 << N_W)

    def add_sum(self, alphas):
        if self.alpha_sum is not None:
            self.alpha_sum = (self.alpha_sum + sum(alphas)) % (1 << S_W)

    def add_squares(self, squares):
        if self.low is None:
            self.carry = None
            return
        low = self.low + sum(square % (1 << T_LO) for square in squares)
        high = self.high + self.carry + sum(square >> T_LO for square in squares)
        self.low = low % (1 << T_LO)
        self.high = high % (1 << T_HI)
        self.carry = low >> T_LO
        if self.exact is not None:
            self.exact += sum(squares)


class SumSetModel:
    """Both sets of one instance. The shared instance takes its count and squares on the alpha sum clock."""

    def __init__(self, shared):
        self.shared = shared
        self.sets = [[Zone() for _ in range(ZONES)] for _ in range(SETS)]

    def reset(self):
        for zones in self.sets:
            for zone in zones:
                zone.count = 0
                zone.carry = 0
                zone.exact = None

    def edge(self, clear, add_n, add_ns, add_t, test_en, n_samples, ns_samples, t_samples):
        for index, zones in enumerate(self.sets):
            ns_clock = clear == index or add_ns == index or test_en
            n_clock = ns_clock if self.shared else (clear == index or add_n == index or test_en)
            t_clock = ns_clock if self.shared else (clear == index or add_t == index or test_en)
            count_samples = ns_samples if self.shared else n_samples
            for number, zone in enumerate(zones):
                if clear == index:
                    zone.clear()
                    continue
                if n_clock:
                    zone.add_count(count_samples.in_zone(number))
                if ns_clock:
                    zone.add_sum(ns_samples.in_zone(number))
                if t_clock:
                    zone.add_squares([alpha * alpha for alpha in t_samples.in_zone(number)])


def field(bits, index, width):
    """Field index of a bus read as a string, MSB first, or None while any of its bits is unknown."""
    if bits is None:
        return None
    end = len(bits) - index * width
    text = bits[end - width:end]
    return int(text, 2) if set(text) <= {"0", "1"} else None


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.models = {"split": SumSetModel(shared=False), "shared": SumSetModel(shared=True)}
        self.errors = 0
        self.carries_seen = set()

    async def start(self):
        # The gates are shut in reset, so the sums take their reset values
        # only from a falling edge of rst_n, not from its start value.
        self.dut.rst_n.value = 1
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await self.cycle(reset=True)
        await self.cycle(reset=True)

    def drive(self, clear, add_n, add_ns, add_t, test_en, n_samples, ns_samples, t_samples, reset):
        dut = self.dut
        dut.rst_n.value = int(not reset)
        dut.test_en.value = int(test_en)
        dut.clear_v.value = int(clear is not None)
        dut.clear_set.value = clear or 0
        dut.add_n_v.value = int(add_n is not None)
        dut.add_n_set.value = add_n or 0
        dut.add_ns_v.value = int(add_ns is not None)
        dut.add_ns_set.value = add_ns or 0
        dut.add_t_v.value = int(add_t is not None)
        dut.add_t_set.value = add_t or 0
        dut.n_dn.value = n_samples.dn()
        dut.dn.value = ns_samples.dn()
        dut.ds.value = ns_samples.ds()
        dut.sq.value = t_samples.sq()

    async def cycle(self, clear=None, add_ns=None, add_t=None, test_en=False, ns_samples=None, t_samples=None,
                    reset=False, add_n=SAME, n_samples=None):
        """One clock with the given controls, then a check of both instances.

        The split count takes the alpha sum controls and samples unless given its own.
        """
        ns_samples = ns_samples or Samples()
        t_samples = t_samples or Samples()
        if add_n is SAME:
            add_n = add_ns
            n_samples = n_samples or ns_samples
        n_samples = n_samples or Samples()
        self.drive(clear, add_n, add_ns, add_t, test_en, n_samples, ns_samples, t_samples, reset)
        await FallingEdge(self.dut.clk)
        for model in self.models.values():
            if reset:
                model.reset()
            else:
                model.edge(clear, add_n, add_ns, add_t, test_en, n_samples, ns_samples, t_samples)
        self.check()

    def read(self, name):
        return str(getattr(self.dut, name).value)

    def check(self):
        for prefix, model in self.models.items():
            outputs = {key: self.read(f"{prefix}_{key}") for key in ("cnt", "ssum", "tsum", "tcarry")}
            for index, zones in enumerate(model.sets):
                for number, zone in enumerate(zones):
                    slot = index * ZONES + number
                    self.compare(prefix, index, number, "count", outputs["cnt"], slot, N_W, zone.count)
                    self.compare(prefix, index, number, "alpha sum", outputs["ssum"], slot, S_W, zone.alpha_sum)
                    expected_t = None if zone.low is None else (zone.high << T_LO) | zone.low
                    self.compare(prefix, index, number, "square sum", outputs["tsum"], slot, T_W, expected_t)
                    self.compare(prefix, index, number, "carry", outputs["tcarry"], slot, CARRY_W, zone.carry)
                    if zone.carry is not None:
                        self.carries_seen.add(zone.carry)
                    tsum = field(outputs["tsum"], slot, T_W)
                    carry = field(outputs["tcarry"], slot, CARRY_W)
                    if zone.exact is not None and tsum is not None and carry is not None:
                        total = tsum + (carry << T_LO)
                        if total % (1 << T_W) != zone.exact % (1 << T_W):
                            self.fail(f"{prefix} set {index} zone {number}: square sum with carry {total:#x}, "
                                      f"exact {zone.exact % (1 << T_W):#x}")

    def compare(self, prefix, index, number, name, flat, slot, width, expected):
        if expected is None:
            return
        value = field(flat, slot, width)
        if value != expected:
            self.fail(f"{prefix} set {index} zone {number}: {name} {value}, expected {expected}")

    def fail(self, text):
        self.errors += 1
        if self.errors <= 20:
            self.dut._log.error(text)

    def finish(self):
        assert self.errors == 0, f"{self.errors} mismatches"


async def clear_both(bench):
    await bench.cycle(clear=0)
    await bench.cycle(clear=1)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_clear(dut):
    """A clear zeroes its own set and leaves the other one."""
    rng = random.Random(31)
    bench = Bench(dut)
    await bench.start()
    await clear_both(bench)
    for _ in range(20):
        set_index = rng.randrange(SETS)
        await bench.cycle(add_ns=set_index, add_t=set_index, ns_samples=Samples.random(rng, 1.0),
                          t_samples=Samples.random(rng, 1.0))
    for set_index in range(SETS):
        await bench.cycle(clear=set_index)
        for zone in bench.models["split"].sets[set_index]:
            assert zone.count == 0 and zone.alpha_sum == 0 and zone.low == 0 and zone.high == 0
        await bench.cycle()
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_every_lane(dut):
    """One sample in each lane, zone and set alone, then every lane in one zone."""
    rng = random.Random(32)
    bench = Bench(dut)
    await bench.start()
    await clear_both(bench)
    for set_index in range(SETS):
        for lane in range(LANES):
            for zone in range(ZONES):
                lanes = [None] * LANES
                lanes[lane] = (rng.randint(ALPHA_MIN, ALPHA_MAX), zone)
                await bench.cycle(add_ns=set_index, add_t=set_index, ns_samples=Samples(lanes),
                                  t_samples=Samples(lanes))
        for zone in range(ZONES):
            lanes = [(rng.choice((ALPHA_MIN, ALPHA_MAX, rng.randint(ALPHA_MIN, ALPHA_MAX))), zone)
                     for _ in range(LANES)]
            await bench.cycle(add_ns=set_index, add_t=set_index, ns_samples=Samples(lanes), t_samples=Samples(lanes))
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_square_carry(dut):
    """Squares with full lower halves in every lane, so that every carry value occurs."""
    rng = random.Random(33)
    bench = Bench(dut)
    await bench.start()
    await clear_both(bench)
    for step in range(48):
        zone = step % ZONES
        set_index = (step // ZONES) % SETS
        count = 1 + step % LANES
        lanes = [(rng.choice(CARRY_ALPHAS), zone) if lane < count else None for lane in range(LANES)]
        await bench.cycle(add_ns=set_index, add_t=set_index, ns_samples=Samples(lanes), t_samples=Samples(lanes))
    await bench.cycle()
    missing = set(range(LANES + 1)) - bench.carries_seen
    assert not missing, f"carry values {sorted(missing)} never occurred"
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_clear_and_add(dut):
    """A clear in the cycle of adds, to the other set as at an alpha strobe, and to its own set."""
    rng = random.Random(34)
    bench = Bench(dut)
    await bench.start()
    await clear_both(bench)
    for step in range(40):
        cleared = step % SETS
        other = 1 - cleared
        await bench.cycle(add_ns=cleared, add_t=cleared, ns_samples=Samples.random(rng, 1.0),
                          t_samples=Samples.random(rng, 1.0))
        await bench.cycle(clear=cleared, add_ns=other, add_t=other, ns_samples=Samples.random(rng, 1.0),
                          t_samples=Samples.random(rng, 1.0))
        await bench.cycle(clear=other, add_ns=rng.choice((other, cleared)), add_t=other,
                          ns_samples=Samples.random(rng, 1.0), t_samples=Samples.random(rng, 1.0),
                          add_n=rng.choice((other, cleared)), n_samples=Samples.random(rng, 1.0))
        await bench.cycle(clear=cleared, add_ns=cleared, add_t=cleared, ns_samples=Samples.random(rng, 1.0),
                          t_samples=Samples.random(rng, 1.0))
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random(dut):
    """Random clears, adds on separate and common sets, scan enable and resets."""
    rng = random.Random(35)
    bench = Bench(dut)
    await bench.start()
    await clear_both(bench)
    for cycle in range(3000):
        reset = cycle % 1000 in (600, 601)

        def pick(chance):
            return rng.randrange(SETS) if rng.random() < chance else None

        await bench.cycle(clear=pick(0.05), add_ns=pick(0.6), add_t=pick(0.6), test_en=rng.random() < 0.02,
                          ns_samples=Samples.random(rng), t_samples=Samples.random(rng), reset=reset,
                          add_n=pick(0.6), n_samples=Samples.random(rng))
        if cycle % 1000 == 601:
            await clear_both(bench)
    bench.finish()
