import pytest

from avp_model import config as C
from avp_model import fields as F
from avp_model.fields import decode_trailer
from helpers import fresh_runner, index_candidates, load_default_mode, spread
from workload import RegionGenerator, frame


def charged_word(pt, eta=0, phi=0, z0=0):
    return F.pack(pt, eta, phi, z0, F.ID_CHHAD)


def neutral_word(pt, eta=0, phi=0):
    return F.pack(pt, eta, phi, 0, F.ID_PHOTON)


def run_regions(runner, regions, lanes=F.LANES):
    for region in regions:
        runner.send_frames(spread(region["number"], region["words"], lanes))
    runner.run_until_idle()


def test_bypass_region_end_to_end():
    runner = fresh_runner()
    generator = RegionGenerator(11)
    region = generator.region("full")
    run_regions(runner, [region])
    result = runner.model.regions[0]
    assert result.record.bypass and result.count == 64

    charged, neutral = index_candidates(region["words"])
    expected = sorted(charged + neutral, key=lambda c: (-c.pt, c.index))[:64]
    frames = [runner.frames(0), runner.frames(1)]
    assert len(frames[0]) == len(frames[1]) == 1
    assert frames[0][0][:-1] == [c.word & F.DATA_MASK for c in expected[0::2]]
    assert frames[1][0][:-1] == [c.word & F.DATA_MASK for c in expected[1::2]]
    trailer = decode_trailer(frames[0][0][-1])
    assert trailer == {"region": 0, "lane_count": 32, "region_count": 64, "passed": 144, "flags": {F.FLG_BYPASS}}
    assert runner.transfer_cycles[0][0] == result.t0 + F.LATENCY


def test_full_regions_run_every_36_cycles():
    runner = fresh_runner()
    generator = RegionGenerator(12)
    run_regions(runner, [generator.region("full") for _ in range(5)])
    t0 = [result.t0 for result in runner.model.regions]
    assert [b - a for a, b in zip(t0, t0[1:])] == [36] * 4
    assert not runner.model.errors


def test_empty_region_sends_trailer_only():
    runner = fresh_runner()
    runner.send_frames([frame(3, []) for _ in range(F.LANES)])
    runner.run_until_idle()
    assert runner.frames(0) == [[F.trailer_word(0, 0, 0, 3, {F.FLG_BYPASS})]]


def test_truncation_flags_and_order():
    runner = fresh_runner()
    words = [charged_word(10 + i) for i in range(100)] + [neutral_word(5) for _ in range(50)]
    runner.send_frames(spread(9, words))
    runner.run_until_idle()
    result = runner.model.regions[0]
    assert {F.FLG_CH_TRUNC, F.FLG_NE_TRUNC} <= result.flags
    assert result.kept_charged == 96 and result.kept_neutral == 48
    assert runner.model.config.counters[C.CNT_CH_TRUNC] == 4
    assert runner.model.config.counters[C.CNT_NE_TRUNC] == 2
    assert not result.bad


def test_crc_error_costs_only_its_region():
    runner = fresh_runner()
    frames = [frame(4, [charged_word(9)]) for _ in range(F.LANES)]
    frames[2] = frame(4, [charged_word(9)], corrupt=True)
    runner.send_frames(frames)
    runner.send_frames([frame(5, [charged_word(9)]) for _ in range(F.LANES)])
    runner.run_until_idle()
    first, second = runner.model.regions
    assert first.bad and F.FLG_CRC in first.flags and first.count == 0
    assert not second.bad and second.number == 5 and second.count == 6
    assert runner.model.config.counters[C.CNT_CRC0 + 2] == 1


def test_corrupted_header_number_with_crc_error():
    runner = fresh_runner()
    frames = [frame(4, []) for _ in range(F.LANES)]
    frames[1] = frame(200, [], corrupt=True)
    runner.send_frames(frames)
    runner.send_frames([frame(5, []) for _ in range(F.LANES)])
    runner.run_until_idle()
    first, second = runner.model.regions
    assert first.number == 4 and F.FLG_CRC in first.flags and F.FLG_REGNUM not in first.flags
    assert not second.bad and second.number == 5


