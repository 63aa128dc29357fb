import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from link_rx_model import D_RX, DATA_MASK, INTERVAL, LANES, NCH, NNE, LinkRxModel, frame_crc

WORD_W = 64
CRC_W = 32  # CRC field, bits 31:0 of a word
DATA_W = 58
IDX_W = 8
BIN_IDX_W = 8
BIN_W = 12
ALL_LANES = (1 << LANES) - 1
CLOCK_NS = 10
OPEN_LIMIT = 2000
TIMEOUT_US = 200


# FRAMES


def candidate(rng, neutral=None):
    if neutral is None:
        neutral = rng.random() < 0.35
    identity = rng.choice((4, 5, 6, 7)) if neutral else rng.choice((0, 1, 2, 3))
    pt = rng.randrange(1 << 12) if rng.random() < 0.7 else rng.randrange(1 << 16)
    fields = (
        (pt, 0),
        (rng.randrange(1 << 12), 16),
        (rng.randrange(1 << 12), 28),
        (rng.randrange(1 << 10), 40),
        (identity, 50),
        (rng.randrange(1 << 5), 53),
        (rng.randrange(1 << 6), 58),
    )
    word = 0
    for value, lsb in fields:
        word |= value << lsb
    return word


def candidates(rng, charged, neutral):
    words = [candidate(rng, False) for _ in range(charged)]
    words += [candidate(rng, True) for _ in range(neutral)]
    rng.shuffle(words)
    return words


def frame(rng, number, cands, bad_crc=False, shown_number=None):
    """Header, candidates and trailer as (data, last) pairs.

    shown_number replaces the header number after the CRC was taken, as a
    corruption on the link would.
    """
    header = (rng.getrandbits(56) << 8) | (number & 0xFF)
    words = [header] + list(cands)
    crc = frame_crc(words)
    if bad_crc:
        crc ^= 1 << rng.randrange(32)
    if shown_number is not None:
        words[0] = (header & ~0xFF) | (shown_number & 0xFF)
    trailer = (rng.getrandbits(32) << 32) | crc
    return [(word, 0) for word in words] + [(trailer, 1)]


# SOURCES


class Source:
    def __init__(self, rng, idle=0.0):
        self.rng = rng
        self.idle = idle
        self.queue = deque()
        self.current = None
        self.shown_at = None  # cycle in which the current word was first presented

    def push(self, words, earliest=0):
        for data, last in words:
            self.queue.append((data, last, earliest))

    def push_paced(self, words, start, trailer_at=None):
        for offset, (data, last) in enumerate(words):
            when = trailer_at if (last and trailer_at is not None) else start + offset
            self.queue.append((data, last, when))

    def present(self, cycle):
        if self.current is None and self.queue and self.queue[0][2] <= cycle:
            if self.rng.random() >= self.idle:
                self.current = self.queue.popleft()
                self.shown_at = cycle
        return self.current

    @property
    def empty(self):
        return self.current is None and not self.queue


# BENCH


