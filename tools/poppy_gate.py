import shutil
import subprocess
import time
from pathlib import Path


def run(sources, top, build_dir, plusargs=(), threads=1, activity=None, activity_scope=None, activity_from=0,
        limit=7200):
    """Runs a plain Verilog testbench of a netlist. Returns the exit status and the seconds taken.

    The cell models run with zero delay and no timing checks. With activity set,
    the switching activity of activity_scope is written as SAIF from the time
    activity_from (ps) to the end of the run. A run that is still going after
    limit seconds is stopped and returns status 124.
    """
    executable = shutil.which("poppy")
    if executable is None:
        raise RuntimeError("poppy is not on PATH")
    build_dir = Path(build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)

    # One tick is 1 ps under the testbench's time scale, so the window start is given in ps.
    command = [executable, "sim", *[str(Path(source).resolve()) for source in sources], "--top", top,
               "-nospecify", "--threads", str(threads)]
    if activity is not None:
        command += ["--activity", str(activity), "--activity-scope", activity_scope,
                    "--activity-from", str(int(activity_from))]
    command += list(plusargs)
    (build_dir / "command.txt").write_text(" ".join(command) + "\n")

    start = time.monotonic()
    with open(build_dir / "sim.log", "w") as log:
        try:
            status = subprocess.run(command, cwd=build_dir, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=limit).returncode
        except subprocess.TimeoutExpired:
            log.write(f"poppy_gate: stopped after {limit} s\n")
            status = 124
    return status, time.monotonic() - start
