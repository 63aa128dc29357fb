#!/usr/bin/env python3
import argparse
import ast
import fnmatch
import os
import re
import shutil
import signal
import subprocess
import sys
from collections import defaultdict
from dataclasses import dataclass
from pathlib import Path

import yaml

import simrun

REPO_ROOT = simrun.REPO_ROOT
TOP = "avp_top"
FILE_LIST = Path("rtl") / "avp_top.f"
EXCLUSIONS = REPO_ROOT / "dv" / "coverage_exclusions.txt"
PLAN = REPO_ROOT / "doc" / "verification.rst"
GOAL = 90.0
SIM = "verilator"
TARGET = "make coverage"
SUMMARY = re.compile(r"^\s*(lines|branches)\.+:\s*([\d.]+)% \((\d+) of (\d+) ")
COMMAND_TIMEOUT = 3600  # seconds, for the inventory build and each lcov step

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
class Exclusion:
    target: str
    first: int
    last: int
    reason: str
    fragment: str = None  # text of the first line of a span
    used: bool = False

    @property
    def cover_bin(self):
        return self.target.startswith("cover:")

    def covers(self, path, line=None):
        if not fnmatch.fnmatchcase(path, self.target):
            return False
        return self.first is None or (line is not None and self.first <= line <= self.last)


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
        first = last = fragment = None
        if not target.startswith("cover:") and ":" in target:
            target, span = target.split(":", 1)
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
            if not match:
                raise SystemExit(f"{EXCLUSIONS.name}:{number}: lines must read FILE:LINE or FILE:FIRST-LAST")
            first, last = int(match.group(1)), int(match.group(2) or match.group(1))
            # A span names its first line by number and by text, so that an edit above it shows
            quoted = re.fullmatch(r'"([^"]+)"\s+(\S.*)', reason)
            if not quoted:
                raise SystemExit(f"{EXCLUSIONS.name}:{number}: a line span needs the text of its first line "
                                 f"in double quotes before the reason")
            fragment, reason = quoted.groups()
        entries.append(Exclusion(target, first, last, reason, fragment))
    return entries


def relative(path):
    try:
        return str(Path(path).resolve().relative_to(REPO_ROOT))
    except ValueError:
        return str(path)


def ranges(numbers):
    groups = []
    for number in sorted(numbers):
        if groups and number == groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in groups)


def run(command, log, **options):
    with open(log, "w") as out:
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True, **options)
        try:
            status = process.wait(timeout=COMMAND_TIMEOUT)
        except subprocess.TimeoutExpired:
            # The Verilator build runs make and the compiler below it, so the whole group is ended
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            print(f"coverage: {' '.join(str(word) for word in command[:2])} did not finish in "
                  f"{COMMAND_TIMEOUT} s, see {log}")
            return False
    if status != 0:
        print(f"coverage: {' '.join(str(word) for word in command[:2])} exited {status}, see {log}")
    return status == 0


def build_inventory(folder, jobs, top, sources, includes, options=()):
    folder.mkdir(parents=True, exist_ok=True)
    main = folder / "inventory_main.cpp"
    main.write_text(INVENTORY_MAIN.format(top=top))
    command = [
        "verilator", "--cc", "--exe", "--build", "-j", str(jobs),
        "--coverage-line", "-Wno-fatal", "--top-module", top, "-Mdir", str(folder / "obj"),
        "-MAKEFLAGS", "OPT_FAST=-O0", "-MAKEFLAGS", "OPT_SLOW=-O0", *options,
        *[f"-I{include}" for include in includes], str(main), *[str(source) for source in sources],
    ]
    if not run(command, folder / "build.log"):
        return None
    dat = folder / "inventory.dat"
    if dat.exists():
        dat.unlink()
    if not run([str(folder / "obj" / f"V{top}"), str(dat)], folder / "run.log") or not dat.is_file():
        return None
    return dat


def build_inventories(build, jobs):
    """Zero-count points of the design, and of the macro branch of each RAM wrapper."""
    sources, includes = simrun.filelist_sources(FILE_LIST)
    inventories = [build_inventory(build / "inventory", jobs, TOP, sources, includes)]

    # The macro branch is only built with AVP_RAM_MACROS, and a wrapper at its default size takes it
    for wrapper, model in simrun.MACRO_MODELS.items():
        name = Path(wrapper).stem
        inventories.append(build_inventory(build / f"inventory_{name}", jobs, name,
                                           [REPO_ROOT / wrapper, REPO_ROOT / model], includes,
                                           ["-DAVP_RAM_MACROS=1", "-y", str(REPO_ROOT / "rtl")]))
    return None if None in inventories else inventories


