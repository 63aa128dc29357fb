import functools

import cocotb
import pyuvm
from cocotb.triggers import Event
from cocotbext.axi import AxiStreamFrame

from avp_env import AvpTest
from avp_model import config as C
from avp_model import fields as F
from avp_sources import (CANDIDATE_MASK, bad_numbers, cycle_after, lane_frames, lane_steps, output_regions, play,
                         renumber, set_lane, source_done, timeouts, wait_until)

TIMEOUT_US = 2000
FAULTY = 2
FIRST = 240
STEPS = 24
WATCHDOG = 150
HEADER_LIMIT = 2000


def step_of(number):
    return (number - FIRST) % 256


class RecoveryTest(AvpTest):
    """Regions on six lanes with faults on one lane, judged against the recovery rules."""

    lockstep = False
    gaps = 0.05
    count = STEPS
    bad = frozenset()  # bad regions by the recovery table of the interface note
    changes = {}  # numbers sent instead on the faulty lane, None for no frame

    async def body(self):
        await self.registers.write(C.WATCHDOG, WATCHDOG)
        await self.registers.write(C.COMMIT, 1)
        await self.registers.wait_commit()
        if self.gaps:
            self.bench.source_gaps(self.gaps, self.seed)
        self.bench.sink_backpressure(0.05, self.seed)
        self.start = len(self.scoreboard.results)
        steps = lane_steps(self, FIRST, self.count)
        self.faults = self.inject(steps)
        self.steps = steps
        await self.traffic(steps)
        await self.drain()
        self.judge(self.scoreboard.results[self.start:])

    async def traffic(self, steps):
        await play(self, steps, self.lockstep, self.custom())

    def custom(self):
        return None

    def inject(self, steps):
        if not self.changes:
            raise NotImplementedError(f"{type(self).__name__} injects no fault")
        return self.replace(steps, self.changes)

    def replace(self, steps, changes):
        """Give the faulty lane other numbers, or no frame where the number is None."""
        frames = lane_frames(steps, FAULTY)
        for number, sent in changes.items():
            step = step_of(number)
            frames[step] = None if sent is None else renumber(frames[step], sent % 256)
        set_lane(steps, FAULTY, frames)
        return list(changes)

    # CHECKS
    def judge(self, results, watchdog_numbers=()):
        board = self.scoreboard
        numbers = [result.number for result in results]
        expected = [(FIRST + step) % 256 for step in range(self.count)]
        bad = bad_numbers(results)
        self.logger.info(f"regions {numbers}, bad {bad}, closed by the watchdog {timeouts(results)}")
        if numbers != expected:
            board.error(f"region numbers {numbers}, expected one region for each of {expected}")
        expected_bad = [number for number in expected if number in self.bad]
        if bad != expected_bad:
            board.error(f"bad regions {bad}, expected {expected_bad} for the faults at {self.faults}")
        late = [number for number in timeouts(results) if number not in watchdog_numbers]
        if late:
            board.error(f"regions {late} were closed by the watchdog")


# LOST FRAME
class LostFrame(RecoveryTest):
    # The lane's next header is one ahead and is held once
    bad = {245, 255}
    changes = {245: None, 255: None}


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class IndependentLostFrame(LostFrame):
    seed = 301


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class LockstepLostFrame(LostFrame):
    seed = 302
    lockstep = True


