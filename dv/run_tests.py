#!/usr/bin/env python3
import argparse
import fnmatch
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

import simrun

REPO_ROOT = Path(__file__).resolve().parent.parent
TEST_ROOT = REPO_ROOT / "dv" / "tests"
KNOWN_FAILURES = REPO_ROOT / "dv" / "known_failures.txt"
SUMMARY = re.compile(r"^(?:\w+: )?(\d+) passed, (\d+) failed(?:, (\d+) skipped)?$")
NAMED = re.compile(r"^(FAILED|PASSED|SKIPPED) (\S+)(.*)$")
TEST_START = re.compile(r"\bcocotb\.regression\s+running (\S+) \(\d+/\d+\)")
TEST_FAILED = re.compile(r"\bcocotb\.regression\s+(\S+) failed\b")
LOGGED = re.compile(r"^\s*[-\d.]+\w*s (ERROR|CRITICAL)\s+(.*)$")
TIMESTAMPED = re.compile(r"^\s*[-\d.]+\w*s [A-Z]+\s")
RAISED = re.compile(r"^\s+((?:[A-Za-z_][\w]*\.)*[A-Za-z_]\w*(?:Error|Exception|Failure|Timeout)\w*)(?::\s.*)?$")
SIMRUN = re.compile(r"^simrun: (\S+): (.*)$")
ENTRY = re.compile(r"^([^:@\s]+):([^:@\s]+)@(\S+)$")
WILDCARD = re.compile(r"[*?\[\]]")
SHARDED = re.compile(r"^(top|top_random|top_macros)/\*$")


@dataclass
class Job:
    suite: str
    sim: str
    script: Path
    build_dir: Path
    log: Path
    shard: str = None
    coverage: bool = False
    module: str = None
    model_dir: Path = None
    macros: bool = False
    passed: list = field(default_factory=list)
    failed: list = field(default_factory=list)
    skipped: list = field(default_factory=list)
    reports: dict = field(default_factory=dict)
    seconds: float = 0.0

    @property
    def label(self):
        return f"{self.suite}@{self.sim}"

    def name(self, test):
        return f"{self.suite}:{test}@{self.sim}"


# The top-level tests are split into shards that run side by side on one
# build of the design per simulator
TOP_SHARDS = 4
RANDOM_SHARDS = 2
MACRO_SHARDS = 2

# Units whose tests also run with the RAM wrappers mapped to the macro models
MACRO_UNITS = ["pack", "weight"]


@dataclass
class Suite:
    name: str
    script: Path
    shard: str = None
    once: bool = False  # runs once, without a simulator
    module: str = None
    random: bool = False
    macros: bool = False
    model: str = None  # folder of the Verilator model that the suite's shards share


def find_suites():
    suites = [Suite("model", REPO_ROOT / "dv" / "model" / "run.py", once=True)]
    for script in sorted(TEST_ROOT.glob("unit/*/run.py")):
        suites.append(Suite(f"unit/{script.parent.name}", script))
    for unit in MACRO_UNITS:
        suites.append(Suite(f"unit_macros/{unit}", TEST_ROOT / "unit" / unit / "run.py", macros=True))
    top = TEST_ROOT / "top" / "run.py"
    for shard in range(1, TOP_SHARDS + 1):
        suites.append(Suite(f"top/{shard}", top, f"{shard}/{TOP_SHARDS}", module="directed", model="top_model"))
    for shard in range(1, RANDOM_SHARDS + 1):
        suites.append(Suite(f"top_random/{shard}", top, f"{shard}/{RANDOM_SHARDS}", module="random",
                            random=True, model="top_model"))

    # The macros change the design, so their shards share a model of their own
    for shard in range(1, MACRO_SHARDS + 1):
        suites.append(Suite(f"top_macros/{shard}", top, f"{shard}/{MACRO_SHARDS}", module="macros", macros=True,
                            model="top_macros_model"))
    return suites


@dataclass
class KnownFailure:
    pattern: str
    reason: str
    match: re.Pattern = None
    line: int = 0


