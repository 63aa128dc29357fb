import pytest

from avp_model import config as C
from avp_model import fields as F
from avp_model.receiver import DEFERRED, SHOWN, VOUCHED
from helpers import fresh_runner
from workload import frame

BAD = {F.FLG_CRC, F.FLG_REGNUM, F.FLG_TIMEOUT}


def charged_word(pt):
    return F.pack(pt, 0, 0, 0, F.ID_CHHAD)


def lane_numbers(numbers, faulty, lane=2):
    """Frames of consecutive regions, with the faulty lane's numbers in place of its own."""
    regions = []
    for position, number in enumerate(numbers):
        frames = [frame(number % 256, [charged_word(10 + lane_index)]) for lane_index in range(F.LANES)]
        regions.append(frames)
    for position, number in enumerate(faulty):
        regions[position][lane] = None if number is None else frame(number % 256, [charged_word(12)])
    return regions


def run_lanes(regions, extra=None):
    """Each lane streams its own frames back to back."""
    runner = fresh_runner()
    for frames in regions:
        runner.send_frames(frames)
    if extra:
        for lane, words in extra:
            runner.send(lane, words)
    runner.run_until_idle()
    return runner


def summary(runner):
    return [(result.number, sorted(result.flags & BAD)) for result in runner.model.regions]


# BEHIND
@pytest.mark.parametrize("base", [10, 254])
def test_duplicate_frame_is_skipped(base):
    numbers = [base + k for k in range(6)]
    regions = lane_numbers(numbers, [base, base + 1, base + 1, base + 2, base + 3, base + 4])
    # the repeat of the last frame on lane 2 belongs to no region
    regions.append([None, None, frame((base + 5) % 256, [charged_word(12)]), None, None, None])
    runner = run_lanes(regions)
    assert summary(runner) == [(n % 256, []) for n in numbers]
    assert runner.model.config.counters[C.CNT_DISCARD] == 6 + 1


def test_frame_two_behind_is_discarded():
    regions = lane_numbers(range(20, 25), [20, 21, 20, 22, 23])
    runner = run_lanes(regions, extra=[(2, frame(24, []))])
    assert summary(runner) == [(n, []) for n in range(20, 25)]
    assert runner.model.config.counters[C.CNT_DISCARD] == 7


# AHEAD
@pytest.mark.parametrize("base", [40, 253])
def test_lost_frame_costs_one_region(base):
    regions = lane_numbers([base + k for k in range(6)], [base, None, base + 2, base + 3, base + 4, base + 5])
    runner = run_lanes([[f for f in frames] for frames in regions])
    numbers = [(base + k) % 256 for k in range(6)]
    assert summary(runner) == [(n, [F.FLG_REGNUM] if k == 1 else []) for k, n in enumerate(numbers)]
    assert runner.model.config.counters[C.CNT_REGNUM0 + 2] == 1
    assert runner.model.regions[1].count == 0


def test_held_header_opens_the_region():
    runner = fresh_runner()
    runner.send_frames([frame(7, []) for _ in range(F.LANES)])
    runner.run(80)
    runner.send(2, frame(9, []))
    runner.run(60)
    assert runner.model.receiver.open and runner.model.receiver.lanes[2].holding == 9
    runner.send_frames([frame(8, []) if lane != 2 else [] for lane in range(F.LANES)])
    runner.send_frames([frame(9, []) if lane != 2 else [] for lane in range(F.LANES)])
    runner.run_until_idle()
    assert summary(runner) == [(7, []), (8, [F.FLG_REGNUM]), (9, [])]


# FAR NUMBERS
@pytest.mark.parametrize("offset", [3, 50, 128, -3, -100])
def test_one_wrong_number_costs_its_own_region(offset):
    # Lane 2 is aligned by its frame base + 1, so the wrong number meets the windows of an aligned lane
    base = 250
    regions = lane_numbers([base + k for k in range(6)], [base, base + 1, base + 2 + offset, base + 3, base + 4,
                                                          base + 5])
    runner = run_lanes(regions)
    numbers = [(base + k) % 256 for k in range(6)]
    assert summary(runner) == [(n, [F.FLG_REGNUM] if k == 2 else []) for k, n in enumerate(numbers)]
    assert runner.model.config.counters[C.CNT_REGNUM0 + 2] == 1


def test_restarted_source_makes_every_region_bad_until_it_agrees():
    numbers = list(range(100, 110))
    faulty = [100, 101, 0, 1, 2, 3, 106, 107, 108, 109]
    runner = run_lanes(lane_numbers(numbers, faulty))
    assert summary(runner) == [(n, [F.FLG_REGNUM] if 2 <= k <= 5 else []) for k, n in enumerate(numbers)]


def test_corrupted_reference_frame_is_not_the_region_number():
    regions = lane_numbers(range(30, 34), [30, 31, 32, 33])
    regions[1][4] = frame(90, [charged_word(3)], corrupt=True)
    runner = run_lanes(regions)
    assert summary(runner) == [(30, []), (31, [F.FLG_CRC]), (32, []), (33, [])]


def test_all_lanes_jump_together():
    runner = run_lanes(lane_numbers([5, 6, 77, 78], [5, 6, 77, 78]))
    assert summary(runner) == [(5, []), (6, []), (77, [F.FLG_REGNUM]), (78, [])]


