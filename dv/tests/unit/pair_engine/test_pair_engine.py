import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from pair_ref import COARSE, Operand, pair, pt2_code

FRONT = 5
LATENCY = 10
SEED = 0x5EED01
TIMEOUT_US = 500


def signed12(value):
    return value & 0xFFF


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    drive_row(dut, Operand(False, 0, 0, 0))
    drive_col(dut, Operand(False, 0, 0, 0))
    dut.pe_cone2_s5.value = 0
    dut.pe_floor2_s5.value = 0
    dut.pe_pt2_s5.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def drive_row(dut, op):
    dut.pe_row_v.value = int(op.valid)
    dut.pe_row_eta.value = signed12(op.eta)
    dut.pe_row_phi.value = signed12(op.phi)
    dut.pe_row_ebin.value = op.ebin
    dut.pe_row_pbin.value = op.pbin
    dut.pe_row_idx.value = op.idx


def drive_col(dut, op):
    dut.pe_col_v.value = int(op.valid)
    dut.pe_col_eta.value = signed12(op.eta)
    dut.pe_col_phi.value = signed12(op.phi)
    dut.pe_col_ebin.value = op.ebin
    dut.pe_col_pbin.value = op.pbin
    dut.pe_col_idx.value = op.idx


async def run_pairs(dut, pairs):
    """Issue one pair per cycle and compare every result with the reference."""
    await reset(dut)
    expected = [pair(*p) for p in pairs]
    total = len(pairs) + LATENCY + 1
    errors = 0
    for cycle in range(total):
        await FallingEdge(dut.clk)
        if cycle < len(pairs):
            row, col, _, _ = pairs[cycle]
            drive_row(dut, row)
            drive_col(dut, col)
        else:
            drive_row(dut, Operand(False, 0, 0, 0))
            drive_col(dut, Operand(False, 0, 0, 0))
        late = cycle - FRONT
        if 0 <= late < len(pairs):
            _, col, cone2, floor2 = pairs[late]
            dut.pe_cone2_s5.value = cone2
            dut.pe_floor2_s5.value = floor2
            dut.pe_pt2_s5.value = pt2_code(col.pt)
        done = cycle - LATENCY
        if 0 <= done < len(pairs):
            term = int(dut.pe_term_s10.value)
            incone = bool(int(dut.pe_incone_s10.value))
            if (term, incone) != expected[done]:
                errors += 1
                if errors <= 10:
                    dut._log.error(
                        "pair %d %s: got term %d incone %d, expected %s",
                        done,
                        pairs[done],
                        term,
                        incone,
                        expected[done],
                    )
    assert errors == 0, f"{errors} of {len(pairs)} pairs differ"
    return expected


