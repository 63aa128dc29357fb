import fcntl
import functools
import importlib.util
import os
import re
import sys
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parent.parent
CHECKER_DIR = REPO_ROOT / "dv" / "checkers"
TOOLS_DIR = REPO_ROOT / "tools"
VERILATOR_ERROR = re.compile(r"^(?:\[(\d+)\] )?%Error: (.*)$")
# Synthesis maps each RAM wrapper onto the PDK macro model beside it here
MACRO_MODELS = {
    "rtl/avp_ram_1rw.v": "rtl/avp_macro_fakeram7_256x32.v",
    "rtl/avp_ram_1r1w.v": "rtl/avp_macro_fakeregfile_128x64.v",
}
TICKS_PER_NS = {"1fs": 1000000, "10fs": 100000, "100fs": 10000, "1ps": 1000, "10ps": 100, "100ps": 10, "1ns": 1}


def simulators():
    """Verilator, plus every simulator that has a cocotb helper in tools/."""
    helpers = sorted(TOOLS_DIR.glob("*_cocotb.py"))
    return ["verilator"] + [path.name[: -len("_cocotb.py")] for path in helpers]


@dataclass
class Result:
    passed: list = field(default_factory=list)
    failed: list = field(default_factory=list)
    skipped: list = field(default_factory=list)

    def __iadd__(self, other):
        self.passed += other.passed
        self.failed += other.failed
        self.skipped += other.skipped
        return self

    @property
    def ok(self):
        return not self.failed

    def summary(self):
        line = f"{len(self.passed)} passed, {len(self.failed)} failed"
        if self.skipped:
            line += f", {len(self.skipped)} skipped"
        return line


def sim_from_env():
    sim = os.environ.get("SIM", "verilator").lower()
    if sim not in simulators():
        raise SystemExit(f"SIM={sim} is not one of {', '.join(simulators())}")
    return sim


def build_dir_from_env(default):
    return Path(os.environ.get("BUILD_DIR", default)).resolve()


def coverage_from_env():
    """True when SIM_COVERAGE asks for line and branch coverage (Verilator only)."""
    return os.environ.get("SIM_COVERAGE", "0").strip() not in ("", "0")


def filelist_sources(filelist):
    """Sources and include folders of a file list such as rtl/avp_top.f."""
    sources, includes = [], []
    for line in (REPO_ROOT / filelist).read_text().splitlines():
        for word in line.split("//")[0].split():
            if word.startswith("+incdir+"):
                includes += [REPO_ROOT / folder for folder in word[len("+incdir+"):].split("+") if folder]
            elif not word.startswith(("-", "+")):
                sources.append(REPO_ROOT / word)
    return sources, includes


def bound_checkers(sources):
    """Checker files for every design module in sources that has one."""
    names = {Path(source).name for source in sources}
    checkers = []
    for source in sources:
        path = Path(source)
        checker = CHECKER_DIR / f"{path.stem}_chk.sv"
        if path.suffix == ".v" and checker.is_file() and checker.name not in names:
            checkers.append(checker)
    return checkers


def read_results(results_xml, time_window=False):
    """Split the cases of a cocotb results file into passed, failed and skipped."""
    result = Result()
    windows = []
    root = ElementTree.parse(results_xml).getroot()
    for case in root.iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        if case.find("failure") is not None or case.find("error") is not None:
            result.failed.append(name)
        elif case.find("skipped") is not None:
            reason = case.find("skipped").get("message") or ""
            result.skipped.append(f"{name} {reason}".strip())
        else:
            result.passed.append(name)
        properties = {item.get("name"): item.get("value") for item in case.iter("property")}
        try:
            windows.append((float(properties["sim_time_start"]), float(properties["sim_time_stop"]), name))
        except (KeyError, TypeError, ValueError):
            pass
    return (result, windows) if time_window else result


def module_tests(test_dir, module):
    """Names (module.test) of the cocotb tests that a test module declares."""
    path = Path(test_dir) / f"{module}.py"
    if not path.is_file():
        return []
    names = re.findall(r"^@cocotb\.test\(.*\)\n(?:@.*\n)*async def (\w+)\(", path.read_text(), re.M)
    return [f"{module}.{name}" for name in names]


def _fail_missing(result, expected):
    # A test that never reports, such as one lost when the simulator stops
    # early, fails by name.
    reported = {entry.split()[0] for entry in result.passed + result.failed + result.skipped}
    for name in expected:
        if name not in reported:
            print(f"simrun: {name}: no result in results.xml")
            result.failed.append(name)