def filter_info(source, destination, design, exclusions):
    """Keep the design files of the file list and drop excluded files and lines.

    Returns {path: (lines, branches)}, each a dict from a key to its count,
    for the per-file table and the list of points not hit.
    """
    kept = {}
    out = []
    path = None
    for text in Path(source).read_text().splitlines():
        kind, _, value = text.partition(":")
        if kind == "SF":
            path = relative(value)
            whole = next((entry for entry in exclusions if entry.first is None and entry.covers(path)), None)
            if path not in design or whole:
                if whole:
                    whole.used = True
                path = None
                continue
            kept.setdefault(path, ({}, {}))
            out.append(f"SF:{REPO_ROOT / path}")
        elif path is None or kind in ("LF", "LH", "BRF", "BRH"):
            continue
        elif kind in ("DA", "BRDA"):
            fields = value.split(",")
            line = int(fields[0])
            span = next((entry for entry in exclusions if entry.first is not None and entry.covers(path, line)),
                        None)
            if span:
                span.used = True
                continue
            count = 0 if fields[-1] == "-" else int(fields[-1])
            lines, branches = kept[path]
            if kind == "DA":
                lines[line] = lines.get(line, 0) + count
            else:
                key = (line, fields[2])
                branches[key] = branches.get(key, 0) + count
            out.append(text)
        elif kind == "end_of_record":
            out.append(text)
            path = None
        else:
            out.append(text)
    Path(destination).write_text("\n".join(out) + "\n")
    return kept


def lcov_summary(info, log):
    """Line and branch figures as lcov reads them: {kind: (percent, hit, total)}."""
    command = ["lcov", "--summary", str(info), "--branch-coverage"]
    if not run(command, log):
        return {}
    figures = {}
    for text in Path(log).read_text().splitlines():
        match = SUMMARY.match(text)
        if match:
            figures[match.group(1)] = (float(match.group(2)), int(match.group(3)), int(match.group(4)))
    return figures


# FUNCTIONAL COVER POINTS
def point_name(title):
    return "plan." + re.sub(r"[^a-z0-9]+", "_", title.lower()).strip("_")


def bin_key(name, label):
    try:
        parts = ast.literal_eval(label)
    except (ValueError, SyntaxError):
        parts = label
    if not isinstance(parts, tuple):
        parts = (parts,)
    return name + "/" + "/".join(re.sub(r"[^a-z0-9]+", "_", str(part).lower()).strip("_") for part in parts)


def plan_cover_points():
    """Rows of the cover point table of the plan: {title: [bins]}."""
    text = PLAN.read_text() if PLAN.is_file() else ""
    section = re.search(r"\nCover points\n-+\n(.*?)(?=\n[^\n]+\n-{3,}\n|\Z)", text, re.S)
    table = re.search(r"\.\. list-table::.*?\n\n(.*?)(?=\n\S|\Z)", section.group(1), re.S) if section else None
    rows = {}
    for row in re.split(r"\n\s*\* - ", "\n" + table.group(1))[1:] if table else []:
        cells = [" ".join(cell.split()) for cell in re.split(r"\n\s*- ", row)]
        if len(cells) == 2:
            rows[cells[0]] = [part.strip() for part in cells[1].split(",")]
    rows.pop("Cover point", None)
    return rows


def functional_coverage(build):
    """Hits per bin, the highest of each shard's exports summed over the shards."""
    shards = defaultdict(lambda: defaultdict(dict))
    files = sorted(path for path in (build / "test" / "top").rglob("coverage_*.yml")
                   if SIM in path.relative_to(build / "test" / "top").parts)
    for path in files:
        data = yaml.safe_load(path.read_text()) or {}
        for name, item in data.items():
            for label, hits in (item.get("bins:_hits") or {}).items():
                bins = shards[path.parent][name]
                bins[str(label)] = max(bins.get(str(label), 0), hits)
    total = defaultdict(dict)
    for shard in shards.values():
        for name, bins in shard.items():
            for label, hits in bins.items():
                total[name][label] = total[name].get(label, 0) + hits
    return files, total


