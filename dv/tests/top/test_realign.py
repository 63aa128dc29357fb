import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event
from cocotbext.axi import AxiStreamFrame

from avp_env import AvpTest
from avp_model import config as C
from avp_model import fields as F
from avp_sources import (Traffic, bad_numbers, lane_steps, output_regions, play_region_held, play_streaming,
                         source_done, timeouts, wait_until)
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
