from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiStreamFrame

from avp_model import fields as F
from workload import frame

BAD_FLAGS = {F.FLG_CRC, F.FLG_REGNUM, F.FLG_TIMEOUT}
QUEUED_FRAMES = 2
WAIT_LIMIT = 20000


def lane_steps(test, first, count, occupancy="quarter"):
    """Frames of consecutive regions, steps[step][lane], split at random over the lanes."""
    steps = []
    for step in range(count):
        number = (first + step) % 256
        words = test.generator.region(occupancy)["words"]
        split = [[] for _ in range(F.LANES)]
        for word in words:
            split[test.rng.randrange(F.LANES)].append(word)
        steps.append([frame(number, part, upper=test.rng.getrandbits(56)) for part in split])
    return steps


def lane_frames(steps, lane):
    return [frames[lane] for frames in steps]


def set_lane(steps, lane, frames):
    """Put a lane's frames back, one per step, adding steps for a lane that grew."""
    while len(steps) < len(frames):
        steps.append([None] * F.LANES)
    for step in range(len(steps)):
        steps[step][lane] = frames[step] if step < len(frames) else None


def renumber(words, number):
    return frame(number, words[1:-1], upper=words[0] >> 8)


async def cycle_after(test, cycle):
    """Return just after the scoreboard has sampled the given cycle."""
    while test.scoreboard.cycle < cycle:
        await FallingEdge(test.dut.clk)
        await Timer(1, unit="ps")


async def wait_until(test, predicate, what, limit=WAIT_LIMIT):
    """Wait for a condition, and end the test when it does not come within the limit."""
    for _ in range(limit):
        if predicate():
            return
        await RisingEdge(test.dut.clk)
    test.scoreboard.error(f"{what} did not happen within {limit} cycles")
    raise AssertionError(f"{what} did not happen within {limit} cycles")


def source_done(source):
    return source.empty() and not source.active


async def play(test, steps, lockstep=False, custom=None):
    """Send the steps with independent sources or with sources that wait for every lane.

    custom maps (lane, step) to a coroutine function that sends that frame itself.
    """
    custom = custom or {}
    sources = test.bench.sources

    async def send(lane, step, words):
        if (lane, step) in custom:
            await custom[(lane, step)](sources[lane], words)
        elif words is not None:
            sources[lane].send_nowait(AxiStreamFrame(list(words)))

    if lockstep:
        for step, frames in enumerate(steps):
            tasks = [cocotb.start_soon(send(lane, step, words)) for lane, words in enumerate(frames)]
            for task in tasks:
                await task
            await wait_until(test, lambda: all(source_done(source) for source in sources),
                             f"every lane finishing step {step}")
        return

    async def stream(lane):
        for step, frames in enumerate(steps):
            await wait_until(test, lambda: sources[lane].queue_occupancy_frames < QUEUED_FRAMES,
                             f"lane {lane} taking frame {step}")
            await send(lane, step, frames[lane])

    tasks = [cocotb.start_soon(stream(lane)) for lane in range(F.LANES)]
    for task in tasks:
        await task


def bad_numbers(results):
    return [result.number for result in results if result.flags & BAD_FLAGS]


def timeouts(results):
    return [result.number for result in results if F.FLG_TIMEOUT in result.flags]


# TRAFFIC WITH A RECORD OF WHAT EACH LANE SENT
CANDIDATE_MASK = (1 << 58) - 1


@dataclass
class Sent:
    step: int  # region step of the source in which the frame is sent
    number: int  # number in the header
    words: list
    clean: bool = True
    sender: object = None  # coroutine function (source, words) that sends the frame itself

    @property
    def candidates(self):
        return [word & CANDIDATE_MASK for word in self.words[1:-1]]


