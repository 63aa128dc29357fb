import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "pair_engine"))

from pair_ref import eta_bin, phi_bin, pt2_code  # noqa: E402

SEED = 0x5EED03
COLS = 8
ROWS = 16
NCH = 96
NNE = 48
NBR_MAX = 96
SLOTS = 48
DATA_W = 58
REC_W = 320
RST_W = 26
TAGS = 8

# Schedule offsets from H
NE_RD = 18
CLS_OUT = 21
BC_INFO = 42
BC_START = 44
ALPHA = 75

# Record and status fields
REC_BYPASS = 0
REC_AMODE = 1
REC_PUMODE = 2  # 3:2, 1 running, 2 median
PUMODE_RUNNING = 1
PUMODE_MEDIAN = 2
REC_CONE2 = 11
REC_FLOOR2 = 26
RST_NCH = 8
RST_NNE = 15
TIMEOUT_US = 200


def make_word(rng, charged):
    pt = rng.choice([rng.randint(0, 400), rng.randint(0, 65535)])
    eta = rng.randint(-2048, 2047)
    phi = rng.randint(-720, 719) if rng.random() < 0.9 else rng.randint(-2048, 2047)
    z0 = rng.randint(0, 1023)
    ident = rng.randint(0, 3) if charged else rng.randint(4, 7)
    qual = rng.randint(0, 31)
    return pt | (eta & 0xFFF) << 16 | (phi & 0xFFF) << 28 | z0 << 40 | ident << 50 | qual << 53


def fields(word):
    def signed(value):
        return value - 4096 if value & 0x800 else value

    return word & 0xFFFF, signed((word >> 16) & 0xFFF), signed((word >> 28) & 0xFFF)


def pack(values, width):
    out = 0
    for i, value in enumerate(values):
        out |= (value & ((1 << width) - 1)) << (i * width)
    return out


def unpack(word, width, count):
    return [(word >> (i * width)) & ((1 << width) - 1) for i in range(count)]


def elements(signal, width, count):
    """Split a bus into its elements, None for an element with unknown bits."""
    text = str(signal.value)
    out = []
    for i in range(count):
        chunk = text[len(text) - (i + 1) * width : len(text) - i * width]
        out.append(int(chunk, 2) if set(chunk) <= {"0", "1"} else None)
    return out


class Region:
    def __init__(self, rng, tag, start, nch=None, nne=None, pv_share=None, bypass=None, amode=None, pumode=None):
        self.tag = tag
        self.h = start
        self.nch = rng.randint(0, NCH) if nch is None else nch
        self.nne = rng.randint(0, NNE) if nne is None else nne
        share = rng.random() if pv_share is None else pv_share
        self.bypass = rng.random() < 0.2 if bypass is None else bypass
        self.amode = rng.random() < 0.5 if amode is None else amode
        # pileup mode 0 to 3, or True for the running mode
        mode = rng.randrange(4) if pumode is None else pumode
        self.pumode = PUMODE_RUNNING if mode is True else int(mode)
        self.cone2 = rng.randint(0, 32767)
        self.floor2 = rng.randint(0, 32767)
        self.charged = [make_word(rng, True) for _ in range(NCH)]
        self.neutral = [make_word(rng, False) for _ in range(NNE)]
        self.kept = [i < self.nch for i in range(NCH)]
        self.pv = [self.kept[i] and rng.random() < share for i in range(NCH)]
        self.pu = [self.kept[i] and not self.pv[i] for i in range(NCH)]
        self.passed = [self.kept[i] if self.bypass else self.pv[i] for i in range(NCH)]
        self.expect()

    def record(self):
        return (
            int(self.bypass) << REC_BYPASS
            | int(self.amode) << REC_AMODE
            | self.pumode << REC_PUMODE
            | self.cone2 << REC_CONE2
            | self.floor2 << REC_FLOOR2
        )

    def status(self):
        return self.nch << RST_NCH | self.nne << RST_NNE

    def expect(self):
        entries = [(self.charged[i], i) for i in range(NCH) if self.pv[i]]
        if self.amode:
            entries += [(self.neutral[j], NCH + j) for j in range(self.nne)]
        self.capped = len(entries) > NBR_MAX
        self.nbr = entries[:NBR_MAX]
        self.pv_n = sum(self.pv)
        slots = [(self.neutral[j], NCH + j, 1) for j in range(self.nne)]
        # A running or median region (PUMODE 1 or 2, BYPASS 0) fills the free slots with its PU charged
        if self.pumode in (PUMODE_RUNNING, PUMODE_MEDIAN) and not self.bypass:
            slots += [(self.charged[i], i, 2) for i in range(NCH) if self.pu[i]]
        self.slots = slots[:SLOTS]


