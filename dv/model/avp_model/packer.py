from collections import deque
from dataclasses import dataclass

from . import fields as F

# A word written in cycle c is presented in cycle c + 2 at the earliest, and
# the FIFO sees a transfer one cycle late through the registered tready.
PRESENT_DELAY = 2
FLAG_DELAY = 2


@dataclass
class PendingFrame:
    start: int
    words: list
    region: object
    lane: int


@dataclass
class Entry:
    word: int
    last: bool
    written: int
    transferred: int = None


class OutputLane:
    """Output FIFO and port register of one lane, stepped once per cycle with the observed tready."""

    def __init__(self, lane, config):
        self.lane = lane
        self.config = config
        self.reset()

    def reset(self):
        self.fifo = deque()
        self.frames = deque()
        self.current = None
        self.stall_run = 0
        self.stalls = deque()
        self.flag = False
        self.lost_since_trailer = False
        self.first_words = {}
        self.latency_pending = []

    def schedule(self, start, words, region):
        self.frames.append(PendingFrame(start, list(words), region, self.lane))

    def presented(self, cycle):
        for entry in self.fifo:
            if entry.transferred is None:
                return entry if entry.written <= cycle - PRESENT_DELAY else None
        return None

    def held(self, cycle):
        return sum(1 for entry in self.fifo
                   if entry.written < cycle and (entry.transferred is None or entry.transferred >= cycle - 1))

    def step(self, cycle, ready):
        """Returns the (word, last) transferred in this cycle or None."""
        while self.fifo and self.fifo[0].transferred is not None and self.fifo[0].transferred < cycle - 1:
            self.fifo.popleft()

        # SUSTAINED BACKPRESSURE, the flag of this cycle from the stall two cycles back
        previous = self.flag
        self.flag = len(self.stalls) == FLAG_DELAY and self.stalls[0]
        if self.flag and not previous:
            self.config.count(14 + self.lane)

        # WRITE FROM THE FRAME IN PROGRESS
        if self.current is None and self.frames and self.frames[0].start == cycle:
            frame = self.frames.popleft()
            self.current = {"frame": frame, "position": 0, "written": 0, "dropped": False, "first": None}
        if self.current is not None:
            self._write(cycle, self.held(cycle))

        # TRANSFER
        head = self.presented(cycle)
        transfer = None
        if head is not None and ready:
            head.transferred = cycle
            transfer = (head.word, head.last)

        if head is not None and not ready:
            self.stall_run += 1
        else:
            self.stall_run = 0
        self.stalls.append(self.stall_run > self.config.bp_limit)
        while len(self.stalls) > FLAG_DELAY:
            self.stalls.popleft()

        # STATUS shows the flag of the cycle a read samples, which is the next one
        self.config.backpressure[self.lane] = len(self.stalls) == FLAG_DELAY and self.stalls[0]

        self._latency(cycle)
        return transfer

    def _latency(self, cycle):
        # The first word is due at T0 + 180 when every earlier word left before that cycle
        for t0, entry in list(self.latency_pending):
            if cycle < t0 + F.LATENCY - 1:
                continue
            self.latency_pending.remove((t0, entry))
            earlier = [item for item in self.fifo if item.written < entry.written and item.transferred is None]
            if not earlier:
                self.first_words[t0] = (cycle, entry.word)

    def _write(self, cycle, held):
        state = self.current
        frame = state["frame"]
        position = state["position"]
        free = F.OFIFO_DEPTH - held
        state["position"] += 1
        if position < len(frame.words):
            if free >= 2:
                state["written"] += 1
                self._append(state, Entry(frame.words[position], False, cycle))
                return
            state["dropped"] = True
            self.config.count(10 + self.lane, cycle=cycle + 1)
            return

        self.current = None
        if free < 1:
            self.lost_since_trailer = True
            self.config.set_lost(self.lane, cycle + 1)
            self.config.count(12 + self.lane, cycle=cycle + 1)
            return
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
        self._append(state, Entry(word, True, cycle))

    def _append(self, state, entry):
        if state["first"] is None:
            state["first"] = entry
            self.latency_pending.append((state["frame"].region.t0, entry))
        self.fifo.append(entry)
