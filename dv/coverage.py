#!/usr/bin/env python3
import argparse
import fnmatch
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from dataclasses import dataclass, field
from pathlib import Path

import yaml

import run_tests
import simrun

REPO_ROOT = simrun.REPO_ROOT
TOP = "avp_top"
FILE_LIST = Path("rtl") / "avp_top.f"
EXCLUSIONS = REPO_ROOT / "dv" / "coverage_exclusions.txt"
PLAN = REPO_ROOT / "doc" / "verification.rst"
GOAL = 90.0
SIM = "verilator"
TARGET = "make coverage"

# Verilator separates the fields of a point key with these two bytes.
FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")

# Builds the design with coverage on and writes every point with a zero count,
# so units that no test reaches still count against the total.
INVENTORY_MAIN = """\
#include "V{top}.h"
#include "verilated.h"
#include "verilated_cov.h"

int main(int argc, char** argv) {{
    VerilatedContext context;
    V{top} model{{&context}};
    context.coveragep()->write(argv[1]);
    return 0;
}}
"""


@dataclass
class Point:
    path: str
    line: int
    column: int
    kind: str
    comment: str
    lines: frozenset
    count: int = 0

    @property
    def branch(self):
        # Verilator files the arms of if/else chains and case items as line
        # points, so every line point other than a plain block is a branch arm.
        return self.kind == "branch" or self.comment != "block"


@dataclass
class FileFigures:
    lines: dict = field(default_factory=dict)
    branches: list = field(default_factory=list)

    def line_counts(self):
        return sum(1 for count in self.lines.values() if count), len(self.lines)

    def branch_counts(self):
        return sum(1 for point in self.branches if point.count), len(self.branches)


@dataclass
class Exclusion:
    path: str
    first: int
    last: int
    reason: str
    used: bool = False

    @property
    def whole_file(self):
        return self.first is None

    def covers(self, path, line):
        if not fnmatch.fnmatchcase(path, self.path):
            return False
        return self.whole_file or self.first <= line <= self.last


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return frozenset(lines)


def ranges(numbers):
    numbers = sorted(numbers)
    groups = []
    for number in numbers:
        if groups and number == groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in groups)


def read_exclusions():
    entries = []
    if not EXCLUSIONS.is_file():
        return entries
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 1)
        if len(parts) < 2:
            raise SystemExit(f"{EXCLUSIONS.name}:{number}: every exclusion needs a reason")
        target, reason = parts
        path, _, span = target.partition(":")
        first = last = None
        if span:
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
            if not match:
                raise SystemExit(f"{EXCLUSIONS.name}:{number}: lines must read FILE:LINE or FILE:FIRST-LAST")
            first, last = int(match.group(1)), int(match.group(2) or match.group(1))
        entries.append(Exclusion(path, first, last, reason))
    return entries


def read_points(dat):
    """Points of a Verilator coverage file, keyed without the instance so instances merge."""
    points = {}
    for text in Path(dat).read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        key, _, count = text[3:].rpartition("' ")
        fields = dict(FIELD.findall(key))
        if fields.get("t") not in ("line", "branch"):
            continue
        point = Point(
            path=fields["f"],
            line=int(fields["l"]),
            column=int(fields.get("n", 0)),
            kind=fields["t"],
            comment=fields.get("o", ""),
            lines=line_set(fields.get("S", "")),
        )
        identity = (point.path, point.line, point.column, point.kind, point.comment, point.lines)
        if identity in points:
            points[identity].count += int(count)
        else:
            point.count = int(count)
            points[identity] = point
    return points


def relative(path):
    try:
        return str(Path(path).resolve().relative_to(REPO_ROOT))
    except ValueError:
        return str(path)


