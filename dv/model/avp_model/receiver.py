from collections import deque
from dataclasses import dataclass, field as dc_field

from . import fields as F
from .crc import Crc32

# A region is open from its first word to its T0 inclusive, so a region opened
# in cycle o with limit W has been open for W cycles in cycle o + W - 1.
WATCHDOG_OFFSET = -1

# A discarded frame counts in the cycle after its tlast leaves the buffer, one
# cycle after the receiver's cycle of that word.
COUNT_DISCARD_DELAY = 2

BUFFER_WORDS = 2
READY_ERRORS_SHOWN = 3

# A far-behind header is decided on what the lanes did since the last T0, up to two cycles before
FAR_BEHIND_DELAY = 2

# RECOVERY WINDOWS
BEHIND_MAX = 8
LOSS_MAX = 8
LATENESS_MAX = 128 - BEHIND_MAX
UNALIGNED_LOSS = 127

# HEADER OUTCOMES
TAKE, BEHIND, HOLD_ONCE, HOLD_CONFIRMED, DEFER = "take", "behind", "hold once", "hold confirmed", "defer"

# REGION MARKS, kept per lane with the first cycle of each since the last T0
# A lane has shown its header once it took a header or one-word frame, or held or deferred a header. It
# vouches for R once it took a header or one-word frame at E or discarded a header as behind.
SHOWN, VOUCHED, DEFERRED = "shown", "vouched", "deferred"


def ahead(number, reference):
    step = (number - reference) % 256
    return 0 < step < 128


def highest(numbers):
    """Number of the lowest lane that no other is ahead of, in lane order; the lowest lane when they wrap."""
    for number in numbers:
        if not any(ahead(other, number) for other in numbers):
            return number
    return numbers[0]


def plurality(numbers):
    """Number carried by the most frames, the highest of them on a tie."""
    counts = {number: numbers.count(number) for number in numbers}
    top = max(counts.values())
    return highest([number for number in numbers if counts[number] == top])


def distance(number, expected):
    step = (number - expected) % 256
    return step - 256 if step >= 128 else step


class LaneState:
    def __init__(self):
        self.buffer = deque()
        self.ready = True
        self.taken = 0
        self.discarding = True
        self.after_reset = True
        self.holding = None
        self.held_once = False
        self.confirmed = False
        self.deferred = False  # the header at the head was deferred
        self.recorded = None
        self.lateness = 0
        self.delivered = False
        self.aligned = False
        self.marks = {}
        self.reset_frame()

    def reset_frame(self):
        self.started = False
        self.header = None
        self.at_expected = False  # header taken with R valid and d = 0
        self.crc = Crc32()
        self.crc_ok = False

    @property
    def behind_window(self):
        return -BEHIND_MAX - self.lateness, -1

    @property
    def loss_window(self):
        return 1, (LOSS_MAX if self.aligned else UNALIGNED_LOSS)

    def in_loss_window(self, step):
        low, high = self.loss_window
        return step is not None and low <= step <= high

    def mark(self, cycle, *marks):
        for mark in marks:
            self.marks.setdefault(mark, cycle)

    def marked(self, mark, cycle):
        return mark in self.marks and self.marks[mark] <= cycle

    def pop(self):
        self.taken += 1
        self.held_once = False
        self.confirmed = False
        self.deferred = False
        return self.buffer.popleft()


@dataclass
class ClosedRegion:
    t0: int
    open_cycle: int
    tag: int
    number: int
    record: object
    charged: list
    neutrals: list
    charged_truncated: int
    neutral_truncated: int
    flags: set
    crc_lanes: list
    regnum_lanes: list
    timeout: bool
    any_crc_clean: bool
    headers: dict = dc_field(default_factory=dict)
    taken: tuple = ()

    @property
    def bad(self):
        return bool(self.flags & {F.FLG_CRC, F.FLG_REGNUM, F.FLG_TIMEOUT})


