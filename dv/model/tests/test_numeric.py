import math
import random
import zlib

import pytest

from avp_model import numeric as N
from avp_model.crc import crc32_words


def test_crc_matches_zlib():
    rng = random.Random(3)
    for length in range(0, 40, 3):
        words = [rng.getrandbits(64) for _ in range(length)]
        data = b"".join(word.to_bytes(8, "little") for word in words)
        assert crc32_words(words) == zlib.crc32(data)


def test_pt2_code_edges():
    assert N.pt2_code(255) == (0, 65025)
    assert N.pt2_code(256) == (1, 32768)
    shift, mant = N.pt2_code(65535)
    assert shift == 16 and mant == (65535 * 65535) >> 16
    assert N.pt2_code(0) == (0, 0)


def test_recip_table():
    assert N.RECIP[0] == 65535
    assert N.RECIP[1023] == round(2 ** 26 / 2047)
    assert all(a >= b for a, b in zip(N.RECIP, N.RECIP[1:]))


@pytest.mark.parametrize("pt", [1, 7, 255, 256, 1000, 40000])
@pytest.mark.parametrize("dr2f", [1, 2, 3, 4, 1023, 1024, 1025, 8281, 14399])
def test_pair_term_tracks_ratio(pt, dr2f):
    exact = pt * pt / dr2f * 2 ** 20
    term = N.pair_term(pt, dr2f)
    if exact >= N.SUM_MAX:
        assert term == N.SUM_MAX
    else:
        assert abs(term - exact) <= exact * 2 ** -9 + 1


def test_pair_term_saturates():
    assert N.pair_term(65535, 1) == N.SUM_MAX


def test_frac_below_ten_bits_zero_filled():
    assert N.frac10(0b101) == 0b0100000000
    assert N.frac10(1) == 0
    assert N.frac10((1 << 20) | (0x3FF << 10) | 0x3FF) == 0x3FF


def test_alpha_zero_sum_and_accuracy():
    assert N.alpha_of_sum(0) == -32768
    for total in [1, 3, 1 << 20, 123456789, N.SUM_MAX]:
        exact = math.log(total * 2 ** -20) + N.LN_C
        assert abs(N.alpha_of_sum(total) / 1024 - exact) < 2.5 / 1024


def test_cdf_index_edges():
    assert N.cdf_index(False, 0) == 0
    assert N.cdf_index(False, (1 << 26) - 1) == 31
    assert N.cdf_index(False, 1 << 26) == (1 << 5)
    assert N.cdf_index(False, (1 << 41) - 1) == (15 << 5) | 31
    assert N.cdf_index(False, 1 << 41) == (15 << 5) | 31
    assert N.cdf_index(False, 1 << 47) == (15 << 5) | 31
    assert N.cdf_index(True, 1 << 30) == 512 | (5 << 5)
    assert N.cdf_index(False, (1 << 30) | (1 << 29)) == (5 << 5) | 16


def test_chi_square_signs_and_zero_ivar():
    assert N.chi_square(100, 200, 0xFFFF) == (True, 100 * 100 * 0xFFFF)
    assert N.chi_square(300, 200, 0) == (False, 0)
    negative, chi = N.chi_square(-32768, 32767, 0xFFFF)
    assert negative and chi < (1 << 48)


def test_standard_table_shape():
    table = N.standard_cdf_table()
    assert table[512:] == [0] * 512
    assert table[(15 << 5) | 31] == 256
    assert all(a <= b for a, b in zip(table[:512], table[1:512]))
    for code in range(512):
        low, high = N.code_interval(code)
        assert abs(table[code] / 256 - N.one_dof_cdf(0.5 * (low + high))) <= 0.5 / 256


def test_code_intervals_tile():
    previous_high = 0.0
    for code in range(511):
        low, high = N.code_interval(code)
        assert low == pytest.approx(previous_high)
        previous_high = high


def test_bins_and_seam():
    assert N.phi_bin(-720) == 0 and N.phi_bin(719) == 11
    assert N.eta_bin(-2048) == 0 and N.eta_bin(2047) == 34
    assert N.bins_adjacent(0, 715, 0, -716)
    assert not N.bins_adjacent(0, 0, 0, 300)
    assert not N.bins_adjacent(0, 0, 250, 0)
    assert N.wrap_dphi(1431) == -9 and N.wrap_dphi(-1431) == 9
    assert N.delta_r2(0, 715, 0, -716) == 81
    assert N.delta_r2(0, 0, 400, 0) == 255 * 255


def test_zone_boundary_is_inclusive():
    bounds = (344, 573, 688)
    assert N.zone_of(343, bounds) == 0
    assert N.zone_of(-344, bounds) == 1
    assert N.zone_of(688, bounds) == 3


def test_weighted_pt_rounding():
    assert N.weighted_pt(1, 128) == 1
    assert N.weighted_pt(1, 127) == 0
    assert N.weighted_pt(65535, 256) == 65535
