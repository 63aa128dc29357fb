from collections import deque
from dataclasses import dataclass

from . import fields as F


@dataclass
class PendingFrame:
    start: int
    words: list
    region: object
    lane: int


class OutputLane:
    """Output FIFO of one lane, stepped once per cycle with the observed tready."""

    def __init__(self, lane, config):
        self.lane = lane
        self.config = config
        self.reset()

    def reset(self):
        self.fifo = deque()
        self.frames = deque()
        self.current = None
        self.stall_run = 0
        self.flag = False
        self.lost_since_trailer = False
        self.transfers = deque()
        self.first_words = {}

    def schedule(self, start, words, region):
        self.frames.append(PendingFrame(start, list(words), region, self.lane))

    @property
    def presented(self):
        return self.fifo[0] if self.fifo else None

    def step(self, cycle, ready):
        """Returns the (word, last) transferred in this cycle or None."""
        occupancy = len(self.fifo)
        head = self.presented
        self.flag = self.stall_run > self.config.bp_limit
        self.config.backpressure[self.lane] = self.flag

        # WRITE FROM THE FRAME IN PROGRESS
        written = None
        if self.current is None and self.frames and self.frames[0].start == cycle:
            frame = self.frames.popleft()
            self.current = {"frame": frame, "position": 0, "written": 0, "dropped": False}
            if occupancy == 0:
                self.first_words[frame.region.t0] = cycle
        if self.current is not None:
            written = self._write(cycle, occupancy)

        # TRANSFER
        transfer = None
        if head is not None and ready:
            transfer = self.fifo.popleft()
        if written is not None:
            self.fifo.append(written)

        # SUSTAINED BACKPRESSURE
        if head is not None and not ready:
            self.stall_run += 1
            if self.stall_run > self.config.bp_limit and not self.flag:
                self.config.count(14 + self.lane, cycle=cycle + 1)
        else:
            self.stall_run = 0
        return transfer

    def _write(self, cycle, occupancy):
        state = self.current
        frame = state["frame"]
        position = state["position"]
        free = F.OFIFO_DEPTH - occupancy
        state["position"] += 1
        if position < len(frame.words):
            if free >= 2:
                state["written"] += 1
                return (frame.words[position], False)
            state["dropped"] = True
            self.config.count(10 + self.lane, cycle=cycle + 1)
            return None

        self.current = None
        if free < 1:
            self.lost_since_trailer = True
            self.config.lost[self.lane] = True
            self.config.count(12 + self.lane, cycle=cycle + 1)
            return None
        region = frame.region
        flags = set(region.flags)
        if state["dropped"]:
            flags.add(F.FLG_DROPPED)
        if self.lost_since_trailer:
            flags.add(F.FLG_LOST)
        if self.flag:
            flags.add(F.FLG_BP)
        self.lost_since_trailer = False
        word = F.trailer_word(state["written"], region.count, region.passed, region.number, flags)
        return (word, True)