def _charge_errors(result, windows, errors):
    # Move a passed test to failed when the simulator reported an error inside
    # its time window. Errors outside every window are returned, and the
    # caller fails the run for them whatever the tests did.
    unplaced = []
    for time_ns, text in errors:
        owner = None
        if time_ns is not None:
            for start, stop, name in windows:
                if start <= time_ns <= stop:
                    owner = name
        if owner is None:
            unplaced.append(text)
            continue
        print(f"simrun: {owner}: {text}")
        if owner in result.passed:
            result.passed.remove(owner)
            result.failed.append(owner)
    return unplaced


def _run_verilator(toplevel, sources, includes, test_module, test_dir, build_dir,
                   defines, parameters, seed, testcase, timescale, plusargs, extra_args, model_dir=None,
                   optimize=False):
    from cocotb_tools.runner import get_runner

    # The runner hands its own sys.path to the simulator as PYTHONPATH.
    if str(test_dir) not in sys.path:
        sys.path.insert(0, str(test_dir))
    runner = get_runner("verilator")
    coverage = coverage_from_env()
    build_args = [
        "--assert",
        "-Wno-fatal",
        "--x-assign", "unique",
        "--x-initial", "unique",
        *(["--coverage-line"] if coverage else []),
        *extra_args,
    ]
    # A unit model compiles in a third of the time at -O0 and its tests are
    # short. The whole design at -O1 takes about half as long again to build
    # and then simulates about nine times faster, which pays off on one build
    # shared by all top-level tests.
    os.environ["MAKEFLAGS"] = " ".join(
        word for word in os.environ.get("MAKEFLAGS", "").split() if not word.startswith("OPT_FAST=")
    ) + (" OPT_FAST=-O1" if optimize else " OPT_FAST=-O0")

    # Runs that share a model folder build it one at a time. The first one
    # builds, and the others find the model up to date and leave it alone.
    model_dir = Path(model_dir or build_dir).resolve()
    model_dir.mkdir(parents=True, exist_ok=True)
    with open(model_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=[str(source) for source in sources],
            includes=[str(include) for include in includes],
            defines=defines or {},
            parameters=parameters or {},
            build_args=build_args,
            hdl_toplevel=toplevel,
            build_dir=str(model_dir),
            timescale=timescale,
        )

    # Registers start from the seed's random values, because every control
    # register must be reset and a missing reset should show up here.
    random_start = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    results = build_dir / "results.xml"
    coverage_file = build_dir / "coverage.dat"
    for stale in (results, coverage_file):
        if stale.exists():
            stale.unlink()
    coverage_target = [f"+verilator+coverage+file+{coverage_file}"] if coverage else []
    log = build_dir / "sim.log"
    log.unlink(missing_ok=True)
    status = 0
    try:
        runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            build_dir=str(model_dir),
            test_dir=str(build_dir),
            results_xml=str(results),
            seed=seed,
            testcase=testcase,
            plusargs=random_start + coverage_target + list(plusargs),
            log_file=str(log),
        )
    except RuntimeError as error:
        print(f"simrun: {error}")
        status = 1
    except SystemExit as stop:
        # The runner calls sys.exit with the simulator's status on some paths. Keep the status and go on
        # to the results, so that the caller's other runs still take place.
        status = stop.code if isinstance(stop.code, int) else 0 if stop.code is None else 1
        print(f"simrun: the runner stopped with status {stop.code}")

    # SIMULATOR LOG
    # The runner writes the simulator's output to the log, which is copied to stdout for the test
    # runner and scanned for the simulator's own errors, such as a failed assertion.
    errors = []
    ticks_per_ns = TICKS_PER_NS.get(timescale[1], 1000)
    text = log.read_text(errors="replace") if log.is_file() else ""
    sys.stdout.write(text)
    sys.stdout.flush()
    for line in text.splitlines():
        match = VERILATOR_ERROR.match(line.strip())
        if match:
            time_ns = int(match.group(1)) / ticks_per_ns if match.group(1) else None
            errors.append((time_ns, match.group(2).strip()))
    return results, status, errors


def _run_helper(sim, toplevel, sources, includes, test_module, test_dir, build_dir,
               defines, parameters, seed, testcase, timescale, plusargs, extra_args):
    location = TOOLS_DIR / f"{sim}_cocotb.py"
    spec = importlib.util.spec_from_file_location(f"{sim}_cocotb", location)
    helper = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(helper)
    return helper.run(
        toplevel=toplevel,
        sources=sources,
        includes=includes,
        test_module=test_module,
        test_dir=test_dir,
        build_dir=build_dir,
        defines=defines,
        parameters=parameters,
        seed=seed,
        testcase=testcase,
        timescale=timescale,
        plusargs=plusargs,
        extra_args=extra_args,
    )


