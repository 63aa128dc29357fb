"""Plain reference for the top-K sorter: a full sort of everything inserted."""

from dataclasses import dataclass

KMAX = 64


@dataclass(frozen=True)
class Item:
    idx: int
    key: int
    word: int


@dataclass
class Drain:
    count: int
    passed: int
    ranks: list  # items in rank order, at most KMAX


def rank_order(item):
    # Largest key first, ties to the lower index.
    return (-item.key, item.idx)


def sort_region(items, kmax=KMAX):
    ordered = sorted(items, key=rank_order)
    held = ordered[:kmax]
    return Drain(count=len(held), passed=len(items), ranks=held)


def drain_pairs(drain, kmax=KMAX):
    """Expected (v0, v1, word0, word1) of drain pair i, i = 0 .. kmax/2 - 1."""
    pairs = []
    for i in range(kmax // 2):
        entry = []
        for rank in (2 * i, 2 * i + 1):
            if rank < drain.count:
                entry.append((1, drain.ranks[rank].word))
            else:
                entry.append((0, None))
        pairs.append((entry[0][0], entry[1][0], entry[0][1], entry[1][1]))
    return pairs
