import math

from avp_model import Candidate, Record, process_region, standard_cdf_table
from avp_model import fields as F
from avp_model import numeric as N
from avp_model.region import histogram_bin, vertex_bin, vertex_z0


def charged(pt, eta, phi, z0, index, lane=0):
    cand = Candidate(F.pack(pt, eta, phi, z0, F.ID_CHHAD), lane=lane)
    cand.index = index
    return cand


def neutral(pt, eta, phi, index, ident=F.ID_PHOTON):
    cand = Candidate(F.pack(pt, eta, phi, 0, ident))
    cand.index = index
    return cand


def default_record(**changes):
    fields = dict(bypass=False, cdf=standard_cdf_table(), pu_means=(2000,) * 4, pu_ivars=(0x4000,) * 4)
    fields.update(changes)
    return Record(**fields)


def test_vertex_tie_goes_to_lowest_bin():
    tracks = [charged(100, 0, 0, -400, 0), charged(100, 0, 0, 100, 1)]
    assert vertex_bin(tracks) == histogram_bin(-400) - 1


def test_vertex_tie_inside_window_of_two_tracks():
    tracks = [charged(100, 0, 0, 0, 0), charged(100, 0, 0, 4, 1)]
    assert vertex_bin(tracks) == histogram_bin(0)


def test_vertex_edge_falls_in_upper_bin():
    assert histogram_bin(-508) == 1 and histogram_bin(-509) == 0
    assert histogram_bin(-512) == 0 and histogram_bin(511) == 255
    upper = [charged(10, 0, 0, -508, 0), charged(10, 0, 0, -500, 1)]
    assert vertex_bin(upper) == 2
    lower = [charged(10, 0, 0, -509, 0), charged(10, 0, 0, -500, 1)]
    assert vertex_bin(lower) == 0
    assert vertex_z0(1) == -506


def test_vertex_window_uses_three_bins():
    tracks = [charged(60, 0, 0, 0, 0), charged(50, 0, 0, 8, 1), charged(50, 0, 0, 16, 2), charged(100, 0, 0, 300, 3)]
    assert vertex_bin(tracks) == histogram_bin(4)


def test_bin_saturates_per_lane_bank():
    same_lane = [charged(3000, 0, 0, 0, i, lane=0) for i in range(2)]
    other = [charged(1600, 0, 0, 200, 2 + i, lane=2 + i) for i in range(3)]
    assert vertex_bin(same_lane + other) == histogram_bin(200) - 1
    split = [charged(3000, 0, 0, 0, i, lane=i) for i in range(2)]
    assert vertex_bin(split + other) == histogram_bin(0) - 1
    assert vertex_bin([charged(9000, 0, 0, 0, 0), charged(4095, 0, 0, 200, 1, lane=1)]) == histogram_bin(0) - 1


def test_hand_worked_single_pair():
    pv = charged(40, 0, 0, 0, 0)
    photon = neutral(20, 30, 40, 96)
    record = default_record()
    result = process_region(7, [pv], [photon], record)
    weighted = result.neutrals[0]
    dr2 = 30 * 30 + 40 * 40
    assert weighted.in_cone
    assert weighted.total == N.pair_term(40, dr2)
    expected_alpha = math.log(10.0 ** 2 / (dr2 * F.ANGLE_RAD ** 2))
    assert abs(weighted.alpha / 1024 - expected_alpha) < 0.004
    d = weighted.alpha - 2000
    code = N.cdf_index(d < 0, d * d * 0x4000)
    assert weighted.weight == record.cdf[code]
    assert weighted.wpt == (20 * weighted.weight + 128) >> 8
    assert result.count == 2


def test_neutral_without_neighbor_gets_zero_and_is_sent_at_zero_threshold():
    result = process_region(1, [charged(40, 0, 0, 0, 0)], [neutral(33, 1000, 600, 96)], default_record())
    entry = result.neutrals[0]
    assert not entry.in_cone and entry.weight == 0 and entry.kept
    word = result.sent[-1]
    assert F.field(word, F.PT_LSB, F.PT_W) == 0 and F.field(word, F.Z0_LSB, F.Z0_W) == 0


def test_pair_inside_floor_uses_floor():
    result = process_region(1, [charged(40, 0, 0, 0, 0)], [neutral(33, 1, 0, 96)], default_record(floor2=16))
    assert result.neutrals[0].total == N.pair_term(40, 16)


def test_seam_pair_counts():
    result = process_region(1, [charged(40, 0, -716, 0, 0)], [neutral(33, 0, 715, 96)], default_record())
    assert result.neutrals[0].total == N.pair_term(40, 81)


def test_pileup_charged_dropped_and_bypass_keeps_all():
    pv = charged(90, 0, 0, 0, 0)
    pu = charged(40, 0, 0, 300, 1)
    result = process_region(1, [pv, pu], [], default_record())
    assert [e[1] for e in result.ranked] == [0]
    result = process_region(1, [pv, pu], [], Record())
    assert [e[1] for e in result.ranked] == [0, 1]
    assert F.FLG_BYPASS in result.flags


def test_ties_rank_lower_index_first_and_k_cut():
    tracks = [charged(50, 0, 0, 0, i) for i in range(5)]
    result = process_region(1, tracks, [], Record(k=3))
    assert [e[1] for e in result.ranked] == [0, 1, 2, 3, 4]
    assert result.count == 3 and result.passed == 5
    assert result.lane_words(0) == [tracks[0].word, tracks[2].word]


def test_reserved_bits_cleared():
    track = Candidate(F.pack(50, 0, 0, 0, 0, quality=31, reserved=63))
    track.index = 0
    result = process_region(1, [track], [], Record())
    assert result.sent[0] >> 58 == 0 and result.sent[0] == track.word & F.DATA_MASK


def test_capacity_and_k_above_64():
    tracks = [charged(10 + i, 0, 0, 0, i) for i in range(90)]
    result = process_region(1, tracks, [], Record(k=100))
    assert result.count == 64 and result.passed == 90
    assert result.ranked[0][1] == 89


def test_charged_plus_neutral_cap():
    tracks = [charged(20, 0, 5 * i, 0, i) for i in range(60)]
    photons = [neutral(10, 10, 5 * j, 96 + j) for j in range(48)]
    result = process_region(1, tracks, photons, default_record(amode=True))
    assert result.capped and F.FLG_CAPPED in result.flags
    assert len(result.neighbors) == 96
    assert result.neighbors[59].index == 59 and result.neighbors[60].index == 96
    assert result.neighbors[-1].index == 96 + 35


def test_self_excluded_in_charged_plus_neutral_mode():
    photons = [neutral(10, 10, 0, 96), neutral(10, 10, 3, 97)]
    result = process_region(1, [], photons, default_record(amode=True))
    assert result.neutrals[0].pairs == [photons[1]]


def test_bad_region_sends_nothing():
    result = process_region(1, [charged(40, 0, 0, 0, 0)], [], Record(), flags={F.FLG_CRC}, bad=True)
    assert result.count == 0 and result.passed == 1
