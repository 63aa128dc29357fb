import zlib
from dataclasses import dataclass, field

LANES = 6
NCH = 96
NNE = 48
INTERVAL = 36
D_RX = 4
REGNUM_MOD = 256
DATA_MASK = (1 << 58) - 1
NEUTRAL_BIT = 52
HIST_INC_MAX = 4095

# Status word fields
RST_REGNUM = 0
RST_NCH = 8
RST_NNE = 15
RST_CH_TRUNC = 21
RST_NE_TRUNC = 22
RST_CRC = 23
RST_REGNUM_ERR = 24
RST_TIMEOUT = 25

BEHIND_MAX = 8
LOSS_MAX = 8
LATE_MAX = 128 - BEHIND_MAX
WIDE_MAX = REGNUM_MOD // 2 - 1  # loss window of an unaligned lane

DISABLED, DISCARD, IDLE, BODY, DONE, HOLD = "disabled", "discard", "idle", "body", "done", "hold"
TAKE, BEHIND, HOLD_ONCE, HOLD_CONFIRMED = "take", "behind", "hold once", "hold confirmed"
FAR, DEFER = "far behind", "defer"
HOLDS = (HOLD_ONCE, HOLD_CONFIRMED)
WAITS = HOLDS + (DEFER,)


def frame_crc(words):
    return zlib.crc32(b"".join(word.to_bytes(8, "little") for word in words))


def is_neutral(word):
    return (word >> NEUTRAL_BIT) & 1 == 1


def hist_bin(word):
    z0 = (word >> 40) & 0x3FF
    if z0 >= 512:
        z0 -= 1024
    return (z0 + 512) >> 2


def hist_inc(word):
    return min(word & 0xFFFF, HIST_INC_MAX)


def ahead(a, b):
    """True when region number a is ahead of b, modulo 256."""
    return 1 <= (a - b) % REGNUM_MOD <= 127


def highest(numbers):
    """Highest of the numbers modulo 256, or the first when they wrap around."""
    for number in numbers:
        if not any(ahead(other, number) for other in numbers):
            return number
    return numbers[0]


def plurality(numbers):
    """Number carried most often, the highest of the tied numbers on a tie, in lane order."""
    counts = {number: numbers.count(number) for number in numbers}
    most = max(counts.values())
    return highest([number for number in numbers if counts[number] == most])


@dataclass
class Status:
    regnum: int = 0
    nch: int = 0
    nne: int = 0
    ch_trunc: bool = False
    ne_trunc: bool = False
    crc: bool = False
    regnum_err: bool = False
    timeout: bool = False

    def word(self):
        return (
            (self.regnum << RST_REGNUM)
            | (self.nch << RST_NCH)
            | (self.nne << RST_NNE)
            | (int(self.ch_trunc) << RST_CH_TRUNC)
            | (int(self.ne_trunc) << RST_NE_TRUNC)
            | (int(self.crc) << RST_CRC)
            | (int(self.regnum_err) << RST_REGNUM_ERR)
            | (int(self.timeout) << RST_TIMEOUT)
        )

    @property
    def bad(self):
        return self.crc or self.regnum_err or self.timeout


@dataclass
class Region:
    tag: int
    open_cycle: int
    wd_limit: int
    t0: int = None
    charged: int = 0
    neutral: int = 0
    store: dict = field(default_factory=dict)
    hist: dict = field(default_factory=lambda: {lane: [] for lane in range(LANES)})
    status: Status = None

    def add(self, lane, word):
        """Place one candidate and return how many were dropped (charged, neutral)."""
        if is_neutral(word):
            index = self.neutral
            self.neutral += 1
            if index < NNE:
                self.store[NCH + index] = word & DATA_MASK
                return 0, 0
            return 0, 1
        index = self.charged
        self.charged += 1
        if index < NCH:
            self.store[index] = word & DATA_MASK
            self.hist[lane].append((hist_bin(word), hist_inc(word)))
            return 0, 0
        return 1, 0


