from collections import Counter, deque
from dataclasses import dataclass, field

# REGISTERS
CTRL = 0x008
COMMIT = 0x00C
ZONE_B0 = 0x020
THRESH0 = 0x060
CDF0 = 0x1000
CDF_ENTRIES = 1024
RESET_VALUES = {CTRL: 0x00004001, ZONE_B0: 0x158, ZONE_B0 + 4: 0x23D, ZONE_B0 + 8: 0x2B0,
                THRESH0: 0, THRESH0 + 4: 0, THRESH0 + 8: 0, THRESH0 + 12: 0}
FIELD_MASKS = {CTRL: 0x7F07, ZONE_B0: 0xFFF, ZONE_B0 + 4: 0xFFF, ZONE_B0 + 8: 0xFFF,
               THRESH0: 0xFFFF, THRESH0 + 4: 0xFFFF, THRESH0 + 8: 0xFFFF, THRESH0 + 12: 0xFFFF}

# WORDS
OUT_LANES = 2
HELD_MAX = 64
WEIGHT_MAX = 256
DATA_MASK = (1 << 58) - 1
PT_MASK = 0xFFFF
Z0_SHIFT = 40
Z0_MASK = 0x3FF << Z0_SHIFT
FIXED_FIELDS = DATA_MASK & ~PT_MASK & ~Z0_MASK  # eta, phi, identity, quality
TRAILER_RESERVED = ~((1 << 42) - 1) & ((1 << 64) - 1)
BAD_BITS = (35, 36, 37)
BYPASS_BIT = 38
DROPPED_BIT = 39
LOST_BIT = 40
REGION_BITS = range(32, 39)


def is_neutral(word):
    return bool((word >> 52) & 1)


def eta_of(word):
    eta = (word >> 16) & 0xFFF
    return eta - 0x1000 if eta & 0x800 else eta


@dataclass
class Committed:
    """Configuration that a commit put in force, as far as the ports can show it."""

    cycle: int
    ctrl: int
    zone_bounds: tuple
    thresholds: tuple
    weights: frozenset = None  # values of the active CDF bank, None while any entry is unknown

    @property
    def bypass(self):
        return bool(self.ctrl & 1)

    @property
    def k_effective(self):
        return min((self.ctrl >> 8) & 0x7F, HELD_MAX)

    def zone(self, eta):
        return sum(abs(eta) >= bound for bound in self.zone_bounds)


@dataclass
class RegionEntry:
    number: int
    open_cycle: int
    t0: int
    inputs: list
    config: Committed
    frames: list = field(default_factory=lambda: [None] * OUT_LANES)
    settled: list = field(default_factory=lambda: [False] * OUT_LANES)