def test_two_ahead_is_taken_once():
    regions = lane_numbers(range(90, 96), [90, 91, 94, 93, 94, 95])
    runner = run_lanes(regions)
    assert summary(runner) == [(90, []), (91, []), (92, [F.FLG_REGNUM]), (93, []), (94, []), (95, [])]


def test_region_number_is_the_plurality():
    regions = lane_numbers(range(10, 13), [10, 11, 12])
    regions[1] = [frame(n, []) for n in (40, 40, 40, 41, 41, 30)]
    runner = run_lanes(regions)
    # R was valid and the region number is not E, so the region is bad as well
    assert summary(runner)[1] == (40, [F.FLG_REGNUM])
    assert runner.model.config.counters[C.CNT_REGNUM0 + 3] == 1


def test_reference_stays_valid_after_a_region_without_clean_frames():
    regions = lane_numbers(range(50, 53), [50, 51, 52])
    regions[1] = [frame(51, [], corrupt=True) for _ in range(F.LANES)]
    runner = run_lanes(regions)
    assert summary(runner) == [(50, []), (51, [F.FLG_CRC]), (52, [])]


# WATCHDOG
def test_silent_lane_outside_a_frame_does_not_discard():
    runner = fresh_runner()
    runner.write(C.WATCHDOG, 100)
    runner.write(C.COMMIT, 1)
    runner.run(8)
    runner.send_frames([frame(1, [])] * F.LANES)
    runner.send_frames([frame(2, []) if lane != 3 else [] for lane in range(F.LANES)])
    runner.run(300)
    # the late frame of the closed region is one behind and discarded
    runner.send(3, frame(2, [charged_word(4)]))
    runner.send_frames([frame(3, []) for _ in range(F.LANES)])
    runner.run_until_idle()
    assert summary(runner) == [(1, []), (2, [F.FLG_TIMEOUT]), (3, [])]
    assert runner.model.config.counters[C.CNT_DISCARD] == 7
    assert runner.model.config.counters[C.CNT_WATCHDOG] == 1


def test_header_in_the_closing_cycle_is_discarded():
    runner = fresh_runner()
    runner.write(C.WATCHDOG, 60)
    runner.write(C.COMMIT, 1)
    runner.run(40)
    runner.send_frames([frame(1, [])] * F.LANES)
    runner.run(5)
    runner.send_frames([frame(2, []) if lane != 3 else [] for lane in range(F.LANES)])
    receiver = runner.model.receiver
    while not receiver.open:
        runner.step()
    closing = receiver.open_cycle + 59
    while runner.cycle < closing:
        runner.step()
    runner.send(3, frame(2, [charged_word(4)] * 3))
    runner.send_frames([frame(3, []) for _ in range(F.LANES)])
    runner.run_until_idle()
    assert runner.accept_cycles[3][-7] == closing
    assert summary(runner) == [(1, []), (2, [F.FLG_TIMEOUT]), (3, [])]
    assert runner.model.regions[1].t0 == closing
    assert runner.model.config.counters[C.CNT_DISCARD] == 7


def test_lane_late_through_watchdog_closes_rejoins():
    runner = fresh_runner()
    runner.write(C.WATCHDOG, 80)
    runner.write(C.COMMIT, 1)
    runner.run(8)
    runner.send_frames([frame(1, [])] * F.LANES)
    for number in (2, 3, 4):
        runner.send_frames([frame(number, []) if lane != 3 else [] for lane in range(F.LANES)])
    while len(runner.model.regions) < 4:
        runner.step()
    assert runner.model.receiver.lanes[3].lateness == 3
    # the stalled source resumes with its frames 2, 3 and 4, all behind
    for number in (2, 3, 4, 5):
        runner.send(3, frame(number, []))
    runner.send_frames([frame(5, []) if lane != 3 else [] for lane in range(F.LANES)])
    runner.run_until_idle()
    assert summary(runner) == [(1, []), (2, [F.FLG_TIMEOUT]), (3, [F.FLG_TIMEOUT]), (4, [F.FLG_TIMEOUT]), (5, [])]
    assert runner.model.config.counters[C.CNT_DISCARD] == 6 + 3


# PORT BUFFERS
def test_trailer_held_until_the_interval():
    runner = fresh_runner()
    runner.send_frames([frame(1, [charged_word(5)]) for _ in range(F.LANES)])
    runner.send_frames([frame(2, [charged_word(6)]) for _ in range(F.LANES)])
    runner.run_until_idle()
    first, second = runner.model.regions
    assert second.t0 == first.t0 + F.INTERVAL
    trailer_accepted = runner.accept_cycles[0][-1]
    assert trailer_accepted < second.t0
    # three candidates and a trailer of the first region come first
    assert runner.transfer_cycles[0][4] == second.t0 + F.LATENCY


def test_tready_falls_two_words_after_a_held_lane():
    runner = fresh_runner()
    runner.run(10)
    runner.send(0, frame(1, []))
    runner.send(0, frame(2, [charged_word(3)] * 4))
    readiness = []
    for _ in range(12):
        readiness.append(runner.model.receiver.lanes[0].ready)
        runner.step()
    # header, trailer, then two words of the next frame fill the buffer
    assert readiness[:4] == [True] * 4 and not any(readiness[4:])
    assert runner.accept_cycles[0][1:] == [10, 11, 12, 13]