# DUPLICATE FRAME
class DuplicateFrame(RecoveryTest):
    # Every repeated header is behind and discarded
    repeats = {245: FAULTY, 255: FAULTY}

    def inject(self, steps):
        for number, lane in sorted(self.repeats.items(), reverse=True):
            frames = lane_frames(steps, lane)
            step = step_of(number)
            frames.insert(step + 1, frames[step])
            set_lane(steps, lane, frames)
        return sorted(self.repeats)


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class IndependentDuplicateFrame(DuplicateFrame):
    seed = 303


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class LockstepDuplicateFrame(DuplicateFrame):
    # After the second repeat the lock-step source keeps the lane two frames behind, which breaks the source
    # rule of the interface note. The open region then waits for a frame that the source sends only after the
    # other lanes' next frames, and the watchdog closes it. The note promises only that a closed region is
    # bad and that its candidates never reach a good region.
    seed = 304
    lockstep = True

    def judge(self, results, watchdog_numbers=()):
        board = self.scoreboard
        regions = output_regions(board, self.start)
        sent = {}
        for frames in self.steps:
            for words in filter(None, frames):
                sent.setdefault(words[0] & 0xFF, set()).update(word & CANDIDATE_MASK for word in words[1:-1])
        closed = [region.number for region in regions if region.closed]
        good = [region.number for region in regions if not region.bad]
        self.logger.info(f"regions {[region.number for region in regions]}, closed by the watchdog {closed}")
        if not closed:
            board.error("no region was closed by the watchdog after the second repeat")
        for region in regions:
            if region.closed and region.candidates:
                board.error(f"region {region.number}, closed by the watchdog, sent {len(region.candidates)} "
                            f"candidates")
        leaked = set().union(*(sent.get(number, set()) for number in closed if number not in good))
        for region in regions:
            if region.bad:
                continue
            words = set(region.candidates)
            if words - sent.get(region.number, set()):
                board.error(f"good region {region.number} carries candidates that no lane sent for it")
            if words & leaked:
                board.error(f"good region {region.number} carries candidates of a region closed by the watchdog")


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class LockstepDuplicateFrameTwoLanes(DuplicateFrame):
    # A lock-step source stays a frame behind on a lane after each repeat there. Repeats on two lanes keep
    # every lane within the one frame that the input buffer holds.
    seed = 319
    lockstep = True
    repeats = {245: FAULTY, 255: FAULTY + 2}


# FAR-AHEAD NUMBER, THEN RIGHT NUMBERS
class FarAheadNumber(RecoveryTest):
    # 100 ahead is beyond LOSS_MAX, so the frame is taken and only its own region is bad
    bad = {245, 255}
    changes = {245: 345, 255: 355}


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class IndependentFarAheadNumber(FarAheadNumber):
    seed = 305


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class LockstepFarAheadNumber(FarAheadNumber):
    seed = 306
    lockstep = True


# WRONG NUMBER NEAR THE EXPECTED ONE, THEN RIGHT NUMBERS
class WrongNumber(RecoveryTest):
    # E + 1 is held once and then taken by the next region, whose own frame on the lane is then behind.
    # E - 1 and E - 2 are behind and discarded, and the lane's next header is held once.
    bad = {245, 249, 252, 255, 1}
    changes = {245: 246, 249: 248, 252: 250, 255: 256, 1: 255}


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class IndependentWrongNumber(WrongNumber):
    seed = 307


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class LockstepWrongNumber(WrongNumber):
    seed = 308
    lockstep = True


class TwoAheadNumber(RecoveryTest):
    # The frame is taken and records a = 2, and the lane's next header, with the right number, clears it
    bad = {245, 254}
    changes = {245: 247, 254: 256}


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class IndependentTwoAheadNumber(TwoAheadNumber):
    seed = 309


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class LockstepTwoAheadNumber(TwoAheadNumber):
    seed = 310
    lockstep = True


# SOURCE THAT ALONE RESTARTS ITS NUMBERING
class RestartedNumbering(RecoveryTest):
    # Each wrong number is 12 ahead, beyond LOSS_MAX, so each frame is taken into its own region, which is bad
    bad = {244, 245, 246, 247}
    changes = {244 + offset: offset for offset in range(4)}


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class IndependentRestartedNumbering(RestartedNumbering):
    seed = 311


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class LockstepRestartedNumbering(RestartedNumbering):
    seed = 312
    lockstep = True