def test_lost_frame_holds_the_lane_for_one_region():
    runner = fresh_runner()
    for number in range(3):
        frames = [frame(number, []) for _ in range(F.LANES)]
        runner.send_frames(frames if number != 1 else frames[:5] + [[]])
    for number in range(3, 6):
        runner.send_frames([frame(number, []) for _ in range(F.LANES)])
    runner.run_until_idle()
    regions = runner.model.regions
    assert [r.number for r in regions] == [0, 1, 2, 3, 4, 5]
    assert regions[1].flags & {F.FLG_CRC, F.FLG_REGNUM, F.FLG_TIMEOUT} == {F.FLG_REGNUM}
    assert not any(r.bad for r in regions[2:]) and not regions[0].bad
    assert runner.model.config.counters[C.CNT_REGNUM0 + 5] == 1
    # only the six discards after reset
    assert runner.model.config.counters[C.CNT_DISCARD] == 6


def test_watchdog_closes_silent_lane_then_mask_off():
    runner = fresh_runner()
    runner.write(C.WATCHDOG, 100)
    runner.write(C.COMMIT, 1)
    runner.run(8)
    frames = [frame(1, [charged_word(20)]) for _ in range(F.LANES)]
    runner.send_frames(frames[:5])
    runner.run(200)
    result = runner.model.regions[0]
    assert F.FLG_TIMEOUT in result.flags and result.count == 0
    assert result.t0 == result.closed.open_cycle + 99
    runner.write(C.LANE_MASK, 0x1F)
    runner.write(C.COMMIT, 1)
    runner.run(8)
    runner.send_frames([frame(2, [charged_word(20)]) for _ in range(5)])
    runner.run_until_idle()
    assert not runner.model.regions[1].bad and runner.model.regions[1].count == 5


def test_watchdog_close_waits_for_interval():
    runner = fresh_runner()
    runner.write(C.WATCHDOG, 20)
    runner.write(C.COMMIT, 1)
    runner.run(8)
    runner.send_frames([frame(1, []) for _ in range(F.LANES)])
    runner.run(5)
    runner.send_frames([frame(2, [])] * 5)
    runner.run(300)
    first, second = runner.model.regions
    assert F.FLG_TIMEOUT in second.flags
    assert second.t0 == first.t0 + F.INTERVAL


def test_commit_with_first_word_waits_for_t0():
    runner = fresh_runner()
    runner.run(2)
    runner.write(C.CTRL, 3 << 8 | 1)
    runner.run(2)
    runner.send_frames([frame(1, [charged_word(5 + i) for i in range(8)]) for _ in range(F.LANES)])
    runner.write(C.COMMIT, 1)
    runner.send_frames([frame(2, [charged_word(5 + i) for i in range(8)]) for _ in range(F.LANES)])
    runner.run_until_idle()
    first, second = runner.model.regions
    assert first.record.k == 64 and second.record.k == 3
    assert second.count == 3


def test_writes_refused_while_pending():
    runner = fresh_runner()
    runner.run(2)
    runner.send_frames([frame(1, [charged_word(5)] * 20) for _ in range(F.LANES)])
    runner.run(2)
    runner.write(C.COMMIT, 1)
    runner.write(C.CONE2, 100)
    runner.write(C.CDF0, 5)
    runner.read(C.COMMIT)
    runner.run(60)
    runner.write(C.CONE2, 20000)
    runner.read(C.CONE2)
    runner.run_until_idle()
    results = [result for _, result in runner.apb_results]
    assert results[:4] == [(0, False), (0, True), (0, True), (1, False)]
    assert results[5] == (C.CONE2_MAX, False)


@pytest.mark.parametrize("next_region", [True, False])
@pytest.mark.parametrize("offset", [-1, 0, 1])
def test_commit_written_as_a_commit_takes_effect(offset, next_region):
    # The first commit is pending at T0 of region 2 and takes effect at the end of T0 + 1. The second COMMIT write
    # completes in T0 + 1 + offset and starts a new commit unless the first is still pending in its effect cycle.
    runner = fresh_runner()
    for number in (1, 2, 3) if next_region else (1, 2):
        runner.send_frames([frame(number, [charged_word(20 + lane)]) for lane in range(F.LANES)])
    model = runner.model
    while not (model.regions and model.receiver.open):
        runner.step()
    runner.write(C.COMMIT, 1)
    runner.run(4)
    assert model.config.pending and model.receiver.open

    written = model.regions[0].t0 + F.INTERVAL + 1 + offset
    runner.run(written - 1 - runner.cycle)
    runner.write(C.COMMIT, 1)
    runner.run(2)
    commit = reads_by_cycle(runner, C.COMMIT, 2 * F.INTERVAL)
    t0 = [result.t0 for result in model.regions]
    assert t0[1] == t0[0] + F.INTERVAL
    pending = [cycle for cycle, value in commit.items() if value]
    if offset < 0:
        assert pending == [t0[1] + 1]
    elif next_region:
        assert model.regions[2].closed.open_cycle == t0[1] + 1
        assert pending == list(range(written + 2, t0[2] + 2))
    else:
        assert pending == []


