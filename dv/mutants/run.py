#!/usr/bin/env python3
import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO_ROOT / "dv"))

from simrun import MACRO_MODELS  # noqa: E402

TABLE = Path(__file__).resolve().parent / "table.csv"
RESULTS = Path(__file__).resolve().parent / "results.csv"
EQUIV = Path(__file__).resolve().parent / "equiv"
MAX_WAIVERS = 2
TREE_PARTS = ["Makefile", "rtl", "dv", "tools", "syn", "sw", "doc"]
SUMMARY = re.compile(r"^(?:\w+: )?(\d+) passed, (\d+) failed(?:, (\d+) skipped)?$")
# Settings of the make test runner that would change what a test field runs
RUNNER_SETTINGS = ["TOP_MACROS", "UNIT_MACROS", "TOP_SHARD", "TOP_MODULE", "MODEL_DIR", "SIM_COVERAGE"]


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    ignore = shutil.ignore_patterns("build", "__pycache__", "*.pyc", "sim_build")
    for part in TREE_PARTS:
        source = REPO_ROOT / part
        if source.is_dir():
            shutil.copytree(source, target / part, ignore=ignore)
        elif source.is_file():
            shutil.copy2(source, target / part)


def git(*args):
    result = subprocess.run(["git", *args], cwd=REPO_ROOT, capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def draw_commits(table):
    """The commit that last placed each row, so that its line can be followed through later edits."""
    relative = str(Path(table).resolve().relative_to(REPO_ROOT))
    placed = {}
    spots = {}
    for commit in (git("log", "--reverse", "--format=%H", "--", relative) or "").split():
        text = git("show", f"{commit}:{relative}") or ""
        for row in csv.DictReader(text.splitlines()):
            # A row moved to another file or line counts from the commit that moved it
            spot = (row["file"], row["line"], row["old"])
            if spots.get(row["id"]) != spot:
                spots[row["id"]] = spot
                placed[row["id"]] = commit
    return placed


def current_line(row, commit):
    # Map the drawn line number through the edits made to the file since the
    # draw. A line inside a changed hunk is gone.
    number = int(row["line"])
    if commit is None:
        return number
    # Whitespace is ignored, so a line that was only reformatted keeps its row.
    diff = git("diff", "-U0", "--ignore-all-space", commit, "--", row["file"])
    if diff is None:
        return number
    shift = 0
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff, re.M):
        old_start, old_count = int(match.group(1)), int(match.group(2) or 1)
        new_count = int(match.group(4) or 1)
        old_end = old_start + old_count - 1 if old_count else old_start
        if old_count and old_start <= number <= old_end:
            return None
        if old_end < number or (not old_count and old_start < number):
            shift += new_count - old_count
    return number + shift


def apply(tree, row):
    path = tree / row["file"]
    if not path.is_file() or row.get("current_line") is None:
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["current_line"]) - 1
    if index >= len(lines) or "".join(lines[index].split()) != "".join(row["old"].split()):
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


# One build folder per test field, so that a run with the macros never meets one without
def test_folder(test):
    return re.sub(r"\W+", "_", test).strip("_")


def builds(tree, row, log):
    # A mutant that does not compile is dropped from the table, not counted
    stem = Path(row["file"]).stem
    command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "+incdir+rtl/include", "-y", "rtl", row["file"], "--top-module", stem]

    # A row whose test runs with the macros is checked on the macro branch of the RAM wrappers
    if "--macros" in row["test"].split():
        command += ["+define+AVP_RAM_MACROS=1", *MACRO_MODELS.values()]
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    log.write_text(" ".join(command) + "\n" + result.stdout + result.stderr)
    return result.returncode == 0


