BINS = 256
BIN_MAX = 4095
LANES = 6
Z0_MIN = -512


def z0_bin(z0):
    return (z0 - Z0_MIN) >> 2


def vertex_z0(vertex_bin):
    return 4 * vertex_bin - 510


class Histogram:
    def __init__(self):
        self.banks = [[0] * BINS for _ in range(LANES)]

    def add(self, lane, bin_index, pt):
        bank = self.banks[lane]
        bank[bin_index] = min(bank[bin_index] + min(pt, BIN_MAX), BIN_MAX)

    def merged(self):
        return [sum(bank[k] for bank in self.banks) for k in range(BINS)]

    def vertex(self):
        merged = self.merged()
        padded = [0] + merged + [0]
        window = [padded[k] + padded[k + 1] + padded[k + 2] for k in range(BINS)]
        best = max(window)
        return window.index(best)
