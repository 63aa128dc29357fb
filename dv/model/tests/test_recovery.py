import pytest

from avp_model import config as C
from avp_model import fields as F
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
    base = 250
    regions = lane_numbers([base + k for k in range(6)], [base, base + 1 + offset, base + 2, base + 3, base + 4,
                                                          base + 5])
    runner = run_lanes(regions)
    numbers = [(base + k) % 256 for k in range(6)]
    assert summary(runner) == [(n, [F.FLG_REGNUM] if k == 1 else []) for k, n in enumerate(numbers)]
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

