import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from vertex_ref import BIN_MAX, BINS, LANES, Histogram, vertex_z0, z0_bin

VTX_LAT = 16        # vertex valid after the readout strobe
REGION_GAP = 36     # smallest spacing of two regions
STROBE_AFTER_H = 1
TIMEOUT_US = 100


class Region:
    def __init__(self, tag, cycles):
        self.tag = tag
        self.cycles = cycles  # one list of (lane, bin, pt) per write cycle
        self.reference = Histogram()
        for writes in cycles:
            for lane, bin_index, pt in writes:
                self.reference.add(lane, bin_index, pt)


class VertexBench:
    def __init__(self, dut):
        self.dut = dut
        self.writes = {}
        self.strobes = {}
        self.expected = {}
        self.last_cycle = 0

    def place(self, region, handover):
        """Writes end one cycle before the handover, the readout strobe follows it."""
        first = handover - len(region.cycles)
        assert first >= 2
        for offset, writes in enumerate(region.cycles):
            cycle = first + offset
            assert cycle not in self.writes
            self.writes[cycle] = (region.tag & 1, writes)
        strobe = handover + STROBE_AFTER_H
        self.strobes[strobe] = region.tag
        self.expected[strobe + VTX_LAT] = (region.tag, region.reference.vertex())
        self.last_cycle = max(self.last_cycle, strobe + VTX_LAT + 4)

    async def run(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.vx_test_en.value = 0
        self.drive_idle()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

        seen = {}
        for cycle in range(self.last_cycle):
            await FallingEdge(dut.clk)
            if dut.vx_valid.value:
                seen[cycle] = (int(dut.vx_tag.value), int(dut.vx_bin.value))
            self.drive(cycle)

        for cycle, (tag, vertex_bin) in self.expected.items():
            assert cycle in seen, f"no vertex for tag {tag} at cycle {cycle}"
            got_tag, got_bin = seen[cycle]
            assert got_tag == tag, f"cycle {cycle}: tag {got_tag}, expected {tag}"
            assert got_bin == vertex_bin, (
                f"tag {tag}: bin {got_bin}, expected {vertex_bin}")
        extra = sorted(set(seen) - set(self.expected))
        assert not extra, f"unexpected vertex outputs at cycles {extra}"

    def drive_idle(self):
        dut = self.dut
        dut.rx_hist_we.value = 0
        dut.rx_hist_bin.value = 0
        dut.rx_hist_inc.value = 0
        dut.rx_hist_set.value = 0
        dut.sq_vtx_v.value = 0
        dut.sq_vtx_tag.value = 0

    def drive(self, cycle):
        dut = self.dut
        self.drive_idle()
        if cycle in self.writes:
            hist_set, writes = self.writes[cycle]
            enable = 0
            bins = 0
            incs = 0
            for lane, bin_index, pt in writes:
                enable |= 1 << lane
                bins |= bin_index << (8 * lane)
                incs |= min(pt, BIN_MAX) << (12 * lane)
            dut.rx_hist_we.value = enable
            dut.rx_hist_bin.value = bins
            dut.rx_hist_inc.value = incs
            dut.rx_hist_set.value = hist_set
        if cycle in self.strobes:
            dut.sq_vtx_v.value = 1
            dut.sq_vtx_tag.value = self.strobes[cycle]


def random_region(rng, tag, length, lanes_busy=0.7):
    cycles = []
    for _ in range(length):
        writes = []
        for lane in range(LANES):
            if rng.random() < lanes_busy:
                z0 = rng.randint(-512, 511)
                writes.append((lane, z0_bin(z0), rng.randint(0, 5000)))
        cycles.append(writes)
    return Region(tag, cycles)


async def run_regions(dut, regions, first_handover=10, gap=REGION_GAP):
    bench = VertexBench(dut)
    handover = first_handover
    for region in regions:
        handover = max(handover, len(region.cycles) + 2)
        bench.place(region, handover)
        handover += gap
    await bench.run()
    return bench


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def tie_across_banks(dut):
    """Equal windows in two banks resolve to the lower bin."""
    regions = [
        Region(0, [[(0, 50, 100), (3, 150, 100)]]),
        Region(1, [[(5, 200, 700)], [(1, 20, 300), (2, 22, 400)]]),
        Region(2, [[(4, 100, 10), (2, 96, 10)], [(1, 31, 8), (5, 33, 2)]]),
    ]
    assert [region.reference.vertex() for region in regions] == [49, 21, 32]
    await run_regions(dut, regions)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def bin_edge(dut):
    """A z0 on a bin edge counts in the upper bin."""
    k = 131
    edge = 4 * k - 512
    assert z0_bin(edge) == k and z0_bin(edge - 1) == k - 1
    region = Region(2, [
        [(0, z0_bin(edge), 900), (1, z0_bin(edge - 1), 100)],
        [(2, z0_bin(edge + 8), 800)],
    ])
    vertex_bin = region.reference.vertex()
    assert vertex_bin == k + 1
    assert vertex_z0(vertex_bin) == edge + 6
    await run_regions(dut, [region])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def tie_on_bin_edge(dut):
    """Tied peaks built from tracks on bin edges, and a tie across a readout beat."""
    low = 4 * 100 - 512
    high = 4 * 200 - 512
    assert z0_bin(low) == 100 and z0_bin(high) == 200
    # each peak is two tracks on consecutive bin edges, so the two peaks tie
    on_edges = Region(0, [
        [(0, z0_bin(low), 300), (1, z0_bin(low + 4), 300)],
        [(2, z0_bin(high), 300), (3, z0_bin(high + 4), 300)],
    ])
    assert on_edges.reference.vertex() == 100
    # bins 31 and 32 sit in different beats, so their windows meet only
    # through the extra bin of the beat below and the bin carried from it
    across_beats = Region(1, [[(4, 31, 700), (5, 32, 700)]])
    assert across_beats.reference.vertex() == 31
    # the same tie one beat higher, with the upper peak on lane 0
    next_beats = Region(2, [[(0, 64, 900), (1, 63, 900), (2, 200, 1799)]])
    assert next_beats.reference.vertex() == 63
    one_more = Region(3, [[(0, 64, 900), (1, 63, 900), (2, 200, 1801)]])
    assert one_more.reference.vertex() == 199
    await run_regions(dut, [on_edges, across_beats, next_beats, one_more])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def stale_bins_after_clear(dut):
    """A sparse region reads nothing left in its set by an earlier region."""
    dense = Region(0, [
        [(lane, 48, 4095) for lane in range(LANES)],
        [(0, 50, 4000), (3, 200, 4095), (5, 255, 4095)],
        [(0, 51, 3000), (2, 121, 100)],
        [(lane, 0, 2000) for lane in range(LANES)],
    ])
    assert dense.reference.vertex() == 49
    other_set = Region(1, [[(1, 10, 5)]])
    # lane 0 writes bin 50 again and leaves bin 51 of the same group, and
    # lane 2 writes bin 120, which the dense region zeroed when it wrote bin 121
    sparse = Region(2, [[(0, 50, 10)], [(2, 120, 20)]])
    assert sparse.reference.vertex() == 119
    empty_again = Region(4, [[]])
    assert empty_again.reference.vertex() == 0
    await run_regions(dut, [dense, other_set, sparse, Region(3, [[]]), empty_again])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def saturation(dut):
    """A bin stops at 4095 and ties with a full bin elsewhere."""
    regions = [
        Region(3, [[(0, 10, 4095)], [(0, 10, 4095)], [(1, 200, 4095)]]),
        Region(4, [[(0, 10, 4095)], [(0, 10, 4095)], [(0, 10, 4095)],
                   [(1, 200, 4095), (2, 201, 1)]]),
        Region(5, [[(2, 60, 4000)], [(2, 60, 200)], [(3, 100, 4094)]]),
    ]
    assert regions[0].reference.banks[0][10] == BIN_MAX
    assert [region.reference.vertex() for region in regions] == [9, 200, 59]
    await run_regions(dut, regions)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def back_to_back_one_bin(dut):
    """Consecutive updates to one bin, and one bin on all six banks at once."""
    cycles = [[(lane, 77, 1000 + lane) for lane in range(LANES)]]
    cycles += [[(3, 90, 700)] for _ in range(5)]
    cycles += [[(lane, 90, 5) for lane in range(LANES)]]
    region = Region(4, cycles)
    assert region.reference.banks[3][90] == 3505
    await run_regions(dut, [region])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def edge_bins(dut):
    """The window treats the bins below 0 and above 255 as empty."""
    regions = [
        Region(0, [[(0, 0, 50), (1, 1, 50)]]),
        Region(1, [[(0, 255, 60), (5, 254, 45), (2, 0, 104)]]),
        Region(2, [[(4, 255, 3000), (3, 253, 2999)]]),
        Region(3, [[(4, 0, 3000), (3, 2, 2999)]]),
    ]
    assert [region.reference.vertex() for region in regions] == [0, 254, 254, 1]
    await run_regions(dut, regions)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def empty_region(dut):
    """An empty histogram gives bin 0."""
    await run_regions(dut, [Region(5, [[]])])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def sets_alternate(dut):
    """Full regions at the smallest spacing, each set cleared after its readout."""
    rng = random.Random(2)
    regions = [random_region(rng, tag % 8, 35) for tag in range(10)]
    await run_regions(dut, regions)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_regions(dut):
    """Random lengths, spacings and peaks, including saturating bins."""
    rng = random.Random(7)
    regions = []
    for tag in range(24):
        region = random_region(rng, tag % 8, rng.randint(1, 34), rng.random())
        if rng.random() < 0.3:
            peak = rng.randrange(BINS)
            region.cycles += [[(lane, peak, 4095) for lane in range(LANES)]] * 2
            region = Region(region.tag, region.cycles)
        regions.append(region)
    bench = VertexBench(dut)
    handover = 40
    for region in regions:
        bench.place(region, handover)
        handover += REGION_GAP + rng.choice([0, 0, 1, 5, 20])
    await bench.run()
