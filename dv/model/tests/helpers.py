from avp_model import AvpModel, Candidate, standard_cdf_table
from avp_model import config as C
from avp_model import fields as F
from avp_model.stream import StreamRunner
from workload import frame

DEFAULT_MEANS = (9000, 9000, 4700, 4700)
DEFAULT_IVARS = (5350, 5350, 28000, 28000)


def fresh_runner():
    runner = StreamRunner(AvpModel())
    for lane in range(F.LANES):
        runner.send(lane, [0])
    return runner


def load_default_mode(runner, table=None, means=DEFAULT_MEANS, ivars=DEFAULT_IVARS, k=64, amode=False,
                      thresholds=(0, 0, 0, 0)):
    table = standard_cdf_table() if table is None else table
    for index, value in enumerate(table):
        runner.write(C.CDF0 + 4 * index, value)
    for zone in range(4):
        runner.write(C.PU_MEAN0 + 4 * zone, means[zone] & 0xFFFF)
        runner.write(C.PU_IVAR0 + 4 * zone, ivars[zone])
        runner.write(C.THRESH0 + 4 * zone, thresholds[zone])
    runner.write(C.CTRL, (k << 8) | (2 if amode else 0))
    runner.write(C.COMMIT, 1)


def spread(number, words, lanes=F.LANES):
    split = [[] for _ in range(lanes)]
    for position, word in enumerate(words):
        split[position % lanes].append(word)
    return [frame(number, part) for part in split] + [[]] * (F.LANES - lanes)


def index_candidates(words, lanes=F.LANES):
    """Kept candidates as the receiver numbers them when words arrive one per lane and cycle."""
    split = [[] for _ in range(lanes)]
    for position, word in enumerate(words):
        split[position % lanes].append(word)
    charged, neutral = [], []
    for depth in range(max(len(s) for s in split)):
        for lane in range(lanes):
            if depth < len(split[lane]):
                cand = Candidate(split[lane][depth], lane=lane)
                if cand.charged and len(charged) < F.NCH:
                    cand.index = len(charged)
                    charged.append(cand)
                elif not cand.charged and len(neutral) < F.NNE:
                    cand.index = F.NCH + len(neutral)
                    neutral.append(cand)
    return charged, neutral