def run(sim, toplevel, sources, includes, test_module, build_dir,
        defines=None, parameters=None, seed=1, test_dir=None, testcase=None,
        timescale=("1ns", "1ps"), plusargs=(), extra_args=(), model_dir=None, optimize=False):
    """Build and run one cocotb test module on one simulator.

    sim         "verilator", or a simulator with a helper tools/<sim>_cocotb.py
                (see sim_from_env and tools/README.rst)
    toplevel    HDL top module, usually the unit itself
    sources     Verilog files; the checker dv/checkers/<module>_chk.sv of every
                listed module is added and bound when it exists
    includes    include folders, normally [REPO_ROOT / "rtl" / "include"]
    test_module Python module holding the cocotb tests
    build_dir   output folder, one per simulator and test module
    defines     dict of macro definitions
    parameters  dict of top-level parameter overrides
    seed        cocotb random seed, also the simulator seed
    test_dir    folder of test_module (default: folder of the calling script)
    testcase    test name or list of names to run alone (default: all)
    plusargs    extra plusargs for the run
    extra_args  extra simulator options, specific to sim
    model_dir   folder of the Verilator model when several runs share one
                build (default: build_dir); results stay in build_dir
    optimize    build the Verilator model at -O1 instead of -O0

    With SIM_COVERAGE=1 in the environment, Verilator builds with line and
    branch coverage and writes coverage.dat into build_dir. The other
    simulators count no coverage, so a run that asks them for it fails.

    Assertions are on with both simulators. A build error, a crash, a missing
    results file, a declared cocotb test without a result or an error
    reported by the simulator (such as a failed assertion) is counted as a
    failure, never dropped. COCOTB_TEST_FILTER in the environment narrows the
    tests that must report, as it narrows the run. Returns a Result whose
    passed, failed and skipped lists hold test names.
    """
    if sim not in simulators():
        raise ValueError(f"unknown simulator {sim}")
    sources = [Path(source).resolve() for source in sources]
    sources += bound_checkers(sources)
    includes = [Path(include).resolve() for include in includes]
    if test_dir is None:
        test_dir = Path(sys.modules["__main__"].__file__).resolve().parent
    build_dir = Path(build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    label = f"{test_module}[{sim}]"
    if coverage_from_env() and sim != "verilator":
        print(f"simrun: {label}: SIM_COVERAGE is set, but only Verilator counts line and branch coverage")
        return Result(failed=[f"{label}.coverage"])

    try:
        if sim == "verilator":
            runner = functools.partial(_run_verilator, model_dir=model_dir, optimize=optimize)
        else:
            runner = functools.partial(_run_helper, sim)
        results, status, errors = runner(
            toplevel, sources, includes, test_module, Path(test_dir).resolve(), build_dir,
            defines, parameters, seed, testcase, timescale, plusargs, extra_args,
        )
    except (Exception, SystemExit) as error:  # a build failure must count, whatever raised it
        print(f"simrun: {label}: {type(error).__name__}: {error}")
        return Result(failed=[f"{label}.build"])

    if not results.is_file():
        print(f"simrun: {label}: no results file, simulator status {status}")
        return Result(failed=[f"{label}.crash"])
    result, windows = read_results(results, time_window=True)
    expected = [name for module in test_module.split(",") for name in module_tests(test_dir, module)]
    if testcase:
        chosen = [testcase] if isinstance(testcase, str) else list(testcase)
        expected = [name for name in expected if name.rsplit(".", 1)[-1] in chosen]
    elif os.environ.get("COCOTB_TEST_FILTER"):
        chosen = re.compile(os.environ["COCOTB_TEST_FILTER"])
        expected = [name for name in expected if chosen.search(name)]
    _fail_missing(result, expected)
    unplaced = _charge_errors(result, windows, errors)
    for text in unplaced:
        print(f"simrun: {label}: {text}")
    if unplaced:
        result.failed.append(f"{label}.errors_outside_tests")
    if status != 0:
        print(f"simrun: {label}: simulator status {status}")
        result.failed.append(f"{label}.exit_status_{status}")
    if not (result.passed or result.failed or result.skipped):
        result.failed.append(f"{label}.no_tests")
    return result


def finish(result):
    """Print every test by name, then the closing line, and exit 0 only when nothing failed."""
    for name in result.passed:
        print(f"PASSED {name}")
    for name in result.failed:
        print(f"FAILED {name}")
    for name in result.skipped:
        print(f"SKIPPED {name}")
    print(result.summary())
    sys.exit(0 if result.ok else 1)