def test_lane_outside_the_mask_drains_its_buffer():
    runner = fresh_runner()
    runner.write(C.LANE_MASK, 0x1F)
    runner.write(C.COMMIT, 1)
    runner.run(10)
    runner.send(5, [charged_word(1)] * 30)
    runner.send_frames([frame(4, []) for _ in range(5)])
    runner.run_until_idle()
    assert runner.accept_cycles[5][-1] - runner.accept_cycles[5][-30] == 29
    assert summary(runner) == [(4, [])]


def test_tie_that_wraps_gives_the_lowest_lane():
    from avp_model.receiver import plurality

    # 100 is ahead of 0, 200 of 100 and 0 of 200, so no tied number leads
    assert plurality([0, 0, 100, 100, 200, 200]) == 0
    assert plurality([200, 200, 0, 0, 100, 100]) == 200
    assert plurality([5, 6, 6, 5]) == 6


# RECOVERY TABLE
REGNUM = [F.FLG_REGNUM]
CRC = [F.FLG_CRC]


def lane_frames(numbers, pt=12):
    return [frame(number % 256, [charged_word(pt)]) for number in numbers]


def run_streams(numbers, faulty, lane=2):
    """Every lane streams the frames of the given numbers, the faulty lane its own frames."""
    runner = fresh_runner()
    for index in range(F.LANES):
        frames = faulty if index == lane else lane_frames(numbers, 10 + index)
        for words in frames:
            runner.send(index, words)
    runner.run_until_idle()
    return runner


def expect(numbers, bad):
    return [(number % 256, bad.get(number % 256, [])) for number in numbers]


def lane_candidates(result, lane):
    return [cand.pt for cand in result.closed.charged if cand.lane == lane]


def test_lost_frame_is_held_once():
    numbers = range(100, 108)
    runner = run_streams(numbers, lane_frames([100, 101, 103, 104, 105, 106, 107]))
    assert summary(runner) == expect(numbers, {102: REGNUM})
    assert runner.model.config.counters[C.CNT_REGNUM0 + 2] == 1
    assert lane_candidates(runner.model.regions[3], 2) == [12]


@pytest.mark.parametrize("lost", [2, 3, 8])
def test_lost_burst_is_confirmed_and_held(lost):
    # The first header after the burst is taken with a = k, the next one is held k times
    numbers = range(100, 116)
    runner = run_streams(numbers, lane_frames([100, 101] + list(range(102 + lost, 116))))
    assert summary(runner) == expect(numbers, {n: REGNUM for n in range(102, 103 + lost)})
    assert runner.model.config.counters[C.CNT_REGNUM0 + 2] == lost + 1
    assert runner.model.config.counters[C.CNT_DISCARD] == 6
    rejoined = runner.model.regions[3 + lost]
    assert rejoined.number == 103 + lost and lane_candidates(rejoined, 2) == [12]


def test_lost_burst_beyond_loss_max_is_never_realigned():
    numbers = range(100, 116)
    runner = run_streams(numbers, lane_frames([100, 101] + list(range(111, 125))))
    assert summary(runner) == expect(numbers, {n: REGNUM for n in range(102, 116)})
    assert runner.model.config.counters[C.CNT_REGNUM0 + 2] == 14
    assert not any(lane.confirmed for lane in runner.model.receiver.lanes)


def test_lost_burst_across_the_wrap():
    numbers = range(252, 262)
    runner = run_streams(numbers, lane_frames([252, 253, 1, 2, 3, 4, 5]))
    assert summary(runner) == expect(numbers, {254: REGNUM, 255: REGNUM, 0: REGNUM, 1: REGNUM})


@pytest.mark.parametrize("replayed", [1, 2, 8])
def test_replay_within_behind_max_is_discarded(replayed):
    numbers = range(100, 112)
    faulty = list(range(100, 106)) + list(range(106 - replayed, 112))
    runner = run_streams(numbers, lane_frames(faulty))
    assert summary(runner) == expect(numbers, {})
    assert runner.model.config.counters[C.CNT_DISCARD] == 6 + replayed


def test_replay_beyond_behind_max_is_taken():
    numbers = range(100, 112)
    runner = run_streams(numbers, lane_frames(list(range(100, 106)) + list(range(97, 103))))
    assert summary(runner) == expect(numbers, {n: REGNUM for n in range(106, 112)})
    assert runner.model.config.counters[C.CNT_DISCARD] == 6


def test_wrong_number_one_ahead_is_taken_as_a_lost_frame():
    numbers = range(100, 108)
    faulty = lane_frames([100, 101]) + lane_frames([103], pt=99) + lane_frames(range(103, 108))
    runner = run_streams(numbers, faulty)
    assert summary(runner) == expect(numbers, {102: REGNUM})
    assert lane_candidates(runner.model.regions[3], 2) == [99]
    assert runner.model.config.counters[C.CNT_DISCARD] == 6 + 1


