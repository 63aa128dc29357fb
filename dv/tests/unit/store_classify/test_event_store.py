import random

import cocotb

from classify_ref import DATA_W, NCAND, NCH, NNE, WORDS
from store_bench import drive_store_writes, run_cycles

LANES = 6
CH_BEATS = NCH // WORDS
NE_BEATS = NNE // WORDS
PERIOD = 40
TIMEOUT_US = 100


class StoreBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.banks = [[None] * NCAND for _ in range(2)]
        self.writes = {}
        self.reads = {}
        self.expected = {}
        self.last_cycle = 0

    def write_region(self, bank, start, entries):
        """Up to six distinct addresses a cycle, spread over random lanes."""
        addresses = list(entries)
        self.rng.shuffle(addresses)
        cycle = start
        while addresses:
            count = min(len(addresses), self.rng.choice([6, 6, 6, 5, 3, 1]))
            lanes = self.rng.sample(range(LANES), count)
            writes = []
            for lane in lanes:
                address = addresses.pop()
                word = self.rng.getrandbits(DATA_W)
                self.banks[bank][address] = word
                writes.append((lane, address, word))
            self.writes[cycle] = (bank, writes)
            cycle += 1
        return cycle

    def read(self, port, bank, beat, cycle):
        base = beat * WORDS if port == "cs" else NCH + beat * WORDS
        words = self.banks[bank][base:base + WORDS]
        self.reads.setdefault(cycle, {})[port] = (bank, beat)
        self.expected.setdefault(cycle + 1, {})[port] = (bank, beat, words)
        self.last_cycle = max(self.last_cycle, cycle + 3)

    def drive(self, cycle):
        dut = self.dut
        drive_store_writes(dut, self.writes.get(cycle))
        reads = self.reads.get(cycle, {})
        for port in ("cs", "ns"):
            read_bank, beat = reads.get(port, (0, 0))
            getattr(dut, f"{port}_rd_en").value = int(port in reads)
            getattr(dut, f"{port}_rd_bank").value = read_bank
            getattr(dut, f"{port}_rd_beat").value = beat

    def check(self, cycle):
        for port, (bank, beat, words) in self.expected.get(cycle, {}).items():
            value = int(getattr(self.dut, f"{port}_rd_data").value)
            for slot, word in enumerate(words):
                got = (value >> (DATA_W * slot)) & ((1 << DATA_W) - 1)
                assert word is not None
                assert got == word, (
                    f"cycle {cycle} {port} bank {bank} beat {beat} word {slot}: "
                    f"{got:#x}, expected {word:#x}")

    async def run(self):
        await run_cycles(self, ["st_test_en"])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def ping_pong_banks(dut):
    """Each bank is read back while the other one fills."""
    rng = random.Random(11)
    bench = StoreBench(dut, rng)
    for region in range(8):
        bank = region & 1
        start = PERIOD * region + 2
        entries = range(NCAND) if region < 2 else rng.sample(range(NCAND), rng.randint(1, NCAND))
        bench.write_region(bank, start, entries)
        if region == 0:
            continue
        cs_beats = list(range(CH_BEATS))
        ns_beats = list(range(NE_BEATS))
        rng.shuffle(cs_beats)
        rng.shuffle(ns_beats)
        cs_cycles = sorted(rng.sample(range(start, start + PERIOD - 3), CH_BEATS))
        ns_cycles = sorted(rng.sample(range(start, start + PERIOD - 3), NE_BEATS))
        for beat, cycle in zip(cs_beats, cs_cycles):
            bench.read("cs", 1 - bank, beat, cycle)
        for beat, cycle in zip(ns_beats, ns_cycles):
            bench.read("ns", 1 - bank, beat, cycle)
    await bench.run()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def both_ports_one_beat(dut):
    """Both ports read the same bank in the same cycles, beats back to back."""
    rng = random.Random(12)
    bench = StoreBench(dut, rng)
    end = bench.write_region(1, 2, range(NCAND))
    for beat in range(CH_BEATS):
        bench.read("cs", 1, beat, end + 2 + beat)
        bench.read("ns", 1, beat % NE_BEATS, end + 2 + beat)
    await bench.run()
