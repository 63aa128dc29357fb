from collections import Counter

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event
from cocotbext.axi import AxiStreamFrame

from avp_env import AvpTest
from avp_model import config as C
from avp_model import fields as F
from avp_sources import (BAD_FLAGS, WAIT_LIMIT, Traffic, bad_numbers, cycle_after, lane_steps, output_regions,
                         play_paced, play_region_held, play_streaming, source_done, timeouts, wait_until)
from workload import frame

TIMEOUT_US = 4000
FAULTY = 2
FIRST = 240
STEPS = 24
BEHIND_MAX = 8
LOSS_MAX = 8


class RealignTest(AvpTest):
    """Faults on single lanes in mid-traffic, judged at the ports by the recovery rules of the interface note.

    The watchdog keeps its reset value of 1,024 cycles, which covers every wait of the streaming cases here,
    so a streaming run expects no watchdog close.
    """

    held = False
    first = FIRST
    count = STEPS
    gaps = 0.05

    async def body(self):
        if self.gaps:
            self.bench.source_gaps(self.gaps, self.seed)
        self.bench.sink_backpressure(0.05, self.seed)
        self.start = len(self.scoreboard.results)
        steps = lane_steps(self, self.first, self.count)
        self.traffic = Traffic(steps, [self.first + step for step in range(self.count)])
        self.bad, self.closed = set(), set()
        self.inject()
        self.expected_numbers = list(self.traffic.numbers)
        await self.play()
        await self.drain()
        self.judge()

    def inject(self):
        raise NotImplementedError

    async def play(self):
        if self.held:
            await play_region_held(self, self.traffic)
        else:
            await play_streaming(self, self.traffic)

    def following(self, number, count):
        numbers = self.traffic.numbers
        step = numbers.index(number % 256)
        return numbers[step:step + count]

    # FAULTS AND THEIR OUTCOMES
    def lose(self, number, count, lane=FAULTY):
        self.traffic.lose(lane, number, count)
        regions = self.following(number, count + 1)
        if self.held:
            # The open region waits for the lane until the watchdog closes it, once for each lost frame but
            # the last. The lane then comes back one ahead and is held once.
            self.closed.update(regions[:count - 1])
            self.bad.update(regions[:count])
        elif count == 1:
            self.bad.add(number % 256)
        elif count <= LOSS_MAX:
            self.bad.update(regions)
        else:
            self.bad.update(self.following(number, len(self.traffic.numbers)))

    def repeat(self, number, times, lane=FAULTY):
        self.traffic.repeat(lane, number, times)

    def replay(self, number, count, lane=FAULTY):
        self.traffic.replay(lane, number, count)

    def wrong_number(self, number, sent_as, lane=FAULTY, corrupt=False):
        # A corrupted header numbered E + 1 is held once and then fails its CRC in the next region
        self.traffic.renumber(lane, number, sent_as, corrupt)
        self.bad.add(number % 256)
        if corrupt and (sent_as - number) % 256 == 1:
            self.bad.update(self.following(number, 2))

    # CHECKS
    def judge(self):
        board = self.scoreboard
        regions = output_regions(board, self.start)
        numbers = [region.number for region in regions]
        bad = [region.number for region in regions if region.bad]
        closed = [region.number for region in regions if region.closed]
        self.logger.info(f"regions {numbers}, bad {bad}, closed by the watchdog {closed}")
        model = board.results[self.start:]
        self.logger.info(f"model regions {[result.number for result in model]}, bad {bad_numbers(model)}, "
                         f"closed by the watchdog {timeouts(model)}")
        if numbers != self.expected_numbers:
            board.error(f"region numbers {numbers}, expected {self.expected_numbers}")
        expected_bad = [number for number in self.expected_numbers if number in self.bad]
        if bad != expected_bad:
            board.error(f"bad regions {bad}, expected {expected_bad}")
        expected_closed = [number for number in self.expected_numbers if number in self.closed]
        if closed != expected_closed:
            board.error(f"regions closed by the watchdog {closed}, expected {expected_closed}")
        for region in regions:
            if region.bad:
                continue
            foreign = set(region.candidates) - self.traffic.candidates(region.number)
            if foreign:
                board.error(f"good region {region.number} carries {len(foreign)} candidates that no lane sent "
                            f"for it, first {min(foreign):#018x}")


# TWO LOST FRAMES AND A REPLAY OF TWO
@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class StreamingLostPair(RealignTest):
    seed = 401

    def inject(self):
        self.lose(245, 2)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class StreamingReplayPair(RealignTest):
    seed = 402

    def inject(self):
        self.replay(245, 2)