@pytest.mark.parametrize("wrong, discarded", [(104, 0), (152, 0), (99, 1)])
def test_single_wrong_number_costs_its_own_region(wrong, discarded):
    # Two ahead, far ahead, and behind, where the lane then holds its next header once
    numbers = range(100, 108)
    runner = run_streams(numbers, lane_frames([100, 101, wrong] + list(range(103, 108))))
    assert summary(runner) == expect(numbers, {102: REGNUM})
    assert runner.model.config.counters[C.CNT_REGNUM0 + 2] == 1
    assert runner.model.config.counters[C.CNT_DISCARD] == 6 + discarded


@pytest.mark.parametrize("shown, bad, discarded", [
    (103, {102: REGNUM, 103: CRC}, 1),
    (104, {102: CRC}, 0),
    (102 ^ 0x40, {102: CRC}, 0),
])
def test_corrupted_header(shown, bad, discarded):
    numbers = range(100, 108)
    faulty = lane_frames([100, 101]) + [frame(shown, [charged_word(12)], corrupt=True)] + lane_frames(range(103, 108))
    runner = run_streams(numbers, faulty)
    assert summary(runner) == expect(numbers, bad)
    assert runner.model.config.counters[C.CNT_CRC0 + 2] == 1
    assert runner.model.config.counters[C.CNT_DISCARD] == 6 + discarded


def test_all_lanes_restart():
    runner = run_lanes(lane_numbers([100, 101, 102, 0, 1, 2], [100, 101, 102, 0, 1, 2]))
    assert summary(runner) == [(100, []), (101, []), (102, []), (0, REGNUM), (1, []), (2, [])]


def test_all_lanes_skip_two():
    runner = run_lanes(lane_numbers([100, 101, 102, 105, 106, 107], [100, 101, 102, 105, 106, 107]))
    assert summary(runner) == [(100, []), (101, []), (102, []), (105, REGNUM), (106, []), (107, [])]
    assert not any(lane.recorded is not None for lane in runner.model.receiver.lanes)


def test_tie_after_reset_leaves_three_lanes_two_behind():
    runner = fresh_runner()
    for lane in range(F.LANES):
        for words in lane_frames(range(10, 15) if lane < 3 else range(12, 15)):
            runner.send(lane, words)
    runner.run_until_idle()
    assert summary(runner) == [(12, REGNUM), (13, []), (14, [])]
    counters = runner.model.config.counters
    assert counters[C.CNT_DISCARD] == 6 + 6
    assert counters[C.CNT_REGNUM0:C.CNT_REGNUM0 + F.LANES] == [1, 1, 1, 0, 0, 0]


def test_no_clean_frame_after_reset_takes_the_lowest_enabled_lane():
    runner = fresh_runner()
    runner.write(C.LANE_MASK, 0x3E)
    runner.write(C.COMMIT, 1)
    runner.run(10)
    runner.send_frames([[]] + [frame(20 + lane, [charged_word(5)], corrupt=True) for lane in range(1, F.LANES)])
    runner.send_frames([[]] + [frame(60, [charged_word(5)]) for _ in range(1, F.LANES)])
    runner.run_until_idle()
    # R stays invalid, so 60 is taken and its region is good
    assert summary(runner) == [(21, CRC), (60, [])]


def commit_at_t0(runner, frames, mask):
    """Send a region and commit the lane mask while it is open, so the commit takes effect at its T0."""
    receiver = runner.model.receiver
    while any(runner.queues) or receiver.open:
        runner.step()
    regions = len(runner.model.regions)
    runner.send_frames(frames)
    while not receiver.open:
        runner.step()
    runner.write(C.LANE_MASK, mask)
    runner.write(C.COMMIT, 1)
    while len(runner.model.regions) == regions:
        runner.step()
    assert runner.model.config.lane_mask == mask
    assert runner.model.config.pending


def test_commit_at_t0_keeps_the_region_number_of_the_leaving_lane():
    runner = fresh_runner()
    words = [charged_word(5)] * 20
    for number in (38, 39):
        runner.send_frames([frame(number, []) for _ in range(F.LANES)])
    commit_at_t0(runner, [frame(44, words) if lane == 1 else frame(90, words, corrupt=True)
                          for lane in range(F.LANES)], 0x3D)
    for number in (45, 46):
        runner.send_frames([frame(number, []) if lane != 1 else [] for lane in range(F.LANES)])
    runner.run_until_idle()
    # Lane 1 carried the only clean frame, so R becomes 44, and the aligned lanes left in the mask keep it
    assert summary(runner) == [(38, []), (39, []), (44, CRC + REGNUM), (45, []), (46, [])]


def test_commit_at_t0_leaving_no_aligned_lane_drops_r():
    # After reset no lane is aligned, so R takes 40 at T0 and is then dropped, and 45 is taken as after reset
    runner = fresh_runner()
    words = [charged_word(5)] * 20
    commit_at_t0(runner, [frame(40, words) if lane == 1 else frame(90, words, corrupt=True)
                          for lane in range(F.LANES)], 0x3D)
    assert runner.model.receiver.reference is None
    for number in (45, 46):
        runner.send_frames([frame(number, []) if lane != 1 else [] for lane in range(F.LANES)])
    runner.run_until_idle()
    assert summary(runner) == [(40, CRC), (45, []), (46, [])]


