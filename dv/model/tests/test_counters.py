from avp_model import config as C
from avp_model import fields as F
from helpers import fresh_runner, load_default_mode, spread
from workload import RegionGenerator, frame


def read_at(runner, cycle, index):
    """Counter value of a read whose data is taken in the given cycle, its first access cycle."""
    while runner.cycle < cycle:
        runner.step()
    assert runner.apb_next <= cycle and not runner.apb
    runner.read(C.CNT0 + 4 * index)
    runner.run(2)
    return runner.apb_results[-1][1][0]


def write_at(runner, cycle, index):
    """A clearing write whose effect cycle is the given cycle."""
    while runner.cycle < cycle - 2:
        runner.step()
    runner.write(C.CNT0 + 4 * index, 0)
    runner.run(2)


def region_t0(runner, count):
    while len(runner.model.regions) < count:
        runner.step()
    return runner.model.regions[count - 1].t0


def test_region_counters_count_in_t0_plus_5():
    seen = []
    for offset in (6, 7):
        runner = fresh_runner()
        runner.send_frames([frame(1, [F.pack(5, 0, 0, 0, F.ID_CHHAD)] * 3) for _ in range(F.LANES)])
        t0 = region_t0(runner, 1)
        seen.append(read_at(runner, t0 + offset, C.CNT_REGIONS))
    assert seen == [0, 1]


def test_kept_charged_before_and_after():
    runner = fresh_runner()
    runner.send_frames([frame(1, [F.pack(5, 0, 0, 0, F.ID_CHHAD)] * 3) for _ in range(F.LANES)])
    t0 = region_t0(runner, 1)
    assert read_at(runner, t0 + 2, C.CNT_CH_KEPT) == 0
    assert read_at(runner, t0 + 8, C.CNT_CH_KEPT) == 18


def test_classify_and_beat_counters():
    runner = fresh_runner()
    load_default_mode(runner)
    runner.run_until_idle(tail=5)
    region = RegionGenerator(21).region("typical")
    runner.send_frames(spread(1, region["words"]))
    t0 = region_t0(runner, 1)
    result = runner.model.regions[0]
    assert read_at(runner, t0 + 48, C.CNT_PV) == 0
    assert read_at(runner, t0 + 51, C.CNT_ARRAY) == 128
    assert read_at(runner, t0 + 54, C.CNT_PV) == len(result.pv)
    assert [item[0] for item in runner.apb_results[-3:]] and runner.cycle == t0 + 56
    runner.run_until_idle()
    assert runner.model.config.counters[C.CNT_ARRAY] == F.ENGINE_CYCLES_PER_REGION
    slots = len(result.neutrals) + len(result.pileup)
    beats = -(-len(result.neighbors) // F.COLS)
    assert runner.model.config.counters[C.CNT_ENGINE] == F.COLS * slots * beats


def test_clear_keeps_the_events_of_its_own_cycle():
    for offset, expected in ((5, 1), (6, 0)):
        runner = fresh_runner()
        runner.send_frames([frame(1, [])] * F.LANES)
        t0 = region_t0(runner, 1)
        write_at(runner, t0 + offset, C.CNT_REGIONS)
        assert read_at(runner, t0 + 20, C.CNT_REGIONS) == expected


def test_discard_counts_after_its_tlast_is_taken():
    seen = []
    for offset in (7, 8):
        runner = fresh_runner()
        runner.send_frames([frame(1, [])] * F.LANES)
        runner.run_until_idle(tail=5)
        before = runner.model.config.counters[C.CNT_DISCARD]
        start = runner.cycle
        runner.send(2, frame(1, [F.pack(1, 0, 0, 0, F.ID_CHHAD)] * 3))
        # five words from start on, the tlast taken by the receiver in start + 5
        seen.append(read_at(runner, start + offset, C.CNT_DISCARD) - before)
        assert runner.accept_cycles[2][-5] == start
    assert seen == [0, 1]