# WATCHDOG CLOSE WITH A HEADER IN THE CLOSING CYCLE
class HeaderAtWatchdogClose(RecoveryTest):
    # The header taken in the closing cycle belongs to the closed region, so the lane discards that frame
    # and takes part again in the next region
    gaps = 0
    late = 245
    bad = {late}

    def inject(self, steps):
        return [self.late]

    def custom(self):
        return {(FAULTY, step_of(self.late)): self.send_at_close}

    async def send_at_close(self, source, words):
        # The frame waits paused in the source until the closing cycle of its own region
        await wait_until(self, lambda: source_done(source), f"lane {FAULTY} finishing its frame")
        source.pause = True
        source.send_nowait(AxiStreamFrame(list(words)))
        receiver = self.scoreboard.model.receiver
        await wait_until(self, lambda: receiver.open and len(self.scoreboard.results) == self.start + step_of(self.late),
                         f"region {self.late} opening")
        closing = max(receiver.open_cycle + WATCHDOG - 1, receiver.last_t0 + F.INTERVAL)
        await cycle_after(self, closing - 1)
        source.pause = False
        self.closing = closing

    def judge(self, results, watchdog_numbers=()):
        super().judge(results, watchdog_numbers=(self.late,))
        headers = self.scoreboard.header_accepts[FAULTY]
        if (self.closing, self.late) not in headers:
            seen = [cycle for cycle, number in headers if number == self.late]
            self.scoreboard.error(f"header {self.late} of lane {FAULTY} accepted in {seen}, "
                                  f"not in the closing cycle {self.closing}")
        if self.late not in timeouts(results):
            self.scoreboard.error(f"region {self.late} was not closed by the watchdog")


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class IndependentHeaderAtWatchdogClose(HeaderAtWatchdogClose):
    seed = 313


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class LockstepHeaderAtWatchdogClose(HeaderAtWatchdogClose):
    seed = 314
    lockstep = True


# STOPPED LANE, THEN DROPPED BY THE LANE MASK
class StoppedLane(RecoveryTest):
    stop = 245
    closed_before_mask = 3

    def inject(self, steps):
        self.replace(steps, {number % 256: None for number in range(self.stop, FIRST + self.count)})
        return []

    async def traffic(self, steps):
        stream = cocotb.start_soon(play(self, steps, self.lockstep))
        await wait_until(self, lambda: len(timeouts(self.scoreboard.results[self.start:])) >= self.closed_before_mask,
                         f"{self.closed_before_mask} watchdog closes")
        await self.registers.write(C.LANE_MASK, 0x3F & ~(1 << FAULTY))
        await self.registers.write(C.COMMIT, 1)
        await self.registers.wait_commit()
        self.masked_after = len(self.scoreboard.results)
        await stream

    def judge(self, results, watchdog_numbers=()):
        board = self.scoreboard
        closed = timeouts(results)
        numbers = [result.number for result in results]
        self.logger.info(f"regions {numbers}, closed by the watchdog {closed}")
        before = numbers[step_of(self.stop):self.masked_after - self.start]
        if closed != before:
            board.error(f"regions closed by the watchdog {closed}, expected every region from {self.stop} "
                        f"until the mask took effect: {before}")
        if bad_numbers(results) != closed:
            board.error(f"bad regions {bad_numbers(results)} besides the watchdog closes {closed}")
        expected = [(FIRST + step) % 256 for step in range(self.count)]
        if numbers != expected:
            board.error(f"region numbers {numbers}, expected {expected}")


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class IndependentStoppedLane(StoppedLane):
    seed = 315


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class LockstepStoppedLane(StoppedLane):
    seed = 316
    lockstep = True


# RESET WITH LANES IN DIFFERENT PHASES, THEN LANE MASK CHANGES
PAUSED = FAULTY
WAITING = FAULTY + 1