# RULE ROWS
@pytest.mark.parametrize("faulty, bad", [
    ([90, 91, 94, 93, 96, 95, 96, 97], {92: REGNUM, 94: REGNUM}),
    ([90, 91, 94, 91, 95, 94, 95, 96, 97], {92: REGNUM, 93: REGNUM}),
])
def test_recorded_distance_is_cleared_by_the_next_header(faulty, bad):
    # 93 is taken and 91 is behind, and either clears a = 2, so the next header two ahead is taken again
    numbers = range(90, 98)
    runner = run_streams(numbers, lane_frames(faulty))
    assert summary(runner) == expect(numbers, bad)


def test_crc_failed_frame_records_its_distance():
    # 104 fails its CRC and records a = 2, which confirms 105 two ahead of 103
    numbers = range(100, 110)
    faulty = lane_frames([100, 101]) + [frame(104, [charged_word(12)], corrupt=True)] + lane_frames(range(105, 110))
    runner = run_streams(numbers, faulty)
    assert summary(runner) == expect(numbers, {102: CRC, 103: REGNUM, 104: REGNUM})


@pytest.mark.parametrize("jump, faulty, bad, discarded", [
    (110, [100, 101, 105, 106, 107, 108, 109, 110, 111, 112], {102: REGNUM, 103: REGNUM, 110: REGNUM}, 5),
    (95, [100, 101, 105, 106, 107], {102: REGNUM, 103: REGNUM, 95: REGNUM, 96: REGNUM, 97: REGNUM}, 0),
])
def test_confirmed_header_leaves_the_window(jump, faulty, bad, discarded):
    # 106 is held by confirmation until the region number jumps, then it is behind (-5) or taken (+10)
    numbers = [100, 101, 102, 103, jump, jump + 1, jump + 2]
    runner = run_streams(numbers, lane_frames(faulty))
    assert summary(runner) == expect(numbers, bad)
    assert runner.model.config.counters[C.CNT_DISCARD] == 6 + discarded


@pytest.mark.parametrize("closes, sent, widened", [(119, 2, False), (130, 2, True), (119, 1, True)])
def test_lateness_saturates_and_widens_the_behind_window(closes, sent, widened):
    # Lane 3 sends its first frames and then stays silent. Its frame 0 comes while R is invalid, so it is
    # aligned by its frame 1 only, and with frame 0 alone it stays unaligned.
    runner = fresh_runner()
    runner.write(C.WATCHDOG, 40)
    runner.write(C.COMMIT, 1)
    runner.run(8)
    regions = closes + sent
    for number in range(regions):
        runner.send_frames([frame(number % 256, []) if lane != 3 or number < sent else [] for lane in range(F.LANES)])
    while len(runner.model.regions) < regions:
        runner.step()
    lane = runner.model.receiver.lanes[3]
    assert lane.lateness == min(closes, 120)
    assert lane.aligned == (sent == 2)

    # E - 127 is behind either way. E - 128 is behind once m reaches 120, and on an unaligned lane it is far
    # behind and is discarded because the other lanes take E.
    expected = regions % 256
    runner.send_frames([frame((expected - 127) % 256, []) if lane == 3 else [] for lane in range(F.LANES)])
    runner.send_frames([frame((expected - 128) % 256, []) if lane == 3 else [] for lane in range(F.LANES)])
    for number in (expected, expected + 1):
        runner.send_frames([frame(number % 256, []) for _ in range(F.LANES)])
    runner.run_until_idle()
    tail = summary(runner)[regions:]
    if widened:
        assert tail == [(expected, []), ((expected + 1) % 256, [])]
    else:
        assert tail == [(expected, REGNUM), ((expected + 1) % 256, [])]
    assert runner.model.config.counters[C.CNT_DISCARD] == 6 + 2


def test_mask_change_clears_the_recorded_distance():
    # Lane 2 records a = 2 with 104 and leaves the mask at that region's T0. Back in the mask, its 107 is two
    # ahead again and is taken, where a kept a = 2 would hold it for two regions.
    runner = fresh_runner()
    for lane in range(F.LANES):
        for words in lane_frames([100, 101, 104] if lane == 2 else range(100, 105), 10 + lane):
            runner.send(lane, words)
    receiver = runner.model.receiver
    while len(runner.model.regions) < 2 or not receiver.open:
        runner.step()
    runner.write(C.LANE_MASK, 0x3B)
    runner.write(C.COMMIT, 1)
    runner.run_until_idle()
    runner.write(C.LANE_MASK, 0x3F)
    runner.write(C.COMMIT, 1)
    runner.run(10)
    runner.send(2, [0])
    for lane in range(F.LANES):
        for words in lane_frames([107, 106, 107] if lane == 2 else range(105, 108), 10 + lane):
            runner.send(lane, words)
    runner.run_until_idle()
    assert summary(runner) == expect(range(100, 108), {102: REGNUM, 105: REGNUM})
    assert runner.model.regions[2].closed.regnum_lanes == [2]


@pytest.mark.parametrize("lost", [2, 9])
def test_region_held_source_loses_k_regions(lost):
    # The source sends a frame of region n + 1 only once every lane took its frame of region n. The region after
    # the burst waits for lane 2 and is closed k - 1 times, then lane 2's header is one ahead and held once.
    runner = fresh_runner()
    runner.write(C.WATCHDOG, 200)
    runner.write(C.COMMIT, 1)
    runner.run(10)
    numbers = range(100, 114)
    for position, number in enumerate(numbers):
        for lane in range(F.LANES):
            if lane != 2 or not 2 <= position < 2 + lost:
                runner.send(lane, frame(number, [charged_word(10 + lane)] * 4))
        while any(runner.queues):
            runner.step()
    runner.run_until_idle()
    closed = {n: [F.FLG_TIMEOUT] for n in range(102, 101 + lost)}
    assert summary(runner) == expect(numbers, {**closed, 101 + lost: REGNUM})
    assert runner.model.config.counters[C.CNT_WATCHDOG] == lost - 1


