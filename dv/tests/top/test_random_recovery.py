import copy
import random
from collections import Counter
from dataclasses import dataclass

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event, RisingEdge
from cocotbext.axi import AxiStreamFrame

from avp_env import AvpTest
from avp_model import config as C
from avp_model import fields as F
from avp_sources import (BAD_FLAGS, CANDIDATE_MASK, WAIT_LIMIT, Sent, Traffic, cycle_after, play_paced,
                         play_region_held, play_streaming, source_done, wait_until)
from workload import frame

TIMEOUT_US = 6000
REGIONS_PER_TEST = 400
EPISODES_MAX = 120
BEHIND_MAX = 8
LOSS_MAX = 8
ALL_LANES = (1 << F.LANES) - 1
BAD_AFTER_JUMP_MAX = 2
COUNTERS = [C.CNT_REGIONS, C.CNT_BAD, C.CNT_WATCHDOG, C.CNT_DISCARD] + list(range(C.CNT_CRC0, C.CNT_REGNUM0 + F.LANES))

PACINGS = ["streaming", "paced", "held"]
SINK_SHARES = [0.0, 0.0, 0.1, 0.3]
SOURCE_SHARES = [0.0, 0.0, 0.05, 0.2]
JUMP_SIZES = {
    "ahead_small": (1, LOSS_MAX),
    "ahead_large": (LOSS_MAX + 1, 127),
    "behind_small": (-BEHIND_MAX, -1),
    "behind_large": (-128, -BEHIND_MAX - 1),
}
JUMP_WEIGHTS = [20, 15, 20, 45]
SKEWS = [0, 0, 1, 2, 3, 5, 10, 30]  # cycles