# LOST BURSTS
class LostBursts(RealignTest):
    # The third burst spans the wrap from 255 to 0
    def inject(self):
        self.lose(244, 1)
        self.lose(248, 2)
        self.lose(254, 3)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class StreamingLostBursts(LostBursts):
    seed = 403


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RegionHeldLostBursts(LostBursts):
    seed = 404
    held = True


class LostMax(RealignTest):
    count = 20

    def inject(self):
        self.lose(244, LOSS_MAX)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class StreamingLostMax(LostMax):
    seed = 405


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RegionHeldLostMax(LostMax):
    seed = 406
    held = True


class LostBeyondMax(RealignTest):
    count = 20 + LOSS_MAX + 1

    def inject(self):
        lost = LOSS_MAX + 1
        last = self.first + self.count - 1 - lost
        if self.held:
            # Each watchdog close moves E on while the lane is silent, so its first header after the burst is
            # one ahead and is held once, as after any shorter burst. The row of the recovery table for more
            # than LOSS_MAX lost frames applies to streaming sources only.
            self.traffic.trim(range(F.LANES), last)
        else:
            # The source goes on after the burst, so the lane has frames numbered past the others' last one
            self.traffic.trim([lane for lane in range(F.LANES) if lane != FAULTY], last)
        self.traffic.numbers = self.traffic.numbers[:self.traffic.step_of(last) + 1]
        self.lose(244, lost)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class StreamingLostBeyondMax(LostBeyondMax):
    seed = 407


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RegionHeldLostBeyondMax(LostBeyondMax):
    seed = 408
    held = True


# REPEATS AND REPLAYS
class RepeatsAndReplays(RealignTest):
    # Every repeated header is behind and discarded, so no region is bad. The replay of two spans the wrap.
    count = 36

    def inject(self):
        self.repeat(243, 1)
        self.repeat(247, 2)
        self.repeat(251, 3)
        self.replay(1, 2)
        self.replay(14, BEHIND_MAX)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class StreamingRepeatsAndReplays(RepeatsAndReplays):
    seed = 409


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RegionHeldRepeatsAndReplays(RepeatsAndReplays):
    seed = 410
    held = True


# WRONG NUMBERS THAT PASS THE CRC
class WrongNumbers(RealignTest):
    # E + 1, E + 2, 100 ahead and E - 2
    def inject(self):
        self.wrong_number(244, 245)
        self.wrong_number(248, 250)
        self.wrong_number(252, 252 + 100)
        self.wrong_number(0, 254)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class StreamingWrongNumbers(WrongNumbers):
    seed = 411


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RegionHeldWrongNumbers(WrongNumbers):
    seed = 412
    held = True


# CORRUPTED HEADERS THAT FAIL THE CRC
class CorruptedHeaders(RealignTest):
    # E + 1, E + 2, 100 ahead and 100 behind
    def inject(self):
        self.wrong_number(244, 245, corrupt=True)
        self.wrong_number(249, 251, corrupt=True)
        self.wrong_number(253, 253 + 100, corrupt=True)
        self.wrong_number(1, 1 - 100, corrupt=True)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class StreamingCorruptedHeaders(CorruptedHeaders):
    seed = 413


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RegionHeldCorruptedHeaders(CorruptedHeaders):
    seed = 414
    held = True


# NUMBERING JUMPS
class CommonJumps(RealignTest):
    # Every lane restarts at 0 where 200 was due, and later every lane skips 8 and 9
    first = 190
    count = 30

    def inject(self):
        self.traffic.jump(200, 0)
        self.traffic.jump(8, 10)
        self.bad.update([0, 10])


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class StreamingCommonJumps(CommonJumps):
    seed = 415


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RegionHeldCommonJumps(CommonJumps):
    seed = 416
    held = True


# FAULTS ON TWO LANES IN NEARBY REGIONS
class TwoLanes(RealignTest):
    count = 28

    def inject(self):
        self.lose(244, 1, lane=1)
        self.lose(245, 1, lane=4)
        self.repeat(250, 1, lane=1)
        self.wrong_number(251, 250, lane=4)
        self.wrong_number(255, 1, lane=FAULTY)
        self.wrong_number(0, 1, lane=3, corrupt=True)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class StreamingTwoLanes(TwoLanes):
    seed = 417


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RegionHeldTwoLanes(TwoLanes):
    seed = 418
    held = True