def test_default_mode_region_and_cdf_bank_swap():
    runner = fresh_runner()
    load_default_mode(runner)
    runner.run_until_idle()
    status, _ = runner.model.config.read(C.STATUS)
    assert status & 4 and not status & 8
    generator = RegionGenerator(13)
    run_regions(runner, [generator.region("typical") for _ in range(3)])
    assert all(not r.record.bypass for r in runner.model.regions)
    runner.write(C.CTRL, 0x4000)
    runner.write(C.COMMIT, 1)
    runner.run(10)
    status, _ = runner.model.config.read(C.STATUS)
    assert status & 4


def test_output_backpressure_drops_and_loses_frames():
    runner = fresh_runner()
    generator = RegionGenerator(14)
    runner.out_ready = lambda cycle, lane: lane == 1
    empty = [{"number": n, "words": []} for n in range(3)]
    full = [dict(generator.region("full"), number=3 + n) for n in range(3)]
    run_regions(runner, empty + full)
    runner.out_ready = lambda cycle, lane: True
    run_regions(runner, [{"number": 6, "words": []}])

    counters = runner.model.config.counters
    assert counters[C.CNT_LOST0] == 2 and counters[C.CNT_BP0] == 1
    assert counters[C.CNT_DROP0] == 3 * 32 - 4 and counters[C.CNT_DROP0 + 1] == 0
    trailers = [decode_trailer(f[-1]) for f in runner.frames(0)]
    assert [t["region"] for t in trailers] == [0, 1, 2, 3, 6]
    assert F.FLG_BP in trailers[2]["flags"] and F.FLG_BP not in trailers[1]["flags"]
    assert F.FLG_DROPPED in trailers[3]["flags"] and trailers[3]["lane_count"] == 4
    assert F.FLG_LOST in trailers[4]["flags"] and F.FLG_LOST not in trailers[3]["flags"]
    assert runner.model.config.lost[0]
    runner.write(C.STATUS, 0x10)
    runner.run(4)
    assert not runner.model.config.lost[0]


def test_input_buffer_fills_behind_a_held_lane():
    runner = fresh_runner()
    frames = [frame(1, [charged_word(5)] * (2 if lane else 20)) for lane in range(F.LANES)]
    runner.send_frames(frames)
    runner.send_frames([frame(2, [charged_word(5)]) for _ in range(F.LANES)])
    runner.run_until_idle()
    first, second = runner.model.regions[:2]
    # sync word, frame 1 of four words, frame 2 of three
    accepts = runner.accept_cycles[1]
    assert accepts[5] == accepts[4] + 1 and accepts[6] == accepts[5] + 1
    assert accepts[7] == first.t0 + 3
    assert second.closed.open_cycle == first.t0 + 1


def test_candidates_in_cycle_before_t0_are_kept():
    runner = fresh_runner()
    load_default_mode(runner)
    runner.run_until_idle(tail=5)
    filler = [frame(1, [charged_word(5, z0=300)]) for _ in range(4)]
    lane4 = frame(1, [charged_word(3, z0=300)] * 10 + [charged_word(900, 5, 5, 40)])
    lane5 = frame(1, [charged_word(3, z0=300)] * 10 + [neutral_word(50, 8, 8)])
    runner.send_frames(filler + [lane4, lane5])
    runner.run_until_idle()
    result = runner.model.regions[0]
    assert runner.accept_cycles[4][-1] == runner.accept_cycles[5][-1] == result.t0
    assert result.vertex_bin == (40 + 512) // 4 - 1
    assert result.neutrals[0].in_cone and result.neutrals[0].pairs[0].pt == 900