class Throttle:
    """Pause generator for the sinks or sources, with a share and a full stall that can change while it runs."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.share = 0.0
        self.stalled = False

    def __iter__(self):
        while True:
            yield self.stalled or (self.share > 0 and self.rng.random() < self.share)


@dataclass
class PortRegion:
    number: int
    flags: set
    words: Counter
    passed: int
    dropped: bool

    @property
    def bad(self):
        return bool(self.flags & BAD_FLAGS)

    def carries(self, words):
        # Words dropped at a full output FIFO leave the trailer's count of passed candidates to compare
        if self.dropped:
            return not (self.words - words) and self.passed == sum(words.values())
        return self.words == words


@dataclass
class Jump:
    label: str
    step: int  # first step whose frames carry the new numbers
    before: int  # step of the last region before the jump
    lanes_before: tuple
    shift: int


def port_region(pair):
    trailers = [F.decode_trailer(trailer) for _, trailer in pair]
    words = Counter(word & CANDIDATE_MASK for data, _ in pair for word in data)
    return PortRegion(trailers[0]["region"], {bit for trailer in trailers for bit in trailer["flags"]} & BAD_FLAGS,
                      words, trailers[0]["passed"], any(F.FLG_DROPPED in trailer["flags"] for trailer in trailers))


def part(traffic, first, last):
    """The frames of the steps first to last - 1, keeping their step numbers."""
    piece = copy.copy(traffic)
    piece.lanes = [[sent for sent in frames if first <= sent.step < last] for frames in traffic.lanes]
    return piece


class RecoveryRegression(AvpTest):
    """Resets, lane mask changes, common jumps and lone-lane faults mixed in episodes of a few to some tens of
    regions, each with its own pacing of the sources and backpressure of the sinks.

    The scoreboard holds tready and every output word to the model. After a common jump of every lane, with no
    other fault in its stretch, the regions at the ports must give at most two bad regions before a good one that
    carries every lane's candidates under the new numbering. The configuration keeps its reset values (bypass,
    K = 64, WATCHDOG = 1,024) apart from the lane mask.
    """

    seed = 0

    # TEST
    async def body(self):
        board = self.scoreboard
        self.sink_throttle = Throttle(self.seed * 7919 + 1)
        self.source_throttle = Throttle(self.seed * 7919 + 2)
        for sink in self.bench.sinks:
            sink.set_pause_generator(iter(self.sink_throttle))
        for source in self.bench.sources:
            source.set_pause_generator(iter(self.source_throttle))
        self.fresh = True  # the reset before the body ends with one-word frames on every lane
        self.healthy = False
        self.episodes = Counter()
        self.jumps_checked = Counter()
        self.bad_after_jumps = Counter()
        self.repairs = Counter()
        self.stall = None

        start = len(board.results)
        index = 0
        while len(board.results) - start < REGIONS_PER_TEST and index < EPISODES_MAX:
            kind = self.rng.choices(["jump", "lone", "reset", "mask", "moving"], weights=[35, 30, 15, 20, 6])[0]
            self.episode = index
            await getattr(self, f"episode_{kind}")()
            await self.registers.counters(COUNTERS)
            index += 1

        results = board.results[start:]
        flags = Counter(flag for result in results for flag in result.flags & BAD_FLAGS)
        self.logger.info(f"{len(results)} regions in {index} episodes {dict(self.episodes)}, bad "
                         f"{sum(result.bad for result in results)}, flags {dict(sorted(flags.items()))}")
        self.logger.info(f"common jumps checked {dict(self.jumps_checked)}, bad regions after them "
                         f"{dict(sorted(self.bad_after_jumps.items()))}, repairs {dict(self.repairs)}")
        if len(results) < REGIONS_PER_TEST:
            board.error(f"only {len(results)} of {REGIONS_PER_TEST} regions completed in {index} episodes")
        if not sum(self.jumps_checked.values()):
            board.error("no common jump was checked")

    # STIMULUS
    def make_traffic(self, count):
        first = self.next_number
        steps = []
        for step in range(count):
            number = (first + step) % 256
            words = self.generator.candidates(10, 8)
            frames = []
            for _ in range(F.LANES):
                take = self.rng.randint(1, 3)
                frames.append(frame(number, words[:take], upper=self.rng.getrandbits(56)))
                words = words[take:]
            steps.append(frames)
        return Traffic(steps, [first + step for step in range(count)])

    def finish_traffic(self, traffic):
        self.next_number = (traffic.numbers[-1] + 1) % 256

    def pace(self, allowed=PACINGS):
        pacing = self.rng.choice(allowed)
        self.sink_throttle.share = self.rng.choice(SINK_SHARES)
        self.source_throttle.share = self.rng.choice(SOURCE_SHARES)
        return pacing

    async def play(self, traffic, pacing):
        if pacing == "streaming":
            await play_streaming(self, traffic)
        elif pacing == "paced":
            first = min((sent.step for frames in traffic.lanes for sent in frames), default=0)
            await play_paced(self, traffic, self.scoreboard.cycle - F.INTERVAL * first)
        else:
            await play_region_held(self, traffic)

    def step_words(self, traffic, step, lanes):
        """Candidates of the clean frames that the lanes send in the step under its number, None when one has none."""
        words = Counter()
        for lane in lanes:
            number = traffic.numbers[step]
            frames = [sent for sent in traffic.lanes[lane] if sent.step == step and sent.number == number]
            if not frames or not frames[-1].clean:
                return None
            words.update(frames[-1].candidates)
        return words

    def fillers(self, lanes):
        # A one-word frame ends the discard that a lane starts at reset or at its entry to the mask
        for lane in lanes:
            self.bench.sources[lane].send_nowait(AxiStreamFrame([F.header_word(self.rng.randrange(256))]))

    def delayed(self, cycles):
        async def send(source, words):
            if cycles:
                await ClockCycles(self.dut.clk, cycles)
            source.send_nowait(AxiStreamFrame(words))
        return send

    def skew(self, traffic, step):
        """Delay each lane's frame of the step by a few cycles, so that the lanes show their headers apart."""
        for frames in traffic.lanes:
            sent = next((sent for sent in frames if sent.step == step), None)
            if sent is not None and sent.sender is None:
                sent.sender = self.delayed(self.rng.choice(SKEWS))

    def after_entry(self, lane, returned, filler):
        number = self.rng.randrange(256)

        async def send(source, words):
            await returned.wait()
            await wait_until(self, lambda: (self.scoreboard.model.config.lane_mask >> lane) & 1,
                             f"lane {lane} back in the lane mask")
            if filler:
                source.send_nowait(AxiStreamFrame([F.header_word(number)]))
            source.send_nowait(AxiStreamFrame(words))
        return send

    def maybe_stall(self, chance):
        if self.rng.random() < chance:
            self.stall = cocotb.start_soon(self.stall_outputs(self.rng.randint(0, 400), self.rng.randint(60, 400)))

    async def stall_outputs(self, delay, cycles):
        await ClockCycles(self.dut.clk, delay)
        self.logger.info(f"output stall of {cycles} cycles in cycle {self.scoreboard.cycle}")
        self.sink_throttle.stalled = True
        await ClockCycles(self.dut.clk, cycles)
        self.sink_throttle.stalled = False

    # RESET AND LANE MASK
    async def idle_reset(self, fillers=True):
        # Frames still queued would arrive after the reset as part of the next episode, so they go first
        for source in self.bench.sources:
            source.clear()
        since = self.scoreboard.cycle
        await self.reset(cycles=self.rng.randint(1, 3), sync=False)
        if fillers:
            await self.end_discards(since)
        self.fresh = fillers
        self.healthy = False

    async def end_discards(self, since):
        """Send a one-word frame on every lane that has accepted no tlast since the cycle."""
        board = self.scoreboard
        await self.sources_done()
        self.fillers([lane for lane in range(F.LANES)
                      if not any(cycle > since for cycle in board.trailer_accepts[lane])])
        await self.sources_done()

    async def mask_cycle(self):
        """Every lane leaves the lane mask and enters it again, which leaves R invalid as a reset does."""
        await self.commit_mask(0)
        await self.commit_mask(ALL_LANES)
        self.fillers(range(F.LANES))
        await self.sources_done()
        self.fresh = True
        self.healthy = False

    async def commit_mask(self, mask, limit=WAIT_LIMIT):
        board = self.scoreboard
        await self.registers.write(C.LANE_MASK, mask)
        await self.registers.write(C.COMMIT, 1)
        for _ in range(limit):
            if board.model.config.lane_mask == mask and not board.model.config.pending:
                break
            await cycle_after(self, board.cycle + 1)
        else:
            board.error(f"the commit of LANE_MASK {mask:#04x} did not take effect within {limit} cycles")
            raise AssertionError("commit did not take effect")
        await self.registers.wait_commit()

    async def sources_done(self):
        await wait_until(self, lambda: all(source_done(source) for source in self.bench.sources),
                         "every source sending its last word")

    async def regions_after(self, mark, count, limit=WAIT_LIMIT):
        """Wait until count regions completed after mark, or until the sources have nothing left."""
        board = self.scoreboard
        for _ in range(limit):
            if len(board.results) >= mark + count:
                return True
            if all(source_done(source) for source in self.bench.sources) and board.idle():
                return False
            await RisingEdge(self.dut.clk)
        return False

    async def settle(self):
        """Let the episode's last region leave the ports, and reset the block when it does not get there.

        Returns False after such a reset.
        """
        board = self.scoreboard
        if self.stall is not None:
            await self.stall
            self.stall = None
        self.sink_throttle.share = 0.0
        self.sink_throttle.stalled = False
        self.source_throttle.share = 0.0
        limit = 3 * board.model.config.watchdog + 3000
        for _ in range(limit):
            if all(source_done(source) for source in self.bench.sources) and board.idle():
                break
            await RisingEdge(self.dut.clk)
        else:
            self.logger.info(f"episode {self.episode}: the block did not settle, reset in cycle {board.cycle}")
            self.repairs["settle"] += 1
            await self.idle_reset()
            await ClockCycles(self.dut.clk, 4)
            return False
        await ClockCycles(self.dut.clk, 4)
        return True

    async def make_healthy(self):
        """Reset or cycle the lane mask unless the last episode ended on a good region of every lane."""
        if self.healthy or self.fresh:
            return
        if self.rng.random() < 0.7:
            self.repairs["reset"] += 1
            await self.idle_reset()
        else:
            self.repairs["mask"] += 1
            await self.mask_cycle()

    def judge_end(self, traffic):
        """Note whether the last region at the ports is good and carries every lane's frame of the last step."""
        board = self.scoreboard
        self.fresh = False
        self.healthy = False
        if not all(board.output_frames[lane] for lane in range(F.OUT_LANES)):
            return
        last = traffic.steps - 1
        words = self.step_words(traffic, last, range(F.LANES))
        region = port_region([board.output_frames[lane][-1] for lane in range(F.OUT_LANES)])
        self.healthy = (words is not None and not region.bad and region.number == traffic.numbers[last]
                        and region.carries(words))

    def marks(self):
        return [len(self.scoreboard.output_frames[lane]) for lane in range(F.OUT_LANES)]

    # COMMON JUMPS
    async def episode_jump(self):
        rng = self.rng
        variant = rng.choices(["plain", "reset", "entry", "entry_all"], weights=[1, 2, 2, 1])[0]
        size = rng.choices(list(JUMP_SIZES), weights=JUMP_WEIGHTS)[0]
        shift = rng.randint(*JUMP_SIZES[size])
        tail = max(5, -shift + 4) if size == "behind_small" else 5
        if variant == "plain":
            await self.make_healthy()
            lead = 3 if self.fresh else 2
        elif variant == "reset":
            fillers = rng.random() < 0.5
            await self.idle_reset(fillers)
            lead = 1 if fillers else 2
        elif variant == "entry_all":
            await self.mask_cycle()
            lead = 1
        else:
            await self.make_healthy()
            lead = rng.randint(2, 3) + (1 if self.fresh else 0)
        out = rng.sample(range(F.LANES), rng.randint(1, 3)) if variant == "entry" else []
        pacing = self.pace()

        traffic = self.make_traffic(lead + tail)
        for lane in out:
            traffic.lanes[lane] = [sent for sent in traffic.lanes[lane] if sent.step >= lead]
        traffic.jump(traffic.numbers[lead], traffic.numbers[lead] + shift)
        skewed = rng.random() < 0.5
        if skewed:
            self.skew(traffic, lead)
        self.episodes[f"jump_{variant}"] += 1
        self.logger.info(f"episode {self.episode} in cycle {self.scoreboard.cycle}: common jump {shift:+d} "
                         f"({variant}" + (f", lanes {out} enter" if out else "") + (", skewed" if skewed else "")
                         + f"), {pacing}")
        jump = Jump(f"{variant}_{size}", lead, lead - 1, tuple(lane for lane in range(F.LANES) if lane not in out),
                    shift)
        marks = self.marks()

        if out:
            await self.commit_mask(ALL_LANES & ~sum(1 << lane for lane in out))
            await self.play(part(traffic, 0, lead), pacing)
            await self.settle()
            await self.commit_mask(ALL_LANES)
            self.fillers(out)
            await self.sources_done()
            await self.play(part(traffic, lead, traffic.steps), pacing)
        else:
            await self.play(traffic, pacing)
        settled = await self.settle()
        self.check_jump(jump, traffic, marks)
        if settled:
            self.judge_end(traffic)
        self.finish_traffic(traffic)

    def check_jump(self, jump, traffic, marks):
        board = self.scoreboard
        frames = [board.output_frames[lane][marks[lane]:] for lane in range(F.OUT_LANES)]
        regions = []
        for pair in zip(*frames):
            region = port_region(pair)
            if pair[0][1] & 0xFF != pair[1][1] & 0xFF:
                board.error(f"jump {jump.label}: the output lanes give regions {pair[0][1] & 0xFF} and "
                            f"{pair[1][1] & 0xFF} in the same place")
                return
            regions.append(region)
        shown = [(region.number, sorted(region.flags)) for region in regions]
        label = f"common jump {jump.shift:+d} ({jump.label}), regions at the ports {shown}"

        before = self.step_words(traffic, jump.before, jump.lanes_before)
        number = traffic.numbers[jump.before]
        start = None
        for index, region in enumerate(regions):
            if not region.bad and region.number == number and region.carries(before):
                start = index
        if start is None:
            board.error(f"{label}: no good region {number} with every lane's candidates before the jump")
            return

        bad = 0
        for region in regions[start + 1:]:
            if region.bad:
                bad += 1
                if bad > BAD_AFTER_JUMP_MAX:
                    break
                continue
            steps = [step for step in range(jump.step, traffic.steps) if traffic.numbers[step] == region.number]
            words = self.step_words(traffic, steps[-1], range(F.LANES)) if steps else None
            if words is None or not region.carries(words):
                board.error(f"{label}: the first good region {region.number} after the jump does not carry every "
                            f"lane's candidates of a step after the jump")
                return
            # A jump behind within the behind window is discarded up to E. Any other jump is taken into the open
            # region, so the steps lost to the lanes are at most the bad regions.
            lost = steps[-1] - jump.step
            if -BEHIND_MAX <= jump.shift < 0:
                if bad or lost != -jump.shift:
                    board.error(f"{label}: {bad} bad regions and {lost} steps lost, expected none bad and "
                                f"{-jump.shift} lost")
                    return
            elif lost > bad:
                board.error(f"{label}: {lost} steps lost before region {region.number} with {bad} bad regions")
                return
            self.jumps_checked[jump.label] += 1
            self.bad_after_jumps[bad] += 1
            self.logger.info(f"{label}: {bad} bad before region {region.number}")
            return
        if bad > BAD_AFTER_JUMP_MAX:
            board.error(f"{label}: more than {BAD_AFTER_JUMP_MAX} bad regions after the jump")
        else:
            board.error(f"{label}: no good region after the jump")

    # FAULTS OF ONE LANE
    async def episode_lone(self):
        rng = self.rng
        lane = rng.randrange(F.LANES)
        unaligned = rng.choice([None, None, "reset", "entry"])
        if unaligned == "reset":
            await self.idle_reset()
        else:
            await self.make_healthy()
        if unaligned == "entry":
            # The lane alone enters the mask, between two frames and with a filler for its entry discard
            await self.commit_mask(ALL_LANES & ~(1 << lane))
            await self.commit_mask(ALL_LANES)
            self.fillers([lane])
            await self.sources_done()
        pacing = self.pace()
        faults = ["lost", "replay", "repeat", "number", "header", "renumber", "silence", "crc", "one_word"]
        if unaligned:
            faults = ["lost", "backlog", "backlog", "number", "renumber", "silence", "crc", "one_word"]
        if pacing == "held":
            # A region-held source that numbers a lane apart gets a watchdog close in every region
            faults = [fault for fault in faults if fault not in ("replay", "renumber")]
        fault = rng.choice(faults)
        size = 1
        if fault in ("lost", "replay"):
            size = rng.choice([1, 2, 3, 5, LOSS_MAX, LOSS_MAX + 1, 12])
        elif fault == "backlog":
            size = rng.choice([2, BEHIND_MAX, BEHIND_MAX + 1, 30, 100])
        if pacing == "held" and fault == "lost":
            size = min(size, 3 if unaligned is None else 1)
        shift = 0
        if fault in ("number", "header"):
            shift = rng.choice([1, -1, 2, -3, 20, -20, 100, 128])
        elif fault == "renumber":
            # An unaligned lane alone ahead holds by confirmation for as many regions as it is ahead, and one alone
            # far behind discards every frame, so those get the regions they need and no more
            shift = rng.choice([2, 9, 20] if unaligned else [2, 9, 20, -12, 100, -100])
        if unaligned:
            step = 1 if self.fresh else 0
        else:
            step = max(2, size) + (1 if self.fresh else 0)
        extra = size if fault == "lost" else shift if fault == "renumber" and unaligned else 0
        traffic = self.make_traffic(step + extra + 10)
        numbers = traffic.numbers
        number = numbers[step]
        detail = f"{size}"
        if fault == "lost":
            traffic.lose(lane, number, size)
        elif fault == "replay":
            traffic.replay(lane, number, size)
        elif fault == "backlog":
            self.backlog(traffic, lane, step, size)
        elif fault == "repeat":
            size = rng.randint(1, 2)
            traffic.repeat(lane, number, size)
            detail = f"{size}"
        elif fault in ("number", "header"):
            traffic.renumber(lane, number, number + shift, corrupt=fault == "header")
            detail = f"{shift:+d}"
        elif fault == "renumber":
            traffic.jump(number, number + shift, lanes=[lane])
            if unaligned or 0 < shift <= LOSS_MAX:
                # The lane holds by confirmation until the others reach its numbers, so its last frames would
                # find no other lane
                traffic.lanes[lane] = traffic.lanes[lane][:-shift]
            detail = f"{shift:+d}"
        elif fault == "silence":
            cycles = rng.choice([60, 300, 900, 1500, 2500])
            traffic.lanes[lane][traffic.position(lane, number)].sender = self.delayed(cycles)
            detail = f"{cycles} cycles"
        elif fault == "crc":
            sent = traffic.lanes[lane][traffic.position(lane, number)]
            sent.words[-1] ^= 1 << rng.randrange(32)
            sent.clean = False
        else:
            sent = traffic.lanes[lane][traffic.position(lane, number)]
            sent.words = sent.words[:1]
            sent.clean = False
        if unaligned:
            if rng.random() < 0.5:
                self.skew(traffic, step)
            if rng.random() < 0.3:
                # A second lane whose frame at E is a one-word frame or fails its CRC
                other = rng.choice([candidate for candidate in range(F.LANES) if candidate != lane])
                sent = traffic.lanes[other][traffic.position(other, number)]
                if rng.random() < 0.5:
                    sent.words = sent.words[:1]
                else:
                    sent.words[-1] ^= 1
                sent.clean = False
                detail += f", lane {other} {'one-word frame' if len(sent.words) == 1 else 'CRC error'}"
        self.episodes[f"lone_{fault}" + (f"_after_{unaligned}" if unaligned else "")] += 1
        self.logger.info(f"episode {self.episode} in cycle {self.scoreboard.cycle}: lane {lane} {fault} {detail} "
                         f"at region {number}" + (f" after its {unaligned}" if unaligned else "") + f", {pacing}")
        self.maybe_stall(0.2)
        await self.play(traffic, pacing)
        if await self.settle():
            self.judge_end(traffic)
        self.finish_traffic(traffic)

    def backlog(self, traffic, lane, step, count):
        """The lane sends count older frames before its frame of the step, numbered up to the one before it."""
        position = traffic.position(lane, traffic.numbers[step])
        number = traffic.lanes[lane][position].number
        old = []
        for index in range(count):
            words = self.generator.candidates(1, 1)[:self.rng.randint(1, 2)]
            old.append(Sent(step, (number - count + index) % 256,
                            frame(number - count + index, words, upper=self.rng.getrandbits(56))))
        traffic.lanes[lane][position:position] = old

    # RESETS IN MID-TRAFFIC
    async def episode_reset(self):
        rng = self.rng
        pacing = self.pace()
        count = rng.randint(10, 16)
        after = rng.randint(1, count - 6)
        delay = rng.randint(0, 50)
        cycles = rng.randint(1, 3)
        traffic = self.make_traffic(count)
        shift = None
        if rng.random() < 0.5:
            # A common jump in the frames that follow the reset, before the lanes are aligned again
            size = rng.choices(list(JUMP_SIZES), weights=JUMP_WEIGHTS)[0]
            shift = rng.randint(*JUMP_SIZES[size])
            step = min(count - 3, after + rng.randint(1, 3))
            traffic.jump(traffic.numbers[step], traffic.numbers[step] + shift)
        self.episodes["reset"] += 1
        self.logger.info(f"episode {self.episode} in cycle {self.scoreboard.cycle}: reset of {cycles} cycles "
                         f"{delay} cycles after region {after}"
                         + ("" if shift is None else f", common jump {shift:+d} after it") + f", {pacing}")
        self.maybe_stall(0.15)
        mark = len(self.scoreboard.results)
        player = cocotb.start_soon(self.play(traffic, pacing))
        await self.regions_after(mark, after)
        await ClockCycles(self.dut.clk, delay)
        await self.reset(cycles=cycles, sync=False)
        await player
        if await self.settle():
            self.judge_end(traffic)
        self.finish_traffic(traffic)

    # LANES THAT LEAVE THE MASK AND RETURN
    async def episode_mask(self):
        rng = self.rng
        variant = rng.choice(["silent", "silent", "jump", "live", "deferral"])
        pacing = self.pace(["paced"] if variant == "live" else PACINGS)
        if variant == "deferral":
            # The lanes are unaligned after the reset, so far-behind headers wait for the silent lane
            await self.idle_reset()
            out = [rng.randrange(F.LANES)]
            leave, back = 1, rng.randint(4, 7)
        else:
            await self.make_healthy()
            out = rng.sample(range(F.LANES), rng.randint(1, 2))
            leave = rng.randint(2, 4) + (1 if self.fresh else 0)
            back = leave + rng.randint(2, 6)
        count = back + rng.randint(6, 10)
        traffic = self.make_traffic(count)
        filler = rng.random() < 0.5
        returned = Event()
        shift = None
        if variant == "deferral":
            shift = rng.randint(*JUMP_SIZES["behind_large"])
            traffic.jump(traffic.numbers[leave], traffic.numbers[leave] + shift)
        elif variant == "jump":
            size = rng.choices(list(JUMP_SIZES), weights=JUMP_WEIGHTS)[0]
            shift = rng.randint(*JUMP_SIZES[size])
            traffic.jump(traffic.numbers[back], traffic.numbers[back] + shift)
        if variant != "live":
            for lane in out:
                traffic.lanes[lane] = [sent for sent in traffic.lanes[lane] if not leave <= sent.step < back]
                first = next(sent for sent in traffic.lanes[lane] if sent.step >= back)
                first.sender = self.after_entry(lane, returned, filler)
        self.episodes[f"mask_{variant}"] += 1
        self.logger.info(f"episode {self.episode} in cycle {self.scoreboard.cycle}: lanes {out} leave at step "
                         f"{leave} and return at step {back} ({variant}"
                         + ("" if shift is None else f", common jump {shift:+d}")
                         + f", {'a filler' if filler else 'no filler'}), {pacing}")
        self.maybe_stall(0.15)

        mark = len(self.scoreboard.results)
        leave_after = max(0, leave - rng.randint(1, 2))
        back_after = back - rng.randint(0, 1)
        closes = rng.randint(1, 3)
        delays = [rng.randint(0, 40) for _ in range(2)]
        player = cocotb.start_soon(self.play(traffic, pacing))
        try:
            if variant == "deferral":
                await self.closes_after(mark, closes)
            else:
                await self.regions_after(mark, leave_after)
            await ClockCycles(self.dut.clk, delays[0])
            await self.commit_mask(ALL_LANES & ~sum(1 << lane for lane in out))
            await self.regions_after(mark, back_after)
            await ClockCycles(self.dut.clk, delays[1])
            await self.commit_mask(ALL_LANES)
        finally:
            returned.set()
        if filler and variant == "live":
            self.fillers(out)
        await player
        if await self.settle():
            self.judge_end(traffic)
        self.finish_traffic(traffic)

    # DEFERRAL WHILE R MOVES
    async def episode_moving(self):
        """Far-behind headers wait for a silent lane while another lane takes a clean frame ahead of E.

        The watchdog close then gives R that frame's number, and the deferred headers are judged again at a
        distance of 0 to 3 from the new E.
        """
        rng = self.rng
        await self.idle_reset()
        pacing = self.pace(["streaming", "paced"])
        lanes = rng.sample(range(F.LANES), F.LANES)
        ahead, silent, deferring = lanes[0], lanes[1], lanes[2:]
        shift = rng.choice([126, 127])
        again = rng.choice([1, 1, 0, 2, 3]) if shift == 127 else rng.choice([1, 1, 2, 3])
        traffic = self.make_traffic(8)
        traffic.jump(traffic.numbers[1], traffic.numbers[1] + shift, lanes=[ahead, silent])
        traffic.jump(traffic.numbers[1], traffic.numbers[1] + shift + 1 + again, lanes=deferring)
        late = self.scoreboard.model.config.watchdog + rng.randint(100, 300)
        next(sent for sent in traffic.lanes[silent] if sent.step == 1).sender = self.delayed(late)
        self.episodes["moving"] += 1
        self.logger.info(f"episode {self.episode} in cycle {self.scoreboard.cycle}: lane {ahead} {shift} ahead, "
                         f"lanes {sorted(deferring)} far behind and {again} from E after the close of silent lane "
                         f"{silent}, {pacing}")
        await self.play(traffic, pacing)
        if await self.settle():
            self.judge_end(traffic)
        self.finish_traffic(traffic)

    async def closes_after(self, mark, count, limit=WAIT_LIMIT // 2):
        board = self.scoreboard
        for _ in range(limit):
            if sum(F.FLG_TIMEOUT in result.flags for result in board.results[mark:]) >= count:
                return
            if all(source_done(source) for source in self.bench.sources) and board.idle():
                return
            await RisingEdge(self.dut.clk)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RecoveryRegression1(RecoveryRegression):
    seed = 301


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RecoveryRegression2(RecoveryRegression):
    seed = 302


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class RecoveryRegression3(RecoveryRegression):
    seed = 303
