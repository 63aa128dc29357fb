"""Unit tests of the weight unit against the local reference."""

import dataclasses
import pathlib
import random
import sys

import cocotb
from cocotb.triggers import FallingEdge

import ref_weight as ref

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))

from unit_bench import report_errors, reset_at_falling_edge, zero_inputs  # noqa: E402

LANES = 2
ALPHA_W = 16
IDX_W = 8
TIMEOUT_US = 1000


def random_word(rng, eta=None, pt=None):
    word = rng.getrandbits(ref.DATA_W)
    if eta is not None:
        word &= ~(((1 << ref.ETA_W) - 1) << ref.ETA_LSB)
        word |= (eta & ((1 << ref.ETA_W) - 1)) << ref.ETA_LSB
    if pt is not None:
        word &= ~((1 << ref.PT_W) - 1)
        word |= pt
    return word


def random_record(rng, bank, bypass=0):
    sigma = [rng.uniform(1.0, 6.0) for _ in range(ref.ZONES)]
    return ref.Record(
        bypass=bypass,
        bank=bank,
        bounds=sorted(rng.randrange(0, 2049) for _ in range(ref.ZONES - 1)),
        mean=[rng.randint(2000, 14000) for _ in range(ref.ZONES)],
        ivar=[min(0xFFFF, int(65536 / (s * s))) for s in sigma],
        thr=[rng.choice([0, rng.randint(0, 200), rng.randint(0, 4000)]) for _ in range(ref.ZONES)],
    )


def random_slot(rng, record, kind=None):
    kind = rng.choice([ref.KIND_NEUTRAL] * 6 + [ref.KIND_EMPTY, ref.KIND_PU]) if kind is None else kind
    mode = rng.random()
    eta = rng.randint(-2048, 2047)
    word = random_word(rng, eta=eta, pt=rng.choice([rng.randrange(1 << 16), rng.randrange(4096), 0xFFFF]))
    zone = ref.zone_of(word, record.bounds)
    if mode < 0.05:
        alpha = -32768
    elif mode < 0.08:
        alpha = rng.choice([32767, -32768, record.mean[zone]])
    else:
        spread = 1024.0 * (65536.0 / record.ivar[zone]) ** 0.5
        alpha = int(round(record.mean[zone] + rng.gauss(0.0, 1.0) * spread * rng.choice([0.05, 0.5, 1.0, 3.0])))
        alpha = max(-32768, min(32767, alpha))
    incone = int(rng.random() < 0.9)
    return ref.Slot(kind=kind, alpha=alpha, incone=incone, word=word, idx=rng.randrange(144))