def test_watchdog_and_mask_entry_discards_are_counted():
    runner = fresh_runner()
    runner.write(C.WATCHDOG, 50)
    runner.write(C.LANE_MASK, 0x1F)
    runner.write(C.COMMIT, 1)
    runner.run(10)
    runner.send_frames([frame(1, [])] * 4)
    runner.run(120)
    # the silent lane was outside a frame, so only the six after reset
    assert runner.model.regions[0].closed.timeout
    assert runner.model.config.counters[C.CNT_DISCARD] == 6
    runner.write(C.LANE_MASK, 0x3F)
    runner.write(C.COMMIT, 1)
    runner.run(10)
    assert runner.model.receiver.lanes[5].discarding
    # the entry discard counts once its frame has ended
    runner.send(5, frame(2, [charged_word(3)]))
    runner.run(10)
    assert runner.model.config.counters[C.CNT_DISCARD] == 7


def test_last_occupancy_register():
    runner = fresh_runner()
    load_default_mode(runner, amode=True)
    runner.run_until_idle(tail=5)
    words = [charged_word(20 + k, z0=0) for k in range(10)] + [neutral_word(5, 3 * k) for k in range(4)]
    runner.send_frames(spread(2, words))
    runner.run_until_idle()
    value, error = runner.model.config.read(C.LAST_OCC)
    assert not error and value == 10 | 4 << 8 | 10 << 16 | 14 << 24


# REGISTER READ CYCLES
def reads_by_cycle(runner, address, cycles):
    """The value a read of one register returns for each first access cycle."""
    values = {}
    for _ in range(cycles):
        values[runner.cycle] = runner.model.config.read(address)[0]
        runner.step()
    return values


def test_status_shows_the_region_open_to_the_cycle_after_t0():
    runner = fresh_runner()
    runner.send_frames(spread(1, [charged_word(20 + k) for k in range(30)]))
    status = reads_by_cycle(runner, C.STATUS, 80)
    closed = runner.model.regions[0].closed
    shown = [cycle for cycle, value in status.items() if value & 2]
    assert shown == list(range(closed.open_cycle + 1, closed.t0 + 2))


def test_status_bank_changes_with_the_pending_bit():
    runner = fresh_runner()
    runner.send_frames(spread(1, [charged_word(20 + k) for k in range(60)]))
    runner.write(C.CDF0, 7)
    runner.write(C.COMMIT, 1)
    status = reads_by_cycle(runner, C.STATUS, 80)
    t0 = runner.model.regions[0].closed.t0
    pending = [cycle for cycle, value in status.items() if value & 1]
    assert pending and pending[-1] == t0 + 1
    assert status[t0 + 1] & 0xC == 0x8
    assert status[t0 + 2] & 0xC == 0x4


def test_status_backpressure_is_the_flag_of_the_read_cycle():
    runner = fresh_runner()
    runner.write(C.BP_LIMIT, 2)
    runner.write(C.COMMIT, 1)
    runner.run_until_idle(tail=4)
    runner.out_ready = lambda cycle, lane: lane == 1 or cycle % 9 == 0
    runner.send_frames(spread(1, [charged_word(20 + k) for k in range(40)]))
    shown, flags = [], []
    for _ in range(F.LATENCY + 120):
        shown.append(bool(runner.model.config.read(C.STATUS)[0] & 0x40))
        runner.step()
        flags.append(runner.model.outputs[0].flag)
    assert any(flags) and shown == flags


def test_last_occupancy_loads_at_t0_plus_48():
    runner = fresh_runner()
    runner.send_frames(spread(1, [charged_word(20 + k) for k in range(5)]))
    runner.run_until_idle(tail=60)
    runner.send_frames(spread(2, [charged_word(20 + k) for k in range(9)]))
    occupancy = reads_by_cycle(runner, C.LAST_OCC, 100)
    t0 = runner.model.regions[1].closed.t0
    assert occupancy[t0 + 47] == 5 and occupancy[t0 + 48] == 9


def test_estimate_registers_change_at_t0_plus_149():
    runner = fresh_runner()
    runner.write(C.CTRL, (64 << 8) | 4)
    for zone in range(4):
        runner.write(C.PU_IVAR0 + 4 * zone, 5350)
    runner.write(C.COMMIT, 1)
    runner.run_until_idle(tail=4)
    runner.send_frames(spread(1, [charged_word(20 + k, z0=300) for k in range(6)]))
    ivars = reads_by_cycle(runner, C.PU_RIVAR0, 200)
    t0 = runner.model.regions[0].closed.t0
    assert ivars[t0 + 148] == 0xFFFF and ivars[t0 + 149] == 5350