class Traffic:
    """Frames of every lane in sending order, each with its region step and its header number."""

    def __init__(self, steps, numbers):
        self.numbers = [number % 256 for number in numbers]
        self.lanes = [[Sent(step, self.numbers[step], list(frames[lane]))
                       for step, frames in enumerate(steps) if frames[lane] is not None]
                      for lane in range(F.LANES)]

    @property
    def steps(self):
        return max(sent.step for frames in self.lanes for sent in frames) + 1

    def step_of(self, number):
        return self.numbers.index(number % 256)

    def position(self, lane, number):
        step = self.step_of(number)
        for position, sent in enumerate(self.lanes[lane]):
            if sent.step == step and sent.number == number % 256:
                return position
        raise ValueError(f"lane {lane} sends no frame {number % 256} in its own step")

    # FAULTS
    def lose(self, lane, number, count=1):
        position = self.position(lane, number)
        del self.lanes[lane][position:position + count]

    def repeat(self, lane, number, times=1):
        """Send the lane's frame again, times over, in the next step before the next frame."""
        position = self.position(lane, number)
        original = self.lanes[lane][position]
        copies = [Sent(original.step + 1, original.number, list(original.words)) for _ in range(times)]
        self.lanes[lane][position + 1:position + 1] = copies

    def replay(self, lane, number, count):
        """Send the lane's last count frames again before its frame of number, in the step of that frame."""
        position = self.position(lane, number)
        step = self.lanes[lane][position].step
        copies = [Sent(step, sent.number, list(sent.words)) for sent in self.lanes[lane][position - count:position]]
        self.lanes[lane][position:position] = copies

    def renumber(self, lane, number, sent_as, corrupt=False):
        """Give the lane's frame another header number, keeping the CRC of the original header when corrupt."""
        sent = self.lanes[lane][self.position(lane, number)]
        sent.number = sent_as % 256
        sent.clean = not corrupt
        if corrupt:
            sent.words[0] = (sent.words[0] & ~0xFF) | sent.number
        else:
            sent.words = frame(sent.number, sent.words[1:-1], upper=sent.words[0] >> 8)

    def jump(self, number, sent_as, lanes=range(F.LANES)):
        """Renumber the lanes' frames from the step of number on, counting up from sent_as."""
        step = self.step_of(number)
        for lane in lanes:
            for sent in self.lanes[lane]:
                if sent.step >= step:
                    sent.number = (sent_as + sent.step - step) % 256
                    sent.words = frame(sent.number, sent.words[1:-1], upper=sent.words[0] >> 8)
        if len(lanes) == F.LANES:
            self.numbers[step:] = [(sent_as + offset) % 256 for offset in range(len(self.numbers) - step)]

    def trim(self, lanes, last):
        """Drop the frames of the given lanes from the step of number last + 1 on."""
        step = self.step_of(last) + 1
        for lane in lanes:
            self.lanes[lane] = [sent for sent in self.lanes[lane] if sent.step < step]

    # RECORD
    def candidates(self, number):
        """Candidate words of every frame numbered number that passes its CRC, with bits 63:58 cleared."""
        return {word for frames in self.lanes for sent in frames if sent.number == number % 256 and sent.clean
                for word in sent.candidates}


async def _send(source, sent):
    if sent.sender is not None:
        await sent.sender(source, list(sent.words))
    else:
        source.send_nowait(AxiStreamFrame(list(sent.words)))


async def play_streaming(test, traffic):
    """Every lane sends its frames in order as fast as its tready allows."""
    sources = test.bench.sources

    async def stream(lane):
        for index, sent in enumerate(traffic.lanes[lane]):
            await wait_until(test, lambda: sources[lane].queue_occupancy_frames < QUEUED_FRAMES,
                             f"lane {lane} taking frame {index}")
            await _send(sources[lane], sent)

    tasks = [cocotb.start_soon(stream(lane)) for lane in range(F.LANES)]
    for task in tasks:
        await task


async def play_paced(test, traffic, origin, interval=F.INTERVAL, offset=5):
    """Every lane sends each frame from the cycle of its slot on, as fast as its tready allows.

    A frame's slot is its step, or the slot after the lane's previous frame when that is later. A lost frame
    therefore leaves its slot empty on the link, and a replayed frame takes a slot of its own.
    """
    sources = test.bench.sources
    board = test.scoreboard

    async def stream(lane):
        slot = -1
        for sent in traffic.lanes[lane]:
            slot = max(slot + 1, sent.step)
            while board.cycle < origin + offset + interval * slot:
                await RisingEdge(test.dut.clk)
            await _send(sources[lane], sent)

    tasks = [cocotb.start_soon(stream(lane)) for lane in range(F.LANES)]
    for task in tasks:
        await task


async def play_region_held(test, traffic):
    """Every lane sends its frames of a region step, and every word of them is accepted, before the next step."""
    sources = test.bench.sources

    async def send_step(lane, step):
        for sent in traffic.lanes[lane]:
            if sent.step == step:
                await _send(sources[lane], sent)

    for step in range(traffic.steps):
        tasks = [cocotb.start_soon(send_step(lane, step)) for lane in range(F.LANES)]
        for task in tasks:
            await task
        await wait_until(test, lambda: all(source_done(source) for source in sources),
                         f"every lane finishing step {step}")


# OUTPUT REGIONS AS SEEN AT THE PORTS
@dataclass
class OutputRegion:
    number: int
    flags: set
    candidates: list

    @property
    def bad(self):
        return bool(self.flags & BAD_FLAGS)

    @property
    def closed(self):
        return F.FLG_TIMEOUT in self.flags


def output_regions(board, start=0, quiet=False):
    """Regions from the output trailers of both lanes, from the start-th frame of each lane on."""
    frames = [board.output_frames[lane][start:] for lane in range(F.OUT_LANES)]
    regions = []
    for index in range(max(len(lane_frames) for lane_frames in frames)):
        pair = [lane_frames[index] if index < len(lane_frames) else None for lane_frames in frames]
        trailers = [trailer for _, trailer in filter(None, pair)]
        numbers = {trailer & 0xFF for trailer in trailers}
        flags = {bit for trailer in trailers for bit in BAD_FLAGS if (trailer >> bit) & 1}
        if (None in pair or len(numbers) != 1) and not quiet:
            board.error(f"output frame {start + index} differs between the lanes: "
                        f"{[None if item is None else hex(item[1]) for item in pair]}")
        words = [word for item in filter(None, pair) for word in item[0]]
        regions.append(OutputRegion(min(numbers), flags, words))
    return regions