# LONE RESTART, THEN DROPPED BY THE LANE MASK
class LoneRestart(RealignTest):
    # The lane alone restarts at 0 where 200 was due, a distance of 56, so every region is bad until the lane
    # mask drops it
    first = 190
    count = 24
    restart = 200
    bad_before_mask = 4

    def inject(self):
        self.traffic.jump(self.restart, 0, lanes=[FAULTY])

    async def play(self):
        board = self.scoreboard
        stream = cocotb.start_soon(super().play())
        await wait_until(self, lambda: sum(region.bad for region in output_regions(board, self.start, quiet=True))
                         >= self.bad_before_mask, f"{self.bad_before_mask} bad regions")
        await self.registers.write(C.LANE_MASK, 0x3F & ~(1 << FAULTY))
        await self.registers.write(C.COMMIT, 1)
        await self.registers.wait_commit()
        masked_after = len(board.results) - self.start
        numbers = self.traffic.numbers
        self.bad.update(numbers[numbers.index(self.restart):masked_after])
        self.logger.info(f"lane {FAULTY} left the mask after {masked_after} regions")
        await stream


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class StreamingLoneRestart(LoneRestart):
    seed = 419


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RegionHeldLoneRestart(LoneRestart):
    seed = 420
    held = True


# RESET IN MID-RECOVERY
BEHIND_LANES = (3, 4, 5)


class ResetTie(RealignTest):
    """Lane 2 has lost two frames, and the reset comes while lanes 3 to 5 are inside their frame of the open
    region and lanes 0 to 2 are not.

    After the reset every lane discards up to its first tlast, so lanes 3 to 5 go on with the next frame and
    lanes 0 to 2 with the one after it. The first region after the reset takes three frames of each number,
    the tie goes to the higher number and the region is bad, and lanes 3 to 5 discard their next frame as
    behind. The open region and the one after it never complete.
    """

    count = 20
    lost = 246

    def inject(self):
        traffic = self.traffic
        traffic.lose(FAULTY, self.lost, 2)
        numbers = traffic.numbers
        step = numbers.index(self.lost)
        if self.held:
            # The watchdog closes the region of the first lost frame, and the reset comes in the next one
            self.open_at_reset = numbers[step + 1]
            self.closed.add(self.lost)
            self.bad.add(self.lost)
        else:
            # The lane's first frame after the loss is taken two ahead, and its next one is held by confirmation
            self.open_at_reset = numbers[step + 2]
            self.bad.update(numbers[step:step + 2])
        reset_step = numbers.index(self.open_at_reset)
        for offset in range(3):
            self.even_split(reset_step + offset)
        for lane in BEHIND_LANES:
            traffic.lanes[lane][traffic.position(lane, self.open_at_reset)].sender = self.pause_after_header
        skipped = numbers[reset_step:reset_step + 2]
        self.tie = numbers[reset_step + 2]
        self.bad.add(self.tie)
        self.after_reset = [number for number in numbers if number not in skipped]

    def even_split(self, step):
        """Spread the candidates of a step over the lanes that send it, so every frame has some."""
        traffic = self.traffic
        frames = [(lane, sent) for lane in range(F.LANES) for sent in traffic.lanes[lane] if sent.step == step]
        words = [word for _, sent in frames for word in sent.words[1:-1]]
        for index, (_, sent) in enumerate(frames):
            part = words[index::len(frames)]
            sent.words = frame(sent.number, part, upper=sent.words[0] >> 8)
        if len(words) < 3 * len(frames):
            raise AssertionError(f"step {step} has only {len(words)} candidates for {len(frames)} frames")

    async def pause_after_header(self, source, words):
        # Stop the source right after the header, so the lane is inside its frame when the reset comes
        lane = self.bench.sources.index(source)
        await wait_until(self, lambda: source_done(source), f"lane {lane} finishing its frame")
        source.clear_pause_generator()
        source.pause = False
        source.send_nowait(AxiStreamFrame(list(words)))
        await wait_until(self, lambda: self.scoreboard.in_frame[lane], f"lane {lane} sending a header")
        source.pause = True
        self.paused.add(lane)
        await self.released.wait()
        source.pause = False

    def ready_for_reset(self):
        board = self.scoreboard
        if self.paused != set(BEHIND_LANES):
            return False
        before = self.traffic.numbers.index(self.open_at_reset)
        if any(len(board.output_frames[lane]) < self.start + before for lane in range(F.OUT_LANES)):
            return False
        return all(self.sent_whole(lane, self.open_at_reset)
                   for lane in range(F.LANES) if lane not in BEHIND_LANES and lane != FAULTY)

    def sent_whole(self, lane, number):
        board = self.scoreboard
        headers = [accepted for _, accepted in board.header_accepts[lane]]
        if number not in headers:
            return False
        return headers[-1] != number or not board.in_frame[lane]

    async def play(self):
        self.paused = set()
        self.released = Event()
        stream = cocotb.start_soon(super().play())
        await wait_until(self, self.ready_for_reset, "lanes in their phases for the reset")
        # Let the receiver take what it can, and the outputs of the completed regions leave
        await ClockCycles(self.dut.clk, 60)
        self.logger.info(f"reset in cycle {self.scoreboard.cycle} in region {self.open_at_reset}")
        await self.reset(sync=False)
        self.released.set()
        await stream

    def judge(self):
        self.expected_numbers = self.after_reset
        super().judge()


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class StreamingResetTie(ResetTie):
    seed = 421


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RegionHeldResetTie(ResetTie):
    seed = 422
    held = True


