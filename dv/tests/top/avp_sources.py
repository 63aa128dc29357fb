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
