import pyuvm

from avp_env import AvpTest
from avp_sources import Traffic, lane_steps, output_regions, play_region_held, play_streaming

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