# UNALIGNED LANES AFTER RESET AND MASK ENTRY
LOST = LOSS_MAX + 1
REGNUM = {F.FLG_REGNUM}
ALL_LANES = tuple(range(F.LANES))
OTHER_LANES = tuple(lane for lane in ALL_LANES if lane != FAULTY)


class UnalignedTest(AvpTest):
    """Lane 2 beyond the windows of an aligned lane, realigned by a reset or by its return to the lane mask.

    Every lane sends its frame of step r from cycle 5 + 36 r after the start, with one to four candidates, at one
    word per cycle while tready is high, so a lost frame costs its link time. The sinks are always ready and the
    configuration keeps its reset values. The regions seen at the output ports must equal the model's, and the
    test states from the recovery rules of the interface note which of them are bad.
    """

    first = 220
    count = 40
    reset_after = None  # regions from the start to the reset in mid-traffic
    mask_out_after = None  # regions from the reset to the commit that drops lane 2
    mask_in_after = 8  # regions from that commit to the one that returns lane 2
    good_before = None  # good regions before the fault
    ahead_after_reset = None  # lane 2's number less the region number in the first region after the reset
    bad_after_reset = None
    ahead_at_entry = None
    bad_after_entry = None

    async def body(self):
        board = self.scoreboard
        self.bench.source_steady()
        self.start = len(board.results)
        self.start_frames = len(board.output_frames[0])
        self.marks = {}
        self.traffic = self.make_traffic()
        self.inject()
        player = cocotb.start_soon(play_paced(self, self.traffic, board.cycle))
        await self.events()
        await player
        await self.drain()
        self.judge()

    def make_traffic(self):
        steps = []
        for step in range(self.count):
            number = (self.first + step) % 256
            words = self.generator.candidates(14, 10)
            frames = []
            for _ in range(F.LANES):
                take = self.rng.randint(1, 4)
                frames.append(frame(number, words[:take], upper=self.rng.getrandbits(56)))
                words = words[take:]
            steps.append(frames)
        return Traffic(steps, [self.first + step for step in range(self.count)])

    def inject(self):
        raise NotImplementedError

    # RESET AND LANE MASK
    async def events(self):
        board = self.scoreboard
        if self.reset_after is None:
            return
        await self.regions_from(self.start, self.reset_after)
        # rst_n falls in the cycle after T0, before the receiver can take a word of the next region
        await self.reset(cycles=2, sync=False)
        self.marks["reset"] = len(board.results)
        self.reset_frames = [len(frames) for frames in board.output_frames]
        self.logger.info(f"reset after {self.marks['reset'] - self.start} regions")
        if self.mask_out_after is None:
            return
        await self.regions_from(self.marks["reset"], self.mask_out_after)
        self.marks["out"] = await self.commit_mask(0x3F & ~(1 << FAULTY))
        await self.regions_from(self.marks["out"], self.mask_in_after)
        self.marks["in"] = await self.commit_mask(0x3F)

    async def regions_from(self, start, count, limit=WAIT_LIMIT):
        """Return just after the scoreboard has sampled the T0 of region start + count."""
        board = self.scoreboard
        for _ in range(limit):
            if len(board.results) >= start + count:
                return
            await cycle_after(self, board.cycle + 1)
        board.error(f"region {start + count} did not complete within {limit} cycles")
        raise AssertionError(f"region {start + count} did not complete")

    async def commit_mask(self, mask, limit=WAIT_LIMIT):
        """Commit LANE_MASK and return the number of regions that completed before it took effect."""
        board = self.scoreboard
        await self.registers.write(C.LANE_MASK, mask)
        await self.registers.write(C.COMMIT, 1)
        for _ in range(limit):
            if board.model.config.lane_mask == mask:
                break
            await cycle_after(self, board.cycle + 1)
        else:
            board.error(f"the commit of LANE_MASK {mask:#04x} did not take effect within {limit} cycles")
            raise AssertionError("commit did not take effect")
        applied = len(board.results)
        await self.registers.wait_commit()
        self.logger.info(f"LANE_MASK {mask:#04x} from region {applied - self.start}")
        return applied

    # EXPECTED REGIONS
    def expected_before(self, length):
        """(first, last, bad flags or None when good, lanes) over the regions from the start to the reset."""
        return [(0, self.good_before, None, ALL_LANES), (self.good_before, length, REGNUM, ALL_LANES)]

    def expected_after(self, length):
        """The same over the regions after the reset."""
        spans = [(0, self.bad_after_reset, REGNUM, ALL_LANES)]
        if "out" not in self.marks:
            return spans + [(self.bad_after_reset, length, None, ALL_LANES)]
        out = self.marks["out"] - self.marks["reset"]
        entry = self.marks["in"] - self.marks["reset"]
        return spans + [
            (self.bad_after_reset, out, None, ALL_LANES),
            (out, entry, None, OTHER_LANES),
            (entry, entry + self.bad_after_entry, REGNUM, ALL_LANES),
            (entry + self.bad_after_entry, length, None, ALL_LANES),
        ]

    def offsets(self):
        """(model region index after the reset, lane 2's expected distance from the region number)."""
        checks = [(0, self.ahead_after_reset)]
        if "in" in self.marks:
            checks.append((self.marks["in"] - self.marks["reset"], self.ahead_at_entry))
        return checks

    # CHECKS
    def judge(self):
        board = self.scoreboard
        port = output_regions(board, self.start_frames)
        model = board.results[self.start:]
        if "reset" in self.marks:
            split = self.marks["reset"] - self.start
            if self.reset_frames[0] != self.reset_frames[1]:
                board.error(f"the output lanes had sent {self.reset_frames} frames at the reset")
            shown = self.reset_frames[0] - self.start_frames
            # The regions that completed shortly before the reset never leave the ports
            self.check_regions("before the reset", port[:shown], model[:split], prefix=True,
                               spans=self.expected_before(split))
            port, model = port[shown:], model[split:]
        self.check_regions("after the reset" if "reset" in self.marks else "from the start", port, model,
                           spans=self.expected_after(len(model)))
        for index, ahead in self.offsets():
            self.check_offset(model, index, ahead)

    def check_regions(self, what, port, model, spans, prefix=False):
        """Compare the regions at the ports with the model's, and the model's with the spans.

        Before a reset the ports show a prefix of the model's regions, because the regions in flight at the reset
        never leave the block.
        """
        board = self.scoreboard
        seen = [(region.number, sorted(region.flags)) for region in port]
        modelled = [(result.number, sorted(result.flags & BAD_FLAGS)) for result in model]
        self.logger.info(f"regions {what} (number, bad flags): {seen}")
        if seen != modelled[:len(seen)] or (not prefix and len(seen) != len(modelled)):
            board.error(f"regions {what} at the ports {seen}, model {modelled}")
        if not seen:
            board.error(f"no region {what} left the ports")
        for first, last, flags, lanes in spans:
            if first > last or last > len(model):
                board.error(f"regions {what} {first} to {last - 1} expected, the model has {len(model)}")
                continue
            for index in range(first, last):
                result = model[index]
                label = f"region {index} {what} (number {result.number})"
                bad = result.flags & BAD_FLAGS
                if flags is not None:
                    if bad != flags:
                        board.error(f"{label} has bad flags {sorted(bad)}, expected {sorted(flags)}")
                    continue
                if bad:
                    board.error(f"{label} is bad with {sorted(bad)}, expected good")
                    continue
                expected = self.sent_candidates(result.number, lanes)
                if index < len(port) and Counter(port[index].candidates) != expected:
                    board.error(f"{label} carries {len(port[index].candidates)} candidates, expected the "
                                f"{sum(expected.values())} that lanes {list(lanes)} sent for it")

    def sent_candidates(self, number, lanes):
        words = Counter()
        for lane in lanes:
            frames = [sent for sent in self.traffic.lanes[lane] if sent.number == number % 256 and sent.clean]
            if frames:
                words.update(frames[-1].candidates)
        return words

    def check_offset(self, model, index, ahead):
        # A check on the stimulus, so that a change of its timing does not pass for a fault of the design
        board = self.scoreboard
        for result in model[index:]:
            header = result.closed.headers.get(FAULTY)
            if header is None:
                continue
            seen = (header - result.number + 128) % 256 - 128
            if seen != ahead:
                board.error(f"lane {FAULTY} is {seen} frames from region {result.number} in the model, "
                            f"the test is written for {ahead}")
            return
        board.error(f"lane {FAULTY} has no header in the model from region {index} on")


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class UnalignedLostBurst(UnalignedTest):
    """Lane 2 loses LOSS_MAX + 1 frames on the link, and every region after them is bad until the reset.

    Each lane loses its next frame at the reset, so lane 2 is still nine frames ahead of the others, which costs
    k + 2 bad regions after the reset with k = 9. Outside the mask lane 2 drains the backlog of its held frames
    and is back on its slots. It enters the mask between two frames, discards the whole next one and is then ten
    frames ahead, which costs k + 1 bad regions with k = 10.
    """

    seed = 431
    count = 80
    reset_after = 16
    mask_out_after = 30
    good_before = 3
    ahead_after_reset = LOST
    bad_after_reset = LOST + 2
    ahead_at_entry = LOST + 1
    bad_after_entry = LOST + 2

    def inject(self):
        self.traffic.lose(FAULTY, self.first + self.good_before, LOST)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class UnalignedReplay(UnalignedTest):
    """Lane 2 sends its frames 3 to 11 again after frame 11 and goes on nine frames behind, and every region
    from the replay on is bad until the reset.

    After the reset only the first region is bad, because R is invalid there and the lanes disagree. Lane 2
    then discards its frames up to E, and the region waits for their link time, so the other lanes come out of
    it nine slots late. Lane 2 enters the mask between two frames and discards the whole next one, so it comes
    back one frame ahead of them, and its header is held once, which costs one bad region.
    """

    seed = 432
    count = 80
    reset_after = 16
    mask_out_after = 30
    good_before = 12
    ahead_after_reset = -LOST
    bad_after_reset = 1
    ahead_at_entry = 1
    bad_after_entry = 1

    def inject(self):
        self.traffic.replay(FAULTY, self.first + self.good_before, LOST)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class UnalignedRenumbering(UnalignedTest):
    """Lane 2's source alone numbers its frames 20 ahead from frame 5 on, and every region is bad from there
    until the reset, after which the lane costs k + 2 bad regions with k = 20."""

    seed = 433
    count = 40
    reset_after = 10
    good_before = 5
    jump = 20
    ahead_after_reset = jump
    bad_after_reset = jump + 2

    def inject(self):
        renumbered = self.first + self.good_before
        self.traffic.jump(renumbered, renumbered + self.jump, lanes=[FAULTY])
        # The lane ends with the others' last number
        self.traffic.lanes[FAULTY] = [sent for sent in self.traffic.lanes[FAULTY]
                                      if sent.step < self.count - self.jump]


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class UnalignedAfterCrcError(UnalignedTest):
    """After the reset at the start, lane 2's first frame at d = 0 fails its CRC, and LOSS_MAX + 1 frames are
    lost right after it.

    The lane is still unaligned, so its first header after the loss is taken and records a = 9, and the next one
    is held for nine regions, k + 1 bad regions after the CRC error. That header is taken at d = 0 and aligns
    the lane, so a replay of BEHIND_MAX + 1 frames later is taken, and every region from it is bad.
    """

    seed = 434
    count = 27
    replayed = 23  # step of the frame before which lane 2 replays

    def inject(self):
        traffic = self.traffic
        failed = traffic.lanes[FAULTY][traffic.position(FAULTY, self.first + 1)]
        failed.words[-1] ^= 1
        failed.clean = False
        traffic.lose(FAULTY, self.first + 2, LOST)
        traffic.replay(FAULTY, self.first + self.replayed, LOST)
        # The lane ends with the others' last region, nine frames behind
        del traffic.lanes[FAULTY][-LOST:]

    def expected_after(self, length):
        realigned = 2 + LOST + 1
        return [
            (0, 1, None, ALL_LANES),
            (1, 2, {F.FLG_CRC}, ALL_LANES),
            (2, realigned, REGNUM, ALL_LANES),
            (realigned, self.replayed, None, ALL_LANES),
            (self.replayed, length, REGNUM, ALL_LANES),
        ]

    def offsets(self):
        return [(2, LOST)]


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class UnalignedFarReplay(UnalignedTest):
    """Lane 2 sends its frames 2 to 21 again after frame 21 and goes on 20 frames behind, and every region from
    the replay on is bad until the reset.

    After the reset only the first region is bad, because R is invalid there and the lanes disagree. The lane's
    next header is then more than BEHIND_MAX + m behind while the other lanes take their frames at E, so it is
    discarded as behind. The lane discards its frames up to E, and the region waits for their link time of about
    720 cycles, less than WATCHDOG, so no further region is bad.
    """

    seed = 435
    count = 64
    reset_after = 30
    good_before = 22
    far = 20
    ahead_after_reset = -far
    bad_after_reset = 1

    def inject(self):
        self.traffic.replay(FAULTY, self.first + self.good_before, self.far)