# ALIGNMENT AFTER RESET AND MASK ENTRY
def mask_commit(runner, mask):
    receiver = runner.model.receiver
    while any(runner.queues) or receiver.open:
        runner.step()
    runner.write(C.LANE_MASK, mask)
    runner.write(C.COMMIT, 1)
    while runner.model.config.lane_mask != mask:
        runner.step()


@pytest.mark.parametrize("ahead, bad", [(1, 2), (2, 4), (9, 11), (127, 129)])
def test_lane_ahead_after_reset_is_realigned(ahead, bad):
    # The first region takes every frame with R invalid, the next takes the lane's frame and records a = k,
    # and the frame after it is held for k regions. One frame ahead is held once instead.
    base = 200
    numbers = range(base, base + bad + 3)
    runner = run_streams(numbers, lane_frames(range(base + ahead, base + bad + 3)))
    assert summary(runner) == expect(numbers, {n % 256: REGNUM for n in numbers[:bad]})
    assert lane_candidates(runner.model.regions[bad], 2) == [12]
    assert runner.model.receiver.lanes[2].aligned


@pytest.mark.parametrize("behind", [1, 9, 128])
def test_lane_behind_after_reset_discards_up_to_e(behind):
    # 9 and 128 behind are far behind, and are discarded because the other lanes take their frames at E
    numbers = range(100, 104)
    runner = run_streams(numbers, lane_frames(range(100 - behind, 104)))
    assert summary(runner) == expect(numbers, {100: REGNUM})
    assert runner.model.config.counters[C.CNT_DISCARD] == 6 + behind
    assert lane_candidates(runner.model.regions[1], 2) == [12]


def run_mask_entry(lane_numbers_after):
    """Lane 2 leaves the mask after region 101 and enters it again before region 104, sending its own numbers."""
    runner = fresh_runner()
    for lane in range(F.LANES):
        for words in lane_frames(range(100, 102), 10 + lane):
            runner.send(lane, words)
    mask_commit(runner, 0x3B)
    for lane in range(F.LANES):
        if lane != 2:
            for words in lane_frames(range(102, 104), 10 + lane):
                runner.send(lane, words)
    mask_commit(runner, 0x3F)
    runner.send(2, [0])
    last = max(lane_numbers_after)
    for lane in range(F.LANES):
        numbers = lane_numbers_after if lane == 2 else range(104, last + 1)
        for words in lane_frames(numbers, 10 + lane):
            runner.send(lane, words)
    runner.run_until_idle()
    return runner, range(100, last + 1)


@pytest.mark.parametrize("ahead", [2, 9, 100])
def test_lane_ahead_at_mask_entry_costs_k_plus_one(ahead):
    runner, numbers = run_mask_entry(range(104 + ahead, 104 + 2 * ahead + 3))
    assert summary(runner) == expect(numbers, {n: REGNUM for n in range(104, 105 + ahead)})
    assert lane_candidates(runner.model.regions[5 + ahead], 2) == [12]
    assert runner.model.receiver.lanes[2].aligned


@pytest.mark.parametrize("behind", [9, 100])
def test_lane_behind_at_mask_entry_costs_no_region(behind):
    runner, numbers = run_mask_entry(range(104 - behind, 107))
    assert summary(runner) == expect(numbers, {})
    assert runner.model.config.counters[C.CNT_DISCARD] == 6 + 1 + behind
    assert lane_candidates(runner.model.regions[4], 2) == [12]


@pytest.mark.parametrize("failed", ["crc", "one word"])
def test_frame_at_e_that_fails_its_crc_does_not_align(failed):
    # The lane stays unaligned after its failed frame 101, so a loss of LOSS_MAX + 1 frames right after it is
    # realigned as after reset, where an aligned lane would make every region bad
    numbers = range(100, 116)
    broken = frame(101, [charged_word(12)], corrupt=True) if failed == "crc" else [F.header_word(101)]
    runner = run_streams(numbers, lane_frames([100]) + [broken] + lane_frames(range(111, 116)))
    bad = {101: CRC, **{n: REGNUM for n in range(102, 112)}}
    assert summary(runner) == expect(numbers, bad)
    assert lane_candidates(runner.model.regions[12], 2) == [12]


def test_aligned_lane_keeps_the_narrow_windows():
    # Frame 101 aligns the lane, so the same loss after it is never realigned
    numbers = range(100, 116)
    runner = run_streams(numbers, lane_frames([100, 101] + list(range(112, 126))))
    assert summary(runner) == expect(numbers, {n: REGNUM for n in range(102, 116)})