class Receiver:
    """Input buffers and region formation on the six input lanes.

    Cycles are the port cycles of the interface note: the words that the
    receiver takes in cycle c + 1 are handled here in the step of cycle c.
    """

    def __init__(self, config):
        self.config = config
        self.errors = []
        self.reset()

    def reset(self):
        self.lanes = [LaneState() for _ in range(F.LANES)]
        self.ready_mismatches = [0] * F.LANES
        self.overflows = [0] * F.LANES
        self.open = False
        self.opened_now = False
        self.open_cycle = None
        self.record = None
        self.mask = None
        self.mask_now = self.mask_before = self.config.lane_mask
        self.tag = 0
        self.last_t0 = None
        self.reference = None
        self.discarded_frames = 0
        self._clear_region()

    def _clear_region(self):
        self.charged = []
        self.neutrals = []
        self.charged_truncated = 0
        self.neutral_truncated = 0
        for lane in self.lanes:
            lane.delivered = False
            lane.holding = None
            lane.marks = {}

    def error(self, cycle, text):
        self.errors.append(f"cycle {cycle}: {text}")

    @property
    def expected(self):
        return None if self.reference is None else (self.reference + 1) % 256

    @property
    def ready(self):
        return [lane.ready for lane in self.lanes]

    # TREADY
    def check_ready(self, cycle, ready):
        # Only the first mismatches of a lane are reported, the rest are counted
        for index, lane in enumerate(self.lanes):
            if bool(ready[index]) == lane.ready:
                continue
            self.ready_mismatches[index] += 1
            if self.ready_mismatches[index] <= READY_ERRORS_SHOWN:
                self.error(cycle, f"lane {index} tready is {int(bool(ready[index]))}, expected {int(lane.ready)} "
                                  f"with {len(lane.buffer)} words left in its buffer")

    def _open(self, cycle):
        self.open = True
        self.open_cycle = cycle
        self.record = self.config.record()
        self.mask = self.config.lane_mask
        self.watchdog = self.config.watchdog
        self.opened_now = True

    def _store(self, lane_index, word):
        cand = F.Candidate(word, lane=lane_index)
        if cand.charged:
            if len(self.charged) < F.NCH:
                cand.index = len(self.charged)
                self.charged.append(cand)
            else:
                self.charged_truncated += 1
        else:
            if len(self.neutrals) < F.NNE:
                cand.index = F.NCH + len(self.neutrals)
                self.neutrals.append(cand)
            else:
                self.neutral_truncated += 1

    def _too_early(self, cycle):
        return self.last_t0 is not None and cycle < self.last_t0 + F.INTERVAL

    def step(self, cycle, accepted):
        """Accepted holds (word, last) or None per lane. Returns a ClosedRegion or None."""
        self.opened_now = False
        # The far-behind decision reads the lane mask of the cycle before
        self.mask_before, self.mask_now = self.mask_now, self.config.lane_mask

        # PORT BUFFERS
        for index, item in enumerate(accepted):
            if item is None:
                continue
            lane = self.lanes[index]
            # A word beyond the buffer is kept, so that the frames stay whole for the comparison
            if len(lane.buffer) >= BUFFER_WORDS:
                self.overflows[index] += 1
                if self.overflows[index] <= READY_ERRORS_SHOWN:
                    self.error(cycle, f"word accepted on lane {index} with a full buffer")
            lane.buffer.append(item)
        for lane in self.lanes:
            lane.ready = len(lane.buffer) < BUFFER_WORDS

        # WORDS TAKEN IN LANE ORDER
        for index, lane in enumerate(self.lanes):
            if lane.buffer:
                self._take(cycle, index, lane)

        if not self.open:
            return None
        mask = self.mask

        # COMPLETION
        waiting = [i for i in range(F.LANES) if (mask >> i) & 1 and not self.lanes[i].delivered]
        if not waiting:
            return self._close(cycle, timeout=False)
        expiry = self.open_cycle + self.watchdog + WATCHDOG_OFFSET
        earliest = expiry if self.last_t0 is None else max(expiry, self.last_t0 + F.INTERVAL)
        if cycle >= earliest:
            for index in waiting:
                lane = self.lanes[index]
                lane.lateness = min(lane.lateness + 1, LATENESS_MAX)
                if lane.started:
                    lane.discarding = True
                    lane.started = False
                    self.discarded_frames += 1
            return self._close(cycle, timeout=True)
        return None

    def _take(self, cycle, index, lane):
        word, last = lane.buffer[0]
        if not (self.config.lane_mask >> index) & 1:
            lane.pop()
            return
        lane.after_reset = False
        if lane.discarding:
            lane.pop()
            if last:
                lane.discarding = False
                self.config.count(9, cycle=cycle + COUNT_DISCARD_DELAY)
            return
        if lane.delivered:
            return

        # CANDIDATES AND TRAILER
        if lane.started:
            if last:
                if self._too_early(cycle):
                    return
                lane.pop()
                lane.crc_ok = (word & 0xFFFFFFFF) == lane.crc.value
                lane.delivered = True
                lane.started = False
                if lane.crc_ok and lane.at_expected:
                    lane.aligned = True
                return
            lane.pop()
            lane.crc.add(word)
            self._store(index, word)
            return

        # HEADER, judged against the expected number
        number = word & 0xFF
        outcome, step = self._judge(cycle, lane, number)
        # A hold or a one-word frame that the interval rule delays is judged again in a later cycle
        if outcome in (HOLD_ONCE, HOLD_CONFIRMED) or (outcome == TAKE and last):
            if self._too_early(cycle):
                return
        lane.recorded = None
        if outcome == BEHIND:
            lane.mark(cycle, VOUCHED)
            lane.pop()
            self.discarded_frames += 1
            if last:
                self.config.count(9, cycle=cycle + COUNT_DISCARD_DELAY)
            else:
                lane.discarding = True
            return
        if outcome == DEFER:
            # The header stays at the head of the buffer, and the lane delivers nothing and opens no region
            lane.mark(cycle, SHOWN, DEFERRED)
            lane.deferred = True
            return
        if not self.open:
            self._open(cycle)
        if outcome in (HOLD_ONCE, HOLD_CONFIRMED):
            lane.holding = number
            lane.held_once = outcome == HOLD_ONCE
            lane.confirmed = outcome == HOLD_CONFIRMED
            lane.lateness = 0
            lane.delivered = True
            lane.mark(cycle, SHOWN)
            return
        if lane.in_loss_window(step):
            lane.recorded = step
        lane.at_expected = step == 0
        lane.mark(cycle, SHOWN)
        if step == 0:
            lane.mark(cycle, VOUCHED)
        if last:
            # A one-word frame counts as the lane's trailer, with a CRC error
            lane.pop()
            lane.header = number
            lane.lateness = 0
            lane.delivered = True
            lane.crc_ok = False
            return
        lane.pop()
        lane.started = True
        lane.header = number
        lane.lateness = 0
        lane.crc.add(word)

    def _judge(self, cycle, lane, number):
        """Outcome of a header at the head of its buffer, and its distance from E."""
        if self.reference is None:
            return TAKE, None
        step = distance(number, self.expected)
        # A deferral is the header's first judgement, like a hold
        first = not (lane.held_once or lane.confirmed or lane.deferred)
        if step == 0:
            return TAKE, step
        low, high = lane.behind_window
        if low <= step <= high:
            return BEHIND, step
        if step < low and not lane.aligned:
            return self._far_behind(cycle), step
        if lane.in_loss_window(step) and (lane.confirmed or (first and step == lane.recorded)):
            return HOLD_CONFIRMED, step
        if step == 1 and first:
            return HOLD_ONCE, step
        return TAKE, step

    def _far_behind(self, cycle):
        """Behind once a lane vouched for R, taken once every lane showed its header, deferred until then."""
        seen = cycle - FAR_BEHIND_DELAY
        lanes = [lane for index, lane in enumerate(self.lanes) if (self.mask_before >> index) & 1]
        if any(lane.marked(VOUCHED, seen) for lane in lanes):
            return BEHIND
        if all(lane.marked(SHOWN, seen) for lane in lanes):
            return TAKE
        return DEFER

    def change_mask(self, old_mask, new_mask):
        """Lane state and R at a commit that changes LANE_MASK, after R has taken the number of a region at T0."""
        if old_mask == new_mask:
            return
        for index, lane in enumerate(self.lanes):
            bit = 1 << index
            if (old_mask ^ new_mask) & bit:
                lane.recorded = None
            if new_mask & ~old_mask & bit:
                lane.discarding = True
                lane.lateness = 0
                lane.aligned = False

        # No lane left that R describes
        if not any(self.lanes[index].aligned for index in range(F.LANES) if (new_mask >> index) & 1):
            self.reference = None

    def _region_number(self, clean, mask):
        expected = self.expected
        if expected is not None and any(number == expected for _, number in clean):
            return expected
        if clean:
            return plurality([number for _, number in clean])
        if expected is not None:
            return expected
        for index in range(F.LANES):
            lane = self.lanes[index]
            if not (mask >> index) & 1:
                continue
            if lane.holding is not None:
                return lane.holding
            if lane.delivered and lane.header is not None:
                return lane.header
        # No lane delivered a frame, which only a watchdog close can leave
        for index in range(F.LANES):
            if (mask >> index) & 1 and self.lanes[index].header is not None:
                return self.lanes[index].header
        return 0

    def _close(self, cycle, timeout):
        mask = self.mask
        flags = set()
        crc_lanes, held_lanes = [], []
        clean, headers = [], {}
        for index in range(F.LANES):
            if not (mask >> index) & 1:
                continue
            lane = self.lanes[index]
            if lane.holding is not None:
                headers[index] = lane.holding
                held_lanes.append(index)
                continue
            if lane.header is not None:
                headers[index] = lane.header
            if lane.delivered:
                if lane.crc_ok and lane.header is not None:
                    clean.append((index, lane.header))
                else:
                    crc_lanes.append(index)
        number = self._region_number(clean, mask)
        regnum_lanes = sorted([i for i, n in clean if n != number] + held_lanes)
        if crc_lanes:
            flags.add(F.FLG_CRC)
        if regnum_lanes or (self.expected is not None and number != self.expected):
            flags.add(F.FLG_REGNUM)
        if timeout:
            flags.add(F.FLG_TIMEOUT)
        if self.charged_truncated:
            flags.add(F.FLG_CH_TRUNC)
        if self.neutral_truncated:
            flags.add(F.FLG_NE_TRUNC)

        closed = ClosedRegion(
            t0=cycle, open_cycle=self.open_cycle, tag=self.tag, number=number,
            record=self.record, charged=self.charged, neutrals=self.neutrals,
            charged_truncated=self.charged_truncated, neutral_truncated=self.neutral_truncated,
            flags=flags, crc_lanes=crc_lanes, regnum_lanes=regnum_lanes, timeout=timeout,
            any_crc_clean=bool(clean), headers=headers, taken=tuple(lane.taken for lane in self.lanes),
        )
        if clean or self.reference is not None:
            self.reference = number
        self.last_t0 = cycle
        self.tag = (self.tag + 1) % 8
        self.open = False
        for lane in self.lanes:
            lane.header = None
            lane.crc = Crc32()
            lane.crc_ok = False
        self._clear_region()
        return closed