# COMMON JUMPS OF UNALIGNED LANES
JUMPED_FRAMES = 6
ENTERING = (1, 2, 3, 4, 5)  # lanes that enter the mask in the lane mask cases


class CommonJumpTest(UnalignedTest):
    """Every lane's source jumps to a new numbering at the same frame while some or all lanes are unaligned.

    Every frame has zero to three candidates and the right CRC, and each lane sends one word per cycle while
    tready is high. The sinks are always ready and the configuration keeps its reset values, LANE_MASK aside.
    The jump puts the lanes' first frame at E + jump, and the next frames follow it in order.
    """

    jump = None
    pacing = "paced"  # or "streaming" and "held", the source kinds of the interface note

    async def body(self):
        self.bench.source_steady()
        self.traffic = Traffic([], [])
        self.lead = []  # (number, lanes) of the good regions before the jump
        steps, numbers = await self.lead_in()
        expected = (self.lead[-1][0] + 1) % 256
        self.jumped = [(expected + self.jump + offset) % 256 for offset in range(JUMPED_FRAMES)]
        self.logger.info(f"E is {expected} and the lanes jump to {self.jumped[0]}")
        steps += [self.step_frames(number) for number in self.jumped]
        await self.play(steps, numbers + self.jumped)
        await self.drain()
        self.judge()

    async def lead_in(self):
        """Bring the lanes to the state before the jump, and return the steps that lead up to it."""
        raise NotImplementedError

    # STIMULUS
    def step_frames(self, number, lanes=ALL_LANES):
        words = self.generator.candidates(9, 9)
        frames = [None] * F.LANES
        for lane in lanes:
            take = self.rng.randint(0, 3)
            frames[lane] = frame(number, words[:take], upper=self.rng.getrandbits(56))
            words = words[take:]
        return frames

    def one_word_frames(self, lanes):
        number = self.rng.randrange(256)
        return [[F.header_word(number, self.rng.getrandbits(56))] if lane in lanes else None
                for lane in range(F.LANES)], number

    async def play(self, steps, numbers):
        traffic = Traffic(steps, numbers)
        for lane, frames in enumerate(traffic.lanes):
            for sent in frames:
                # A one-word frame carries no CRC
                sent.clean = len(sent.words) > 1
            self.traffic.lanes[lane] += frames
        if self.pacing == "streaming":
            await play_streaming(self, traffic)
        elif self.pacing == "held":
            await play_region_held(self, traffic)
        else:
            await play_paced(self, traffic, self.scoreboard.cycle)

    # CHECKS
    def judge(self):
        board = self.scoreboard
        port = output_regions(board, self.start_frames)
        model = board.results[self.start:]
        lead = len(self.lead)
        expected = [number for number, _ in self.lead] + self.jumped
        numbers = [region.number for region in port]
        if numbers != expected:
            board.error(f"regions {numbers} at the ports, expected {expected}")
        bad = [region.number for region in port if region.bad]
        if len(bad) > 2:
            board.error(f"{len(bad)} bad regions at the ports ({bad}), a common jump may cost two at most")
        spans = [(index, index + 1, None, lanes) for index, (_, lanes) in enumerate(self.lead)]
        spans += [(lead, lead + 1, REGNUM, ALL_LANES), (lead + 1, len(expected), None, ALL_LANES)]
        self.check_regions("of the run", port, model, spans=spans)