@dataclass
class LaneState:
    state: str = DISCARD
    words: list = field(default_factory=list)
    number: int = 0
    seen: bool = False
    delivered: bool = False
    clean: bool = False
    crc_err: bool = False
    held: bool = False
    held_once: bool = False
    confirmed: bool = False
    deferred: bool = False  # the header at the port was deferred
    recorded: int = None
    late: int = 0
    aligned: bool = False
    on_time: bool = False  # frame in flight was taken with R valid and d = 0


@dataclass
class CycleResult:
    tready: list
    accept: list
    open: bool = False
    open_tag: int = 0
    region_open: bool = False
    t0: bool = False
    t0_tag: int = 0
    ev_crc: int = 0
    ev_discard: int = 0
    ev_regnum: int = 0
    ev_watchdog: bool = False
    ch_drop: int = 0
    ne_drop: int = 0
    region: Region = None


class LinkRxModel:
    def __init__(self):
        self.regions = []
        self.reset()

    def reset(self):
        self.running = False
        self.lanes = [LaneState() for _ in range(LANES)]
        self.region = None
        self.next_tag = 0
        self.last_t0 = None
        self.reference = None
        self.last_mask = None
        self.vouched = [None] * LANES  # first cycle since the last T0 with a take at E or a discard behind
        self.deferred = [False] * LANES  # lane deferred a header since the last T0
        self.accounted = {}  # cycle: lanes that had taken, held or deferred a header

    def _effective(self, lane, mask):
        if not (mask >> lane) & 1:
            return DISABLED
        state = self.lanes[lane].state
        return DISCARD if state == DISABLED else state

    @property
    def expected(self):
        return None if self.reference is None else (self.reference + 1) % REGNUM_MOD

    @staticmethod
    def in_loss_window(info, step):
        return 1 <= step <= (LOSS_MAX if info.aligned else WIDE_MAX)

    def judge(self, lane, number):
        """Outcome of a header against E, and its distance."""
        info = self.lanes[lane]
        if self.reference is None:
            return TAKE, None
        step = (number - self.expected) % REGNUM_MOD
        step = step - REGNUM_MOD if step >= REGNUM_MOD // 2 else step
        first = not (info.held_once or info.confirmed or info.deferred)
        if step == 0:
            return TAKE, step
        if -BEHIND_MAX - info.late <= step <= -1:
            return BEHIND, step
        if step < -BEHIND_MAX - info.late and not info.aligned:
            return FAR, step
        if self.in_loss_window(info, step) and (info.confirmed or (first and step == info.recorded)):
            return HOLD_CONFIRMED, step
        if step == 1 and first:
            return HOLD_ONCE, step
        return TAKE, step

    def _vouch(self, lane, cycle):
        if self.vouched[lane] is None:
            self.vouched[lane] = cycle

    def far_outcome(self, cycle, mask):
        """Outcome of a far-behind header in this cycle, from what the lanes did two cycles before.

        The receiver combines the lanes' flags over the lane mask of the cycle before.
        """
        seen = cycle - 2
        if self.last_t0 is not None and seen <= self.last_t0:
            return DEFER
        lanes = [lane for lane in range(LANES) if (mask >> lane) & 1]
        if any(self.vouched[lane] is not None and self.vouched[lane] <= seen for lane in lanes):
            return BEHIND
        accounted = self.accounted.get(seen)
        if accounted is not None and all(accounted[lane] for lane in lanes):
            return TAKE
        return DEFER

    def step(self, cycle, tvalid, tdata, tlast, mask, wd_limit):
        """Advance one cycle. tvalid and tlast are bit masks, tdata a list."""
        if not self.running:
            self.running = True
            return CycleResult(tready=[0] * LANES, accept=[0] * LANES)

        # Mask change
        # A lane whose mask bit changes loses its recorded distance and its
        # alignment. R is dropped when no lane of the new mask is aligned. A
        # commit at a T0 reaches here in the cycle after it, so R has already
        # taken the region number.
        if self.last_mask is not None and mask != self.last_mask:
            for lane in range(LANES):
                if ((mask ^ self.last_mask) >> lane) & 1:
                    self.lanes[lane].recorded = None
                    self.lanes[lane].aligned = False
            if not any(self.lanes[lane].aligned for lane in range(LANES) if (mask >> lane) & 1):
                self.reference = None
        mask_before = mask if self.last_mask is None else self.last_mask
        self.last_mask = mask

        states = [self._effective(lane, mask) for lane in range(LANES)]
        interval_ok = self.last_t0 is None or cycle - self.last_t0 >= INTERVAL
        judged = [self.judge(lane, tdata[lane] & 0xFF) for lane in range(LANES)]
        far = self.far_outcome(cycle, mask_before)
        classes = [far if outcome == FAR else outcome for outcome, _ in judged]
        tready = []
        for lane in range(LANES):
            last = (tlast >> lane) & 1
            if states[lane] in (DISABLED, DISCARD):
                tready.append(1)
            elif states[lane] in (DONE, HOLD):
                tready.append(0)
            elif states[lane] == BODY:
                tready.append(1 if (not last or interval_ok) else 0)
            elif classes[lane] in WAITS:
                tready.append(0)
            else:
                tready.append(1 if (classes[lane] == BEHIND or not last or interval_ok) else 0)
        accept = [((tvalid >> lane) & 1) and tready[lane] for lane in range(LANES)]
        result = CycleResult(tready=tready, accept=accept)

        # Words of this cycle
        next_states = list(states)
        opened = False
        delivered_now = [False] * LANES
        candidates = []
        first_now = [False] * LANES
        for lane in range(LANES):
            info = self.lanes[lane]
            word = tdata[lane]
            last = (tlast >> lane) & 1
            state = states[lane]
            if state == DISABLED:
                info.late = 0
            if accept[lane]:
                info.held_once = info.confirmed = info.deferred = False
            if state == IDLE and (tvalid >> lane) & 1 and classes[lane] in HOLDS and interval_ok:
                # Held: delivered to the open region, the header stays at the port
                info.held = True
                info.held_once = classes[lane] == HOLD_ONCE
                info.confirmed = classes[lane] == HOLD_CONFIRMED
                info.recorded = None
                info.number = word & 0xFF
                delivered_now[lane] = opened = first_now[lane] = True
                next_states[lane] = HOLD
                continue
            if state == IDLE and (tvalid >> lane) & 1 and classes[lane] == DEFER:
                # Deferred: delivers nothing, opens no region and keeps m
                info.recorded = None
                info.deferred = True
                self.deferred[lane] = True
                continue
            if not accept[lane]:
                continue
            if state == DISCARD:
                if last:
                    next_states[lane] = IDLE
                    result.ev_discard |= 1 << lane
            elif state == IDLE:
                step = judged[lane][1]
                taken = classes[lane] == TAKE and step is not None
                info.recorded = step if taken and self.in_loss_window(info, step) else None
                info.on_time = taken and step == 0
                if classes[lane] == BEHIND:
                    self._vouch(lane, cycle)
                    if last:
                        result.ev_discard |= 1 << lane
                    else:
                        next_states[lane] = DISCARD
                    continue
                info.number = word & 0xFF
                first_now[lane] = opened = True
                if step == 0:
                    self._vouch(lane, cycle)
                if last:
                    delivered_now[lane] = True
                    info.clean, info.crc_err = False, True
                    next_states[lane] = DONE
                else:
                    info.words = [word]
                    info.seen = True
                    next_states[lane] = BODY
            elif state == BODY:
                if last:
                    delivered_now[lane] = True
                    info.clean = frame_crc(info.words) == word & 0xFFFFFFFF
                    info.crc_err = not info.clean
                    if info.clean and info.on_time:
                        info.aligned = True
                    next_states[lane] = DONE
                else:
                    info.words.append(word)
                    candidates.append((lane, word))

        # Lanes accounted for by far-behind headers
        # A lane that deferred stays accounted for when its header, a one-word
        # frame, is taken but then waits for the 36-cycle rule.
        self.accounted[cycle] = [
            next_states[lane] in (BODY, DONE, HOLD) or self.deferred[lane] for lane in range(LANES)
        ]
        self.accounted.pop(cycle - 3, None)

        for lane in range(LANES):
            if first_now[lane]:
                self.lanes[lane].late = 0
            if delivered_now[lane]:
                self.lanes[lane].delivered = True

        # Region open
        if self.region is None and opened:
            self.region = Region(tag=self.next_tag, open_cycle=cycle, wd_limit=max(wd_limit, 1))
            self.next_tag = (self.next_tag + 1) % 8
            result.open = True
            result.open_tag = self.region.tag
        region = self.region
        result.region_open = region is not None

        for lane, word in candidates:
            ch_drop, ne_drop = region.add(lane, word)
            result.ch_drop += ch_drop
            result.ne_drop += ne_drop

        # Completion and watchdog
        if region is not None:
            enabled = [lane for lane in range(LANES) if (mask >> lane) & 1]
            complete = all(self.lanes[lane].delivered for lane in enabled)
            expired = cycle - region.open_cycle + 1 >= region.wd_limit
            timeout = not complete and expired and interval_ok
            if complete or timeout:
                result.t0 = True
                result.t0_tag = region.tag
                result.region = region
                if timeout:
                    for lane in enabled:
                        info = self.lanes[lane]
                        if not info.delivered:
                            info.late = min(info.late + 1, LATE_MAX)
                self._finish(region, cycle, enabled, timeout, result)
                for lane in range(LANES):
                    if next_states[lane] in (DONE, HOLD):
                        next_states[lane] = IDLE
                    elif timeout and next_states[lane] == BODY:
                        next_states[lane] = DISCARD

        for lane in range(LANES):
            self.lanes[lane].state = next_states[lane]
        return result

    def region_number(self, enabled):
        """Region number, and whether R is valid after the region."""
        lanes = self.lanes
        clean = [lane for lane in enabled if lanes[lane].delivered and lanes[lane].clean]
        numbers = [lanes[lane].number for lane in clean]
        expected = self.expected
        if expected is not None and expected in numbers:
            return expected, True
        if numbers:
            return plurality(numbers), True
        if expected is not None:
            return expected, True
        for lane in enabled:
            if lanes[lane].delivered:
                return lanes[lane].number, False
        for lane in enabled:
            if lanes[lane].seen:
                return lanes[lane].number, False
        return 0, False

    def _finish(self, region, cycle, enabled, timeout, result):
        region.t0 = cycle
        lanes = self.lanes
        number, valid = self.region_number(enabled)
        status = Status(timeout=timeout, regnum=number)
        for lane in enabled:
            info = lanes[lane]
            wrong = info.delivered and info.clean and info.number != number
            if wrong or info.held:
                result.ev_regnum |= 1 << lane
            if info.delivered and info.crc_err:
                result.ev_crc |= 1 << lane
        status.regnum_err = bool(result.ev_regnum) or (self.expected is not None and number != self.expected)
        status.crc = bool(result.ev_crc)
        status.nch = min(region.charged, NCH)
        status.nne = min(region.neutral, NNE)
        status.ch_trunc = region.charged > NCH
        status.ne_trunc = region.neutral > NNE
        region.status = status
        result.ev_watchdog = timeout
        if valid:
            self.reference = number

        self.regions.append(region)
        self.region = None
        self.last_t0 = cycle
        self.vouched = [None] * LANES
        self.deferred = [False] * LANES
        for info in lanes:
            info.seen = info.delivered = info.clean = info.crc_err = info.held = False