def read_known_failures():
    entries = []
    if not KNOWN_FAILURES.is_file():
        return entries
    for number, line in enumerate(KNOWN_FAILURES.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        if text.startswith("match:"):
            if not entries or entries[-1].match is not None:
                raise SystemExit(f"{KNOWN_FAILURES.name}:{number}: a match line must follow the entry it belongs to")
            try:
                entries[-1].match = re.compile(text[len("match:"):].strip())
            except re.error as problem:
                raise SystemExit(f"{KNOWN_FAILURES.name}:{number}: bad match pattern: {problem}")
            continue
        parts = text.split(None, 1)
        if len(parts) < 2:
            raise SystemExit(f"{KNOWN_FAILURES.name}:{number}: every entry needs a reason")
        # A wildcard in the test name would also cover tests added later. Only the simulator and the
        # shard of a top-level suite may be left open, since a test moves between shards as tests are added.
        name = ENTRY.match(parts[0])
        if not name:
            raise SystemExit(f"{KNOWN_FAILURES.name}:{number}: {parts[0]} is not of the form SUITE:TEST@SIM")
        suite, test, _ = name.groups()
        if WILDCARD.search(test) or (WILDCARD.search(suite) and not SHARDED.match(suite)):
            raise SystemExit(f"{KNOWN_FAILURES.name}:{number}: {parts[0]} must name its suite and test "
                             f"without wildcards")
        entries.append(KnownFailure(parts[0], parts[1], line=number))
    for entry in entries:
        if entry.match is None:
            raise SystemExit(f"{KNOWN_FAILURES.name}:{entry.line}: entry {entry.pattern} has no match line")
    return entries


def error_reports(lines):
    """Error lines of the log by test: logged errors, the exception that ended the test, simrun notes."""
    reports = {}
    current = None
    ending = None
    for line in lines:
        match = TEST_START.search(line)
        if match:
            current, ending = match.group(1), None
            continue
        match = TEST_FAILED.search(line)
        if match:
            ending = match.group(1)
            continue
        match = SIMRUN.match(line)
        if match:
            reports.setdefault(match.group(1), []).append(match.group(2))
            continue
        if TIMESTAMPED.match(line):
            ending = None
        match = LOGGED.match(line)
        if match and current:
            reports.setdefault(current, []).append(match.group(2).strip())
            continue
        match = RAISED.match(line)
        if match and ending:
            reports.setdefault(ending, []).append(line.strip())
    return reports


def run_job(job, timeout):
    # RUN ONE SCRIPT ON ONE SIMULATOR
    job.build_dir.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, SIM=job.sim, BUILD_DIR=str(job.build_dir))
    if job.shard:
        env["TOP_SHARD"] = job.shard
    if job.module:
        env["TOP_MODULE"] = job.module
    if job.model_dir:
        env["MODEL_DIR"] = str(job.model_dir)

    # Set both ways, so that a TOP_MACROS or UNIT_MACROS of the caller never turns a suite into another
    env["TOP_MACROS"] = env["UNIT_MACROS"] = "1" if job.macros else "0"
    env["SIM_COVERAGE"] = "1" if job.coverage else "0"
    start = time.monotonic()
    if not job.script.is_file():
        job.log.write_text(f"{job.script.relative_to(REPO_ROOT)} does not exist\n")
        job.failed.append(job.name("missing_runner"))
        return job
    with open(job.log, "w") as log:
        process = subprocess.Popen(
            [sys.executable, str(job.script.relative_to(REPO_ROOT))],
            cwd=REPO_ROOT,
            env=env,
            stdin=subprocess.DEVNULL,
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # The simulator runs in the script's own process group, so end the group
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = None
    job.seconds = time.monotonic() - start

    # COLLECT NAMES AND COUNTS
    lines = [line.rstrip() for line in job.log.read_text(errors="replace").splitlines()]
    counts = None
    for line in lines:
        match = NAMED.match(line)
        if match:
            kind, test, reason = match.groups()
            target = {"FAILED": job.failed, "PASSED": job.passed, "SKIPPED": job.skipped}[kind]
            entry = job.name(test) + (f" ({reason.strip()})" if kind == "SKIPPED" and reason.strip() else "")
            if entry not in target:
                target.append(entry)
    for test, reports in error_reports(lines).items():
        job.reports[job.name(test)] = reports
    tail = [line for line in lines if line.strip()]
    if tail:
        match = SUMMARY.match(tail[-1].strip())
        if match:
            counts = [int(value or 0) for value in match.groups()]

    if status is None:
        job.failed.append(job.name(f"timeout_{timeout}s"))
        return job
    if counts is None:
        job.failed.append(job.name(f"no_summary_exit_{status}"))
        return job

    # Scripts that do not name their tests get numbered entries.
    passed, failed, skipped = counts
    for index in range(len(job.passed), passed):
        job.passed.append(job.name(f"passed_{index + 1}"))
    for index in range(len(job.failed), failed):
        job.failed.append(job.name(f"failed_{index + 1}"))
    for index in range(len(job.skipped), skipped):
        job.skipped.append(job.name(f"skipped_{index + 1}"))
    if status != 0 and not job.failed:
        job.failed.append(job.name(f"exit_status_{status}"))
    if status == 0 and job.failed:
        job.failed.append(job.name("exit_status_0_with_failures"))
    if not (job.passed or job.failed):
        job.failed.append(job.name("no_tests"))
    return job


def main():
    parser = argparse.ArgumentParser(
        description="Run every unit and top-level test on each simulator.",
        epilog="Each entry of dv/known_failures.txt is a line with a test name and a reason, then a line "
        "'match: REGEX' that every error report of the failing test, or the reason of a skipped test, must "
        "match. A listed test that reports no error fails the run. Names have the form SUITE:TEST@SIM "
        "(unit/sort:test_sort.test_ties@verilator). The suite and test are written out in full, and only "
        "the simulator and the shard of a top-level suite (top/*, top_random/*, top_macros/*) may be shell "
        "wildcards. A skipped test that is not listed fails the run.",
    )
    parser.add_argument("--sims", default=os.environ.get("SIMULATORS", ""), help="space-separated simulator names")
    parser.add_argument("--random-sims", default=os.environ.get("RANDOM_SIMULATORS", ""),
                        help="simulators of the random regression (default: those of --sims)")
    parser.add_argument("--build", default=os.environ.get("BUILD", str(REPO_ROOT / "build")), help="build folder")
    parser.add_argument("-j", "--jobs", type=int, default=int(os.environ.get("JOBS", "0")), help="parallel jobs")
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("TEST_TIMEOUT", "2400")), help="seconds per script")
    parser.add_argument("--only", default="", help="run suites whose name matches one of these space-separated globs")
    parser.add_argument("--coverage", action="store_true", help="collect line and branch coverage on Verilator")
    args = parser.parse_args()

    sims = args.sims.split() or simrun.simulators()
    random_sims = [sim for sim in args.random_sims.split() if sim in sims] or sims
    if args.random_sims.split() and random_sims == sims and set(sims) != set(args.random_sims.split()):
        print(f"run_tests: the random regression runs on {', '.join(sims)}, because "
              f"{args.random_sims} is not among the simulators of this run")
    build = Path(args.build).resolve() / "test"
    jobs = args.jobs or os.cpu_count() or 1
    known = read_known_failures()

    # PLAN
    # A glob of --only that names no suite fails the run, so a mistyped filter never passes as an empty run
    suites = find_suites()
    globs = args.only.split()
    unmatched = [glob for glob in globs if not any(fnmatch.fnmatch(suite.name, glob) for suite in suites)]
    if unmatched:
        names = " ".join(suite.name for suite in suites)
        print(f"run_tests: --only {' '.join(unmatched)} matches no suite (suites: {names})", file=sys.stderr)
        return 1
    plan = []
    for suite in suites:
        if globs and not any(fnmatch.fnmatch(suite.name, glob) for glob in globs):
            continue
        for sim in (["python"] if suite.once else random_sims if suite.random else sims):
            folder = build / suite.name / sim
            # Only Verilator builds a model apart from the run
            model = build / suite.model / sim if suite.model and sim == "verilator" else None
            plan.append(Job(suite.name, sim, suite.script, folder, build / suite.name / f"{sim}.log", suite.shard,
                            coverage=args.coverage and sim == "verilator", module=suite.module, model_dir=model,
                            macros=suite.macros))
    # Top-level runs start first, because they are the longest. A run that
    # would only wait for another run to build its shared model goes last.
    builders = set()

    def order(job):
        if job.model_dir is not None:
            if job.model_dir in builders:
                return 2
            builders.add(job.model_dir)
        return 0 if job.suite.startswith("top") else 1

    plan.sort(key=order)
    print(f"run_tests: {len(plan)} runs on {', '.join(sims)} with {jobs} in parallel")
    sys.stdout.flush()

    # RUN
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_job, job, args.timeout) for job in plan]
        for future in futures:
            job = future.result()
            state = "FAIL" if job.failed or job.skipped else "PASS"
            print(
                f"{state} {job.label}: {len(job.passed)} passed, {len(job.failed)} failed, "
                f"{len(job.skipped)} skipped in {job.seconds:.0f} s, log {job.log.relative_to(build.parent)}"
            )
            sys.stdout.flush()

    # SORT AGAINST THE KNOWN FAILURES
    def known_entry(name):
        for entry in known:
            if fnmatch.fnmatchcase(name, entry.pattern):
                return entry
        return None

    # A listed test counts as known only when every error it reported fits the entry's match line,
    # because a known test that fails for a new reason must fail the run. A skipped test is held to
    # its skip reason in the same way.
    passed, failed, skipped, expected, fixed, strays = [], [], [], [], [], []
    used = set()
    for job in plan:
        skipped += job.skipped
        outcomes = [(name, job.reports.get(name)) for name in job.failed]
        for entry_text in job.skipped:
            name, _, reason = entry_text.partition(" ")
            reason = reason.strip()[1:-1] if reason.strip().startswith("(") else reason.strip()
            outcomes.append((name, [reason] if reason else None))
        for name, reports in outcomes:
            entry = known_entry(name)
            if entry is None:
                failed.append(name)
                continue
            used.add(entry.pattern)
            if not reports:
                failed.append(name)
                strays.append((name, entry, None))
                continue
            unmatched = [report for report in reports if not entry.match.search(report)]
            if unmatched:
                failed.append(name)
                strays.append((name, entry, unmatched[0]))
            else:
                expected.append((name, entry))
        for name in job.passed:
            passed.append(name)
            entry = known_entry(name)
            if entry:
                used.add(entry.pattern)
                fixed.append(name)
                failed.append(f"{name}.listed_but_passed")
    unused = [entry for entry in known if entry.pattern not in used]
    if not args.only:
        failed += [f"known_failures:{entry.line}.unused" for entry in unused]

    if not any(job.suite.startswith("unit/") for job in plan) and not args.only:
        failed.append("unit:none_found")

    print()
    for name, entry in expected:
        print(f"KNOWN ISSUE {name}: {entry.reason}")
    for name, entry, report in strays:
        if report is None:
            print(f"NEW FAILURE {name}: listed in dv/known_failures.txt line {entry.line}, but no error report "
                  f"was captured to hold against its match line")
        else:
            print(f"NEW FAILURE {name}: listed in dv/known_failures.txt line {entry.line}, but this error does "
                  f"not match '{entry.match.pattern}': {report}")
    for name in fixed:
        print(f"NOW PASSES {name}: remove its entry from dv/known_failures.txt, it must keep passing")
    for entry in unused:
        note = "" if args.only else ", which fails a full run"
        print(f"UNUSED ENTRY {entry.pattern} in dv/known_failures.txt matched no test in this run{note}")
    for name in skipped:
        print(f"SKIPPED {name}")
    for name in failed:
        print(f"FAILED {name}")
    if expected:
        print(f"{len(expected)} known failures are listed above and not counted as failed")

    line = f"{len(passed)} passed, {len(failed)} failed"
    if skipped:
        line += f", {len(skipped)} skipped"
    print(line)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