def write_dat(points, destination):
    with open(destination, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for point in points:
            module = Path(point.path).stem
            fields = [
                ("f", point.path), ("l", point.line), ("n", point.column), ("t", point.kind),
                ("page", f"v_{point.kind}/{module}"), ("o", point.comment),
            ]
            if point.lines:
                fields.append(("S", ranges(point.lines)))
            fields.append(("h", module))
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields)
            out.write(f"C '{key}' {point.count}\n")


def run(command, log, **options):
    with open(log, "w") as out:
        status = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                **options).returncode
    if status != 0:
        print(f"coverage: {' '.join(str(word) for word in command[:2])} exited {status}, see {log}")
    return status == 0


def build_inventory(build, jobs):
    folder = build / "inventory"
    folder.mkdir(parents=True, exist_ok=True)
    sources, includes = simrun.filelist_sources(FILE_LIST)
    main = folder / "inventory_main.cpp"
    main.write_text(INVENTORY_MAIN.format(top=TOP))
    command = [
        "verilator", "--cc", "--exe", "--build", "-j", str(jobs),
        "--coverage-line", "-Wno-fatal", "--top-module", TOP, "-Mdir", str(folder / "obj"),
        "-MAKEFLAGS", "OPT_FAST=-O0", "-MAKEFLAGS", "OPT_SLOW=-O0",
        *[f"-I{include}" for include in includes], str(main), *[str(source) for source in sources],
    ]
    if not run(command, folder / "build.log"):
        return None
    dat = folder / "inventory.dat"
    if dat.exists():
        dat.unlink()
    if not run([str(folder / "obj" / f"V{TOP}"), str(dat)], folder / "run.log") or not dat.is_file():
        return None
    return dat


def plan_cover_points():
    if not PLAN.is_file():
        return []
    text = PLAN.read_text()
    start = text.find("\nCover points\n")
    if start < 0:
        return []
    names = re.findall(r"^\s+\* - (.+)$", text[start:], flags=re.MULTILINE)
    return names[1:]


def functional_coverage(build):
    """Bins of every cocotb-coverage point that a top-level test exported, hit in any run."""
    bins = defaultdict(dict)
    files = sorted((build / "test" / "top").rglob("coverage_*.yml"))
    for path in files:
        data = yaml.safe_load(path.read_text()) or {}
        for name, item in data.items():
            for value, hits in (item.get("bins:_hits") or {}).items():
                bins[name][str(value)] = max(bins[name].get(str(value), 0), hits)
    return files, bins


