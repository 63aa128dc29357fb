from collections import deque

from . import fields as F
from .model import ApbAccess


class StreamRunner:
    """Feeds word queues and APB accesses to the model, a word whenever tready is high."""

    def __init__(self, model, cycle=0):
        self.model = model
        self.cycle = cycle
        self.queues = [deque() for _ in range(F.LANES)]
        self.apb = deque()
        self.apb_results = []
        self.apb_next = cycle
        self.first_access = None
        self.transfers = [[], []]
        self.transfer_cycles = [[], []]
        self.accept_cycles = [[] for _ in range(F.LANES)]
        self.out_ready = lambda cycle, lane: True

    def send(self, lane, words):
        last = len(words) - 1
        for position, word in enumerate(words):
            self.queues[lane].append((word, position == last))

    def send_frames(self, frames):
        for lane, words in enumerate(frames):
            if words:
                self.send(lane, words)

    def write(self, address, data):
        self.apb.append(ApbAccess(address, True, data))

    def read(self, address):
        self.apb.append(ApbAccess(address, False))

    def idle(self):
        return not any(self.queues) and not self.apb

    def _apb_cycle(self):
        """Register timing: the first access cycle samples, the next completes, the one after is the next setup."""
        if not self.apb or self.cycle < self.apb_next:
            return None, None
        head = self.apb[0]
        config = self.model.config
        if self.first_access is None:
            self.first_access = config.refused(head.address) if head.write else config.read(head.address)
            return None, None
        access = self.apb.popleft()
        sample, self.first_access = self.first_access, None
        self.apb_next = self.cycle + 2
        if access.write:
            access.refused = sample
            return access, None
        return access, sample

    def step(self):
        heads = [queue[0] if queue else None for queue in self.queues]
        ready = self.model.receiver.ready
        accepted = []
        for index, head in enumerate(heads):
            if head is not None and ready[index]:
                accepted.append(self.queues[index].popleft())
                self.accept_cycles[index].append(self.cycle)
            else:
                accepted.append(None)
        access, sample = self._apb_cycle()
        out_ready = [self.out_ready(self.cycle, lane) for lane in range(F.OUT_LANES)]
        result, transfers, _ = self.model.step(self.cycle, accepted, ready, out_ready, access)
        if access is not None:
            self.apb_results.append((access, sample if sample is not None else result))
        for lane, transfer in enumerate(transfers):
            if transfer is not None:
                self.transfers[lane].append(transfer)
                self.transfer_cycles[lane].append(self.cycle)
        self.cycle += 1

    def run(self, cycles):
        for _ in range(cycles):
            self.step()

    def run_until_idle(self, tail=F.LATENCY + 80):
        while not self.idle():
            self.step()
        self.run(tail)

    def frames(self, lane):
        """Output transfers of one lane cut into frames at tlast."""
        frames, current = [], []
        for word, last in self.transfers[lane]:
            current.append(word)
            if last:
                frames.append(current)
                current = []
        return frames