def near_col(rng, row, spread, idx):
    eta = max(-2048, min(2047, row.eta + rng.randint(-spread, spread)))
    phi = row.phi + rng.randint(-spread, spread)
    if phi > 719:
        phi -= 1440
    if phi < -720:
        phi += 1440
    return Operand(True, eta, phi, idx, rng.randint(0, 65535))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_pairs(dut):
    rng = random.Random(SEED)
    pairs = []
    for _ in range(4000):
        row = Operand(rng.random() > 0.05, rng.randint(-1200, 1200), rng.randint(-720, 719), rng.randint(0, 143))
        col = near_col(rng, row, rng.choice([20, 130, 400]), rng.randint(0, 143))
        col.valid = rng.random() > 0.05
        cone2 = rng.choice([rng.randint(0, 14400), 14400, 8281, rng.randint(0, 32767)])
        floor2 = rng.choice([0, 1, 4, rng.randint(0, 400), rng.randint(0, 32767)])
        pairs.append((row, col, cone2, floor2))
    expected = await run_pairs(dut, pairs)
    assert sum(1 for _, incone in expected if incone) > 500


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def phi_seam(dut):
    pairs = []
    for phi_row, phi_col in [(715, -715), (-720, 719), (719, -720), (700, -600), (-700, 600), (600, -700)]:
        row = Operand(True, 10, phi_row, 100)
        col = Operand(True, -5, phi_col, 3, 400)
        pairs.append((row, col, 14400, 4))
    expected = await run_pairs(dut, pairs)
    assert expected[0][1] and expected[1][1] and expected[2][1]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def floor_and_cone_edge(dut):
    pairs = []
    # Inside the floor, dr2 of 2 raised to 50
    pairs.append((Operand(True, 0, 0, 100), Operand(True, 1, 1, 5, 200), 8281, 50))
    # Exactly on the cone radius is outside, one unit less is inside
    pairs.append((Operand(True, 0, 0, 100), Operand(True, 3, 4, 5, 200), 25, 1))
    pairs.append((Operand(True, 0, 0, 100), Operand(True, 3, 4, 5, 200), 26, 1))
    pairs.append((Operand(True, 0, 0, 100), Operand(True, 0, 91, 5, 200), 8281, 4))
    pairs.append((Operand(True, 0, 0, 100), Operand(True, 0, 90, 5, 200), 8281, 4))
    # Floor of zero behaves as one
    pairs.append((Operand(True, 7, 7, 100), Operand(True, 7, 7, 5, 300), 8281, 0))
    expected = await run_pairs(dut, pairs)
    assert [e[1] for e in expected] == [True, False, True, False, True, True]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def self_and_invalid(dut):
    pairs = [
        (Operand(True, 0, 0, 7), Operand(True, 0, 0, 7, 500), 8281, 4),
        (Operand(False, 0, 0, 7), Operand(True, 0, 1, 8, 500), 8281, 4),
        (Operand(True, 0, 0, 7), Operand(False, 0, 1, 8, 500), 8281, 4),
        (Operand(True, 0, 0, 7), Operand(True, 0, 1, 8, 500), 8281, 4),
    ]
    expected = await run_pairs(dut, pairs)
    assert [e[1] for e in expected] == [False, False, False, True]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def bin_edges_at_largest_cone(dut):
    rng = random.Random(SEED + 1)
    pairs = []
    for k in range(1, 34):
        edge = COARSE * k - 2048
        for offset in (-119, -60, -1, 0, 1, 60, 119, 120, 121):
            row = Operand(True, edge, rng.randint(-720, 719), 120)
            col = Operand(True, max(-2048, min(2047, edge + offset)), row.phi, 7, rng.randint(1, 5000))
            pairs.append((row, col, 14400, 4))
    for k in range(12):
        edge = COARSE * k - 720
        for offset in (-119, -1, 0, 1, 119, 121):
            row = Operand(True, 0, edge, 120)
            phi = edge + offset
            if phi > 719:
                phi -= 1440
            if phi < -720:
                phi += 1440
            col = Operand(True, 0, phi, 7, 3000)
            pairs.append((row, col, 14400, 4))
    expected = await run_pairs(dut, pairs)
    for (row, col, _, _), (_, incone) in zip(pairs, expected):
        dphi = (row.phi - col.phi + 720) % 1440 - 720
        if (row.eta - col.eta) ** 2 + dphi**2 < 14400:
            assert incone, "bin test rejected a pair inside the largest cone"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def pt_extremes(dut):
    pairs = [
        (Operand(True, 0, 0, 100), Operand(True, 2, 2, 5, 0), 8281, 4),
        (Operand(True, 0, 0, 100), Operand(True, 0, 0, 5, 65535), 8281, 0),
        (Operand(True, 0, 0, 100), Operand(True, 0, 0, 5, 65535), 8281, 1),
        (Operand(True, 0, 0, 100), Operand(True, 0, 0, 5, 255), 8281, 1),
        (Operand(True, 0, 0, 100), Operand(True, 0, 0, 5, 256), 8281, 1),
        (Operand(True, 0, 0, 100), Operand(True, 90, 5, 5, 1), 14400, 1),
    ]
    expected = await run_pairs(dut, pairs)
    assert expected[0] == (0, True)
    assert expected[1] == ((1 << 40) - 1, True)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reciprocal_table_sweep(dut):
    # A floor of 1024 + f puts every table entry under a pair that sits at distance zero
    pairs = []
    for frac in range(1024):
        row = Operand(True, 0, 0, 100)
        col = Operand(True, 0, 0, 5, 300)
        pairs.append((row, col, 32767, 1024 + frac))
    expected = await run_pairs(dut, pairs)
    assert len({term for term, _ in expected}) == 1024