class Bench:
    def __init__(self, dut, seed=1, mask=ALL_LANES, wd_limit=0x400, idle=0.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.sources = [Source(random.Random(seed * 100 + lane), idle) for lane in range(LANES)]
        self.model = LinkRxModel()
        self.mask = mask
        self.wd_limit = wd_limit
        self.pending_mask = None
        self.cycle = 0
        self.in_reset = True
        self.failures = []
        self.live = []
        self.at_h = {}
        self.model_events = {}
        self.t0_cycles = []
        self.open_cycles = []
        self.statuses = []
        self.stalls = [0] * LANES
        self.trailer_stalls = 0
        self.dut_events = {"crc": [0] * LANES, "discard": [0] * LANES, "regnum": [0] * LANES, "watchdog": 0}
        self.compared = {name: 0 for name in self.EVENT_LAG}
        self.raised = {name: 0 for name in self.EVENT_LAG}
        self.dut_store = {}
        self.dut_hist = {}
        self.word_log = []  # (lane, data, presented cycle, accepted cycle)

    def fail(self, text):
        if len(self.failures) < 50:
            self.failures.append(f"cycle {self.cycle}: {text}")

    async def start(self, reset_cycles=3, sync=True):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.dut.rst_n.value = 0
        self.dut.rx_test_en.value = 0
        self.dut.rx_tvalid.value = 0
        self.dut.rx_tlast.value = 0
        self.dut.rx_tdata.value = 0
        self.dut.rx_tcrc.value = 0
        self.dut.cfg_lane_mask.value = self.mask
        self.dut.cfg_wd_limit.value = self.wd_limit
        await RisingEdge(self.dut.clk)
        await self.reset(reset_cycles)
        if sync:
            await self.sync()

    async def sync(self):
        """Send one tlast word on every lane to end the discard that follows reset."""
        for source in self.sources:
            source.push([(0, 1)])
        await self.drain()
        self.dut_events["discard"] = [0] * LANES
        self.stalls = [0] * LANES
        self.trailer_stalls = 0

    async def restart(self):
        await self.reset(3)
        await self.sync()

    async def reset(self, cycles):
        self.in_reset = True
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await self.step()
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.model.reset()
        self.live = []
        self.at_h = {}
        self.model_events = {}
        # Regions cut off by the reset never reach H, and their ids may be reused
        self.dut_store = {}
        self.dut_hist = {}

    def request_mask(self, mask):
        """Change the lane mask the way a commit does, at the end of a cycle with no region open."""
        self.pending_mask = mask

    async def step(self):
        # Inputs change at the falling edge so that every simulator and the
        # bound checker sample them cleanly at the rising edge.
        dut = self.dut
        await FallingEdge(dut.clk)
        present = [source.present(self.cycle) for source in self.sources]
        tvalid = tlast = tdata = tcrc = 0
        words = [0] * LANES
        for lane, item in enumerate(present):
            if item is not None:
                tvalid |= 1 << lane
                tlast |= item[1] << lane
                tdata |= item[0] << (WORD_W * lane)
                tcrc |= (item[0] & ((1 << CRC_W) - 1)) << (CRC_W * lane)
                words[lane] = item[0]
        dut.rx_tvalid.value = tvalid
        dut.rx_tlast.value = tlast
        dut.rx_tdata.value = tdata
        # The input buffers carry the CRC field twice
        dut.rx_tcrc.value = tcrc
        dut.cfg_lane_mask.value = self.mask
        dut.cfg_wd_limit.value = self.wd_limit
        await ReadOnly()

        tready = dut.rx_tready.value.to_unsigned()
        region_open = int(dut.rx_region_open.value)
        t0 = int(dut.rx_t0.value)
        if self.in_reset:
            if tready:
                self.fail(f"tready {tready:#x} in reset")
            tready = 0
        else:
            self.check_control(tvalid, tlast, words, tready)
        self.check_outputs()

        for lane in range(LANES):
            if (tvalid >> lane) & 1:
                if (tready >> lane) & 1:
                    source = self.sources[lane]
                    self.word_log.append((lane, source.current[0], source.shown_at, self.cycle))
                    source.current = None
                else:
                    self.stalls[lane] += 1
                    if (tlast >> lane) & 1:
                        self.trailer_stalls += 1

        if self.pending_mask is not None and not self.in_reset and (not region_open or t0):
            self.mask = self.pending_mask
            self.pending_mask = None

        await RisingEdge(dut.clk)
        self.cycle += 1

    def check_control(self, tvalid, tlast, words, tready):
        dut = self.dut
        expect = self.model.step(self.cycle, tvalid, words, tlast, self.mask, self.wd_limit)
        # Compare tready only on lanes that present a word. An idle lane has
        # nothing to take, and for a stale word that reads far behind its
        # tready would depend on the other lanes.
        expect_ready = sum(bit << lane for lane, bit in enumerate(expect.tready))
        if tready & tvalid != expect_ready & tvalid:
            self.fail(f"tready {tready & tvalid:#04x}, model {expect_ready & tvalid:#04x} (tvalid {tvalid:#04x})")
        got = (int(dut.rx_open.value), int(dut.rx_region_open.value), int(dut.rx_t0.value))
        want = (int(expect.open), int(expect.region_open), int(expect.t0))
        if got != want:
            self.fail(f"open/region_open/t0 {got}, model {want}")
        if expect.open:
            self.open_cycles.append(self.cycle)
            # A one-word frame on a lone lane opens and completes its region in one cycle
            self.live.append(expect.region if expect.t0 else self.model.region)
            if dut.rx_open_tag.value.to_unsigned() != expect.open_tag:
                self.fail(f"open tag {dut.rx_open_tag.value.to_unsigned()}, model {expect.open_tag}")
        if expect.t0:
            self.t0_cycles.append(self.cycle)
            self.at_h[self.cycle + D_RX] = expect.region
            if dut.rx_t0_tag.value.to_unsigned() != expect.t0_tag:
                self.fail(f"T0 tag {dut.rx_t0_tag.value.to_unsigned()}, model {expect.t0_tag}")
        self.model_events[self.cycle] = expect
        self.model_events.pop(self.cycle - max(self.EVENT_LAG.values()) - 1, None)

    def region_for_write(self, bank):
        for region in reversed(self.live):
            if region.tag % 2 != bank or self.cycle < region.open_cycle + 2:
                continue
            if region.t0 is None or self.cycle <= region.t0 + D_RX - 1:
                return region
        return None

    def check_outputs(self):
        dut = self.dut
        store_we = dut.rx_st_we.value.to_unsigned()
        hist_we = dut.rx_hist_we.value.to_unsigned()
        if (store_we or hist_we) and self.in_reset:
            self.fail("store or histogram write in reset")
        if store_we:
            bank = int(dut.rx_st_bank.value)
            addrs = dut.rx_st_addr.value.to_unsigned()
            datas = dut.rx_st_data.value.to_unsigned()
            region = self.region_for_write(bank)
            if region is None:
                self.fail(f"store write to bank {bank} outside every region window")
            else:
                writes = self.dut_store.setdefault(id(region), {})
                for lane in range(LANES):
                    if (store_we >> lane) & 1:
                        addr = (addrs >> (IDX_W * lane)) & 0xFF
                        if addr in writes:
                            self.fail(f"store address {addr} written twice")
                        writes[addr] = (datas >> (DATA_W * lane)) & ((1 << DATA_W) - 1)
        if hist_we:
            hist_set = int(dut.rx_hist_set.value)
            bins = dut.rx_hist_bin.value.to_unsigned()
            incs = dut.rx_hist_inc.value.to_unsigned()
            region = self.region_for_write(hist_set)
            if region is None:
                self.fail(f"histogram update to set {hist_set} outside every region window")
            else:
                hist = self.dut_hist.setdefault(id(region), {lane: [] for lane in range(LANES)})
                for lane in range(LANES):
                    if (hist_we >> lane) & 1:
                        hist[lane].append(((bins >> (BIN_IDX_W * lane)) & 0xFF, (incs >> (BIN_W * lane)) & 0xFFF))

        stat_valid = int(dut.rx_stat_valid.value)
        region = self.at_h.pop(self.cycle, None)
        if stat_valid and region is None:
            self.fail("status without a T0 four cycles before")
        if region is not None:
            if not stat_valid:
                self.fail(f"no status for tag {region.tag} at H")
            else:
                self.check_region(region)

        self.check_events()

    def check_region(self, region):
        dut = self.dut
        tag = dut.rx_stat_tag.value.to_unsigned()
        stat = dut.rx_stat.value.to_unsigned()
        if tag != region.tag:
            self.fail(f"status tag {tag}, model {region.tag}")
        if stat != region.status.word():
            self.fail(f"status {stat:#09x}, model {region.status.word():#09x} ({region.status})")
        store = self.dut_store.pop(id(region), {})
        if store != region.store:
            missing = sorted(set(region.store) - set(store))
            extra = sorted(set(store) - set(region.store))
            wrong = sorted(a for a in set(store) & set(region.store) if store[a] != region.store[a])
            self.fail(f"tag {region.tag} store differs: missing {missing[:8]}, extra {extra[:8]}, wrong {wrong[:8]}")
        hist = self.dut_hist.pop(id(region), {lane: [] for lane in range(LANES)})
        if hist != region.hist:
            self.fail(f"tag {region.tag} histogram updates differ")
        self.statuses.append((self.cycle, region))
        self.live = [item for item in self.live if item is not region]

    # Cycles from the model event to the receiver pulse. The region events
    # come with the status at H.
    EVENT_LAG = {"crc": D_RX, "discard": 1, "watchdog": D_RX, "regnum": D_RX, "ch_drop": 2, "ne_drop": 2}

    def check_events(self):
        dut = self.dut
        got = {
            "crc": dut.rx_ev_crc.value.to_unsigned(),
            "discard": dut.rx_ev_discard.value.to_unsigned(),
            "regnum": dut.rx_ev_regnum.value.to_unsigned(),
            "watchdog": int(dut.rx_ev_watchdog.value),
            "ch_drop": dut.rx_ev_ch_drop.value.to_unsigned(),
            "ne_drop": dut.rx_ev_ne_drop.value.to_unsigned(),
        }
        for lane in range(LANES):
            for name in ("crc", "discard", "regnum"):
                self.dut_events[name][lane] += (got[name] >> lane) & 1
        self.dut_events["watchdog"] += got["watchdog"]
        for name, lag in self.EVENT_LAG.items():
            expect = self.model_events.get(self.cycle - lag)
            if expect is None:
                continue
            want = int(getattr(expect, "ev_" + name if not name.endswith("drop") else name))
            self.compared[name] += 1
            self.raised[name] += want != 0
            if got[name] != want:
                self.fail(f"{name} event {got[name]:#x}, model {want:#x}")

    # RUNNING

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    @property
    def idle(self):
        return all(source.empty for source in self.sources) and self.model.region is None and not self.at_h

    async def drain(self, limit=20000):
        for _ in range(limit):
            if self.idle:
                break
            await self.step()
        else:
            self.fail("traffic did not drain")
        await self.run(8)

    def finish(self, compared=(), raised=()):
        assert not self.failures, "\n".join(self.failures)
        for name in compared:
            assert self.compared[name] > 0, f"the {name} event was never compared with the model"
        for name in raised:
            assert self.raised[name] > 0, f"the model raised no {name} event to compare"

    def region_results(self):
        return [region.status for _, region in self.statuses]


def push_regions(bench, first_number, count, charged=4, neutral=2, lanes=ALL_LANES):
    for index in range(count):
        for lane in range(LANES):
            if (lanes >> lane) & 1:
                cands = candidates(bench.rng, charged, neutral)
                bench.sources[lane].push(frame(bench.rng, first_number + index, cands))


def good_numbers(statuses):
    return [status.regnum for status in statuses if not status.bad]


# TESTS


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_back_to_back_full(dut):
    """Full regions at one per 36 cycles keep tready high and T0 exactly 36 apart."""
    bench = Bench(dut, seed=11)
    await bench.start()
    start = bench.cycle + 2
    regions = 8
    for index in range(regions):
        base = start + INTERVAL * index
        for lane in range(LANES):
            words = frame(bench.rng, 40 + index, candidates(bench.rng, 16, 8))
            # The ten idle cycles of a slot come before the trailer or before the header
            first = base if index % 2 == 0 else base + INTERVAL - len(words)
            bench.sources[lane].push_paced(words, first, base + INTERVAL - 1)
    await bench.drain()
    bench.finish()

    gaps = {later - earlier for earlier, later in zip(bench.t0_cycles, bench.t0_cycles[1:])}
    assert len(bench.t0_cycles) == regions, bench.t0_cycles
    assert gaps == {INTERVAL}, gaps
    assert sum(bench.stalls) == 0, bench.stalls
    statuses = bench.region_results()
    assert all(not status.bad for status in statuses)
    assert [(status.nch, status.nne) for status in statuses] == [(NCH, NNE)] * regions
    assert good_numbers(statuses) == list(range(40, 40 + regions))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_aligned_trailers(dut):
    """Short frames with trailers on all lanes together still keep 36 cycles between T0."""
    bench = Bench(dut, seed=12)
    await bench.start()
    push_regions(bench, 7, 6, charged=1, neutral=1)
    await bench.drain()
    bench.finish()

    gaps = [later - earlier for earlier, later in zip(bench.t0_cycles, bench.t0_cycles[1:])]
    assert gaps and all(gap == INTERVAL for gap in gaps), gaps
    assert bench.trailer_stalls > 0
    assert good_numbers(bench.region_results()) == list(range(7, 13))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_skewed_lanes(dut):
    """Lanes start apart and stall at random, regions still come out whole."""
    bench = Bench(dut, seed=13, idle=0.3)
    await bench.start()
    for index in range(10):
        for lane in range(LANES):
            cands = candidates(bench.rng, bench.rng.randrange(12), bench.rng.randrange(6))
            bench.sources[lane].push(frame(bench.rng, 200 + index, cands), earliest=lane * 7)
    await bench.drain()
    bench.finish()
    assert good_numbers(bench.region_results()) == [(200 + index) % 256 for index in range(10)]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_truncation(dut):
    """Charged past 96 and neutral past 48 are dropped in cycle then lane order."""
    bench = Bench(dut, seed=14, idle=0.2)
    await bench.start()
    push_regions(bench, 1, 3, charged=30, neutral=12)
    push_regions(bench, 4, 1, charged=16, neutral=8)
    await bench.drain()
    bench.finish()

    statuses = bench.region_results()
    assert [(s.nch, s.nne, s.ch_trunc, s.ne_trunc) for s in statuses] == [(NCH, NNE, True, True)] * 3 + [
        (NCH, NNE, False, False)
    ]
    assert not any(status.bad for status in statuses)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_crc_error(dut):
    """A CRC error on one lane marks its region and leaves the next ones good."""
    bench = Bench(dut, seed=15, idle=0.1)
    await bench.start()
    for index in range(5):
        for lane in range(LANES):
            cands = candidates(bench.rng, 5, 3)
            bench.sources[lane].push(frame(bench.rng, 90 + index, cands, bad_crc=(index == 2 and lane == 3)))
    await bench.drain()
    bench.finish(compared=("crc",), raised=("crc",))

    statuses = bench.region_results()
    assert [status.crc for status in statuses] == [False, False, True, False, False]
    assert [status.regnum for status in statuses] == list(range(90, 95))
    assert bench.dut_events["crc"] == [0, 0, 0, 1, 0, 0]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_region_number_error(dut):
    """A clean header one ahead is held, so its region is bad and the next one takes it."""
    bench = Bench(dut, seed=16)
    await bench.start()
    for index in range(6):
        for lane in range(LANES):
            number = 20 + index
            if index == 2 and lane == 4:
                number += 1
            bench.sources[lane].push(frame(bench.rng, number, candidates(bench.rng, 3, 1)))
    await bench.drain()
    bench.finish(compared=("regnum",), raised=("regnum",))

    statuses = bench.region_results()
    # Lane 4 holds 23 through region 22, then its own frame 23 is behind
    assert [(status.regnum, status.regnum_err) for status in statuses] == [
        (20, False),
        (21, False),
        (22, True),
        (23, False),
        (24, False),
        (25, False),
    ]
    assert bench.dut_events["regnum"] == [0, 0, 0, 0, 1, 0]
    assert bench.dut_events["discard"] == [0, 0, 0, 0, 1, 0]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_corrupt_header(dut):
    """A corrupted header number with a bad CRC costs only its own region."""
    bench = Bench(dut, seed=17, idle=0.1)
    await bench.start()
    for index in range(6):
        for lane in range(LANES):
            number = 60 + index
            shown = number ^ 0x40 if (index == 2 and lane == 3) else None
            bench.sources[lane].push(frame(bench.rng, number, candidates(bench.rng, 4, 2), shown_number=shown))
    await bench.drain()
    bench.finish()

    statuses = bench.region_results()
    assert [status.bad for status in statuses] == [False, False, True, False, False, False]
    assert statuses[2].crc and not statuses[2].regnum_err
    assert [status.regnum for status in statuses] == list(range(60, 66))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_watchdog_silent_lane(dut):
    """A silent lane is closed by the watchdog, and regions flow once it is masked off."""
    bench = Bench(dut, seed=18, wd_limit=100)
    await bench.start()
    push_regions(bench, 10, 3, lanes=ALL_LANES & ~(1 << 4))
    await bench.drain()
    statuses = bench.region_results()
    assert [status.timeout for status in statuses] == [True] * 3
    assert bench.dut_events["watchdog"] == 3
    opens = bench.open_cycles[-3:]
    assert [t0 - opened + 1 for opened, t0 in zip(opens, bench.t0_cycles[-3:])] == [100] * 3

    bench.request_mask(ALL_LANES & ~(1 << 4))
    await bench.run(2)
    push_regions(bench, 13, 3, lanes=ALL_LANES & ~(1 << 4))
    await bench.drain()

    # The lane comes back in mid-frame and drops the rest of that frame
    bench.request_mask(ALL_LANES)
    await bench.run(2)
    words = frame(bench.rng, 15, candidates(bench.rng, 2, 2))
    # The first word would pass as a header ahead of the reference
    words[3] = ((words[3][0] & ~0xFF) | 16, 0)
    bench.sources[4].push(words[3:])
    push_regions(bench, 16, 2)
    await bench.drain()
    bench.finish(compared=("watchdog",), raised=("watchdog",))

    statuses = bench.region_results()
    assert [status.bad for status in statuses[3:]] == [False] * 5
    assert good_numbers(statuses[3:]) == [13, 14, 15, 16, 17]
    assert bench.dut_events["discard"][4] == 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_watchdog_waits_for_interval(dut):
    """A short watchdog limit right after a region closes at T0 + 36, not before."""
    bench = Bench(dut, seed=19, wd_limit=20)
    await bench.start()
    push_regions(bench, 50, 1, charged=1, neutral=0)
    push_regions(bench, 51, 1, charged=1, neutral=0, lanes=ALL_LANES & ~(1 << 2))
    await bench.drain()
    bench.finish()

    statuses = bench.region_results()
    assert [status.timeout for status in statuses] == [False, True]
    assert bench.t0_cycles[1] - bench.t0_cycles[0] == INTERVAL
    assert bench.open_cycles[1] == bench.t0_cycles[0] + 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_watchdog_tiny_limits(dut):
    """Limits of 2, 1 and 0 close a region after exactly that many open cycles, 0 acting as 1."""
    bench = Bench(dut, seed=25)
    await bench.start()
    for limit in (2, 1, 0):
        bench.wd_limit = limit
        await bench.run(INTERVAL)
        words = frame(bench.rng, 80, candidates(bench.rng, 2, 0))
        bench.sources[0].push(words[:2])
        await bench.run(6)
        bench.sources[0].push(words[2:])
        await bench.drain()
    bench.finish()

    lengths = [t0 - opened + 1 for opened, t0 in zip(bench.open_cycles, bench.t0_cycles)]
    assert lengths == [2, 1, 1], lengths
    assert all(status.timeout for status in bench.region_results())


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_last_words_land(dut):
    """A charged in bin 0 and a neutral just before the trailer land in the store by T0 + 3."""
    bench = Bench(dut, seed=26)
    await bench.start()
    for index in range(3):
        for lane in range(LANES):
            cands = candidates(bench.rng, 2, 1)
            cands[-2] = candidate(bench.rng, True)
            cands[-1] = (candidate(bench.rng, False) & ~(0x3FF << 40)) | (0x200 << 40)
            bench.sources[lane].push(frame(bench.rng, 120 + index, cands))
    await bench.drain()
    bench.finish()

    statuses = bench.region_results()
    assert good_numbers(statuses) == [120, 121, 122]
    for _, region in bench.statuses:
        assert all(updates[-1][0] == 0 for updates in region.hist.values())


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_lost_frame(dut):
    """A frame lost on one lane costs at most two regions."""
    bench = Bench(dut, seed=20, idle=0.15)
    await bench.start()
    for index in range(8):
        for lane in range(LANES):
            if index == 3 and lane == 1:
                continue
            bench.sources[lane].push(frame(bench.rng, 100 + index, candidates(bench.rng, 3, 2)))
    await bench.drain()
    bench.finish()

    statuses = bench.region_results()
    assert not any(status.bad for status in statuses[:3])
    assert not any(status.bad for status in statuses[-3:])
    assert sum(status.bad for status in statuses) <= 2
    assert good_numbers(statuses)[-3:] == [105, 106, 107]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_mid_frame(dut):
    """Reset while lanes sit at different points of a frame, then realign."""
    bench = Bench(dut, seed=21, idle=0.2)
    await bench.start()
    for index in range(10):
        for lane in range(LANES):
            bench.sources[lane].push(frame(bench.rng, 150 + index, candidates(bench.rng, 4, 2)), earliest=lane * 5)
    await bench.run(120)
    before = len(bench.statuses)
    await bench.reset(3)
    await bench.drain()
    bench.finish()

    after = bench.region_results()[before:]
    assert len(after) >= 4
    assert not any(status.bad for status in after[2:])
    numbers = good_numbers(after[2:])
    assert numbers == list(range(numbers[0], numbers[0] + len(numbers)))
    assert numbers[-1] == 159


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_open_signals(dut):
    """rx_open and rx_region_open around first words, stale headers and one-word frames."""
    bench = Bench(dut, seed=22, mask=0b000011)
    await bench.start()
    push_regions(bench, 30, 1, lanes=0b000011)
    await bench.drain()
    assert len(bench.open_cycles) == 1

    # A stale header opens nothing
    bench.sources[0].push(frame(bench.rng, 30, candidates(bench.rng, 1, 0)))
    await bench.drain()
    assert len(bench.open_cycles) == 1

    # A one-word frame opens a region and counts as a CRC error
    bench.sources[1].push([(0x1234, 1)])
    await bench.run(INTERVAL + 4)
    assert len(bench.open_cycles) == 2
    bench.sources[0].push(frame(bench.rng, 31, candidates(bench.rng, 2, 0)))
    await bench.drain()
    push_regions(bench, 32, 1, lanes=0b000011)
    await bench.drain()
    bench.finish()

    statuses = bench.region_results()
    assert [status.crc for status in statuses] == [False, True, False]
    assert [status.regnum for status in statuses] == [30, 31, 32]
    assert bench.dut_events["discard"][0] == 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_word_after_reset(dut):
    """A word held over the end of reset waits one cycle, then is discarded through its tlast."""
    bench = Bench(dut, seed=23)
    for lane in range(LANES):
        bench.sources[lane].push(frame(bench.rng, 70, candidates(bench.rng, 1, 1)))
    await bench.start(reset_cycles=3, sync=False)

    # Three cycles in reset and one after it
    await bench.run(2)
    assert bench.stalls == [4] * LANES, bench.stalls
    assert bench.open_cycles == []

    push_regions(bench, 71, 2)
    await bench.drain()
    bench.finish()
    assert bench.dut_events["discard"] == [1] * LANES
    assert good_numbers(bench.region_results()) == [71, 72]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_lane_mask(dut):
    """Lanes outside the mask keep tready high and their words count for nothing."""
    bench = Bench(dut, seed=24, mask=ALL_LANES & ~(1 << 2), idle=0.1)
    await bench.start()
    push_regions(bench, 5, 3)
    await bench.drain()
    bench.finish()

    statuses = bench.region_results()
    assert good_numbers(statuses) == [5, 6, 7]
    assert bench.stalls[2] == 0
    assert bench.dut_events["discard"][2] == 0


# RECOVERY RULES


def push_numbers(bench, numbers_by_lane, charged=3, neutral=1):
    """One frame per listed number on each lane, None for a frame that is not sent."""
    for lane, numbers in numbers_by_lane.items():
        for number in numbers:
            if number is not None:
                bench.sources[lane].push(frame(bench.rng, number, candidates(bench.rng, charged, neutral)))


def regions_of(bench):
    return [(status.regnum, status.bad) for status in bench.region_results()]


def with_lane(numbers, lane, own):
    """Every lane sends the numbers but one, which sends its own list."""
    return {index: own if index == lane else list(numbers) for index in range(LANES)}


async def run_numbers(dut, seed, numbers, **options):
    """Send the numbers on a new bench and wait for every region."""
    bench = Bench(dut, seed=seed, **options)
    await bench.start()
    push_numbers(bench, numbers)
    await bench.drain()
    bench.finish()
    return bench


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_behind_repeat(dut):
    """With m = 0 only a repeat of the last number is behind, and no region is bad."""
    bench = await run_numbers(dut, 31, with_lane(range(50, 55), 1, [50, 51, 52, 52, 53, 54]))

    assert regions_of(bench) == [(number, False) for number in range(50, 55)]
    assert bench.dut_events["discard"] == [0, 1, 0, 0, 0, 0]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_behind_late(dut):
    """An aligned lane late through two watchdog closes has m = 2: d = -10 is behind across the wrap, d = -11 is taken."""
    bench = Bench(dut, seed=32, wd_limit=100)
    await bench.start()

    # Frame 253 at d = 0 aligns every lane, then lane 2 misses two regions
    push_numbers(bench, {lane: [252, 253] for lane in range(LANES)})
    await bench.drain()
    push_numbers(bench, {lane: [254, 255] for lane in range(LANES) if lane != 2})
    await bench.drain()

    # R = 255 and m = 2 give the window 246 to 255 for E = 0
    push_numbers(bench, {lane: [246, 254, 255, 0, 1] if lane == 2 else [0, 1] for lane in range(LANES)})
    await bench.drain()

    # Two more closes, and 249 is one past the window for E = 4
    push_numbers(bench, {lane: [2, 3] for lane in range(LANES) if lane != 2})
    await bench.drain()
    push_numbers(bench, {lane: [249, 5] if lane == 2 else [4, 5] for lane in range(LANES)})
    await bench.drain()
    bench.finish()

    statuses = bench.region_results()
    assert regions_of(bench) == [(number % 256, number % 256 in (254, 255, 2, 3, 4)) for number in range(252, 262)]
    assert [status.timeout for status in statuses] == [False, False, True, True, False, False, True, True, False, False]
    assert statuses[8].regnum_err and not statuses[8].crc
    assert bench.dut_events["discard"] == [0, 0, 3, 0, 0, 0]
    assert bench.dut_events["regnum"] == [0, 0, 1, 0, 0, 0]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_hold_then_take(dut):
    """A lost frame makes the next header one ahead: it is held once, then taken by the next region."""
    bench = await run_numbers(dut, 33, with_lane(range(70, 75), 3, [70, 72, 73, 74]), idle=0.1)

    statuses = bench.region_results()
    assert regions_of(bench) == [(70, False), (71, True), (72, False), (73, False), (74, False)]
    assert statuses[1].regnum_err and not statuses[1].crc and not statuses[1].timeout
    assert bench.dut_events["regnum"] == [0, 0, 0, 1, 0, 0]
    assert bench.dut_events["discard"] == [0] * LANES


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_two_ahead_taken(dut):
    """A header two ahead is taken at once and costs only its own region."""
    bench = await run_numbers(dut, 34, with_lane(range(90, 95), 0, [90, 91, 94, 93, 94]))

    assert regions_of(bench) == [(90, False), (91, False), (92, True), (93, False), (94, False)]
    assert bench.dut_events["regnum"] == [1, 0, 0, 0, 0, 0]
    assert bench.dut_events["discard"] == [0] * LANES


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_plurality(dut):
    """Without R the most common clean number wins, ties go to the highest, and a wrapped tie to the lowest lane."""
    bench = Bench(dut, seed=35)
    await bench.start()
    push_numbers(bench, {0: [10, 21], 1: [10, 21], 2: [20, 21], 3: [20, 21], 4: [20, 21], 5: [30, 21]})
    await bench.drain()
    assert regions_of(bench) == [(20, True), (21, False)]
    assert bench.dut_events["regnum"] == [1, 1, 0, 0, 0, 1]

    await bench.restart()
    push_numbers(bench, {lane: [40 + lane // 3, 42] for lane in range(LANES)})
    await bench.drain()
    await bench.restart()
    push_numbers(bench, {lane: [(lane // 2) * 100, 1] for lane in range(LANES)})
    await bench.drain()
    bench.finish()

    # 0, 100 and 200 wrap, so no tied number is highest and lane 0 gives it
    assert regions_of(bench)[2:] == [(41, True), (42, False), (0, True), (1, False)]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_expected_preferred(dut):
    """A clean frame carrying E gives the region number, even against five other clean frames."""
    bench = await run_numbers(dut, 36, with_lane([30, 35, 32], 0, [30, 31, 32]))

    assert regions_of(bench) == [(30, False), (31, True), (32, False)]
    assert bench.dut_events["regnum"] == [0, 1, 1, 1, 1, 1]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_number_not_expected(dut):
    """With one lane a far number becomes the region number, and bit 36 marks that it is not E."""
    bench = await run_numbers(dut, 37, {0: [5, 9, 10]}, mask=0b000001)

    statuses = bench.region_results()
    assert [(status.regnum, status.regnum_err) for status in statuses] == [(5, False), (9, True), (10, False)]
    assert bench.dut_events["regnum"] == [0] * LANES


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_watchdog_lane_outside_frame(dut):
    """At a watchdog close only a lane inside a frame discards it, and a lane between frames is late."""
    bench = Bench(dut, seed=38, wd_limit=80)
    await bench.start()
    push_numbers(bench, {lane: [100] for lane in range(LANES)})
    await bench.drain()

    # Lane 3 stops inside frame 101 and lane 4 sends nothing for it
    words = frame(bench.rng, 101, candidates(bench.rng, 4, 2))
    bench.sources[3].push(words[:3])
    push_numbers(bench, {lane: [101] for lane in (0, 1, 2, 5)})
    await bench.drain()
    bench.sources[3].push(words[3:])
    push_numbers(bench, {lane: [102, 103] for lane in (0, 1, 2, 3, 5)})
    push_numbers(bench, {4: [101, 102, 103]})
    await bench.drain()
    bench.finish()

    statuses = bench.region_results()
    assert regions_of(bench) == [(100, False), (101, True), (102, False), (103, False)]
    assert statuses[1].timeout
    assert bench.dut_events["discard"] == [0, 0, 0, 1, 1, 0]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_watchdog_close_without_clean_frame(dut):
    """A watchdog close with no clean frame keeps R, so a late clean frame of the closed region is behind."""
    bench = Bench(dut, seed=58, wd_limit=80)
    await bench.start()
    push_numbers(bench, {lane: [100] for lane in range(LANES)})
    await bench.drain()

    # Region 101 gets CRC errors on lanes 0, 1 and 3, half a frame on lane 2 and nothing on lanes 4 and 5
    for lane in (0, 1, 3):
        bench.sources[lane].push(frame(bench.rng, 101, candidates(bench.rng, 3, 1), bad_crc=True))
    cut = frame(bench.rng, 101, candidates(bench.rng, 3, 1))
    bench.sources[2].push(cut[:3])
    await bench.drain()
    assert regions_of(bench) == [(100, False), (101, True)]

    # R is 101, so lane 4's clean frame 101 is behind E = 102
    bench.sources[2].push(cut[3:])
    bench.sources[4].push(frame(bench.rng, 101, candidates(bench.rng, 3, 1)))
    own = {lane: candidates(bench.rng, 3, 1) for lane in range(LANES)}
    for lane in range(LANES):
        bench.sources[lane].push(frame(bench.rng, 102, own[lane]))
    push_numbers(bench, {lane: [103] for lane in range(LANES)})
    await bench.drain()
    bench.finish(compared=("discard", "crc", "watchdog"), raised=("discard", "crc", "watchdog"))

    statuses = bench.region_results()
    assert regions_of(bench) == [(100, False), (101, True), (102, False), (103, False)]
    assert [(status.timeout, status.crc, status.regnum_err) for status in statuses] == [
        (False, False, False),
        (True, True, False),
        (False, False, False),
        (False, False, False),
    ]
    assert bench.dut_events["discard"] == [0, 0, 1, 0, 1, 0]
    assert bench.dut_events["crc"] == [1, 1, 0, 1, 0, 0]
    assert bench.dut_events["regnum"] == [0] * LANES
    assert bench.dut_events["watchdog"] == 1

    # The bench has matched the receiver's store writes to the model's store, so this checks both
    region = bench.statuses[2][1]
    assert (statuses[2].nch, statuses[2].nne) == (3 * LANES, LANES)
    assert sorted(region.store.values()) == sorted(word & DATA_MASK for words in own.values() for word in words)


async def hold_at_close(bench, base, lanes_sent):
    """Open region base + 1 with the sent lanes, present the next header on lane 1 in its closing cycle."""
    push_numbers(bench, {lane: [base] for lane in range(3)})
    await bench.drain()
    await bench.run(INTERVAL)
    opened = len(bench.open_cycles)
    push_numbers(bench, {lane: [base + 1] for lane in lanes_sent})
    for _ in range(OPEN_LIMIT):
        if len(bench.open_cycles) > opened:
            break
        await bench.step()
    else:
        raise AssertionError(f"region {base + 1} did not open within {OPEN_LIMIT} cycles")
    closing = bench.open_cycles[-1] + bench.wd_limit - 1
    for lane in range(3):
        words = frame(bench.rng, base + 2, candidates(bench.rng, 3, 1))
        bench.sources[lane].push(words, earliest=closing if lane == 1 else closing + 1)
    await bench.drain()
    return closing


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_hold_at_watchdog_close(dut):
    """A hold in the closing cycle is a delivery: the header stays held, and as the last one it completes the region."""
    bench = Bench(dut, seed=39, mask=0b000111, wd_limit=60)
    await bench.start()

    # Lane 2 is missing too, so the watchdog closes region 61 and lane 1 does not discard
    closing = await hold_at_close(bench, 60, (0,))
    assert bench.t0_cycles[-2] == closing
    assert regions_of(bench)[1:] == [(61, True), (62, False)]
    assert bench.region_results()[1].timeout

    # With lane 2 delivered, the hold is the last delivery and the region completes without a timeout
    closing = await hold_at_close(bench, 63, (0, 2))
    bench.finish()

    statuses = bench.region_results()
    assert bench.t0_cycles[-2] == closing
    assert [(status.regnum, status.timeout, status.regnum_err) for status in statuses[3:]] == [
        (63, False, False),
        (64, False, True),
        (65, False, False),
    ]
    assert bench.dut_events["discard"][1] == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_wrap(dut):
    """A lost frame and a repeat across the wrap at 255."""
    numbers = with_lane([253, 254, 255, 0, 1, 2], 5, [253, 254, 0, 1, 2])
    numbers[4] = [253, 254, 255, 0, 0, 1, 2]
    bench = await run_numbers(dut, 40, numbers, idle=0.1)

    assert regions_of(bench) == [(253, False), (254, False), (255, True), (0, False), (1, False), (2, False)]
    assert bench.dut_events["regnum"] == [0, 0, 0, 0, 0, 1]
    assert bench.dut_events["discard"] == [0, 0, 0, 0, 1, 0]


async def random_traffic(dut, seed, regions, raised):
    bench = Bench(dut, seed=seed, idle=0.25, wd_limit=300)
    await bench.start()
    rng = bench.rng
    number = rng.randrange(256)
    for index in range(regions):
        for lane in range(LANES):
            roll = rng.random()
            if roll < 0.02:
                continue
            if roll < 0.04:
                bench.sources[lane].push([(rng.getrandbits(64), 1)])
                continue
            cands = candidates(rng, rng.randrange(24), rng.randrange(12))
            bench.sources[lane].push(frame(rng, number + index, cands, bad_crc=roll < 0.07))
        if rng.random() < 0.1:
            await bench.run(rng.randrange(40))
    await bench.drain()
    bench.finish(compared=("crc", "watchdog", "regnum"), raised=raised)
    return bench


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_a(dut):
    """Random traffic with stalls, errors and lost frames against the model."""
    # This seed gives no watchdog close
    bench = await random_traffic(dut, 101, 40, raised=("crc", "regnum"))
    assert len(bench.statuses) >= 30


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_b(dut):
    """Random traffic on a second seed."""
    bench = await random_traffic(dut, 202, 40, raised=("crc", "watchdog", "regnum"))
    assert len(bench.statuses) >= 30


# RECOVERY WINDOWS AGAINST THE MODEL


def expect_regions(numbers, bad):
    return [(number % 256, number % 256 in bad) for number in numbers]


async def check_recovery(dut, seed, numbers, own, bad, discard=None, regnum=None, **options):
    """Lane 1 sends its own numbers against the others, and the listed regions must be bad."""
    bench = await run_numbers(dut, seed, with_lane(numbers, 1, own), **options)
    assert regions_of(bench) == expect_regions(numbers, bad)
    if discard is not None:
        assert bench.dut_events["discard"] == discard
    if regnum is not None:
        assert bench.dut_events["regnum"] == regnum
    return bench


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_replay_of_eight_discarded(dut):
    """A replay of BEHIND_MAX frames is behind and discarded, and no region is bad."""
    await check_recovery(dut, 41, numbers=range(50, 60), own=list(range(50, 56)) + list(range(48, 60)), bad=(),
                         discard=[0, 8, 0, 0, 0, 0])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_replay_of_nine_taken(dut):
    """A replay of nine frames is taken, and every region it reaches is bad."""
    await check_recovery(dut, 42, numbers=range(50, 60), own=list(range(50, 56)) + list(range(47, 51)),
                         bad=range(56, 60), discard=[0] * LANES, regnum=[0, 4, 0, 0, 0, 0])


async def close_by_watchdog(bench, closes):
    """Align every lane, close `closes` regions by the watchdog while lane 5 sends nothing, and return E."""
    # Lane 5 must take frame 1 at d = 0 first. Unaligned, its frame E - 128
    # would be far behind and discarded once another lane took E.
    push_numbers(bench, {lane: [0, 1] for lane in range(LANES)}, charged=1, neutral=0)
    await bench.drain()
    bench.wd_limit = 40
    push_numbers(bench, {lane: list(range(2, closes + 2)) for lane in range(5)}, charged=1, neutral=0)
    await bench.drain()
    bench.wd_limit = 0x400
    return (closes + 2) % 256


async def catch_up_late_lane(bench, expected):
    """Lane 5 sends E - 127 and E - 128 ahead of E and E + 1, which every lane sends."""
    push_numbers(bench, {5: [expected - 127, expected - 128, expected, expected + 1]})
    push_numbers(bench, {lane: [expected, expected + 1] for lane in range(5)})
    await bench.drain()
    bench.finish()


@cocotb.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
async def test_lateness_saturates(dut):
    """After 119 closes E - 128 is taken, after 130 closes m has saturated at 120 and it is behind."""
    bench = Bench(dut, seed=43)
    await bench.start()
    expected = await close_by_watchdog(bench, 119)
    bench.finish()
    assert all(status.timeout for status in bench.region_results()[2:])
    await catch_up_late_lane(bench, expected)
    # E - 128 is taken into region E, so the lane's own frame E is one behind
    assert regions_of(bench)[-2:] == [(expected, True), (expected + 1, False)]
    assert bench.dut_events["discard"][5] == 2

    await bench.restart()
    first = len(bench.statuses)
    expected = await close_by_watchdog(bench, 130)
    assert len(bench.statuses) - first == 132
    await catch_up_late_lane(bench, expected)

    assert regions_of(bench)[-2:] == [(expected, False), (expected + 1, False)]
    assert bench.dut_events["discard"][5] == 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_confirmed_hold_after_two_lost(dut):
    """Two lost frames: 104 is taken with a = 2, 105 confirms it and is held twice, so three regions are bad."""
    await check_recovery(dut, 44, numbers=range(100, 110), own=[100, 101] + list(range(104, 110)), bad=(102, 103, 104),
                         discard=[0] * LANES, regnum=[0, 3, 0, 0, 0, 0], idle=0.1)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_confirmed_hold_after_eight_lost(dut):
    """LOSS_MAX lost frames: the lane is held for eight regions and takes part again in region 111."""
    await check_recovery(dut, 45, numbers=range(100, 116), own=[100, 101] + list(range(110, 116)), bad=range(102, 111),
                         regnum=[0, 9, 0, 0, 0, 0])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_no_hold_beyond_loss_max(dut):
    """Nine lost frames: no header is held by confirmation, and every later region is bad."""
    await check_recovery(dut, 46, numbers=range(100, 108), own=[100, 101] + list(range(111, 117)), bad=range(102, 108),
                         regnum=[0, 6, 0, 0, 0, 0])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_recorded_distance_cleared(dut):
    """The header after a frame taken two ahead clears a, whether it is taken (93) or behind (91)."""
    numbers = range(90, 98)
    bench = await check_recovery(dut, 47, numbers, [90, 91, 94, 93, 96, 95, 96, 97], (92, 94), discard=[0] * LANES)

    await bench.restart()
    first = len(bench.statuses)
    push_numbers(bench, with_lane(numbers, 1, [90, 91, 94, 91, 95, 94, 95, 96, 97]))
    await bench.drain()
    bench.finish()

    assert regions_of(bench)[first:] == expect_regions(numbers, (92, 93))
    assert bench.dut_events["discard"] == [0, 1, 0, 0, 0, 0]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_confirmed_header_leaves_window(dut):
    """A header held by confirmation is behind once the region number jumps past it, and is discarded."""
    await check_recovery(dut, 48, numbers=[100, 101, 102, 103, 110, 111, 112],
                         own=list(range(100, 102)) + list(range(105, 113)), bad=(102, 103, 110),
                         discard=[0, 5, 0, 0, 0, 0], regnum=[0, 3, 0, 0, 0, 0], idle=0.1)


async def commit_at_t0(bench, frames, mask):
    """Send one frame per lane and change the mask at the T0 of the region they fill."""
    for lane, words in frames.items():
        bench.sources[lane].push(words)
    opened = len(bench.open_cycles)
    while len(bench.open_cycles) == opened:
        await bench.step()
    bench.request_mask(mask)
    t0 = len(bench.t0_cycles)
    while len(bench.t0_cycles) == t0:
        await bench.step()
    assert bench.mask == mask and bench.model.region is None
    await bench.drain()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_region_number_at_commit(dut):
    """Region number from the mask at T0, also when the leaving lane had the only clean frame, and R dropped."""
    bench = Bench(dut, seed=49)
    await bench.start()
    cands = {lane: candidates(bench.rng, 16, 4) for lane in range(LANES)}
    frames = {lane: frame(bench.rng, 40 if lane == 1 else 90, cands[lane], bad_crc=lane != 1) for lane in range(LANES)}
    await commit_at_t0(bench, frames, ALL_LANES & ~(1 << 1))
    push_numbers(bench, {lane: [45, 46] for lane in range(LANES) if lane != 1})
    await bench.drain()
    bench.finish()

    # No lane of the new mask is aligned, because each took only a frame with
    # R invalid. The commit drops R, so 45 is not judged against E = 41.
    statuses = bench.region_results()
    assert [(status.regnum, status.crc, status.regnum_err) for status in statuses] == [
        (40, True, False),
        (45, False, False),
        (46, False, False),
    ]

    # With no clean frame the number is lane 0's, and R stays invalid
    await bench.reset(3)
    bench.mask = ALL_LANES
    await bench.sync()
    frames = {lane: frame(bench.rng, 20 + lane, cands[lane], bad_crc=True) for lane in range(LANES)}
    await commit_at_t0(bench, frames, ALL_LANES & ~1)
    push_numbers(bench, {lane: [60] for lane in range(1, LANES)})
    await bench.drain()
    bench.finish()

    statuses = bench.region_results()[3:]
    assert [(status.regnum, status.crc, status.regnum_err) for status in statuses] == [(20, True, False), (60, False, False)]


# LANE MASK AT T0


async def mask_change_at_t0(bench, numbers, bad_lanes, new_mask):
    """Send one frame per lane, CRC errors on bad_lanes, and commit new_mask at the region's T0."""
    for lane, number in numbers.items():
        words = frame(bench.rng, number, candidates(bench.rng, 2, 1), bad_crc=lane in bad_lanes)
        bench.sources[lane].push(words)
    t0_count = len(bench.t0_cycles)
    opened = len(bench.open_cycles)
    for _ in range(OPEN_LIMIT):
        if len(bench.open_cycles) > opened:
            break
        await bench.step()
    # The bench applies a requested mask at the first T0 or closed cycle
    bench.request_mask(new_mask)
    await bench.drain()
    assert len(bench.t0_cycles) == t0_count + 1, bench.t0_cycles


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_mask_leaves_at_t0_only_clean(dut):
    """A lane that leaves the mask at T0 keeps its clean frame in the region number and R."""
    bench = Bench(dut, seed=41, mask=0b000011)
    await bench.start()
    await mask_change_at_t0(bench, {0: 77, 1: 77}, {1}, 0b000010)
    push_numbers(bench, {1: [78, 79]})
    await bench.drain()
    assert regions_of(bench) == [(77, True), (78, False), (79, False)]

    # With R valid, the leaving lane carries a number other than E
    bench.request_mask(0b000011)
    await bench.run(2)
    bench.sources[0].push([(0, 1)])
    await bench.drain()
    await mask_change_at_t0(bench, {0: 90, 1: 80}, {1}, 0b000010)
    push_numbers(bench, {1: [91, 92]})
    await bench.drain()

    # The leaving lane delivers the last trailer of the region
    bench.request_mask(0b000011)
    await bench.run(2)
    bench.sources[0].push([(0, 1)])
    await bench.drain()
    bench.sources[1].push(frame(bench.rng, 93, [], bad_crc=True))
    await bench.run(INTERVAL + 8)
    await mask_change_at_t0(bench, {0: 100}, (), 0b000010)
    push_numbers(bench, {1: [101]})
    await bench.drain()
    bench.finish()
    assert regions_of(bench)[3:] == [(90, True), (91, False), (92, False), (100, True), (101, False)]


# RECOVERY WINDOWS
# Expected regions here are written from the interface note (section Errors
# and recovery), so this bench follows the receiver without the unit model.


def status_from_word(word):
    import link_rx_model as fields

    return fields.Status(
        regnum=(word >> fields.RST_REGNUM) & 0xFF,
        nch=(word >> fields.RST_NCH) & 0x7F,
        nne=(word >> fields.RST_NNE) & 0x3F,
        ch_trunc=bool((word >> fields.RST_CH_TRUNC) & 1),
        ne_trunc=bool((word >> fields.RST_NE_TRUNC) & 1),
        crc=bool((word >> fields.RST_CRC) & 1),
        regnum_err=bool((word >> fields.RST_REGNUM_ERR) & 1),
        timeout=bool((word >> fields.RST_TIMEOUT) & 1),
    )


class HandBench(Bench):
    """Bench that records the receiver's regions and events without comparing them with the model."""

    def __init__(self, dut, **kwargs):
        super().__init__(dut, **kwargs)
        self.hand_statuses = []
        self.waiting = 0
        self.open_now = False

    async def reset(self, cycles):
        await super().reset(cycles)
        self.waiting = 0
        self.open_now = False

    def check_control(self, tvalid, tlast, words, tready):
        dut = self.dut
        t0 = int(dut.rx_t0.value)
        if int(dut.rx_open.value):
            self.open_cycles.append(self.cycle)
        if t0:
            self.t0_cycles.append(self.cycle)
            self.waiting += 1
        self.open_now = bool(int(dut.rx_region_open.value)) and not t0

    def check_outputs(self):
        dut = self.dut
        if int(dut.rx_stat_valid.value) and not self.in_reset:
            self.hand_statuses.append(status_from_word(dut.rx_stat.value.to_unsigned()))
            self.waiting -= 1
        self.check_events()

    @property
    def idle(self):
        return all(source.empty for source in self.sources) and not self.open_now and self.waiting <= 0

    def region_results(self):
        return list(self.hand_statuses)


async def hand_phase(bench, numbers):
    """Reset, end the discard after it, and send the listed frames."""
    await bench.restart()
    bench.dut_events["regnum"] = [0] * LANES
    bench.hand_statuses = []
    push_numbers(bench, numbers)
    await bench.drain()


async def hand_two_lanes(dut, seed, numbers):
    """Send lanes 0 and 1 one frame per number, each with a single charged candidate."""
    bench = HandBench(dut, seed=seed, mask=0b000011)
    await bench.start()
    push_numbers(bench, numbers, charged=1, neutral=0)
    await bench.drain()
    return bench


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_loss_confirmed(dut):
    """Three lost frames: the first header after them is taken and recorded, the next one is held for three regions."""
    bench = HandBench(dut, seed=51, mask=0b000111, idle=0.1)
    await bench.start()
    numbers = {lane: list(range(10, 20)) for lane in (0, 2)}
    numbers[1] = [10, 11, 15, 16, 17, 18, 19]
    push_numbers(bench, numbers)
    await bench.drain()
    bench.finish()

    statuses = bench.region_results()
    assert regions_of(bench) == [(number, 12 <= number <= 15) for number in range(10, 20)]
    assert all(status.regnum_err and not status.crc and not status.timeout for status in statuses[2:6])
    assert bench.dut_events["regnum"] == [0, 4, 0, 0, 0, 0]
    assert bench.dut_events["discard"] == [0] * LANES


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_loss_window_edges(dut):
    """LOSS_MAX lost frames realign after LOSS_MAX + 1 bad regions, and one more never does on an aligned lane."""
    bench = await hand_two_lanes(dut, 52, {0: list(range(10, 22)), 1: [10, 19, 20, 21]})
    assert regions_of(bench) == [(number, 11 <= number <= 19) for number in range(10, 22)]
    assert bench.dut_events["regnum"][:2] == [0, 9]

    # Lane 1 is aligned by frame 31 before it loses nine frames
    await hand_phase(bench, {0: list(range(30, 39)), 1: [30, 31] + list(range(41, 48))})
    bench.finish()
    assert regions_of(bench) == [(30, False), (31, False)] + [(number, True) for number in range(32, 39)]
    assert bench.region_results()[2].regnum_err
    assert bench.dut_events["regnum"][:2] == [0, 7]
    assert bench.dut_events["discard"] == [0] * LANES


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_behind_window_edges(dut):
    """A replay of BEHIND_MAX frames is discarded, and a replay of one more is taken into bad regions."""
    bench = await hand_two_lanes(dut, 53, {0: list(range(10, 21)), 1: list(range(10, 18)) + list(range(10, 21))})
    assert regions_of(bench) == [(number, False) for number in range(10, 21)]
    assert bench.dut_events["discard"][:2] == [0, 8]

    await hand_phase(bench, {0: list(range(50, 57)), 1: list(range(50, 55)) + [46, 47]})
    bench.finish()
    assert regions_of(bench) == [(number, number >= 55) for number in range(50, 57)]
    assert bench.dut_events["regnum"][:2] == [0, 2]
    assert bench.dut_events["discard"][:2] == [0, 0]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_confirmed_jump(dut):
    """A header held by confirmation is judged as one held once when the region number jumps out of 0..LOSS_MAX."""
    # The jump leaves the held header behind, so it and the frames up to R are discarded
    bench = await hand_two_lanes(dut, 54, {0: [10, 11, 12, 13, 20, 21, 22], 1: [10, 11] + list(range(14, 23))})
    assert regions_of(bench) == [(10, False), (11, False), (12, True), (13, True), (20, True), (21, False), (22, False)]
    assert bench.dut_events["regnum"][:2] == [0, 3]
    assert bench.dut_events["discard"][:2] == [0, 6]

    # The jump puts the held header nine ahead, so it is taken
    await hand_phase(bench, {0: [10, 11, 12, 13, 5, 6, 7], 1: [10, 11, 14, 15, 16]})
    bench.finish()
    assert regions_of(bench) == [(10, False), (11, False), (12, True), (13, True), (5, True), (6, True), (7, True)]
    assert bench.dut_events["regnum"][:2] == [0, 5]
    assert bench.dut_events["discard"][:2] == [0, 0]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_record_without_crc(dut):
    """A frame taken ahead records its distance also when it fails its CRC, and a wrong number costs only its region."""
    bench = HandBench(dut, seed=55, mask=0b000011)
    await bench.start()

    # Frame 14 follows two lost frames and fails its CRC, and 15 confirms the distance
    bench.sources[0].push(sum((frame(bench.rng, number, [candidate(bench.rng)]) for number in range(10, 17)), []))
    for number in (10, 11, 14, 15, 16):
        bench.sources[1].push(frame(bench.rng, number, [candidate(bench.rng)], bad_crc=number == 14))
    await bench.drain()
    statuses = bench.region_results()
    assert regions_of(bench) == [(number, 12 <= number <= 14) for number in range(10, 17)]
    assert statuses[2].crc and statuses[3].regnum_err and statuses[4].regnum_err

    # A corrupted header reads E + 3, and the correct next header is not held
    await bench.restart()
    bench.hand_statuses = []
    for lane in (0, 1):
        for number in range(20, 25):
            shown = 25 if (lane == 1 and number == 22) else None
            bench.sources[lane].push(frame(bench.rng, number, [candidate(bench.rng)], shown_number=shown))
    await bench.drain()
    bench.finish()
    statuses = bench.region_results()
    assert regions_of(bench) == [(number, number == 22) for number in range(20, 25)]
    assert statuses[2].crc and not statuses[2].regnum_err


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_record_mask_change(dut):
    """A lane that recorded a distance and leaves the mask at T0 clears it, and the other lane goes on alone."""
    bench = await hand_two_lanes(dut, 56, {0: [10, 11], 1: [10, 11]})
    bench.sources[0].push(frame(bench.rng, 12, [candidate(bench.rng)]))
    bench.sources[1].push(frame(bench.rng, 14, [candidate(bench.rng)]))
    opened = len(bench.open_cycles)
    for _ in range(OPEN_LIMIT):
        if len(bench.open_cycles) > opened:
            break
        await bench.step()
    bench.request_mask(0b000001)
    await bench.drain()
    push_numbers(bench, {0: [13, 14]}, charged=1, neutral=0)
    await bench.drain()
    bench.finish()
    assert regions_of(bench) == [(10, False), (11, False), (12, True), (13, False), (14, False)]


async def hand_late_lane(bench, closes, catch_up):
    """Align lane 1, close regions by the watchdog while it sends nothing, then send it a frame 128 behind E."""
    await bench.restart()

    # Lane 1 is aligned first, because unaligned its frame at d = -128 would be
    # far behind and discarded once lane 0 took E
    push_numbers(bench, {0: [10, 11], 1: [10, 11]}, charged=1, neutral=0)
    await bench.drain()
    bench.hand_statuses = []
    bench.dut_events["discard"] = [0] * LANES
    push_numbers(bench, {0: list(range(12, 12 + closes))}, charged=1, neutral=0)
    await bench.drain()
    expected = 12 + closes
    lane_numbers = [expected - 128] + ([expected] if catch_up else []) + [expected + 1]
    push_numbers(bench, {0: [expected, expected + 1], 1: lane_numbers}, charged=1, neutral=0)
    await bench.drain()
    return expected


@cocotb.test(timeout_time=TIMEOUT_US * 5, timeout_unit="us")
async def test_lateness_limit(dut):
    """The lateness count stops at 128 - BEHIND_MAX = 120, where the behind window reaches d = -128."""
    bench = HandBench(dut, seed=57, mask=0b000011, wd_limit=40)
    await bench.start()

    # After 119 closes d = -128 is outside the window, so the frame is taken
    expected = await hand_late_lane(bench, 119, catch_up=False)
    statuses = bench.region_results()
    assert all(status.timeout for status in statuses[:119])
    assert [(s.regnum, s.bad, s.timeout) for s in statuses[119:]] == [
        (expected % 256, True, False),
        ((expected + 1) % 256, False, False),
    ]
    assert bench.dut_events["discard"][1] == 0

    # After 125 closes the count has stopped at 120 and the frame is behind
    expected = await hand_late_lane(bench, 125, catch_up=True)
    bench.finish()
    statuses = bench.region_results()
    assert all(status.timeout for status in statuses[:125])
    assert [(s.regnum, s.bad, s.timeout) for s in statuses[125:]] == [
        (expected % 256, False, False),
        ((expected + 1) % 256, False, False),
    ]
    assert bench.dut_events["discard"][1] == 1


# UNALIGNED LANES


def count_since(bench, name, before):
    return [now - then for now, then in zip(bench.dut_events[name], before)]


async def commit_mask(bench, mask):
    """Change the mask with no region open, then end the discard of each entering lane with a one-word frame."""
    entering = mask & ~bench.mask
    bench.request_mask(mask)
    for _ in range(OPEN_LIMIT):
        if bench.pending_mask is None:
            break
        await bench.step()
    else:
        raise AssertionError(f"mask {mask:#04x} was not applied within {OPEN_LIMIT} cycles")
    await bench.run(2)
    for lane in range(LANES):
        if (entering >> lane) & 1:
            bench.sources[lane].push([(0, 1)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_lane_far_ahead(dut):
    """After reset a lane k = 9 or 100 frames ahead costs k + 2 bad regions and takes part in the next one."""
    bench = Bench(dut, seed=61)
    await bench.start()
    for ahead in (9, 100):
        if ahead != 9:
            await bench.restart()
        first = len(bench.statuses)
        before = list(bench.dut_events["regnum"])
        numbers = range(20, 25 + ahead)
        push_numbers(bench, with_lane(numbers, 1, [number + ahead for number in range(20, 25)]), charged=2)
        await bench.drain()
        bench.finish()

        statuses = bench.region_results()[first:]
        assert regions_of(bench)[first:] == [(number, number < 22 + ahead) for number in numbers]
        assert count_since(bench, "regnum", before) == [0, ahead + 2, 0, 0, 0, 0]
        assert [status.nch for status in statuses[-3:]] == [2 * LANES] * 3


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_lane_far_behind(dut):
    """After reset a lane k = 9 or 128 frames behind discards up to E, and only the first region is bad."""
    bench = Bench(dut, seed=62)
    await bench.start()
    for behind in (9, 128):
        if behind != 9:
            await bench.restart()
        first = len(bench.statuses)
        numbers = range(60, 65)
        push_numbers(bench, with_lane(numbers, 1, list(range(60 - behind, 65))), charged=1, neutral=0)
        await bench.drain()
        bench.finish()

        statuses = bench.region_results()[first:]
        assert regions_of(bench)[first:] == [(60, True)] + [(number, False) for number in range(61, 65)]
        assert bench.dut_events["discard"] == [0, behind, 0, 0, 0, 0]
        assert [status.nch for status in statuses[1:]] == [LANES] * 4


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_lane_behind_past_watchdog(dut):
    """A lane 100 behind after reset with full frames outlasts WATCHDOG and costs two watchdog closes."""
    bench = Bench(dut, seed=63)
    await bench.start()
    numbers = range(60, 67)
    push_numbers(bench, with_lane(numbers, 1, list(range(-40, 67))), charged=16, neutral=8)
    await bench.drain()
    bench.finish(compared=("watchdog",), raised=("watchdog",))

    # Each close moves E on by one, so the lane discards up to frame 62
    statuses = bench.region_results()
    assert regions_of(bench) == [(number, number <= 62) for number in numbers]
    assert [status.timeout for status in statuses] == [False, True, True, False, False, False, False]
    assert bench.dut_events["watchdog"] == 2
    assert bench.dut_events["discard"] == [0, 102, 0, 0, 0, 0]
    assert [status.nch for status in statuses[3:]] == [NCH] * 4


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_mask_entry_ahead(dut):
    """A lane past the loss window is bad until it leaves the mask, and entering 9 ahead costs 10 bad regions."""
    bench = Bench(dut, seed=64)
    await bench.start()

    # Lane 1 loses nine frames after frame 11 aligned it
    push_numbers(bench, with_lane(range(10, 15), 1, [10, 11, 21, 22, 23]))
    await bench.drain()
    bench.finish()
    assert regions_of(bench) == [(10, False), (11, False), (12, True), (13, True), (14, True)]

    # Out of the mask and in again, still nine ahead
    await commit_mask(bench, ALL_LANES & ~(1 << 1))
    push_numbers(bench, {lane: [15, 16] for lane in range(LANES) if lane != 1})
    await bench.drain()
    await commit_mask(bench, ALL_LANES)
    first = len(bench.statuses)
    before = list(bench.dut_events["regnum"])
    numbers = range(17, 30)
    push_numbers(bench, with_lane(numbers, 1, list(range(26, 30))))
    await bench.drain()
    bench.finish()

    statuses = bench.region_results()[first:]
    assert regions_of(bench)[first - 2:] == [(15, False), (16, False)] + [(number, number <= 26) for number in numbers]
    assert count_since(bench, "regnum", before) == [0, 10, 0, 0, 0, 0]
    assert [status.nch for status in statuses[-3:]] == [3 * LANES] * 3
    assert bench.dut_events["discard"] == [0, 1, 0, 0, 0, 0]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_mask_entry_behind(dut):
    """A lane that enters the mask k = 9 or 128 frames behind E discards up to E, and no region is bad."""
    bench = Bench(dut, seed=65, mask=ALL_LANES & ~(1 << 1))
    await bench.start()
    push_numbers(bench, {lane: [10, 11, 12] for lane in range(LANES) if lane != 1}, charged=1, neutral=0)
    await bench.drain()
    expected = 13
    for behind in (9, 128):
        await commit_mask(bench, ALL_LANES)
        first = len(bench.statuses)
        before = list(bench.dut_events["discard"])
        numbers = range(expected, expected + 3)
        own = list(range(expected - behind, expected + 3))
        push_numbers(bench, with_lane(numbers, 1, own), charged=1, neutral=0)
        await bench.drain()
        bench.finish()

        # The entry discard is counted too
        statuses = bench.region_results()[first:]
        assert regions_of(bench)[first:] == [(number, False) for number in numbers]
        assert count_since(bench, "discard", before) == [0, behind + 1, 0, 0, 0, 0]
        assert [status.nch for status in statuses] == [LANES] * 3
        await commit_mask(bench, ALL_LANES & ~(1 << 1))
        expected += 3


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_corrupt_header_reads_expected(dut):
    """A corrupted header reading E fails its CRC and leaves the lane unaligned, so a source 20 behind is discarded."""
    bench = Bench(dut, seed=66)
    await bench.start()
    words = frame(bench.rng, 80, candidates(bench.rng, 3, 1))
    words += frame(bench.rng, 81, candidates(bench.rng, 3, 1), shown_number=101)
    for number in range(82, 104):
        words += frame(bench.rng, number, candidates(bench.rng, 3, 1))
    bench.sources[1].push(words)
    push_numbers(bench, {lane: range(100, 104) for lane in range(LANES) if lane != 1})
    await bench.drain()
    bench.finish(compared=("crc",), raised=("crc",))

    # An aligned lane would take frame 82 at d = -20, and every region would be bad
    statuses = bench.region_results()
    assert regions_of(bench) == [(100, True), (101, True), (102, False), (103, False)]
    assert statuses[1].crc and not statuses[1].regnum_err
    assert bench.dut_events["crc"] == [0, 1, 0, 0, 0, 0]
    assert bench.dut_events["discard"] == [0, 20, 0, 0, 0, 0]
    assert [status.nch for status in statuses[2:]] == [3 * LANES] * 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_aligned_lane_narrow_windows(dut):
    """An aligned lane takes a replay of 20 and a loss of 9 into bad regions, and after a reset 9 ahead costs 11."""
    bench = Bench(dut, seed=67)
    await bench.start()
    push_numbers(bench, with_lane(range(30, 36), 1, [30, 31] + list(range(12, 16))))
    await bench.drain()
    bench.finish()
    assert regions_of(bench) == [(30, False), (31, False)] + [(number, True) for number in range(32, 36)]
    assert bench.dut_events["discard"] == [0] * LANES

    await bench.restart()
    first = len(bench.statuses)
    push_numbers(bench, with_lane(range(40, 46), 1, [40, 41] + list(range(51, 55))))
    await bench.drain()
    bench.finish()
    assert regions_of(bench)[first:] == [(40, False), (41, False)] + [(number, True) for number in range(42, 46)]

    # The same source nine ahead after a reset
    await bench.restart()
    first = len(bench.statuses)
    numbers = range(60, 74)
    push_numbers(bench, with_lane(numbers, 1, list(range(69, 74))))
    await bench.drain()
    bench.finish()
    assert regions_of(bench)[first:] == [(number, number <= 70) for number in numbers]
    assert [status.nch for status in bench.region_results()[-3:]] == [3 * LANES] * 3


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_held_header_aligns(dut):
    """A header held once or by confirmation and then taken at d = 0 aligns the lane, so a replay of 9 is taken."""
    bench = Bench(dut, seed=71)
    await bench.start()

    # One ahead after reset: 12 is held once and taken by region 12
    push_numbers(bench, with_lane(range(10, 17), 1, [11, 12, 13, 5, 6, 7]))
    await bench.drain()
    bench.finish()
    assert regions_of(bench) == [(number, number not in (12, 13)) for number in range(10, 17)]
    assert bench.dut_events["discard"] == [0] * LANES

    # Three ahead after reset: 25 is held by confirmation and taken by region 25
    await bench.restart()
    first = len(bench.statuses)
    push_numbers(bench, with_lane(range(20, 30), 1, [23, 24, 25, 26, 18, 19, 20]))
    await bench.drain()
    bench.finish()
    assert regions_of(bench)[first:] == [(number, number not in (25, 26)) for number in range(20, 30)]
    assert bench.dut_events["discard"] == [0] * LANES


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_mask_change_drops_reference(dut):
    """A mask change that leaves no aligned lane drops R, and one that keeps an aligned lane keeps R."""
    bench = Bench(dut, seed=68, mask=0b000011)
    await bench.start()
    push_numbers(bench, {0: [10, 11, 12], 1: [10, 11, 12]})
    await bench.drain()

    # Lane 2 alone and unaligned. With R kept, frame 200 would be 69 behind, and
    # the lone lane would take it as far behind into a bad region.
    await commit_mask(bench, 0b000100)
    first = len(bench.statuses)
    push_numbers(bench, {2: [200, 201, 202]})
    await bench.drain()
    bench.finish()
    assert regions_of(bench)[first:] == [(200, False), (201, False), (202, False)]
    assert bench.dut_events["discard"] == [0, 0, 1, 0, 0, 0]

    # Lanes 0 and 1 come back unaligned. With R kept, 30 would be taken 83 ahead into a bad region.
    await commit_mask(bench, 0b000011)
    first = len(bench.statuses)
    push_numbers(bench, {0: [30, 31], 1: [30, 31]})
    await bench.drain()
    bench.finish()
    assert regions_of(bench)[first:] == [(30, False), (31, False)]

    # Lane 0 stays aligned, so R stays 31 and 40 is eight ahead of E
    await commit_mask(bench, 0b000101)
    first = len(bench.statuses)
    push_numbers(bench, {0: [40, 41], 2: [40, 41]})
    await bench.drain()
    bench.finish()
    statuses = bench.region_results()[first:]
    assert regions_of(bench)[first:] == [(40, True), (41, False)]
    assert statuses[0].regnum_err and not statuses[0].crc and not statuses[0].timeout


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_mask_change_at_t0_drops_reference(dut):
    """At a T0, R takes the region number first, and a commit that leaves no aligned lane then drops it."""
    bench = Bench(dut, seed=69, mask=0b000011)
    await bench.start()
    push_numbers(bench, {0: [10, 11], 1: [10, 11]})
    await bench.drain()

    # Lane 2 alone after the T0 of region 12. With R at 12, frame 100 would be taken 87 ahead into a bad region.
    first = len(bench.statuses)
    frames = {lane: frame(bench.rng, 12, candidates(bench.rng, 3, 1)) for lane in (0, 1)}
    await commit_at_t0(bench, frames, 0b000100)
    bench.sources[2].push([(0, 1)])
    push_numbers(bench, {2: [100, 101]})
    await bench.drain()
    bench.finish()
    assert regions_of(bench)[first:] == [(12, False), (100, False), (101, False)]

    # Lane 1 enters and is aligned by frame 102 of the region whose T0 leaves it alone, so R stays 102
    await commit_mask(bench, 0b000110)
    first = len(bench.statuses)
    frames = {lane: frame(bench.rng, 102, candidates(bench.rng, 3, 1)) for lane in (1, 2)}
    await commit_at_t0(bench, frames, 0b000010)
    push_numbers(bench, {1: [150, 151]})
    await bench.drain()
    bench.finish()
    assert regions_of(bench)[first:] == [(102, False), (150, True), (151, False)]

    # Lane 1 leaves with the only clean frame, 200, which sets R. Lane 0 stays
    # aligned after its CRC error, so its own 200 is behind and 201 is E.
    await commit_mask(bench, 0b000011)
    push_numbers(bench, {0: [152], 1: [152]})
    await bench.drain()
    first = len(bench.statuses)
    before = list(bench.dut_events["discard"])
    frames = {
        0: frame(bench.rng, 153, candidates(bench.rng, 3, 1), bad_crc=True),
        1: frame(bench.rng, 200, candidates(bench.rng, 3, 1)),
    }
    await commit_at_t0(bench, frames, 0b000001)
    push_numbers(bench, {0: [200, 201]})
    await bench.drain()
    bench.finish()
    statuses = bench.region_results()[first:]
    assert [(status.regnum, status.crc, status.regnum_err) for status in statuses] == [
        (200, True, True),
        (201, False, False),
    ]
    assert count_since(bench, "discard", before) == [1, 0, 0, 0, 0, 0]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_unaligned_wrap(dut):
    """Across the wrap at 255, a lane 127 ahead is held for 127 regions and a lane 128 away is behind."""
    bench = Bench(dut, seed=70)
    await bench.start()

    # 129 bad regions, 200 to 72, and the lane takes part from 73
    numbers = range(200, 332)
    push_numbers(bench, with_lane(numbers, 1, list(range(327, 332))), charged=1, neutral=0)
    await bench.drain()
    bench.finish()
    statuses = bench.region_results()
    assert regions_of(bench) == [(number % 256, number <= 328) for number in numbers]
    assert bench.dut_events["regnum"] == [0, 129, 0, 0, 0, 0]
    assert [status.nch for status in statuses[-3:]] == [LANES] * 3

    # Frame 189 is 128 from E = 61, so the lane discards 189 to 60
    await bench.restart()
    first = len(bench.statuses)
    push_numbers(bench, with_lane(range(60, 64), 1, list(range(60 - 128, 64))), charged=1, neutral=0)
    await bench.drain()
    bench.finish()
    assert regions_of(bench)[first:] == [(60, True), (61, False), (62, False), (63, False)]
    assert bench.dut_events["discard"] == [0, 128, 0, 0, 0, 0]


# FIRST CYCLE OF A MASK THAT DROPS R


async def align_lane_one(bench, base):
    """Lanes 0 and 1 take base with R invalid, then lane 1 aligns on base + 1 while lane 0 fails its CRC."""
    push_numbers(bench, {0: [base], 1: [base]})
    bench.sources[0].push(frame(bench.rng, base + 1, candidates(bench.rng, 3, 1), bad_crc=True))
    bench.sources[1].push(frame(bench.rng, base + 1, candidates(bench.rng, 3, 1)))
    await bench.drain()
    bench.finish()
    assert regions_of(bench)[-2:] == [(base % 256, False), ((base + 1) % 256, True)]


def lane_frames(bench, numbers, bad_first=False):
    words = []
    for index, number in enumerate(numbers):
        words += frame(bench.rng, number, candidates(bench.rng, 1, 0), bad_crc=bad_first and index == 0)
    return words


async def drop_at_t0(bench, number, mask, lane_zero):
    """Fill region number with lane 0 short and failing its CRC, commit mask at its T0, and take lane 0's next header."""
    bench.sources[0].push(lane_frames(bench, [number] + list(lane_zero), bad_first=True))
    bench.sources[1].push(frame(bench.rng, number, candidates(bench.rng, 10, 2)))
    opened = len(bench.open_cycles)
    for _ in range(OPEN_LIMIT):
        if len(bench.open_cycles) > opened:
            break
        await bench.step()
    else:
        raise AssertionError(f"region {number} did not open within {OPEN_LIMIT} cycles")
    bench.request_mask(mask)
    t0 = len(bench.t0_cycles)
    for _ in range(OPEN_LIMIT):
        if len(bench.t0_cycles) > t0:
            break
        await bench.step()
    else:
        raise AssertionError(f"region {number} had no T0 within {OPEN_LIMIT} cycles")
    assert bench.mask == mask, f"mask {bench.mask:#04x} after the T0"
    await first_cycle_header(bench, lane_zero[0])


async def first_cycle_header(bench, number):
    """Check that the header of number is lane 0's next word and that the receiver takes it in the coming cycle."""
    source = bench.sources[0]
    waiting = source.current or (source.queue[0] if source.queue else None)
    assert waiting is not None and not waiting[1] and waiting[0] & 0xFF == number % 256, waiting
    await bench.step()
    taken = source.current is None and not (source.queue and source.queue[0][:2] == waiting[:2])
    assert taken, "lane 0 header not taken in the first cycle of the new mask"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_drop_at_t0_header_behind(dut):
    """A header four behind the old E, taken in the first cycle after a T0 that drops R, is judged with R invalid."""
    bench = Bench(dut, seed=72, mask=0b000011)
    await bench.start()
    await align_lane_one(bench, 10)
    first = len(bench.statuses)
    await drop_at_t0(bench, 12, 0b000001, [9, 10, 11])
    await bench.drain()
    bench.finish()

    # Against R = 12 an unaligned lane would discard 9
    assert regions_of(bench)[first:] == [(12, True), (9, False), (10, False), (11, False)]
    assert bench.dut_events["discard"] == [0] * LANES


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_drop_at_t0_header_at_expected(dut):
    """A header that reads the old E in the first cycle after a T0 that drops R is taken without aligning its lane."""
    bench = Bench(dut, seed=73, mask=0b000011)
    await bench.start()
    await align_lane_one(bench, 10)
    first = len(bench.statuses)

    # Lane 2 enters with the commit and takes E = 14 while lane 0 shows frame
    # 250, 20 behind. Unaligned, lane 0 discards it, and aligned it would take it.
    await drop_at_t0(bench, 12, 0b000101, [13, 250, 14, 15])
    bench.sources[2].push([(0, 1)] + lane_frames(bench, [13, 14, 15]))
    await bench.drain()
    bench.finish()
    assert regions_of(bench)[first:] == [(12, True), (13, False), (14, False), (15, False)]
    assert bench.dut_events["discard"] == [1, 0, 1, 0, 0, 0]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_drop_at_t0_new_numbering(dut):
    """Lanes 2 and 3 enter 20 ahead at a T0 that drops R: one bad region, then lane 0 discards up to E and realigns."""
    bench = Bench(dut, seed=74, mask=0b000011)
    await bench.start()
    await align_lane_one(bench, 10)
    first = len(bench.statuses)
    await drop_at_t0(bench, 12, 0b001101, [13] + list(range(14, 36)))
    for lane in (2, 3):
        bench.sources[lane].push([(0, 1)])
    push_numbers(bench, {2: [33, 34, 35], 3: [33, 34, 35]})
    await bench.drain()
    bench.finish()

    # 13 is outvoted, and lane 0 then finds 14 to 33 behind E = 34. The entry discards count too.
    statuses = bench.region_results()[first:]
    assert regions_of(bench)[first:] == [(12, True), (33, True), (34, False), (35, False)]
    assert statuses[1].regnum_err and not statuses[1].crc and not statuses[1].timeout
    assert bench.dut_events["discard"] == [20, 0, 1, 1, 0, 0]
    assert bench.dut_events["regnum"] == [1, 0, 0, 0, 0, 0]
    assert [status.nch for status in statuses[2:]] == [1 + 3 * 2] * 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_drop_without_region(dut):
    """With no region open, a header taken in the first cycle of a mask that drops R is judged with R invalid."""
    bench = Bench(dut, seed=75, mask=0b000011)
    await bench.start()

    # Three behind the old E is taken and gives the region number
    await align_lane_one(bench, 40)
    first = len(bench.statuses)
    bench.request_mask(0b000001)
    bench.sources[0].push(lane_frames(bench, [39, 40, 41]), earliest=bench.cycle + 1)
    await bench.step()
    assert bench.mask == 0b000001
    await first_cycle_header(bench, 39)
    await bench.drain()
    bench.finish()
    assert regions_of(bench)[first:] == [(39, False), (40, False), (41, False)]
    assert bench.dut_events["discard"] == [0] * LANES

    # The old E is taken without aligning lane 0, so its frame 43, 20 behind,
    # is discarded once lane 2, entering with the commit, takes E
    bench.mask = 0b000011
    await bench.restart()
    await align_lane_one(bench, 60)
    first = len(bench.statuses)
    bench.request_mask(0b000101)
    bench.sources[0].push(lane_frames(bench, [62, 43, 63, 64]), earliest=bench.cycle + 1)
    await bench.step()
    assert bench.mask == 0b000101
    bench.sources[2].push([(0, 1)] + lane_frames(bench, [62, 63, 64]))
    await first_cycle_header(bench, 62)
    await bench.drain()
    bench.finish()
    assert regions_of(bench)[first:] == [(62, False), (63, False), (64, False)]
    assert bench.dut_events["discard"] == [1, 0, 1, 0, 0, 0]


# FAR-BEHIND HEADERS


def push_frame(bench, lane, number, earliest=0, one_word=False):
    """Queue one frame with a single charged candidate, or a one-word frame, and return its header."""
    if one_word:
        words = [((bench.rng.getrandbits(56) << 8) | (number % 256), 1)]
    else:
        words = frame(bench.rng, number, candidates(bench.rng, 1, 0))
    bench.sources[lane].push(words, earliest)
    return words[0][0]


def word_cycles(bench, lane, word):
    """Cycle in which a word was first presented on its lane, and cycle in which the receiver accepted it."""
    for logged_lane, data, shown, accepted in bench.word_log:
        if logged_lane == lane and data == word:
            return shown, accepted
    raise AssertionError(f"word {word:#x} was never accepted on lane {lane}")


async def first_region(bench, number):
    """Fill one region on every lane of the mask while R is invalid, so no lane is aligned."""
    push_numbers(bench, {lane: [number] for lane in range(LANES) if (bench.mask >> lane) & 1}, charged=1, neutral=0)
    await bench.drain()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_far_behind_reset_common_jump(dut):
    """After reset every lane jumps 40 back: the jump is taken into one bad region, and the next region is good."""
    bench = Bench(dut, seed=81)
    await bench.start()
    push_numbers(bench, {lane: [100] for lane in range(LANES)}, charged=1, neutral=0)

    # E = 101, and 61 is far behind on every unaligned lane
    headers = {lane: push_frame(bench, lane, 61) for lane in range(LANES)}
    push_numbers(bench, {lane: [62, 63] for lane in range(LANES)}, charged=1, neutral=0)
    await bench.drain()
    bench.finish(compared=("regnum",))

    statuses = bench.region_results()
    assert regions_of(bench) == [(100, False), (61, True), (62, False), (63, False)]
    assert statuses[1].regnum_err and not statuses[1].crc and not statuses[1].timeout
    assert bench.dut_events["regnum"] == [0] * LANES
    assert bench.dut_events["discard"] == [0] * LANES

    # Every lane defers from T0 + 1, and the deferrals count from T0 + 3 on
    t0 = bench.t0_cycles[0]
    assert [word_cycles(bench, lane, headers[lane]) for lane in range(LANES)] == [(t0 + 1, t0 + 3)] * LANES
    assert bench.open_cycles[1] == t0 + 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_far_behind_mask_entry_common_jump(dut):
    """Five lanes enter beside one aligned lane and all jump 40 back: one bad region, then the new numbering."""
    bench = Bench(dut, seed=82, mask=0b000001)
    await bench.start()
    push_numbers(bench, {0: [50, 51]}, charged=1, neutral=0)
    await bench.drain()
    await commit_mask(bench, ALL_LANES)

    # Lane 0 is aligned and takes 12 at once, the entering lanes defer it
    headers = {lane: push_frame(bench, lane, 12) for lane in range(LANES)}
    push_numbers(bench, {lane: [13, 14] for lane in range(LANES)}, charged=1, neutral=0)
    await bench.drain()
    bench.finish()

    assert regions_of(bench) == [(50, False), (51, False), (12, True), (13, False), (14, False)]
    assert bench.dut_events["discard"] == [0, 1, 1, 1, 1, 1]
    cycles = {lane: word_cycles(bench, lane, headers[lane]) for lane in range(LANES)}
    shown, taken = cycles[0]
    assert taken == shown
    accounted = max([taken] + [cycles[lane][0] for lane in range(1, LANES)])
    assert [cycles[lane][1] for lane in range(1, LANES)] == [accounted + 2] * (LANES - 1)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_far_behind_lone_lane_discarded(dut):
    """A lane alone 40 behind is discarded two cycles after the other lanes take E, and no region is bad."""
    bench = Bench(dut, seed=83)
    await bench.start()
    await first_region(bench, 100)

    far = push_frame(bench, 3, 61)
    expected = {lane: push_frame(bench, lane, 101) for lane in range(LANES)}
    push_numbers(bench, {lane: [102] for lane in range(LANES)}, charged=1, neutral=0)
    await bench.drain()
    bench.finish(compared=("discard",), raised=("discard",))

    assert regions_of(bench) == [(100, False), (101, False), (102, False)]
    assert bench.dut_events["discard"] == [0, 0, 0, 1, 0, 0]
    taken = {word_cycles(bench, lane, expected[lane])[1] for lane in range(LANES) if lane != 3}
    assert len(taken) == 1
    assert word_cycles(bench, 3, far)[1] == taken.pop() + 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_far_behind_waits_for_take_at_expected(dut):
    """A far-behind header waits for the first take at E, however long, and is discarded two cycles after it."""
    bench = Bench(dut, seed=84, mask=0b000111)
    await bench.start()
    await first_region(bench, 100)

    far = push_frame(bench, 0, 61)
    push_frame(bench, 0, 101)
    await bench.run(2)
    first = push_frame(bench, 1, 101, earliest=bench.cycle + 10)
    push_frame(bench, 2, 101, earliest=bench.cycle + 20)
    await bench.drain()
    bench.finish()

    assert regions_of(bench) == [(100, False), (101, False)]
    assert bench.dut_events["discard"] == [1, 0, 0, 0, 0, 0]
    shown, discarded = word_cycles(bench, 0, far)
    taken = word_cycles(bench, 1, first)[1]
    assert taken >= shown + 10
    assert discarded == taken + 2
    assert bench.open_cycles[1] == shown


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_far_behind_waits_for_last_lane(dut):
    """Far-behind headers shown apart are all taken two cycles after the last lane is accounted for, here by a take."""
    bench = Bench(dut, seed=85, mask=0b000111)
    await bench.start()
    await first_region(bench, 100)

    # Lanes 0 and 1 defer 61, and lane 2 takes 106 five ahead of E
    start = bench.cycle + 1
    headers = {lane: push_frame(bench, lane, 61, earliest=start + 5 * lane) for lane in (0, 1)}
    ahead = push_frame(bench, 2, 106, earliest=start + 12)
    push_numbers(bench, {lane: [62, 63] for lane in range(3)}, charged=1, neutral=0)
    await bench.drain()
    bench.finish(compared=("regnum",), raised=("regnum",))

    # Lane 2 took its frame 106 at d = 5 and records a = 5, which its header 62 at d = 0 clears
    assert regions_of(bench) == [(100, False), (61, True), (62, False), (63, False)]
    assert bench.dut_events["regnum"] == [0, 0, 1, 0, 0, 0]
    assert bench.dut_events["discard"] == [0] * LANES
    cycles = [word_cycles(bench, lane, headers[lane]) for lane in (0, 1)]
    assert [shown for shown, _ in cycles] == [start, start + 5]
    shown, taken = word_cycles(bench, 2, ahead)
    assert taken == shown == start + 12
    assert [accepted for _, accepted in cycles] == [taken + 2] * 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_far_behind_discard_wins(dut):
    """When the last lane is accounted for by a take at E, far-behind headers two cycles later are discarded."""
    bench = Bench(dut, seed=86, mask=0b000111)
    await bench.start()
    await first_region(bench, 100)

    start = bench.cycle + 1
    headers = {lane: push_frame(bench, lane, 61, earliest=start) for lane in (0, 1)}
    push_numbers(bench, {lane: [101, 102] for lane in (0, 1)}, charged=1, neutral=0)
    last = push_frame(bench, 2, 101, earliest=start + 9)
    push_frame(bench, 2, 102)
    await bench.drain()
    bench.finish()

    assert regions_of(bench) == [(100, False), (101, False), (102, False)]
    assert bench.dut_events["discard"] == [1, 1, 0, 0, 0, 0]
    shown, taken = word_cycles(bench, 2, last)
    assert taken == shown == start + 9
    assert [word_cycles(bench, lane, headers[lane]) for lane in (0, 1)] == [(start, taken + 2)] * 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_far_behind_watchdog_silent_lane(dut):
    """A deferral opens the region, lane 1 is silent through two watchdog closes, and the header waits after each."""
    bench = Bench(dut, seed=87, mask=0b000011, wd_limit=60)
    await bench.start()
    await first_region(bench, 100)

    far = push_frame(bench, 0, 61)
    push_frame(bench, 0, 103)
    push_frame(bench, 0, 104)
    for _ in range(OPEN_LIMIT):
        if len(bench.t0_cycles) == 3:
            break
        await bench.step()
    else:
        raise AssertionError(f"no second watchdog close within {OPEN_LIMIT} cycles")

    # Two closes give lane 1 m = 2, so 93 at d = -10 is behind and not far behind
    late = push_frame(bench, 1, 93)
    expected = push_frame(bench, 1, 103)
    push_frame(bench, 1, 104)
    await bench.drain()
    bench.finish(compared=("watchdog", "discard"), raised=("watchdog", "discard"))

    statuses = bench.region_results()
    assert regions_of(bench) == [(100, False), (101, True), (102, True), (103, False), (104, False)]
    assert [status.timeout for status in statuses] == [False, True, True, False, False]
    assert bench.dut_events["discard"] == [1, 1, 0, 0, 0, 0]

    shown = word_cycles(bench, 0, far)[0]
    t0 = bench.t0_cycles
    assert bench.open_cycles[1:4] == [shown, t0[1] + 1, t0[2] + 1]
    assert [t0[index + 1] - bench.open_cycles[index + 1] + 1 for index in (0, 1)] == [60, 60]
    shown, discarded = word_cycles(bench, 1, late)
    assert discarded == shown
    assert word_cycles(bench, 0, far)[1] == word_cycles(bench, 1, expected)[1] + 2


async def close_with_far_header(bench):
    """Fill region 100, defer 61 on lane 0 while lane 2 stays silent, and return the closing cycle of region 101."""
    await first_region(bench, 100)
    opened = len(bench.open_cycles)
    far = push_frame(bench, 0, 61)
    for _ in range(OPEN_LIMIT):
        if len(bench.open_cycles) > opened:
            break
        await bench.step()
    else:
        raise AssertionError(f"the deferral opened no region within {OPEN_LIMIT} cycles")
    return far, bench.open_cycles[-1] + bench.wd_limit - 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_far_behind_previous_region(dut):
    """A take at E or the last lane accounted for in the closing cycle of a region counts nothing for the next one."""
    bench = Bench(dut, seed=88, mask=0b000111, wd_limit=60)
    await bench.start()

    # Lane 1 takes 101 at E in the closing cycle and discards that frame
    far, closing = await close_with_far_header(bench)
    push_frame(bench, 0, 102)
    push_frame(bench, 1, 101, earliest=closing)
    expected = push_frame(bench, 1, 102, earliest=closing + 10)
    push_frame(bench, 2, 102, earliest=closing + 10)
    await bench.drain()
    bench.finish()

    assert bench.t0_cycles[1] == closing
    assert regions_of(bench) == [(100, False), (101, True), (102, False)]
    assert bench.region_results()[1].timeout
    assert bench.dut_events["discard"] == [1, 1, 0, 0, 0, 0]
    taken = word_cycles(bench, 1, expected)[1]
    assert taken >= closing + 10
    assert word_cycles(bench, 0, far)[1] == taken + 2

    # Lane 2 defers 61 in the closing cycle, so every lane is accounted for from there
    await bench.restart()
    first = len(bench.statuses)
    far, closing = await close_with_far_header(bench)
    headers = {0: far, 1: push_frame(bench, 1, 61), 2: push_frame(bench, 2, 61, earliest=closing)}
    push_numbers(bench, {lane: [62] for lane in range(3)}, charged=1, neutral=0)
    await bench.drain()
    bench.finish()

    assert bench.t0_cycles[-3] == closing
    assert regions_of(bench)[first:] == [(100, False), (101, True), (61, True), (62, False)]
    assert word_cycles(bench, 2, headers[2])[0] == closing
    assert [word_cycles(bench, lane, headers[lane])[1] for lane in range(3)] == [closing + 3] * 3


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_far_behind_one_word_frame(dut):
    """A one-word far-behind frame is discarded after a take at E, and in a common jump it is taken as a CRC error."""
    bench = Bench(dut, seed=89, mask=0b000111)
    await bench.start()
    await first_region(bench, 100)

    start = bench.cycle + 1
    lone = push_frame(bench, 0, 61, earliest=start, one_word=True)
    push_frame(bench, 0, 101)
    expected = {lane: push_frame(bench, lane, 101, earliest=start + 6) for lane in (1, 2)}
    await bench.drain()
    bench.finish()

    assert regions_of(bench) == [(100, False), (101, False)]
    assert bench.dut_events["discard"] == [1, 0, 0, 0, 0, 0]
    assert bench.dut_events["crc"] == [0] * LANES
    taken = word_cycles(bench, 1, expected[1])[1]
    assert word_cycles(bench, 0, lone) == (start, taken + 2)

    # Lane 2 shows its one-word frame last, 40 cycles after the T0, so the
    # 36-cycle rule does not hold it back
    await bench.restart()
    first = len(bench.statuses)
    await first_region(bench, 100)
    start = bench.t0_cycles[-1] + 40
    headers = {lane: push_frame(bench, lane, 61, earliest=start) for lane in (0, 1)}
    headers[2] = push_frame(bench, 2, 61, earliest=start + 4, one_word=True)
    push_numbers(bench, {lane: [62] for lane in range(3)}, charged=1, neutral=0)
    await bench.drain()
    bench.finish(compared=("crc",), raised=("crc",))

    statuses = bench.region_results()[first:]
    assert regions_of(bench)[first:] == [(100, False), (61, True), (62, False)]
    assert statuses[1].crc and statuses[1].regnum_err
    assert bench.dut_events["crc"] == [0, 0, 1, 0, 0, 0]
    assert bench.dut_events["regnum"] == [0] * LANES
    assert [word_cycles(bench, lane, headers[lane])[1] for lane in range(3)] == [start + 6] * 3


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_far_behind_mask_drops_silent_lane(dut):
    """Lanes 0 and 1 defer a common jump until a commit at a watchdog close drops silent lane 2, and R with it."""
    bench = Bench(dut, seed=90, mask=0b000111, wd_limit=60)
    await bench.start()
    await first_region(bench, 100)

    headers = {lane: push_frame(bench, lane, 61) for lane in (0, 1)}
    push_numbers(bench, {lane: [62] for lane in (0, 1)}, charged=1, neutral=0)
    await bench.run(2)
    bench.request_mask(0b000011)
    await bench.drain()
    bench.finish()

    # No lane of the new mask is aligned, so 61 is taken with R invalid and its region is good
    statuses = bench.region_results()
    assert regions_of(bench) == [(100, False), (101, True), (61, False), (62, False)]
    assert statuses[1].timeout
    assert bench.mask == 0b000011
    close = bench.t0_cycles[1]
    assert [word_cycles(bench, lane, headers[lane])[1] for lane in (0, 1)] == [close + 1] * 2
    assert bench.dut_events["discard"] == [0] * LANES


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_far_behind_wrap(dut):
    """Across the wrap d = -8 is behind and d = -9 far behind, and a common jump from 5 back to 250 is taken."""
    bench = Bench(dut, seed=91, mask=0b000111)
    await bench.start()
    await first_region(bench, 2)

    # E = 3: 251 is discarded at once and opens nothing, 250 defers and opens the region
    start = bench.cycle + 1
    edge = push_frame(bench, 0, 251, earliest=start)
    far = push_frame(bench, 0, 250)
    push_numbers(bench, {0: [3, 4]}, charged=1, neutral=0)
    expected = push_frame(bench, 1, 3, earliest=start + 12)
    push_frame(bench, 2, 3, earliest=start + 12)
    push_numbers(bench, {lane: [4] for lane in (1, 2)}, charged=1, neutral=0)
    await bench.drain()
    bench.finish()

    assert regions_of(bench) == [(2, False), (3, False), (4, False)]
    assert bench.dut_events["discard"] == [2, 0, 0, 0, 0, 0]
    assert word_cycles(bench, 0, edge) == (start, start)
    shown, discarded = word_cycles(bench, 0, far)
    assert bench.open_cycles[1] == shown
    assert discarded == word_cycles(bench, 1, expected)[1] + 2

    await bench.restart()
    first = len(bench.statuses)
    push_numbers(bench, {lane: [4] for lane in range(3)}, charged=1, neutral=0)
    headers = {lane: push_frame(bench, lane, 250) for lane in range(3)}
    push_numbers(bench, {lane: [251, 252] for lane in range(3)}, charged=1, neutral=0)
    await bench.drain()
    bench.finish()

    assert regions_of(bench)[first:] == [(4, False), (250, True), (251, False), (252, False)]
    t0 = bench.t0_cycles[-4]
    assert [word_cycles(bench, lane, headers[lane]) for lane in range(3)] == [(t0 + 1, t0 + 3)] * 3


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_far_behind_one_word_interval(dut):
    """One-word far-behind frames decided early wait for the 36-cycle rule and are taken at T0 + 36, with no number."""
    bench = Bench(dut, seed=92, mask=0b000011)
    await bench.start()
    push_numbers(bench, {lane: [100] for lane in (0, 1)}, charged=1, neutral=0)
    for _ in range(OPEN_LIMIT):
        if bench.t0_cycles:
            break
        await bench.step()
    else:
        raise AssertionError(f"region 100 had no T0 within {OPEN_LIMIT} cycles")

    # Decided from T0 + 5, the frames stay accounted for while the rule holds them
    t0 = bench.t0_cycles[0]
    headers = {lane: push_frame(bench, lane, 61, earliest=t0 + 3, one_word=True) for lane in (0, 1)}
    push_numbers(bench, {lane: [62, 63] for lane in (0, 1)}, charged=1, neutral=0)
    await bench.drain()
    bench.finish(compared=("crc",), raised=("crc",))

    # No frame of region 101 passed its CRC, so it takes E and the jump costs one more region
    statuses = bench.region_results()
    assert regions_of(bench) == [(100, False), (101, True), (62, True), (63, False)]
    assert statuses[1].crc and not statuses[1].regnum_err
    assert statuses[2].regnum_err and not statuses[2].crc
    assert bench.dut_events["crc"] == [1, 1, 0, 0, 0, 0]
    assert [word_cycles(bench, lane, headers[lane]) for lane in (0, 1)] == [(t0 + 3, t0 + INTERVAL)] * 2
    assert bench.open_cycles[1] == t0 + 3
    assert bench.t0_cycles[1] == t0 + INTERVAL
