"""Cycle reference of the output frames, written from the interface rules."""

from dataclasses import dataclass, field

WORD_MASK = (1 << 58) - 1
FIRST_WRITE = 173  # cycles after H, the first output word leaves two cycles later
WRITE_TO_PORT = 2  # a word written in cycle c is presented from c + 2
FLAG_LSB = 32
FLAGS = dict(ch_trunc=0, ne_trunc=1, capped=2, crc=3, regnum=4, timeout=5, bypass=6)
FLAG_DROPPED = 7
FLAG_LOST = 8
FLAG_BP = 9


@dataclass
class Frame:
    h: int
    regnum: int
    held: int  # entries in the sorter, at most 64
    passed: int
    k: int
    ranks: list  # candidate words in rank order, len == held
    flags: dict = field(default_factory=dict)

    @property
    def bad(self):
        return any(self.flags.get(name) for name in ("crc", "regnum", "timeout"))

    @property
    def sent(self):
        return 0 if self.bad else min(self.k, self.held)


def lane_words(frame, lane):
    return [frame.ranks[rank] & WORD_MASK for rank in range(lane, frame.sent, 2)]


def trailer(frame, lane_count, dropped, lost, bp):
    word = frame.regnum & 0xFF
    word |= lane_count << 8
    word |= frame.sent << 16
    word |= (frame.passed & 0xFF) << 24
    for name, bit in FLAGS.items():
        if frame.flags.get(name):
            word |= 1 << (FLAG_LSB + bit)
    word |= int(dropped) << (FLAG_LSB + FLAG_DROPPED)
    word |= int(lost) << (FLAG_LSB + FLAG_LOST)
    word |= int(bp) << (FLAG_LSB + FLAG_BP)
    return word


class Lane:
    """One output lane: frame writes, elastic FIFO, backpressure flag.

    The FIFO sees tready one cycle late, so a word holds its entry from the
    cycle after its write to the cycle after its transfer, and the flag of
    cycle c + 2 follows the stall run of cycle c.
    """

    def __init__(self, lane, depth=8):
        self.lane = lane
        self.depth = depth
        self.queue = []  # [ready cycle, data, last] in write order
        self.held = []  # [write cycle, transfer cycle or None]
        self.lost_pending = False
        self.run = 0
        self.runs = {}  # cycle -> stall run at the end of it
        self.flag = False
        self.writes = {}  # cycle -> (kind, frame, position)
        self.frame_state = {}
        self.sent = []  # (cycle, data, last)
        self.drops = 0
        self.lost = 0
        self.bp_events = 0
        self.flags = []

    def add(self, frame):
        words = lane_words(frame, self.lane)
        for position in range(len(words) + 1):
            kind = "cand" if position < len(words) else "trailer"
            self.writes[frame.h + FIRST_WRITE + position] = (kind, frame, position, words)

    def step(self, cycle, tready, limit):
        self.held = [entry for entry in self.held if entry[1] is None or entry[1] >= cycle - 1]
        count = sum(1 for entry in self.held if entry[0] < cycle)
        new_flag = self.runs.pop(cycle - 2, 0) > limit
        self.bp_events += int(new_flag and not self.flag)
        self.flag = new_flag
        self.flags.append(self.flag)

        # WRITE DECISION, ON THE COUNT AT THE START OF THE CYCLE
        write = None
        if cycle in self.writes:
            kind, frame, position, words = self.writes[cycle]
            state = self.frame_state.setdefault(id(frame), dict(count=0, dropped=False))
            if kind == "cand":
                if count <= self.depth - 2:
                    write = (words[position], 0)
                    state["count"] += 1
                else:
                    state["dropped"] = True
                    self.drops += 1
            elif count <= self.depth - 1:
                word = trailer(frame, state["count"], state["dropped"], self.lost_pending, self.flag)
                write = (word, 1)
                self.lost_pending = False
            else:
                self.lost += 1
                self.lost_pending = True

        # OUTPUT TRANSFER
        valid = bool(self.queue) and self.queue[0][0] <= cycle
        if valid and tready:
            _, data, last = self.queue.pop(0)
            self.sent.append((cycle, data, last))
            for entry in self.held:
                if entry[1] is None:
                    entry[1] = cycle
                    break
        if write is not None:
            self.queue.append([cycle + WRITE_TO_PORT, *write])
            self.held.append([cycle, None])

        # SUSTAINED BACKPRESSURE
        self.run = self.run + 1 if (valid and not tready) else 0
        self.runs[cycle] = self.run