def lane_field(bits, width, lane):
    """Field of one lane from the binary string of a port, None if it is not all 0 and 1."""
    field = bits[len(bits) - width * (lane + 1) : len(bits) - width * lane]
    return int(field, 2) if set(field) <= {"0", "1"} else None


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.drive = {}
        self.expected = {}
        self.observed = {}
        self.readback = {}
        self.records = [ref.Record() for _ in range(ref.TAGS)]
        self.tables = [[0] * ref.CDF_SIZE, [0] * ref.CDF_SIZE]
        self.exponents = set()
        self.running = None
        self.median = None
        self.dut_keeps = {}

    def idle_slots(self):
        zero_inputs(self.dut, ("ad_v", "ad_tag", "ad_alpha", "ad_incone", "ad_kind", "ad_word", "ad_idx"))

    def idle_table(self):
        zero_inputs(self.dut, ("cfg_cdf_we", "cfg_cdf_re", "cfg_cdf_bank", "cfg_cdf_addr", "cfg_cdf_wdata"))

    def set_running(self, mean=None, ivar=None):
        """Drive the estimator constants; None drops pe_run and the records' constants apply."""
        dut = self.dut
        self.running = None if mean is None else (list(mean), list(ivar))
        dut.pe_run.value = int(mean is not None)
        dut.pe_mean.value = sum((value & 0xFFFF) << (16 * zone) for zone, value in enumerate(mean or []))
        dut.pe_ivar.value = sum(value << (16 * zone) for zone, value in enumerate(ivar or []))

    def set_median(self, mean=None, ivar=None):
        """Drive the median constants; None drops md_run."""
        dut = self.dut
        self.median = None if mean is None else (list(mean), list(ivar))
        dut.md_run.value = int(mean is not None)
        dut.md_mean.value = sum((value & 0xFFFF) << (16 * zone) for zone, value in enumerate(mean or []))
        dut.md_ivar.value = sum(value << (16 * zone) for zone, value in enumerate(ivar or []))

    async def reset(self):
        self.idle_slots()
        self.idle_table()
        self.set_running()
        self.set_median()
        self.dut.cfg_rec_flat.value = ref.pack_records(self.records)
        await reset_at_falling_edge(self.dut, self.dut.wt_test_en)

    def set_records(self, records):
        self.records = records
        self.dut.cfg_rec_flat.value = ref.pack_records(records)

    async def step(self, slots=None, table_op=None):
        """One cycle: sample the outputs, then drive a slot pair and a table access."""
        await FallingEdge(self.dut.clk)
        self.sample()
        if slots is None:
            self.idle_slots()
        else:
            self.drive_slots(*slots)
        if table_op is None:
            self.idle_table()
        else:
            self.drive_table(*table_op)
        self.cycle += 1

    def drive_slots(self, tag, pair_slots):
        dut = self.dut
        record = self.records[tag]
        alpha = incone = kind = word = idx = 0
        for lane, slot in enumerate(pair_slots):
            alpha |= (slot.alpha & 0xFFFF) << (lane * ALPHA_W)
            incone |= slot.incone << lane
            kind |= slot.kind << (2 * lane)
            word |= slot.word << (lane * ref.DATA_W)
            idx |= slot.idx << (lane * IDX_W)
        dut.ad_v.value = 1
        dut.ad_tag.value = tag
        dut.ad_alpha.value = alpha
        dut.ad_incone.value = incone
        dut.ad_kind.value = kind
        dut.ad_word.value = word
        dut.ad_idx.value = idx
        if self.median is not None:
            record = dataclasses.replace(record, mean=self.median[0], ivar=self.median[1])
        elif self.running is not None:
            record = dataclasses.replace(record, mean=self.running[0], ivar=self.running[1])
        table = self.tables[record.bank]
        results = [ref.weigh(slot, record, table) for slot in pair_slots]
        for slot in pair_slots:
            if not record.bypass:
                diff = slot.alpha - record.mean[ref.zone_of(slot.word, record.bounds)]
                index = ref.cdf_index(diff, diff * diff * record.ivar[ref.zone_of(slot.word, record.bounds)])
                self.exponents.add(index >> 5)
        self.expected[self.cycle + ref.LATENCY] = (tag, pair_slots, results)

    def drive_table(self, write, bank, addr, data=0):
        dut = self.dut
        dut.cfg_cdf_we.value = int(write)
        dut.cfg_cdf_re.value = int(not write)
        dut.cfg_cdf_bank.value = bank
        dut.cfg_cdf_addr.value = addr
        dut.cfg_cdf_wdata.value = data
        if write:
            self.tables[bank][addr] = data
        else:
            self.readback[self.cycle + ref.READBACK_LATENCY] = self.tables[bank][addr]

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        if not (dut.wt_v.value.is_resolvable and dut.wt_cdf_rvalid.value.is_resolvable):
            self.observed[cycle] = "X"
            return
        if int(dut.wt_cdf_rvalid.value):
            got = int(dut.wt_cdf_rdata.value)
            want = self.readback.pop(cycle, None)
            assert got == want, f"cycle {cycle}: readback {got}, expected {want}"
        else:
            assert cycle not in self.readback, f"cycle {cycle}: readback missing"
        if int(dut.wt_v.value):
            # An empty slot leaves the key and word of its lane as they were,
            # which is unknown until the lane has carried a filled slot, so
            # unknown lanes are kept as None and only neutral lanes are compared.
            key = str(dut.wt_key.value)
            word = str(dut.wt_word.value)
            idx = int(dut.wt_idx.value)
            self.observed[cycle] = (
                int(dut.wt_tag.value),
                int(dut.wt_keep.value),
                [lane_field(key, 16, lane) for lane in range(LANES)],
                [lane_field(word, ref.DATA_W, lane) for lane in range(LANES)],
                [(idx >> (IDX_W * lane)) & 0xFF for lane in range(LANES)],
            )

    async def drain(self):
        for _ in range(ref.LATENCY + 3):
            await self.step()

    def check(self):
        """Compare every slot pair with the reference and return the number of slots the unit kept."""
        errors = []
        kept = dut_kept = 0
        for cycle in sorted(set(self.expected) | set(self.observed)):
            want = self.expected.get(cycle)
            got = self.observed.get(cycle)
            if got is not None and got != "X":
                dut_kept += bin(got[1] & ((1 << LANES) - 1)).count("1")
            if want is None or got is None or got == "X":
                errors.append(f"cycle {cycle}: expected {want is not None}, got {got is not None}")
                continue
            tag, slots, results = want
            got_tag, got_keep, got_key, got_word, got_idx = got
            if got_tag != tag:
                errors.append(f"cycle {cycle}: tag {got_tag}, expected {tag}")
            for lane, (slot, (keep, key, word)) in enumerate(zip(slots, results)):
                kept += keep
                self.dut_keeps[id(slot)] = (got_tag, (got_keep >> lane) & 1)
                label = f"cycle {cycle} lane {lane}"
                if (got_keep >> lane) & 1 != keep:
                    errors.append(f"{label}: keep {(got_keep >> lane) & 1}, expected {keep}")
                if got_idx[lane] != slot.idx:
                    errors.append(f"{label}: idx {got_idx[lane]}, expected {slot.idx}")
                if slot.kind == ref.KIND_NEUTRAL and (got_key[lane], got_word[lane]) != (key, word):
                    errors.append(f"{label}: key {got_key[lane]} word {got_word[lane]:#x}, expected {key} {word:#x}")
        report_errors(self.dut, errors, "mismatches")
        assert dut_kept == kept, f"the unit kept {dut_kept} slots, the reference {kept}"
        assert not self.readback, f"{len(self.readback)} readbacks missing"
        self.dut._log.info(
            f"{len(self.expected)} slot pairs matched, {dut_kept} kept, {len(self.exponents)} of 32 sign and exponent "
            "codes"
        )
        return dut_kept

    def dut_keep(self, slot):
        """Tag and keep bit with which the unit returned the slot."""
        assert id(slot) in self.dut_keeps, "slot never came out of the unit"
        return self.dut_keeps[id(slot)]