def main():
    parser = argparse.ArgumentParser(
        description="Line and branch coverage of the RTL over every unit and top-level test on Verilator, "
        "with the cover points of the verification plan.",
        epilog=f"Each line of {relative(EXCLUSIONS)} is FILE, FILE:LINE, FILE:FIRST-LAST or cover:POINT/BIN "
        "(shell wildcards allowed), then a reason. A line span gives the text of its first line, or a part of "
        "it, in double quotes before the reason. An exclusion that matches nothing, or a span whose first "
        "line no longer holds its text, fails the report.",
    )
    parser.add_argument("--build", default=str(REPO_ROOT / "build" / "coverage"), help="build folder")
    parser.add_argument("-j", "--jobs", type=int, default=int(os.environ.get("JOBS") or 0), help="parallel jobs")
    parser.add_argument("--report-only", action="store_true",
                        help="report the coverage files of the last run without running the tests")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    jobs = args.jobs or os.cpu_count() or 1
    exclusions = read_exclusions()
    passed, failed = [], []

    # A coverage check is never a known failure. Tests listed in the known
    # failures are judged by run_tests, whose exit status is checked below.
    def check(name, ok, text):
        if ok:
            passed.append(name)
            return
        failed.append(name)
        print(f"FAILED {name}: {text}")

    def finish():
        print(f"coverage: {len(passed)} passed, {len(failed)} failed")
        return 1 if failed else 0

    # RUN THE TESTS
    if not args.report_only:
        for stale in [*(build / "test").rglob("coverage.dat"), *(build / "test").rglob("coverage_*.yml")]:
            stale.unlink()
        command = [sys.executable, str(REPO_ROOT / "dv" / "run_tests.py"), "--sims", SIM, "--coverage",
                   "--build", str(build), "--jobs", str(jobs)]
        status = subprocess.run(command, cwd=REPO_ROOT, stdin=subprocess.DEVNULL).returncode
        print()
        check(f"coverage:tests@{SIM}", status == 0, f"the test run exited {status}")
    else:
        print("coverage: tests not run, reporting the coverage files left by the last run")

    # MERGE INTO LCOV DATA
    for tool in ("verilator_coverage", "lcov"):
        check(f"coverage:{tool}@{SIM}", shutil.which(tool) is not None, f"{tool} is not on PATH")
    if failed:
        return finish()
    runs = sorted((build / "test").rglob("coverage.dat"))
    for results in sorted((build / "test").rglob("results.xml")):
        # make test also leaves the other simulator's results, which carry no coverage
        if SIM in results.relative_to(build / "test").parts and not (results.parent / "coverage.dat").is_file():
            check(f"coverage:data@{SIM}", False, f"{relative(results.parent)} wrote results but no coverage file")
    check(f"coverage:data@{SIM}", bool(runs), "no test wrote a coverage file")
    inventories = build_inventories(build, jobs)
    check(f"coverage:inventory@{SIM}", inventories is not None,
          f"a coverage build of {TOP} or of a RAM wrapper with the macros did not run")
    # Each file is written on its own, because points of differently rooted
    # hierarchies (unit tests, the inventory) do not merge in one call, and
    # lcov then sums the records of the same line and branch.
    folder = build / "info"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir()
    merged = build / "merged.info"
    ok = bool(runs) and inventories is not None
    dats = [*inventories, *runs] if ok else []
    infos = [folder / f"{number}.info" for number in range(len(dats))]
    for dat, info in zip(dats, infos):
        ok = ok and run(["verilator_coverage", "--write-info", str(info), str(dat)], info.with_suffix(".log"))
    if ok:
        ok = run(["lcov", "--branch-coverage", *[word for info in infos for word in ("-a", str(info))],
                  "-o", str(merged)], build / "merge.log")
    if not ok:
        check(f"coverage:report@{SIM}", False, "the coverage files could not be turned into lcov data")
        return finish()
    print(f"coverage: {len(runs)} coverage files from {relative(build / 'test')}")

    # A source edited after its test ran would no longer match its counts.
    design = [relative(source) for source in simrun.filelist_sources(FILE_LIST)[0]]
    oldest = min(dat.stat().st_mtime for dat in runs)
    changed = [path for path in design if (REPO_ROOT / path).stat().st_mtime > oldest]
    check(f"coverage:sources@{SIM}", not changed,
          f"{', '.join(changed)} changed after the tests ran, run the tests again")

    # FIGURES
    info = build / "rtl.info"
    kept = filter_info(merged, info, design, [entry for entry in exclusions if not entry.cover_bin])
    figures = lcov_summary(info, build / "summary.log")
    rows = []
    for path in design:
        if path in kept:
            lines, branches = kept[path]
            rows.append((path, sum(1 for count in lines.values() if count), len(lines),
                         sum(1 for count in branches.values() if count), len(branches)))
    width = max(len(row[0]) for row in rows) + 2
    table = [f"{'file':<{width}}{'lines':>17}{'branches':>19}"]
    for path, line_hit, line_total, branch_hit, branch_total in rows:
        line_text = f"{100.0 * line_hit / line_total:6.1f}%" if line_total else "      -"
        branch_text = f"{100.0 * branch_hit / branch_total:6.1f}%" if branch_total else "      -"
        table.append(f"{path:<{width}}{line_hit:>5}/{line_total:<5}{line_text}{branch_hit:>7}/{branch_total:<5}"
                     f"{branch_text}")

    # NOT HIT
    missed = []
    for path, *_ in rows:
        lines, branches = kept[path]
        idle = [line for line, count in lines.items() if not count]
        arms = sorted(key for key, count in branches.items() if not count)
        if idle or arms:
            missed.append(path)
        if idle:
            missed.append(f"  lines not hit: {ranges(idle)}")
        if arms:
            missed.append("  branches not hit: " + ", ".join(f"{line} {name}" for line, name in arms))

    notes = []
    for entry in exclusions:
        if entry.cover_bin:
            continue
        if not entry.used:
            check(f"coverage:exclusions@{SIM}", False, f"exclusion {entry.target} matches no point of the design")
        elif entry.first is None:
            notes.append(f"excluded {entry.target}: {entry.reason}")
        else:
            source = (REPO_ROOT / entry.target).read_text().splitlines()
            first_line = source[entry.first - 1].strip() if entry.first <= len(source) else ""
            check(f"coverage:exclusions@{SIM}", entry.fragment in first_line,
                  f"line {entry.first} of {entry.target} reads '{first_line}', the exclusion expects "
                  f"'{entry.fragment}', so the span no longer covers the code it was written for")
            notes.append(f"excluded {entry.target}:{entry.first}-{entry.last} ({first_line}): {entry.reason}")

    report = build / "report.txt"
    report.write_text("\n".join(table + [""] + notes + [""] + missed) + "\n")
    print("\n".join(table))
    print()
    print("\n".join(notes))
    print(f"lines and branches not hit in {report}, lcov data in {info}")
    print()

    # COVER POINTS
    plan = plan_cover_points()
    files, collected = functional_coverage(build)
    check(f"coverage:plan@{SIM}", bool(plan), "the cover point table of the verification plan could not be read")
    check(f"coverage:cover_files@{SIM}", bool(files), "the top-level tests exported no cover point file")
    print(f"cover points from {len(files)} files of the top-level tests, hits per bin:")
    unhit, waived = [], []
    names = [(title, point_name(title)) for title in plan]
    names += [(name, name) for name in sorted(collected) if name.startswith("cross.")]
    for title, name in names:
        bins = collected.get(name)
        if bins is None:
            check(f"coverage:cover_points@{SIM}", False, f"cover point {title} was not collected")
            continue
        listed = plan.get(title, [])
        if len(listed) > 1:
            order = {label.lower(): position for position, label in enumerate(listed)}
            if set(order) != {label.lower() for label in bins}:
                check(f"coverage:cover_points@{SIM}", False, f"the bins of {title} are {', '.join(bins)}, "
                      f"the plan lists {', '.join(listed)}")
            bins = dict(sorted(bins.items(), key=lambda item: order.get(item[0].lower(), len(order))))
        hit = sum(1 for hits in bins.values() if hits)
        print(f"  {title} ({hit} of {len(bins)} bins)")
        for label, hits in bins.items():
            key = bin_key(name, label)
            entry = next((entry for entry in exclusions
                          if entry.cover_bin and fnmatch.fnmatchcase(key, entry.target[len("cover:"):])), None)
            if entry:
                entry.used = True
            note = "" if hits else f"  excluded: {entry.reason}" if entry else "  not hit"
            print(f"    {label:<40}{hits:>8}{note}")
            if not hits:
                (waived if entry else unhit).append(key)
    for entry in exclusions:
        if entry.cover_bin and not entry.used:
            check(f"coverage:exclusions@{SIM}", False, f"exclusion {entry.target} matches no bin")
    print(f"cover bins: {len(unhit)} not hit, {len(waived)} excluded with a reason")
    print()

    # GOAL
    check(f"coverage:bins@{SIM}", not unhit, f"{len(unhit)} bins not hit: {', '.join(unhit)}")
    for kind in ("lines", "branches"):
        if kind not in figures:
            check(f"coverage:{kind}@{SIM}", False, f"lcov printed no {kind} figure, see {build / 'summary.log'}")
            continue
        # lcov rounds its percentage, so the goal is judged on its counts.
        _, hit, total = figures[kind]
        figure = 100.0 * hit / total if total else 0.0
        print(f"{kind}: {figure:.1f}% of the RTL, {hit} of {total} ({TARGET}, goal {GOAL:.0f}%)")
        check(f"coverage:{kind}@{SIM}", figure >= GOAL, f"{figure:.1f}% is below {GOAL:.0f}% ({TARGET})")
    return finish()


if __name__ == "__main__":
    sys.exit(main())