class ResetAndMask(RecoveryTest):
    count = 40
    phase_step = 7

    def inject(self, steps):
        return []

    def custom(self):
        custom = {(PAUSED, self.phase_step): self.pause_in_frame, (WAITING, self.phase_step): self.send_after_reset}
        self.queued = 0
        for step in range(self.count):
            custom[(0, step)] = functools.partial(self.send_counted, step)
            if step > self.phase_step:
                custom[(FAULTY, step)] = functools.partial(self.send_paced, step)
        return custom

    async def send_counted(self, step, source, words):
        source.send_nowait(AxiStreamFrame(list(words)))
        self.queued = step + 1

    async def send_paced(self, step, source, words):
        # Outside the mask the lane takes a word every cycle, so an unpaced source would run many frames
        # ahead of the others. Hold each frame until lane 0 has begun the same step.
        source_zero = self.bench.sources[0]
        await wait_until(self, lambda: self.queued - source_zero.queue_occupancy_frames > step,
                         f"lane 0 beginning frame {step}")
        source.send_nowait(AxiStreamFrame(list(words)))

    async def pause_in_frame(self, source, words):
        # Stop the source right after the header, so the lane is inside its frame when the others deliver
        await wait_until(self, lambda: source_done(source), f"lane {PAUSED} finishing its frame")
        source.clear_pause_generator()
        source.pause = False
        source.send_nowait(AxiStreamFrame(list(words)))
        for _ in range(HEADER_LIMIT):
            if self.scoreboard.in_frame[PAUSED]:
                break
            await cycle_after(self, self.scoreboard.cycle + 1)
        else:
            self.scoreboard.error(f"lane {PAUSED} took no header within {HEADER_LIMIT} cycles")
            raise AssertionError(f"lane {PAUSED} took no header within {HEADER_LIMIT} cycles")
        source.pause = True
        await self.released.wait()
        source.pause = False

    async def send_after_reset(self, source, words):
        await self.released.wait()
        source.send_nowait(AxiStreamFrame(list(words)))

    def phases_differ(self):
        receiver = self.scoreboard.model.receiver
        lanes = receiver.lanes
        waiting = lanes[WAITING]
        return (receiver.open and lanes[PAUSED].started and not waiting.started and not waiting.delivered
                and any(lane.delivered for lane in lanes))

    async def traffic(self, steps):
        # Every frame of the workload fits in 36 cycles, so without the paused and the waiting lane every
        # trailer waits for the 36-cycle rule and all lanes complete in the same cycle.
        board = self.scoreboard
        receiver = board.model.receiver
        self.released = Event()
        stream = cocotb.start_soon(play(self, steps, self.lockstep, self.custom()))
        await wait_until(self, self.phases_differ, "lanes in different phases")
        phases = [("delivered" if lane.delivered else "in frame" if lane.started else "between", len(lane.buffer))
                  for lane in receiver.lanes]
        self.logger.info(f"reset in cycle {board.cycle} with lanes in phases {phases}")
        await self.reset(sync=False)
        self.released.set()
        self.marks = [len(board.results)]
        await self.wait_regions(self.marks[0] + 5)
        for mask in (0x3F & ~(1 << FAULTY), 0x3F):
            await self.registers.write(C.LANE_MASK, mask)
            await self.registers.write(C.COMMIT, 1)
            await self.registers.wait_commit()
            self.marks.append(len(board.results))
            await self.wait_regions(self.marks[-1] + 5)
        await stream

    def judge(self, results, watchdog_numbers=()):
        board = self.scoreboard
        results = board.results
        self.logger.info(f"regions (number, bad) {[(r.number, r.bad) for r in results[self.start:]]}, "
                         f"reset and mask changes after {self.marks}")
        for mark, event in zip(self.marks, ["reset", "lane mask drop", "lane mask entry"]):
            after = results[mark:mark + 5]
            late = [result.number for result in after[2:] if result.bad]
            if late or len(after) < 5:
                board.error(f"lanes did not agree within two regions after the {event}: "
                            f"{[(r.number, sorted(r.flags)) for r in after]}")
        # A lane that enters the mask between frames discards its whole next frame, so with sources that wait
        # for each other the region it misses is closed by the watchdog. That region is one of the two.
        settling = {index for mark in self.marks for index in range(mark, mark + 2)}
        late = timeouts([result for index, result in enumerate(results) if index >= self.start
                         and index not in settling])
        if late:
            board.error(f"regions {late} were closed by the watchdog")


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class IndependentResetAndMask(ResetAndMask):
    seed = 317


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class LockstepResetAndMask(ResetAndMask):
    seed = 318
    lockstep = True
