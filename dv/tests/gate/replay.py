import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO_ROOT / "dv" / "model"))
sys.path.insert(0, str(REPO_ROOT / "dv" / "tests" / "top"))

from pyuvm import ConfigDB  # noqa: E402

from avp_env import Scoreboard  # noqa: E402
from avp_model import config as C  # noqa: E402
from avp_model import fields as F  # noqa: E402

CONTROL = ([f"s{lane}_axis_tready" for lane in range(F.LANES)]
           + [f"m{lane}_axis_{name}" for lane in range(F.OUT_LANES) for name in ("tvalid", "tlast")]
           + ["apb_pready", "apb_pslverr"])


class Unknown:
    """A sampled value with X or Z bits, which the scoreboard reads as None."""

    def __init__(self, text):
        self.text = text

    def __int__(self):
        raise ValueError(self.text)

    def __str__(self):
        return self.text


class Port:
    def __init__(self):
        self.value = Unknown("x")


class TraceBench:
    """Stands in for the bench of the cocotb environment, with one trace line as its port values."""

    def __init__(self):
        self.ports = {}
        self.dut = self
        self.in_valid = [self.port(f"s{lane}_axis_tvalid") for lane in range(F.LANES)]
        self.in_ready = [self.port(f"s{lane}_axis_tready") for lane in range(F.LANES)]
        self.in_last = [self.port(f"s{lane}_axis_tlast") for lane in range(F.LANES)]
        self.in_data = [self.port(f"s{lane}_axis_tdata") for lane in range(F.LANES)]
        self.out_valid = [self.port(f"m{lane}_axis_tvalid") for lane in range(F.OUT_LANES)]
        self.out_ready = [self.port(f"m{lane}_axis_tready") for lane in range(F.OUT_LANES)]
        self.out_last = [self.port(f"m{lane}_axis_tlast") for lane in range(F.OUT_LANES)]
        self.out_data = [self.port(f"m{lane}_axis_tdata") for lane in range(F.OUT_LANES)]
        for name in ["rst_n", "apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_prdata",
                     "apb_pready", "apb_pslverr"]:
            setattr(self, name, self.port(name))

    def port(self, name):
        self.ports[name] = Port()
        return self.ports[name]

    def load(self, line):
        fields = line.split()
        names = ["rst_n"]
        for lane in range(F.LANES):
            names += [f"s{lane}_axis_{name}" for name in ("tvalid", "tready", "tlast", "tdata")]
        for lane in range(F.OUT_LANES):
            names += [f"m{lane}_axis_{name}" for name in ("tvalid", "tready", "tlast", "tdata")]
        names += ["apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_prdata", "apb_pready",
                  "apb_pslverr"]
        if len(fields) != len(names) + 1:
            raise ValueError(f"trace line has {len(fields)} fields, expected {len(names) + 1}: {line[:80]}")
        for name, text in zip(names, fields[1:]):
            single = not name.endswith(("tdata", "paddr", "pwdata", "prdata"))
            if any(mark in text for mark in "xXzZ"):
                self.ports[name].value = Unknown(text)
            else:
                self.ports[name].value = int(text, 2 if single else 16)
        return int(fields[0])


class CheckedScoreboard(Scoreboard):
    """The top-level scoreboard, which also compares every APB read with the model."""

    def build_phase(self):
        super().build_phase()
        self.reads_checked = 0
        self.accesses = []

    def _apb(self, access, dut_result, model_result):
        super()._apb(access, dut_result, model_result)
        self.accesses.append((self.cycle, access.address & 0x1FFC, access.write))
        if not access.write and model_result[0] is not None:
            self.reads_checked += 1
            if dut_result[0] != model_result[0]:
                self.error(f"APB read {access.address & 0x1FFC:#06x}: {dut_result[0]}, expected {model_result[0]:#x}")


def replay(trace_path, reset_release):
    """Runs the trace through the scoreboard.

    Returns the scoreboard, the control outputs seen unknown with the first
    cycle, the count of valid output words with unknown bits, the ports still
    unknown at the first falling edge, the cycle the first commit was done and
    the cycles of the last words of the frames on each output lane.
    """
    bench = TraceBench()
    ConfigDB().set(None, "*", "bench", bench)
    board = CheckedScoreboard("scoreboard", None)
    board.build_phase()
    unknown = {}
    unknown_data = 0
    unknown_at_start = None
    commit_done = None
    frame_ends = [[] for _ in range(F.OUT_LANES)]
    with open(trace_path) as handle:
        for line in handle:
            cycle = bench.load(line)
            board.cycle = cycle
            board.sample()
            if unknown_at_start is None:
                unknown_at_start = [name for name, port in bench.ports.items() if isinstance(port.value, Unknown)]
            phase = "in reset" if cycle <= reset_release else "after reset"
            for name in CONTROL:
                if isinstance(bench.ports[name].value, Unknown) and name not in unknown:
                    unknown[name] = (cycle, phase)
            for lane in range(F.OUT_LANES):
                if bench.out_valid[lane].value == 1 and isinstance(bench.out_data[lane].value, Unknown):
                    unknown_data += 1
                if bench.out_valid[lane].value == 1 and bench.out_ready[lane].value == 1 \
                        and bench.out_last[lane].value == 1:
                    frame_ends[lane].append(cycle)
            if commit_done is None and board.live and not board.model.config.pending \
                    and any(address == C.COMMIT and write for _, address, write in board.accesses):
                commit_done = cycle
    return board, unknown, unknown_data, unknown_at_start or [], commit_done, frame_ends