@pytest.mark.parametrize("entering, bad", [(0x02, []), (0x03, REGNUM)])
def test_idle_commit_leaving_no_aligned_lane_drops_r(entering, bad):
    # Lane 0 alone keeps R, lane 1 enters unaligned. Without lane 0 no lane that R describes is left, and the
    # jump to 200 is taken as after reset.
    runner = fresh_runner()
    runner.send_frames([frame(100, []) for _ in range(F.LANES)])
    runner.send_frames([frame(101, []) for _ in range(F.LANES)])
    mask_commit(runner, 0x01)
    assert runner.model.receiver.reference == 101
    runner.send(0, frame(102, []))
    mask_commit(runner, entering)
    runner.send(1, [0])
    for number in (200, 201):
        runner.send_frames([frame(number, []) if (entering >> lane) & 1 else [] for lane in range(F.LANES)])
    runner.run_until_idle()
    assert summary(runner) == [(100, []), (101, []), (102, []), (200, bad), (201, [])]


# FAR BEHIND HEADERS
TIMEOUT = [F.FLG_TIMEOUT]


def step_noting_pops(runner, cycles):
    """Step the runner, noting per lane the cycles in which a word left its buffer and the marks it made."""
    pops = [[] for _ in range(F.LANES)]
    marks = [{} for _ in range(F.LANES)]
    lanes = runner.model.receiver.lanes
    for _ in range(cycles):
        before = [lane.taken for lane in lanes]
        cycle = runner.cycle
        runner.step()
        for index, lane in enumerate(lanes):
            if lane.taken != before[index]:
                pops[index].append(cycle)
            for mark, stamp in lane.marks.items():
                marks[index].setdefault(mark, stamp)
    return pops, marks


def first_region_after_reset(runner, number=100):
    runner.send_frames([frame(number, [charged_word(10 + lane)]) for lane in range(F.LANES)])
    runner.run_until_idle()
    assert runner.model.receiver.expected == number + 1


def candidate_lanes(result):
    return sorted(cand.lane for cand in result.closed.charged)


@pytest.mark.parametrize("back", [9, 40, 100])
def test_common_jump_far_behind_after_reset(back):
    # No lane is aligned after the region taken with R invalid, so every header is far behind and none is at E
    jumped = [101 - back + k for k in range(6)]
    runner = run_streams([100] + jumped, lane_frames([100] + jumped))
    assert summary(runner) == expect([100] + jumped, {jumped[0] % 256: REGNUM})
    assert all(candidate_lanes(result) == list(range(F.LANES)) for result in runner.model.regions)
    assert runner.model.config.counters[C.CNT_DISCARD] == 6


@pytest.mark.parametrize("back", [9, 40, 100])
def test_common_jump_far_behind_after_mask_entry(back):
    # Lane 0 is aligned and takes its header at once, the entering lanes defer theirs until every lane showed one
    runner = fresh_runner()
    mask_commit(runner, 0x01)
    for words in lane_frames(range(100, 103), 10):
        runner.send(0, words)
    mask_commit(runner, 0x3F)
    assert runner.model.receiver.lanes[0].aligned and runner.model.receiver.expected == 103
    for lane in range(1, F.LANES):
        runner.send(lane, [0])
    jumped = [103 - back + k for k in range(6)]
    for lane in range(F.LANES):
        for words in lane_frames(jumped, 10 + lane):
            runner.send(lane, words)
    runner.run_until_idle()
    assert summary(runner) == expect([100, 101, 102] + jumped, {jumped[0] % 256: REGNUM})
    assert all(candidate_lanes(result) == list(range(F.LANES)) for result in runner.model.regions[3:])
    assert runner.model.config.counters[C.CNT_DISCARD] == 6 + 5


@pytest.mark.parametrize("back", [9, 20, 128])
def test_lone_lane_far_behind_after_reset_is_discarded(back):
    numbers = range(100, 104)
    runner = run_streams(numbers, lane_frames([100] + list(range(101 - back, 104))))
    assert summary(runner) == expect(numbers, {})
    assert runner.model.config.counters[C.CNT_DISCARD] == 6 + back
    assert lane_candidates(runner.model.regions[1], 2) == [12]


@pytest.mark.parametrize("back", [20, 40])
def test_lone_lane_far_behind_at_mask_entry_is_discarded(back):
    runner, numbers = run_mask_entry(range(104 - back, 107))
    assert summary(runner) == expect(numbers, {})
    assert runner.model.config.counters[C.CNT_DISCARD] == 6 + 1 + back
    assert all(candidate_lanes(result) == list(range(F.LANES)) for result in runner.model.regions[4:])


@pytest.mark.parametrize("late", [0, 5])
def test_far_behind_header_is_discarded_two_cycles_after_a_take_at_e(late):
    runner = fresh_runner()
    first_region_after_reset(runner)
    receiver = runner.model.receiver
    others = [lane for lane in range(F.LANES) if lane != late]
    sent = runner.cycle
    for lane in others:
        runner.send(lane, frame(61, [charged_word(1)]))
        runner.send(lane, frame(101, [charged_word(10 + lane)]))
    runner.run(20)

    # The deferrals open no region and keep the headers in the buffers
    assert not receiver.open
    assert all(receiver.lanes[lane].marks[DEFERRED] == sent for lane in others)
    assert not any(receiver.lanes[lane].delivered for lane in others)

    taken_at_e = runner.cycle
    runner.send(late, frame(101, [charged_word(10 + late)]))
    pops, marks = step_noting_pops(runner, 10)
    assert marks[late][VOUCHED] == taken_at_e
    assert all(pops[lane][0] == taken_at_e + 2 for lane in others)

    runner.run_until_idle()
    assert summary(runner) == [(100, []), (101, [])]
    assert candidate_lanes(runner.model.regions[1]) == list(range(F.LANES))
    assert runner.model.config.counters[C.CNT_DISCARD] == 6 + 5