def main():
    parser = argparse.ArgumentParser(
        description="Line and branch coverage of the RTL over every unit and top-level test, on Verilator.",
        epilog=f"Each line of {relative(EXCLUSIONS)} is FILE, FILE:LINE or FILE:FIRST-LAST and a reason. "
        f"A shortfall below {GOAL:.0f}% is a known issue when dv/known_failures.txt lists "
        f"coverage:lines@{SIM} or coverage:branches@{SIM}.",
    )
    parser.add_argument("--build", default=str(REPO_ROOT / "build" / "coverage"), help="build folder")
    parser.add_argument("-j", "--jobs", type=int, default=int(os.environ.get("JOBS") or 0), help="parallel jobs")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the coverage files of the last run without running the tests")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    jobs = args.jobs or os.cpu_count() or 1
    known = run_tests.read_known_failures()
    exclusions = read_exclusions()
    passed, failed, expected = [], [], []

    def check(name, ok, text):
        if ok:
            passed.append(name)
            return
        match = next((reason for pattern, reason in known if fnmatch.fnmatchcase(name, pattern)), None)
        if match:
            expected.append(name)
            print(f"KNOWN ISSUE {name}: {text} ({match})")
        else:
            failed.append(name)
            print(f"FAILED {name}: {text}")

    # RUN THE TESTS
    if not args.report_only:
        for stale in [*(build / "test").rglob("coverage.dat"), *(build / "test").rglob("coverage_*.yml")]:
            stale.unlink()
        command = [sys.executable, str(REPO_ROOT / "dv" / "run_tests.py"), "--sims", SIM,
                   "--build", str(build), "--jobs", str(jobs)]
        status = subprocess.run(command, cwd=REPO_ROOT, env=dict(os.environ, SIM_COVERAGE="1"),
                                stdin=subprocess.DEVNULL).returncode
        print()
        check(f"coverage:tests@{SIM}", status == 0, f"the test run exited {status}")
    else:
        print("coverage: tests not run, reporting the coverage files left by the last run")

    # MERGE
    tool = shutil.which("verilator_coverage")
    runs = sorted((build / "test").rglob("coverage.dat"))
    for results in sorted((build / "test").rglob("results.xml")):
        # make test also leaves the other simulator's results, which carry no coverage
        if SIM not in results.relative_to(build / "test").parts:
            continue
        if not (results.parent / "coverage.dat").is_file():
            check(f"coverage:data@{SIM}", False, f"{relative(results.parent)} wrote results but no coverage file")
    inventory = build_inventory(build, jobs) if tool else None
    check(f"coverage:inventory@{SIM}", inventory is not None, f"the {TOP} coverage build did not run")
    merged = build / "merged.dat"
    if merged.exists():
        merged.unlink()
    if tool and runs:
        run([tool, "--write", str(merged), *[str(dat) for dat in runs]], build / "merge.log")
        print(f"coverage: merged {len(runs)} coverage files from {relative(build / 'test')}")
    if not merged.is_file() or inventory is None:
        reason = "verilator_coverage is not on PATH" if not tool else \
            "no test wrote a coverage file" if not runs else "the merge or the inventory failed"
        check(f"coverage:report@{SIM}", False, reason)
        print(f"coverage: {len(passed)} passed, {len(failed)} failed")
        return 1

    # Points are matched by line and column, so a source edited after a test
    # ran would split its counts from the inventory.
    design = [relative(source) for source in simrun.filelist_sources(FILE_LIST)[0]]
    oldest = min(dat.stat().st_mtime for dat in runs)
    changed = [path for path in design if (REPO_ROOT / path).stat().st_mtime > oldest]
    check(f"coverage:sources@{SIM}", not changed,
          f"{', '.join(changed)} changed after the tests ran, run the tests again")

    # SORT POINTS BY FILE
    whole_files = {}
    for path in design:
        for entry in exclusions:
            if entry.whole_file and entry.covers(path, 0):
                entry.used = True
                whole_files[path] = entry.reason
                break
    spans = [entry for entry in exclusions if not entry.whole_file]

    points = read_points(inventory)
    for identity, point in read_points(merged).items():
        if identity in points:
            points[identity].count += point.count
        else:
            points[identity] = point

    figures = {path: FileFigures() for path in design}
    kept = []
    for point in points.values():
        path = relative(point.path)
        if path not in figures:
            continue
        lines = set(point.lines)
        if path not in whole_files:
            # A point goes when a span holds all of its lines, and keeps the
            # lines outside the span otherwise. An arm without a body of its
            # own (an implied else) stands on the line of its if.
            for entry in spans:
                inside = {line for line in lines or {point.line} if entry.covers(path, line)}
                if inside:
                    entry.used = True
                    lines -= inside
                    if inside == (point.lines or {point.line}):
                        point = None
                        break
            if point is None:
                continue
            kept.append(point)
        target = figures[path]
        for line in lines:
            target.lines[line] = max(target.lines.get(line, 0), point.count)
        if point.branch:
            target.branches.append(point)

    # ANNOTATED REPORT
    report_dat = build / "rtl.dat"
    write_dat(kept, report_dat)
    annotated = build / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    report_ok = run([tool, "--annotate", str(annotated), "--annotate-all", "--annotate-min", "1", str(report_dat)],
                    build / "annotate.log")
    report_ok &= run([tool, "--write-info", str(build / "rtl.info"), str(report_dat)], build / "info.log")

    # FIGURES
    rows = []
    for path in design:
        if path not in whole_files:
            rows.append((path, *figures[path].line_counts(), *figures[path].branch_counts()))
    total_lines = [sum(row[1] for row in rows), sum(row[2] for row in rows)]
    total_branches = [sum(row[3] for row in rows), sum(row[4] for row in rows)]
    line_figure = percent(*total_lines)
    branch_figure = percent(*total_branches)
    width = max(len(row[0]) for row in rows) + 2
    table = [f"{'file':<{width}}{'lines':>17}{'branches':>19}"]
    for path, line_hit, line_total, branch_hit, branch_total in rows + [("total", *total_lines, *total_branches)]:
        line_text = f"{percent(line_hit, line_total):6.1f}%" if line_total else "     -"
        branch_text = f"{percent(branch_hit, branch_total):6.1f}%" if branch_total else "     -"
        table.append(f"{path:<{width}}{line_hit:>5}/{line_total:<5}{line_text}{branch_hit:>7}/{branch_total:<5}{branch_text}")

    # NOT HIT
    missed = []
    for path, *_ in rows:
        lines = [line for line, count in figures[path].lines.items() if not count]
        arms = sorted({(point.line, point.comment) for point in figures[path].branches if not point.count})
        if lines or arms:
            missed.append(path)
        if lines:
            missed.append(f"  lines not hit: {ranges(lines)}")
        if arms:
            missed.append("  branches not hit: " + ", ".join(f"{line} {comment}" for line, comment in arms))

    notes = []
    for path, reason in whole_files.items():
        line_hit, line_total = figures[path].line_counts()
        branch_hit, branch_total = figures[path].branch_counts()
        notes.append(f"excluded {path} ({line_hit}/{line_total} lines, {branch_hit}/{branch_total} branches "
                     f"hit): {reason}")
    for entry in spans:
        if entry.used:
            # Show the first excluded line, because an edit above the span moves it.
            source = (REPO_ROOT / entry.path).read_text().splitlines()
            first_line = source[entry.first - 1].strip() if entry.first <= len(source) else ""
            notes.append(f"excluded {entry.path}:{entry.first}-{entry.last} ({first_line}): {entry.reason}")
    for entry in exclusions:
        if not entry.used:
            notes.append(f"unused exclusion {entry.path}: it matches no point of the design")

    report = build / "report.txt"
    report.write_text("\n".join(table + [""] + notes + [""] + missed) + "\n")
    print("\n".join(table))
    print()
    for text in notes:
        print(text)
    print(f"annotated sources in {annotated}, lines and branches not hit in {report}")
    print()

    # FUNCTIONAL COVER POINTS
    plan = plan_cover_points()
    files, bins = functional_coverage(build)
    points_collected = {name: hits for name, hits in bins.items() if hits}
    if points_collected:
        print(f"functional cover points from {len(files)} top-level coverage files:")
        for name in sorted(points_collected):
            hits = points_collected[name]
            hit = sum(1 for count in hits.values() if count)
            missing = [value for value, count in hits.items() if not count]
            print(f"  {name}: {hit} of {len(hits)} bins" + (f", not hit: {', '.join(missing)}" if missing else ""))
    else:
        print("functional cover points: not collected, the top-level tests exported no cocotb-coverage file")
    if plan:
        print(f"the test plan lists {len(plan)} cover points: {'; '.join(plan)}")
    print()

    # GOAL
    check(f"coverage:report@{SIM}", report_ok, "verilator_coverage could not annotate the merged file")
    for kind, figure in (("lines", line_figure), ("branches", branch_figure)):
        print(f"{kind}: {figure:.1f}% of the RTL ({TARGET}, goal {GOAL:.0f}%)")
        check(f"coverage:{kind}@{SIM}", figure >= GOAL, f"{figure:.1f}% is below {GOAL:.0f}% ({TARGET})")
    print(f"coverage: {len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