class ResetRestart(CommonJumpTest):
    """rst_n is low for one to three cycles, and every lane sends a one-word frame, which it discards as its first
    tlast, and then a frame numbered X. R is invalid at the first region, so it takes every lane's frame and is
    good, and E = X + 1 with no lane aligned. Every lane then jumps.

    A jump ahead is taken by the loss window of an unaligned lane, and a jump of more than BEHIND_MAX behind is
    far behind on every lane. No lane is at E, so the far-behind headers are taken once every lane has shown
    its header. In both cases the plurality rule gives the region of the jumped frames their number, which is
    not E, so that region alone is bad with bit 36 and the next region has the new numbering. The five regions
    after it carry every lane's candidates.
    """

    async def lead_in(self):
        board = self.scoreboard
        sources = self.bench.sources
        await wait_until(self, lambda: all(source_done(source) for source in sources), "the sync frames leaving")
        cycles = self.rng.randint(1, 3)
        await self.reset(cycles=cycles, sync=False)
        self.logger.info(f"rst_n low for {cycles} cycles")
        self.start = len(board.results)
        self.start_frames = len(board.output_frames[0])
        first = self.rng.randrange(256)
        discarded, number = self.one_word_frames(ALL_LANES)
        self.lead.append((first, ALL_LANES))
        return [discarded, self.step_frames(first)], [number, first]


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class ResetRestartBehind40(ResetRestart):
    """The lanes jump to E - 40. Region E - 40 is bad with bit 36, and E - 39 to E - 35 are good."""

    seed = 441
    jump = -40


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class ResetRestartBehind9(ResetRestart):
    """The lanes jump to E - 9, one frame beyond the behind window at m = 0. Region E - 9 is bad with bit 36,
    and E - 8 to E - 4 are good."""

    seed = 442
    jump = -BEHIND_MAX - 1


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class ResetRestartBehind100(ResetRestart):
    """The lanes jump to E - 100. Region E - 100 is bad with bit 36, and E - 99 to E - 95 are good."""

    seed = 443
    jump = -100


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class ResetRestartAhead2(ResetRestart):
    """The lanes jump to E + 2. Region E + 2 is bad with bit 36, and E + 3 to E + 7 are good."""

    seed = 444
    jump = 2


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class ResetRestartAhead40(ResetRestart):
    """The lanes jump to E + 40. Region E + 40 is bad with bit 36, and E + 41 to E + 45 are good."""

    seed = 445
    jump = 40


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class StreamingResetRestart(ResetRestart):
    """Streaming sources, and the lanes jump to E - 40. Every jumped header waits in its buffer until region X
    completes, so all six are judged together. Region E - 40 is bad with bit 36, and E - 39 to E - 35 are
    good."""

    seed = 446
    jump = -40
    pacing = "streaming"


