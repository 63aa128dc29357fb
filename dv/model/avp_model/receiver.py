from dataclasses import dataclass, field as dc_field

from . import fields as F
from .crc import Crc32

# A region is open from its first word to its T0 inclusive, so a region opened
# in cycle o with limit W has been open for W cycles in cycle o + W - 1.
WATCHDOG_OFFSET = -1

# Whether the frames that lanes drop after reset count as discarded frames.
COUNT_RESET_DISCARDS = True


def ahead(number, reference):
    step = (number - reference) % 256
    return 0 < step < 128


def highest(numbers):
    best = numbers[0]
    for number in numbers[1:]:
        if ahead(number, best):
            best = number
    return best


class LaneState:
    def __init__(self):
        self.discarding = True
        self.after_reset = True
        self.reset_frame()
        self.delivered = False

    def reset_frame(self):
        self.started = False
        self.header = None
        self.crc = Crc32()
        self.crc_ok = False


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

    @property
    def bad(self):
        return bool(self.flags & {F.FLG_CRC, F.FLG_REGNUM, F.FLG_TIMEOUT})


class Receiver:
    """Region formation from the words accepted on the six input lanes."""

    def __init__(self, config):
        self.config = config
        self.errors = []
        self.reset()

    def reset(self):
        self.lanes = [LaneState() for _ in range(F.LANES)]
        self.open = False
        self.open_cycle = None
        self.record = None
        self.mask = None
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

    def error(self, cycle, text):
        self.errors.append(f"cycle {cycle}: {text}")

    # TREADY RULES
    def check_ready(self, cycle, ready):
        mask = self.config.lane_mask
        for index, lane in enumerate(self.lanes):
            if not (mask >> index) & 1:
                if not ready[index]:
                    self.error(cycle, f"lane {index} is outside the mask and tready is low")
            elif self.open and lane.delivered and ready[index]:
                self.error(cycle, f"lane {index} delivered its trailer and tready is high before T0")

    def _open(self, cycle):
        self.open = True
        self.open_cycle = cycle
        self.record = self.config.record()
        self.mask = self.config.lane_mask
        self.watchdog = self.config.watchdog
        self.opened_now = True

    def _store(self, cycle, lane_index, word):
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

    def _trailer_time(self, cycle, lane_index):
        if self.last_t0 is not None and cycle < self.last_t0 + F.INTERVAL:
            self.error(cycle, f"lane {lane_index} trailer accepted {cycle - self.last_t0} cycles after T0")

    def step(self, cycle, accepted):
        """Accepted holds (word, last) or None per lane. Returns a ClosedRegion or None."""
        self.opened_now = False

        # WORDS IN LANE ORDER
        for index, item in enumerate(accepted):
            if item is None or not (self.config.lane_mask >> index) & 1:
                continue
            word, last = item
            lane = self.lanes[index]
            if lane.after_reset:
                lane.after_reset = False
                if COUNT_RESET_DISCARDS:
                    self.config.count(9)
            if lane.discarding:
                if last:
                    lane.discarding = False
                continue
            if lane.delivered:
                self.error(cycle, f"word accepted on held lane {index}")
                continue
            if not lane.started:
                if last:
                    self._trailer_time(cycle, index)
                    if not self.open:
                        self._open(cycle)
                    lane.delivered = True
                    lane.crc_ok = False
                    continue
                number = word & 0xFF
                if self.reference is not None and not ahead(number, self.reference):
                    lane.discarding = True
                    self.discarded_frames += 1
                    self.config.count(9)
                    continue
                lane.started = True
                lane.header = number
                lane.crc.add(word)
                if not self.open:
                    self._open(cycle)
                continue
            if last:
                self._trailer_time(cycle, index)
                lane.crc_ok = (word & 0xFFFFFFFF) == lane.crc.value
                lane.delivered = True
                lane.started = False
                continue
            lane.crc.add(word)
            self._store(cycle, index, word)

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
                self.lanes[index].discarding = True
                self.lanes[index].started = False
                self.discarded_frames += 1
                self.config.count(9)
            return self._close(cycle, timeout=True)
        return None

    def _close(self, cycle, timeout):
        mask = self.mask
        flags = set()
        crc_lanes, regnum_lanes = [], []
        clean, headers = [], {}
        for index in range(F.LANES):
            if not (mask >> index) & 1:
                continue
            lane = self.lanes[index]
            if lane.header is not None:
                headers[index] = lane.header
            if lane.delivered:
                if lane.crc_ok and lane.header is not None:
                    clean.append((index, lane.header))
                else:
                    crc_lanes.append(index)
        if clean:
            number = highest([n for _, n in clean])
        elif headers:
            number = headers[min(headers)]
        else:
            number = 0
        if crc_lanes:
            flags.add(F.FLG_CRC)
        if any(n != number for _, n in clean):
            flags.add(F.FLG_REGNUM)
            regnum_lanes = [i for i, n in clean if n != number]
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
            any_crc_clean=bool(clean), headers=headers,
        )
        self.reference = number if clean else None
        self.last_t0 = cycle
        self.tag = (self.tag + 1) % 8
        self.open = False
        for lane in self.lanes:
            lane.header = None
            lane.crc = Crc32()
            lane.crc_ok = False
        self._clear_region()
        return closed