async def load_table(bench, bank, table):
    for addr, value in enumerate(table):
        await bench.step(table_op=(True, bank, addr, value))


def random_table(rng):
    return [rng.randint(0, ref.WEIGHT_ONE) for _ in range(ref.CDF_SIZE)]


ALL_TAGS = tuple(range(ref.TAGS))


async def start_bench(dut, seed, table):
    """Reset a bench and load bank 0 with the table."""
    rng = random.Random(seed)
    bench = Bench(dut)
    await bench.reset()
    await load_table(bench, 0, table)
    return bench, rng


def neutral_pair(rng, record, incone):
    slots = [random_slot(rng, record, kind=ref.KIND_NEUTRAL) for _ in range(LANES)]
    for slot in slots:
        slot.incone = incone
    return slots


async def run_traffic(bench, rng, count, density, tags=ALL_TAGS, table_ops=None):
    """Random slot pairs with table accesses beside them, then a drain."""
    table_ops = list(table_ops or [])
    for _ in range(count):
        slots = None
        if rng.random() < density:
            tag = rng.choice(tags)
            record = bench.records[tag]
            slots = (tag, [random_slot(rng, record) for _ in range(LANES)])
        await bench.step(slots=slots, table_op=table_ops.pop(0) if table_ops else None)
    for op in table_ops:
        await bench.step(table_op=op)
    await bench.drain()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_table_readback(dut):
    """Both banks written through the table port and read back two cycles later."""
    bench, rng = await start_bench(dut, 601, ref.standard_table())
    await load_table(bench, 1, random_table(rng))
    for _ in range(300):
        op = None
        if rng.random() < 0.7:
            op = (rng.random() < 0.3, rng.randrange(2), rng.randrange(ref.CDF_SIZE), rng.randint(0, 256))
        await bench.step(table_op=op)
    await bench.drain()
    bench.check()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_weights(dut):
    """Random alphas, constants and thresholds on both banks, with writes to the idle bank."""
    bench, rng = await start_bench(dut, 602, ref.standard_table())
    await load_table(bench, 1, random_table(rng))
    bench.set_records([random_record(rng, bank=tag % 2) for tag in range(ref.TAGS)])
    await run_traffic(bench, rng, 1500, 0.85)

    # Bank 1 is rewritten while regions read bank 0, then read
    bench.set_records([random_record(rng, bank=0) for _ in range(ref.TAGS)])
    new_table = ref.standard_table()[::-1]
    writes = [(True, 1, addr, value) for addr, value in enumerate(new_table)]
    await run_traffic(bench, rng, 1024, 1.0, table_ops=writes)
    bench.set_records([random_record(rng, bank=1) for _ in range(ref.TAGS)])
    await run_traffic(bench, rng, 600, 1.0)
    assert bench.check() > 0
    assert len(bench.exponents) == 32, "not every sign and exponent code was reached"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_bypass(dut):
    """Bypass regions keep every neutral with its word unchanged, mixed with weighted regions."""
    bench, rng = await start_bench(dut, 603, ref.standard_table())
    records = [random_record(rng, bank=0, bypass=tag % 2) for tag in range(ref.TAGS)]
    for record in records:
        record.thr = [0xFFFF] * ref.ZONES
    bench.set_records(records)
    await run_traffic(bench, rng, 800, 0.9)
    assert bench.check() > 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_zero_incone(dut):
    """Slots without a pair in the cone get weight 0 and weighted pT 0."""
    bench, rng = await start_bench(dut, 604, [ref.WEIGHT_ONE] * ref.CDF_SIZE)
    records = [random_record(rng, bank=0) for _ in range(ref.TAGS)]
    for tag, record in enumerate(records):
        record.thr = [0 if tag < 4 else 1] * ref.ZONES
    bench.set_records(records)
    sent = []
    for _ in range(300):
        tag = rng.randrange(ref.TAGS)
        slots = neutral_pair(rng, records[tag], incone=0)
        sent += slots
        await bench.step(slots=(tag, slots))
    await bench.drain()
    bench.check()

    # Weighted pT 0 meets threshold 0 of tags 0 to 3 and misses threshold 1 of tags 4 to 7
    outcomes = [bench.dut_keep(slot) for slot in sent]
    assert all(keep == int(tag < 4) for tag, keep in outcomes), "keep of a slot without a pair in the cone"
    assert {tag for tag, _ in outcomes} == set(ALL_TAGS)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_threshold_edge(dut):
    """A neutral whose weighted pT equals the threshold is kept, one below it is dropped."""
    table = ref.standard_table()
    bench, rng = await start_bench(dut, 605, table)
    base = random_record(rng, bank=0)
    plans = []
    for _ in range(200):
        slots = neutral_pair(rng, base, incone=1)
        zone = ref.zone_of(slots[0].word, base.bounds)
        wpt = ref.weigh(slots[0], base, table)[1]
        plans.append((zone, wpt, slots))

    # Tags 0..3 put the threshold at the weighted pT, tags 4..7 one above it
    for index in range(0, len(plans), ref.TAGS):
        batch = plans[index : index + ref.TAGS]
        records = []
        for tag in range(ref.TAGS):
            record = ref.Record(bank=0, bounds=base.bounds, mean=base.mean, ivar=base.ivar, thr=[0xFFFF] * 4)
            if tag < len(batch):
                zone, wpt, _ = batch[tag]
                record.thr = list(record.thr)
                record.thr[zone] = min(wpt + (tag >= 4), 0xFFFF)
            records.append(record)
        bench.set_records(records)
        for tag, (_, _, slots) in enumerate(batch):
            await bench.step(slots=(tag, slots))
        await bench.drain()
    kept = bench.check()
    expected_kept = sum(1 for index in range(len(plans)) if index % ref.TAGS < 4)
    assert kept >= expected_kept, f"{kept} kept, at least {expected_kept} expected at the edge"

    # Lane 0 carries the edge slot. A threshold cannot go above 0xFFFF, so a weighted pT of 0xFFFF stays kept.
    drops = 0
    for index, (_, wpt, slots) in enumerate(plans):
        tag, keep = bench.dut_keep(slots[0])
        assert tag == index % ref.TAGS
        edge_keep = int(tag < 4 or wpt >= 0xFFFF)
        assert keep == edge_keep, f"slot {index} of tag {tag} with weighted pT {wpt}: keep {keep}, expected {edge_keep}"
        drops += 1 - keep
    assert drops > 0, "no edge slot was dropped"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_running_constants(dut):
    """With pe_run high the estimator constants replace the record's."""
    bench, rng = await start_bench(dut, 606, ref.standard_table())
    records = [random_record(rng, bank=0) for _ in range(ref.TAGS)]
    bench.set_records(records)
    for _ in range(3):
        other = random_record(rng, bank=0)
        bench.set_running(other.mean, other.ivar)
        await run_traffic(bench, rng, 400, 0.9)
    bench.set_running()
    await run_traffic(bench, rng, 200, 0.9)
    assert bench.check() > 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_median_constants(dut):
    """With md_run high the median constants replace both the estimator's and the record's."""
    bench, rng = await start_bench(dut, 607, ref.standard_table())
    records = [random_record(rng, bank=0) for _ in range(ref.TAGS)]
    bench.set_records(records)
    for running in (False, True, True):
        median = random_record(rng, bank=0)
        estimate = random_record(rng, bank=0)
        if running:
            bench.set_running(estimate.mean, estimate.ivar)
        bench.set_median(median.mean, median.ivar)
        await run_traffic(bench, rng, 300, 0.9)
        bench.set_median()
        await run_traffic(bench, rng, 100, 0.9)
    bench.set_running()
    assert bench.check() > 0
