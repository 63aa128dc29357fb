import os
import re
import shutil
import subprocess
import sys
import threading
from pathlib import Path

ERROR_LINE = re.compile(r"^(ERROR|FATAL): (.*)$")
TIME_LINE = re.compile(r"^\s+Time: (\d+)\s+Scope: (\S+)")
TICKS_PER_NS = {"1ps": 1000, "10ps": 100, "100ps": 10, "1ns": 1, "1fs": 1000000}


class PoppyError(RuntimeError):
    pass


def _cocotb_config(*args):
    command = [sys.executable, "-m", "cocotb_tools.config", *args]
    return subprocess.run(command, check=True, capture_output=True, text=True, timeout=120).stdout.strip()


def run(
    toplevel,
    sources,
    includes,
    test_module,
    test_dir,
    build_dir,
    defines=None,
    parameters=None,
    seed=1,
    testcase=None,
    timescale=("1ns", "1ps"),
    plusargs=(),
    extra_args=(),
    extra_env=None,
):
    """Compile and run one cocotb test module on Poppy.

    Returns (results_xml, status, errors), where errors lists the simulator's
    own error reports as (time_ns, text) in the order printed.
    """
    executable = shutil.which("poppy")
    if executable is None:
        raise PoppyError("poppy is not on PATH")

    build_dir = Path(build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    results = build_dir / "results.xml"
    if results.exists():
        results.unlink()

    # VPI LIBRARY AND ENVIRONMENT
    vpi_library = _cocotb_config("--lib-name-path", "vpi", "icarus")
    libpython = _cocotb_config("--libpython")
    entry_point = _cocotb_config("--pygpi-entry-point")

    env = dict(os.environ)
    env.update(
        {
            "COCOTB_TEST_MODULES": test_module,
            "COCOTB_TOPLEVEL": toplevel,
            "TOPLEVEL_LANG": "verilog",
            "COCOTB_RANDOM_SEED": str(seed),
            "COCOTB_RESULTS_FILE": str(results),
            "PYGPI_PYTHON_BIN": sys.executable,
            "GPI_USERS": f"{libpython};{entry_point}",
            "PYTHONPATH": os.pathsep.join([str(Path(test_dir).resolve())] + sys.path),
        }
    )
    if testcase:
        names = [testcase] if isinstance(testcase, str) else list(testcase)
        env["COCOTB_TEST_FILTER"] = r"\.(" + "|".join(map(re.escape, names)) + ")$"
    if extra_env:
        env.update(extra_env)

    # COMMAND LINE
    command = [executable, "sim"]
    command += [str(Path(source).resolve()) for source in sources]
    command += [f"+incdir+{Path(include).resolve()}" for include in includes]
    command += [f"+define+{name}={value}" for name, value in (defines or {}).items()]
    command += [f"-G{name}={value}" for name, value in (parameters or {}).items()]
    command += ["--top", toplevel]
    command += ["--timescale", "/".join(timescale)]
    command += ["-vpi", vpi_library]
    command += ["--seed", str(seed)]
    command += list(extra_args)
    command += list(plusargs)
    (build_dir / "command.txt").write_text(" ".join(command) + "\n")

    # RUN AND SCAN THE LOG
    # A failed assertion exits 1 but leaves its cocotb test marked as passed,
    # so error reports are collected here with their times for the caller.
    ticks_per_ns = TICKS_PER_NS.get(timescale[1], 1000)
    errors = []
    pending = None
    process = subprocess.Popen(
        command,
        cwd=build_dir,
        env=env,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        errors="replace",
    )
    # The caller's limit per script is the outer bound; this one stops a
    # simulator that hangs with no output.
    limit = float(os.environ.get("POPPY_RUN_LIMIT", "7200"))
    timer = threading.Timer(limit, process.kill)
    timer.start()
    for line in process.stdout:
        sys.stdout.write(line)
        match = ERROR_LINE.match(line)
        if match:
            if pending is not None:
                errors.append((None, pending))
            pending = match.group(2).strip()
            continue
        match = TIME_LINE.match(line)
        if match and pending is not None:
            errors.append((int(match.group(1)) / ticks_per_ns, f"{pending} ({match.group(2)})"))
            pending = None
    if pending is not None:
        errors.append((None, pending))
    status = process.wait()
    if not timer.is_alive():
        errors.append((None, f"simulator stopped after {limit:.0f} s"))
        status = status or 124
    timer.cancel()
    sys.stdout.flush()
    return results, status, errors