class MaskEntryRestart(CommonJumpTest):
    """LANE_MASK 0x01 is committed and lane 0 alone sends three frames with consecutive numbers, so the first
    region is good with R invalid and the second aligns lane 0. LANE_MASK 0x3F is committed, and lanes 1 to 5
    each send a one-word frame, which they discard at mask entry. R stays valid because lane 0 is aligned, and
    every lane then jumps.

    Lane 0 takes its jumped frame by the last row of the header table, because the jump is beyond both windows of
    an aligned lane. On lanes 1 to 5 a jump ahead is taken by the loss window of an unaligned lane, and a jump
    of more than BEHIND_MAX behind is far behind and taken once every lane has shown its header, since lane 0
    took no frame at E. The region of the jumped frames alone is bad with bit 36, and the five regions after it
    carry every lane's candidates.
    """

    async def lead_in(self):
        board = self.scoreboard
        self.start = len(board.results)
        self.start_frames = len(board.output_frames[0])
        await self.commit_mask(0x01)
        first = self.rng.randrange(256)
        numbers = [(first + step) % 256 for step in range(3)]
        self.lead = [(number, (0,)) for number in numbers]
        await self.play([self.step_frames(number, lanes=(0,)) for number in numbers], numbers)
        await self.regions_from(self.start, len(numbers))
        await self.commit_mask(0x3F)
        discarded, number = self.one_word_frames(ENTERING)
        return [discarded], [number]


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class MaskEntryRestartBehind40(MaskEntryRestart):
    """The lanes jump to E - 40. Region E - 40 is bad with bit 36, and E - 39 to E - 35 are good."""

    seed = 447
    jump = -40


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class MaskEntryRestartAhead40(MaskEntryRestart):
    """The lanes jump to E + 40. Region E + 40 is bad with bit 36, and E + 41 to E + 45 are good."""

    seed = 448
    jump = 40


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RegionHeldMaskEntryRestart(MaskEntryRestart):
    """Region-held sources, and the lanes jump to E - 40. Region E - 40 is bad with bit 36, and E - 39 to
    E - 35 are good."""

    seed = 449
    jump = -40
    pacing = "held"


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class StreamingMaskEntryRestart(MaskEntryRestart):
    """Streaming sources, and the lanes jump to E - 40. Lane 0 takes its jumped header while lanes 1 to 5 are
    still discarding their one-word frames, and theirs follow a cycle later. Region E - 40 is bad with bit 36,
    and E - 39 to E - 35 are good."""

    seed = 450
    jump = -40
    pacing = "streaming"