class Invariants:
    """Checks that hold for every region whatever the model predicts.

    They read only the ports and the APB writes, and take their rules from the
    interface note. The region boundaries (first word and T0 cycles) come from
    the model's receiver and only group the words into regions.
    """

    def __init__(self, error):
        self.error = error
        self.regions_checked = 0
        self.words_matched = 0
        self.frames_seen = 0
        self.reset(0)

    # RESET
    def reset(self, cycle):
        self.shadow = dict(RESET_VALUES)
        self.banks = [[None] * CDF_ENTRIES, [None] * CDF_ENTRIES]
        self.active_bank = 0
        self.table_written = False
        self.commits = [self._snapshot(cycle)]
        self.lane_in_frame = [None] * 6  # None until the first tlast after reset
        self.buffered = [deque() for _ in range(6)]
        self.taken = [0] * 6
        self.pool = []
        self.queues = [deque() for _ in range(OUT_LANES)]
        self.open_frames = [[] for _ in range(OUT_LANES)]
        self.pending = []

    def _snapshot(self, cycle):
        bank = self.banks[self.active_bank]
        weights = None if any(value is None for value in bank) else frozenset(bank)
        return Committed(
            cycle=cycle,
            ctrl=self.shadow[CTRL],
            zone_bounds=tuple(self.shadow[ZONE_B0 + 4 * index] for index in range(3)),
            thresholds=tuple(self.shadow[THRESH0 + 4 * zone] for zone in range(4)),
            weights=weights,
        )

    # APB
    def apb(self, cycle, address, write, data, slverr):
        if not write or slverr:
            return
        address &= 0x1FFC
        if address in FIELD_MASKS:
            self.shadow[address] = data & FIELD_MASKS[address]
        elif CDF0 <= address < CDF0 + 4 * CDF_ENTRIES:
            self.banks[self.active_bank ^ 1][(address - CDF0) // 4] = min(data & 0x1FF, WEIGHT_MAX)
            self.table_written = True
        elif address == COMMIT and data & 1:
            # Shadow and table writes are refused while a commit is pending, so
            # taking the snapshot at the write gives what the commit applies.
            if self.table_written:
                self.active_bank ^= 1
                self.table_written = False
            self.commits.append(self._snapshot(cycle))

    def config_for(self, open_cycle):
        # A commit written in the cycle of a first word waits for that region's T0
        chosen = self.commits[0]
        for commit in self.commits:
            if commit.cycle < open_cycle:
                chosen = commit
        return chosen

    # INPUT LANES
    def inputs(self, accepted):
        for lane, item in enumerate(accepted):
            if item is not None:
                self.buffered[lane].append(item)

    def _collect(self, taken):
        # Words leave the input buffers at the model's count, so a word of the
        # next frame that waits in a buffer is not pooled with this region.
        for lane, count in enumerate(taken):
            queue = self.buffered[lane]
            while count > self.taken[lane] and queue:
                self.taken[lane] += 1
                word, last = queue.popleft()
                if last:
                    self.lane_in_frame[lane] = False
                elif self.lane_in_frame[lane] is False:
                    self.lane_in_frame[lane] = True
                else:
                    self.pool.append(word)

    def region(self, number, open_cycle, t0, taken):
        self._collect(taken)
        entry = RegionEntry(number, open_cycle, t0, self.pool, self.config_for(open_cycle))
        self.pool = []
        self.pending.append(entry)
        for queue in self.queues:
            queue.append(entry)
        while len(self.commits) > 1 and self.commits[1].cycle < open_cycle:
            self.commits.pop(0)

    # OUTPUT LANES
    def output(self, lane, word, last):
        if word is None:
            return
        if not last:
            self.open_frames[lane].append(word)
            return
        words, self.open_frames[lane] = self.open_frames[lane], []
        self.frames_seen += 1
        queue = self.queues[lane]
        number = word & 0xFF
        if (word >> LOST_BIT) & 1:
            # At least one frame was lost on this lane since its last trailer. A jump behind can leave two regions
            # of this number in the queue, so the frame goes to the first one whose inputs hold its candidates.
            if queue:
                queue[0].settled[lane] = True
                queue.popleft()
            matching = [entry for entry in queue if entry.number == number]
            chosen = next((entry for entry in matching if self._holds(entry, words)), matching[0] if matching else None)
            while queue and queue[0] is not chosen:
                queue[0].settled[lane] = True
                queue.popleft()
        if not queue:
            self.error(f"invariant: m{lane} sent a frame for region {number} with no region left to send")
            return
        entry = queue.popleft()
        entry.frames[lane] = (words, word)
        entry.settled[lane] = True
        self._settle()

    @staticmethod
    def _holds(entry, words):
        fields = Counter(word & FIXED_FIELDS for word in entry.inputs)
        return not Counter(word & FIXED_FIELDS for word in words) - fields

    def _settle(self):
        while self.pending and all(self.pending[0].settled):
            self._check(self.pending.pop(0))

    def finish(self):
        """Judge the regions whose last frame was lost with no later trailer to say so."""
        for entry in self.pending:
            if any(entry.frames):
                self._check(entry)
        self.pending = []
        for lane, words in enumerate(self.open_frames):
            if words:
                self.error(f"invariant: m{lane} ended with {len(words)} words and no trailer")

    # REGION CHECKS
    def _check(self, entry):
        frames = [frame for frame in entry.frames if frame is not None]
        if not frames:
            return
        self.regions_checked += 1
        config = entry.config
        label = f"invariant: region {entry.number} (T0 {entry.t0})"
        trailers = [trailer for _, trailer in frames]

        # TRAILERS
        for lane, frame in enumerate(entry.frames):
            if frame is None:
                continue
            words, trailer = frame
            if trailer & TRAILER_RESERVED:
                self.error(f"{label}: m{lane} trailer {trailer:#018x} has reserved bits set")
            if (trailer >> 8) & 0xFF != len(words):
                self.error(f"{label}: m{lane} trailer counts {(trailer >> 8) & 0xFF} words, {len(words)} sent")
            for word in words:
                if word & ~DATA_MASK:
                    self.error(f"{label}: m{lane} word {word:#018x} has bits 63:58 set")
        if len({trailer & 0xFF for trailer in trailers}) > 1:
            self.error(f"{label}: the two trailers carry different region numbers")
        if len({(trailer >> 16) & 0xFFFF for trailer in trailers}) > 1:
            self.error(f"{label}: the two trailers carry different region counts")
        if len({tuple((trailer >> bit) & 1 for bit in REGION_BITS) for trailer in trailers}) > 1:
            self.error(f"{label}: the two trailers carry different region flags")
        trailer = trailers[0]
        sent = (trailer >> 16) & 0xFF
        passed = (trailer >> 24) & 0xFF
        bad = any((trailer >> bit) & 1 for bit in BAD_BITS)

        # CONFIGURATION IN FORCE
        if bool((trailer >> BYPASS_BIT) & 1) != config.bypass:
            self.error(f"{label}: bypass flag {(trailer >> BYPASS_BIT) & 1}, committed CTRL {config.ctrl:#x}")
        expected_sent = 0 if bad else min(config.k_effective, passed, HELD_MAX)
        if sent != expected_sent:
            self.error(f"{label}: {sent} candidates for both lanes, expected {expected_sent} "
                       f"from K {config.k_effective} and {passed} passed")

        # SHARE OF EACH LANE AND RANK ORDER
        dropped = False
        for lane, frame in enumerate(entry.frames):
            if frame is None:
                continue
            words, lane_trailer = frame
            share = (sent + 1 - lane) // 2
            lane_dropped = bool((lane_trailer >> DROPPED_BIT) & 1)
            dropped |= lane_dropped
            if len(words) > share or (len(words) < share) != lane_dropped:
                self.error(f"{label}: m{lane} sent {len(words)} of its {share} candidates, "
                           f"drop flag {int(lane_dropped)}")
            keys = [word & PT_MASK for word in words]
            if any(later > earlier for earlier, later in zip(keys, keys[1:])):
                self.error(f"{label}: m{lane} candidates are not in falling pT order: {keys}")
        if not dropped and len(frames) == OUT_LANES:
            ranked = [None] * (len(entry.frames[0][0]) + len(entry.frames[1][0]))
            ranked[0::2], ranked[1::2] = entry.frames[0][0], entry.frames[1][0]
            keys = [word & PT_MASK for word in ranked]
            if any(later > earlier for earlier, later in zip(keys, keys[1:])):
                self.error(f"{label}: ranks across the lanes are not in falling pT order: {keys}")

        # EVERY CANDIDATE MATCHED TO ITS OWN INPUT WORD
        outputs = [word for words, _ in frames for word in words]
        self._match(label, config, outputs, entry.inputs)

    def _match(self, label, config, outputs, inputs):
        exact = {}
        for index, word in enumerate(inputs):
            exact.setdefault(word & DATA_MASK, []).append(index)
        used = set()
        weighted = []
        for word in outputs:
            if config.bypass or not is_neutral(word):
                free = [index for index in exact.get(word, []) if index not in used]
                if not free:
                    self.error(f"{label}: output {word:#018x} matches no unused input candidate")
                    continue
                used.add(free[0])
                self.words_matched += 1
                continue
            weight = (word & Z0_MASK) >> Z0_SHIFT
            if weight > WEIGHT_MAX:
                self.error(f"{label}: neutral {word:#018x} carries weight {weight}")
                continue
            if config.weights is not None and weight and weight not in config.weights:
                self.error(f"{label}: neutral {word:#018x} weight {weight} is not in the committed CDF table")
            zone = config.zone(eta_of(word))
            if word & PT_MASK < config.thresholds[zone]:
                self.error(f"{label}: neutral {word:#018x} is below the zone {zone} threshold "
                           f"{config.thresholds[zone]}")
            weighted.append(word)

        # Neutrals differ from their input in pT and z0, so two inputs can fit
        # one output. Augmenting paths give a one-to-one match when one exists.
        options = []
        for word in weighted:
            weight = (word & Z0_MASK) >> Z0_SHIFT
            options.append([index for index, source in enumerate(inputs)
                            if index not in used and is_neutral(source)
                            and (source ^ word) & FIXED_FIELDS == 0
                            and ((source & PT_MASK) * weight + 128) >> 8 == word & PT_MASK])
        owner = {}

        def assign(position, seen):
            for index in options[position]:
                if index in seen:
                    continue
                seen.add(index)
                if index not in owner or assign(owner[index], seen):
                    owner[index] = position
                    return True
            return False

        for position, word in enumerate(weighted):
            if assign(position, set()):
                self.words_matched += 1
            else:
                self.error(f"{label}: weighted neutral {word:#018x} matches no unused input neutral")

    def summary(self):
        return (f"{self.regions_checked} regions and {self.words_matched} candidate words "
                f"checked against the invariants")