def run_test(tree, test, sim, log, timeout):
    # The test field names a folder of dv/tests, then the arguments of its runner
    folder, *arguments = test.split()
    script = tree / "dv" / "tests" / folder / "run.py"
    if not script.is_file():
        return "no_test", None
    env = dict(os.environ, SIM=sim, BUILD_DIR=str(tree / "build" / test_folder(test) / sim))
    for name in RUNNER_SETTINGS:
        env.pop(name, None)
    with open(log, "w") as handle:
        process = subprocess.Popen([sys.executable, str(script.relative_to(tree)), *arguments], cwd=tree, env=env,
                                   stdin=subprocess.DEVNULL, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", None
    lines = [line.strip() for line in log.read_text(errors="replace").splitlines() if line.strip()]
    counts = SUMMARY.match(lines[-1]) if lines else None
    if any(line.startswith("FAILED ") and line.endswith(".build") for line in lines):
        return "build_error", status
    if counts is None:
        return "no_summary", status
    if status == 0 and int(counts.group(2)) == 0:
        return "passed", status
    return "failed", status


def prove(folder, row, log, timeout):
    # Equivalence of the original and the mutated tree, run from a folder that
    # holds both, because the proof scripts name their sources as gold/ and gate/
    script = EQUIV / f"{row['id']}.eqy"
    if not script.is_file():
        return False
    work = folder / "equiv"
    if work.exists():
        shutil.rmtree(work)
    copy_tree(work / "gold")
    copy_tree(work / "gate")
    if not apply(work / "gate", row):
        return False
    shutil.copy2(script, work / script.name)
    command = ["eqy", "-f", "-j", "2", script.name]
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True, timeout=timeout,
                                stdin=subprocess.DEVNULL)
    except subprocess.TimeoutExpired:
        log.write_text(" ".join(command) + "\ntimed out\n")
        return False
    log.write_text(" ".join(command) + "\n" + result.stdout + result.stderr)
    return result.returncode == 0 and "DONE (PASS" in result.stdout


def read_waivers():
    waivers = {}
    if RESULTS.is_file():
        with open(RESULTS, newline="") as handle:
            for row in csv.DictReader(handle):
                if row["result"] == "waived":
                    if not row["reason"].strip():
                        raise SystemExit(f"mutants: waiver of row {row['id']} has no reason")
                    waivers[row["id"]] = row["reason"]
    if len(waivers) > MAX_WAIVERS:
        raise SystemExit(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy of the tree and run the test that should catch it.")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--build", default=str(REPO_ROOT / "build" / "mutants"))
    parser.add_argument("--sim", default="verilator")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per test run")
    parser.add_argument("--jobs", type=int, default=min(4, os.cpu_count() or 1))
    parser.add_argument("--ids", default="", help="comma-separated ids to run, all when empty")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    waivers = read_waivers()
    with open(args.table, newline="") as handle:
        rows = list(csv.DictReader(handle))
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("mutants: no rows to run")
        return 1
    added = draw_commits(args.table)
    for row in rows:
        row["current_line"] = current_line(row, added.get(row["id"]))

    # BASELINE
    # A kill only counts when the same test passes on the unchanged tree.
    baseline = {}

    def run_baseline(test):
        name = test_folder(test)
        tree = build / "baseline" / name
        copy_tree(tree)
        state, _ = run_test(tree, test, args.sim, tree.parent / f"{name}.log", args.timeout)
        return test, state

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, state in pool.map(run_baseline, sorted({row["test"] for row in rows})):
            baseline[test] = state
            print(f"baseline {test}: {state}")

    # MUTANTS
    def run_row(row):
        start = time.monotonic()
        folder = build / f"mutant_{int(row['id']):03d}"
        tree = folder / "tree"
        copy_tree(tree)
        if baseline[row["test"]] != "passed":
            status = f"not_judged_baseline_{baseline[row['test']]}"
        elif not apply(tree, row):
            status = "line_gone"
        elif not builds(tree, row, folder / "build.log"):
            status = "build_error"
        else:
            state, _ = run_test(tree, row["test"], args.sim, folder / "test.log", args.timeout)
            status = {"failed": "killed", "passed": "survived"}.get(state, state)
            if status == "survived" and prove(folder, row, folder / "equiv.log", args.timeout):
                status = "equivalent"
            elif status == "survived" and row["id"] in waivers:
                status = "waived"
        shutil.rmtree(tree / "build", ignore_errors=True)
        return dict(row, status=status, seconds=f"{time.monotonic() - start:.0f}")

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_row, rows))

    # REPORT
    results_file = build / "results.csv"
    with open(results_file, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=list(results[0].keys()))
        writer.writeheader()
        writer.writerows(results)
    for row in results:
        print(f"{row['status']:<12} {row['id']:>3} {row['file']}:{row['line']} {row['operator']} ({row['test']})")
    counts = {}
    for row in results:
        counts[row["status"]] = counts.get(row["status"], 0) + 1
    closed = ("killed", "equivalent", "waived")
    # A row whose test does not pass on the unchanged tree was not judged, which fails the run
    not_run = sum(row["status"].startswith("not_judged") for row in results)
    open_rows = [row for row in results if row["status"] not in closed]
    print(f"mutants: {counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived, "
          f"{counts.get('equivalent', 0)} equivalent, {counts.get('waived', 0)} waived, "
          f"{not_run} not run, {len(open_rows) - counts.get('survived', 0) - not_run} other, table {results_file}")
    for row in open_rows:
        print(f"mutants: row {row['id']} is open ({row['status']})")
    return 1 if open_rows else 0


if __name__ == "__main__":
    sys.exit(main())