def neighbor_fields(word, idx):
    pt, eta, phi = fields(word)
    return eta, phi, eta_bin(eta), phi_bin(phi), pt2_code(pt), idx


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.errors = 0
        self.records = [0] * TAGS
        self.status = [0] * TAGS
        self.store = [[0] * NNE, [0] * NNE]
        self.counts = {"beats": 0, "slots": 0, "info": 0, "chg": 0, "reads": 0}

    def check(self, cond, message, *args):
        if not cond:
            self.errors += 1
            if self.errors <= 20:
                self.dut._log.error(message, *args)

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.bc_test_en.value = 0
        self.idle()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def idle(self):
        dut = self.dut
        dut.sq_cls_v.value = 0
        dut.sq_cls_tag.value = 0
        dut.sq_bc_v.value = 0
        dut.sq_bc_tag.value = 0
        dut.sq_alpha_v.value = 0
        dut.sq_alpha_tag.value = 0
        dut.cl_valid.value = 0
        dut.cl_tag.value = 0
        dut.cl_beat.value = 0
        dut.cl_word.value = 0
        dut.cl_kept.value = 0
        dut.cl_pv.value = 0
        dut.cl_pu.value = 0
        dut.cl_pass.value = 0
        dut.ns_rd_data.value = 0
        dut.cfg_rec_flat.value = 0
        dut.sq_stat_flat.value = 0

    async def run(self, regions, reset_at=None, reset_len=3):
        """Run the regions. A reset at reset_at drops every region whose cls strobe is not after it."""
        dut = self.dut
        await self.reset()
        end = max(r.h for r in regions) + ALPHA + 12 * 2 + 12
        live = regions
        if reset_at is not None:
            live = [r for r in regions if r.h + NE_RD >= reset_at + reset_len]
        pending_read = None
        for cycle in range(end):
            await FallingEdge(dut.clk)
            if reset_at is not None and reset_at <= cycle < reset_at + reset_len:
                dut.rst_n.value = 0
                self.drive([], cycle, None)
                pending_read = None
                continue
            dut.rst_n.value = 1
            active = regions if reset_at is None or cycle < reset_at else live
            self.drive(active, cycle, pending_read)
            await ReadOnly()
            pending_read = None
            if int(dut.ns_rd_en.value):
                pending_read = (int(dut.ns_rd_bank.value), int(dut.ns_rd_beat.value))
            self.sample(active, cycle, pending_read)
        assert self.errors == 0, f"{self.errors} mismatches"

    def drive(self, regions, cycle, read):
        dut = self.dut
        cls = bc = alpha = None
        beat = None
        for region in regions:
            rel = cycle - region.h
            if rel == 0:
                self.records[region.tag] = region.record()
                self.status[region.tag] = region.status()
            if rel == NE_RD - 1:
                self.store[region.tag & 1] = list(region.neutral)
            if rel == NE_RD:
                cls = region
            if rel == BC_START:
                bc = region
            if rel == ALPHA:
                alpha = region
            if CLS_OUT <= rel < CLS_OUT + NCH // COLS:
                beat = (region, rel - CLS_OUT)
        dut.cfg_rec_flat.value = pack(self.records, REC_W)
        dut.sq_stat_flat.value = pack(self.status, RST_W)
        dut.sq_cls_v.value = int(cls is not None)
        dut.sq_cls_tag.value = cls.tag if cls else 0
        dut.sq_bc_v.value = int(bc is not None)
        dut.sq_bc_tag.value = bc.tag if bc else 0
        dut.sq_alpha_v.value = int(alpha is not None)
        dut.sq_alpha_tag.value = alpha.tag if alpha else 0
        if read is not None:
            bank, row = read
            dut.ns_rd_data.value = pack(self.store[bank][row * COLS : (row + 1) * COLS], DATA_W)
        else:
            dut.ns_rd_data.value = 0
        if beat is None:
            dut.cl_valid.value = 0
            return
        region, c = beat
        lanes = range(c * COLS, (c + 1) * COLS)
        dut.cl_valid.value = 1
        dut.cl_tag.value = region.tag
        dut.cl_beat.value = c
        dut.cl_word.value = pack([region.charged[i] for i in lanes], DATA_W)
        dut.cl_kept.value = pack([int(region.kept[i]) for i in lanes], 1)
        dut.cl_pv.value = pack([int(region.pv[i]) for i in lanes], 1)
        dut.cl_pu.value = pack([int(region.pu[i]) for i in lanes], 1)
        dut.cl_pass.value = pack([int(region.passed[i]) for i in lanes], 1)

    def sample(self, regions, cycle, read):
        dut = self.dut
        beat_v = int(dut.bc_beat_v.value)
        slot_v = int(dut.bc_slot_v.value)
        info_v = int(dut.bc_info_v.value)
        chg_n = int(dut.bc_chg_n.value)
        expect_beat = expect_slot = expect_info = expect_read = None
        expect_chg = None
        for region in regions:
            rel = cycle - region.h
            if NE_RD <= rel < NE_RD + NNE // COLS:
                expect_read = (region, rel - NE_RD)
            if rel == BC_INFO:
                expect_info = region
            if BC_START <= rel < BC_START + 36:
                expect_beat = (region, (rel - BC_START) // 12, (rel - BC_START) % 12)
            if ALPHA <= rel < ALPHA + 32 and (rel - ALPHA) % 12 < 8:
                expect_slot = (region, (rel - ALPHA) // 12, (rel - ALPHA) % 12)
            if CLS_OUT + 1 <= rel < CLS_OUT + 1 + NCH // COLS:
                c = rel - CLS_OUT - 1
                expect_chg = (region, c, [i for i in range(c * COLS, (c + 1) * COLS) if region.passed[i]])

        # Neutral reads
        self.check((read is not None) == (expect_read is not None), "cycle %d: neutral read %s", cycle, read)
        if read is not None and expect_read is not None:
            region, row = expect_read
            self.check(read == (region.tag & 1, row), "cycle %d: neutral read %s, expected row %d", cycle, read, row)
            self.counts["reads"] += 1

        # Occupancy
        self.check(bool(info_v) == (expect_info is not None), "cycle %d: bc_info_v %d", cycle, info_v)
        if info_v and expect_info is not None:
            region = expect_info
            got = (
                int(dut.bc_info_tag.value),
                int(dut.bc_nbr_n.value),
                int(dut.bc_pv_n.value),
                int(dut.bc_slot_n.value),
                int(dut.bc_capped.value),
            )
            want = (region.tag, len(region.nbr), region.pv_n, len(region.slots), int(region.capped))
            self.check(got == want, "cycle %d: info %s, expected %s", cycle, got, want)
            self.counts["info"] += 1

        # Charged pushes
        want_n = len(expect_chg[2]) if expect_chg else 0
        self.check(chg_n == want_n, "cycle %d: bc_chg_n %d, expected %d", cycle, chg_n, want_n)
        if chg_n and want_n == chg_n:
            region, _, lanes = expect_chg
            words = elements(dut.bc_chg_word, DATA_W, COLS)
            idx = elements(dut.bc_chg_idx, 8, COLS)
            self.check(int(dut.bc_chg_tag.value) == region.tag, "cycle %d: chg tag", cycle)
            for k, i in enumerate(lanes):
                self.check(words[k] == region.charged[i] and idx[k] == i, "cycle %d: chg %d is %d", cycle, k, idx[k])
            self.counts["chg"] += chg_n

        # Beats
        self.check(bool(beat_v) == (expect_beat is not None), "cycle %d: bc_beat_v %d", cycle, beat_v)
        if beat_v and expect_beat is not None:
            self.check_beat(cycle, *expect_beat)

        # Slot information
        self.check(bool(slot_v) == (expect_slot is not None), "cycle %d: bc_slot_v %d", cycle, slot_v)
        if slot_v and expect_slot is not None:
            self.check_slot(cycle, *expect_slot)

    def check_beat(self, cycle, region, group, beat):
        dut = self.dut
        head = (
            int(dut.bc_tag.value),
            int(dut.bc_group.value),
            int(dut.bc_beat.value),
            int(dut.bc_first.value),
            int(dut.bc_last.value),
            int(dut.bc_cone2.value),
            int(dut.bc_floor2.value),
        )
        want = (region.tag, group, beat, int(beat == 0), int(beat == 11), region.cone2, region.floor2)
        self.check(head == want, "cycle %d: beat header %s, expected %s", cycle, head, want)
        row_v = unpack(int(dut.bc_row_v.value), 1, ROWS)
        col_v = unpack(int(dut.bc_col_v.value), 1, COLS)
        row_fields = [
            elements(dut.bc_row_eta, 12, ROWS),
            elements(dut.bc_row_phi, 12, ROWS),
            elements(dut.bc_row_ebin, 6, ROWS),
            elements(dut.bc_row_pbin, 4, ROWS),
            elements(dut.bc_row_idx, 8, ROWS),
        ]
        col_fields = [
            elements(dut.bc_col_eta, 12, COLS),
            elements(dut.bc_col_phi, 12, COLS),
            elements(dut.bc_col_ebin, 6, COLS),
            elements(dut.bc_col_pbin, 4, COLS),
            elements(dut.bc_col_pt2, 21, COLS),
            elements(dut.bc_col_idx, 8, COLS),
        ]
        for r in range(ROWS):
            slot = ROWS * group + r
            valid = not region.bypass and slot < len(region.slots)
            self.check(row_v[r] == int(valid), "cycle %d: row %d valid %d", cycle, r, row_v[r])
            if valid:
                word, idx, _ = region.slots[slot]
                eta, phi, ebin, pbin, _, _ = neighbor_fields(word, idx)
                want = (eta & 0xFFF, phi & 0xFFF, ebin, pbin, idx)
                got = tuple(f[r] for f in row_fields)
                self.check(got == want, "cycle %d: row %d operands %s, expected %s", cycle, r, got, want)
        for c in range(COLS):
            entry = COLS * beat + c
            valid = not region.bypass and entry < len(region.nbr)
            self.check(col_v[c] == int(valid), "cycle %d: column %d valid %d", cycle, c, col_v[c])
            if valid:
                eta, phi, ebin, pbin, pt2, idx = neighbor_fields(*region.nbr[entry])
                want = (eta & 0xFFF, phi & 0xFFF, ebin, pbin, pt2, idx)
                got = tuple(f[c] for f in col_fields)
                self.check(got == want, "cycle %d: column %d operands %s, expected %s", cycle, c, got, want)
        self.counts["beats"] += 1

    def check_slot(self, cycle, region, group, pair):
        dut = self.dut
        self.check(int(dut.bc_slot_tag.value) == region.tag, "cycle %d: slot tag", cycle)
        kinds = unpack(int(dut.bc_slot_kind.value), 2, 2)
        words = elements(dut.bc_slot_word, DATA_W, 2)
        idx = elements(dut.bc_slot_idx, 8, 2)
        for half in range(2):
            slot = ROWS * group + 2 * pair + half
            if slot < len(region.slots):
                word, want_idx, kind = region.slots[slot]
                got = (kinds[half], words[half], idx[half])
                self.check(got == (kind, word, want_idx), "cycle %d: slot %d %s", cycle, slot, got)
            else:
                self.check(kinds[half] == 0, "cycle %d: slot %d kind %d, expected empty", cycle, slot, kinds[half])
        self.counts["slots"] += 1


def schedule(rng, count, gaps):
    regions = []
    h = 10
    for n in range(count):
        regions.append((n % TAGS, h))
        h += rng.choice(gaps)
    return regions


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_regions(dut):
    rng = random.Random(SEED)
    regions = [Region(rng, tag, h) for tag, h in schedule(rng, 24, [36, 36, 37, 40, 55])]
    bench = Bench(dut)
    await bench.run(regions)
    assert bench.counts["beats"] == 36 * len(regions)
    assert bench.counts["slots"] == 24 * len(regions)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def capped_list(dut):
    rng = random.Random(SEED + 1)
    regions = []
    for n, (tag, h) in enumerate(schedule(rng, 6, [36])):
        regions.append(Region(rng, tag, h, nch=96, nne=48, pv_share=0.7, bypass=False, amode=True, pumode=n % 2 == 1))
    bench = Bench(dut)
    await bench.run(regions)
    assert all(r.capped for r in regions)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def full_and_empty(dut):
    rng = random.Random(SEED + 2)
    shapes = [
        dict(nch=96, nne=48, pv_share=1.0, amode=True, pumode=False, bypass=False),
        dict(nch=0, nne=0, amode=True, pumode=True, bypass=False),
        dict(nch=96, nne=5, pv_share=0.0, amode=False, pumode=True, bypass=False),
        dict(nch=96, nne=48, pv_share=0.5, amode=True, pumode=True, bypass=True),
        dict(nch=40, nne=47, pv_share=0.3, amode=True, pumode=True, bypass=False),
        dict(nch=96, nne=0, pv_share=0.0, amode=False, pumode=True, bypass=False),
    ]
    regions = [Region(rng, tag, h, **shape) for (tag, h), shape in zip(schedule(rng, len(shapes), [36]), shapes)]
    bench = Bench(dut)
    await bench.run(regions)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reset_in_traffic(dut):
    rng = random.Random(SEED + 3)
    regions = [Region(rng, tag, h, bypass=False) for tag, h in schedule(rng, 8, [36])]
    bench = Bench(dut)
    # Region 2 is mid-build, region 1 mid-broadcast and region 0 sends slot information
    reset_at = regions[2].h + CLS_OUT + 4
    await bench.run(regions, reset_at=reset_at)
    assert bench.counts["beats"] > 36 * 4


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def running_and_fixed(dut):
    """The same occupancies alternate between running and fixed records, so the PU fill follows the record."""
    rng = random.Random(SEED + 4)
    regions = []
    for n, (tag, h) in enumerate(schedule(rng, 8, [36, 40])):
        shape = dict(nch=96 - 11 * (n // 2), nne=(5 * n) % 48, pv_share=0.4, amode=bool(n % 4 < 2), bypass=False)
        regions.append(Region(rng, tag, h, pumode=n % 2 == 0, **shape))
    bench = Bench(dut)
    await bench.run(regions)
    filled = [len(r.slots) > r.nne for r in regions]
    assert any(filled) and not all(filled), "both record settings must be exercised"