@pytest.mark.parametrize("late", [0, 3, 5])
def test_far_behind_headers_are_taken_two_cycles_after_the_last_lane_shows(late):
    runner = fresh_runner()
    first_region_after_reset(runner)
    others = [lane for lane in range(F.LANES) if lane != late]
    for lane in others:
        runner.send(lane, frame(61, [charged_word(10 + lane)]))
    runner.run(20)
    assert all(DEFERRED in runner.model.receiver.lanes[lane].marks for lane in others)

    shown = runner.cycle
    runner.send(late, frame(61, [charged_word(10 + late)]))
    pops, marks = step_noting_pops(runner, 10)
    assert marks[late][DEFERRED] == shown
    assert all(pops[lane][0] == shown + 2 for lane in range(F.LANES))

    runner.send_frames([frame(62, []) for _ in range(F.LANES)])
    runner.run_until_idle()
    assert summary(runner) == [(100, []), (61, REGNUM), (62, [])]
    assert candidate_lanes(runner.model.regions[1]) == list(range(F.LANES))


def test_held_header_shows_its_lane():
    # Lane 0 is one ahead and holds its header, which shows the lane as a take or a deferral would
    runner = fresh_runner()
    first_region_after_reset(runner)
    for lane in range(1, F.LANES):
        runner.send(lane, frame(61, [charged_word(10 + lane)]))
    runner.run(20)
    held = runner.cycle
    runner.send(0, frame(102, [charged_word(10)]))
    pops, marks = step_noting_pops(runner, 10)
    assert marks[0] == {SHOWN: held}
    assert all(pops[lane][0] == held + 2 for lane in range(1, F.LANES))
    runner.run_until_idle()
    assert summary(runner)[1] == (61, REGNUM)
    assert runner.model.regions[1].closed.regnum_lanes == [0]


def test_deferral_opens_no_region_and_waits_for_a_silent_lane():
    # Lane 5 stays silent, so lanes 0 to 4 defer with no region open and no watchdog close. Once lane 5 leaves
    # the mask no aligned lane is left, R is dropped and the lanes' frames are taken as after a reset.
    runner = fresh_runner()
    runner.write(C.WATCHDOG, 100)
    runner.write(C.COMMIT, 1)
    first_region_after_reset(runner)
    receiver = runner.model.receiver
    sent = runner.cycle
    for lane in range(5):
        for words in lane_frames(range(61, 64), 10 + lane):
            runner.send(lane, words)
    runner.run(500)
    assert not receiver.open
    assert len(runner.model.regions) == 1
    assert all(receiver.lanes[lane].marks[DEFERRED] == sent for lane in range(5))
    assert all(receiver.lanes[lane].buffer[0][0] == F.header_word(61) for lane in range(5))
    assert [lane.lateness for lane in receiver.lanes] == [0] * F.LANES

    runner.write(C.LANE_MASK, 0x1F)
    runner.write(C.COMMIT, 1)
    runner.run_until_idle()
    assert summary(runner) == [(100, []), (61, []), (62, []), (63, [])]
    assert runner.model.config.counters[C.CNT_WATCHDOG] == 0


def test_far_behind_header_is_discarded_two_cycles_after_a_discard_behind():
    # Lane 0 replays three frames inside its behind window while lanes 1 to 5 come back 40 behind. The first
    # replayed frame that lane 0 discards vouches for R, so the far-behind headers are discarded two cycles later
    # instead of waiting for lane 0 to reach E.
    runner = fresh_runner()
    first_region_after_reset(runner)
    for number in (98, 99, 100, 101):
        runner.send(0, frame(number, [charged_word(10)] * 3))
    for lane in range(1, F.LANES):
        runner.send(lane, frame(61, [charged_word(10 + lane)]))
        runner.send(lane, frame(101, [charged_word(20 + lane)]))
    pops, marks = step_noting_pops(runner, 12)
    discarded = marks[0][VOUCHED]
    assert pops[0][0] == discarded
    assert all(marks[lane][DEFERRED] < discarded + 2 for lane in range(1, F.LANES))
    assert all(pops[lane][0] == discarded + 2 for lane in range(1, F.LANES))

    runner.run_until_idle()
    assert summary(runner) == [(100, []), (101, [])]
    assert sorted(set(candidate_lanes(runner.model.regions[1]))) == list(range(F.LANES))


@pytest.mark.parametrize("aligned", [False, True])
@pytest.mark.parametrize("jump", [2, 40])
def test_common_jump_ahead_costs_one_region(jump, aligned):
    start = [100, 101, 102] if aligned else [100]
    jumped = [start[-1] + 1 + jump + k for k in range(4)]
    runner = run_streams(start + jumped, lane_frames(start + jumped))
    assert summary(runner) == expect(start + jumped, {jumped[0] % 256: REGNUM})
    assert runner.model.config.counters[C.CNT_DISCARD] == 6
