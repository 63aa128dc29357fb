#!/usr/bin/env python3
import argparse
import gzip
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO_ROOT / "dv" / "model"))
sys.path.insert(0, str(REPO_ROOT / "dv" / "tests" / "top"))

from avp_env import CLOCK_PS  # noqa: E402
from avp_model import fields as F  # noqa: E402

TARGET = 0.40
OCCUPANCIES = ["quarter", "full"]
MODES = ["default", "median"]

# WORKLOAD AND WINDOW, in clock cycles
# Both occupancies send the same full regions first, so every register holds
# a known value, and then regions of their own occupancy, one every interval.
# The last warm-up region leaves the outputs about 240 cycles after it is
# sent, so the window opens after seven regions of the occupancy, 288 cycles
# after it, and closes while regions still arrive.
FIRST_REGION_CYCLE = 5000
WARMUP_REGIONS = 8
SETTLE_INTERVALS = 7
WINDOW_INTERVALS = 10
REGIONS = SETTLE_INTERVALS + WINDOW_INTERVALS
WINDOW = (FIRST_REGION_CYCLE + (WARMUP_REGIONS + SETTLE_INTERVALS) * F.INTERVAL,
          FIRST_REGION_CYCLE + (WARMUP_REGIONS + REGIONS) * F.INTERVAL)

LIBRARIES = [
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
    "fakeram7_256x32.lib",
    "fakeregfile_128x64.lib",
]
MACRO_LIBRARIES = LIBRARIES[-2:]
LEAKAGE_GROUP = re.compile(r"\n\s*leakage_power\s*\(\s*\)\s*\{")
ROW = re.compile(r"^(Sequential|Combinational|Clock|Macro|Pad|Total)\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)")
ANNOTATED = re.compile(r"^saif\s+(\d+)$")
STEP = re.compile(r"^power: step (\S+) ([\d.]+) s$", re.MULTILINE)


def library_dir():
    return Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "lib" / "NLDM"


def timer_libraries(build, leakage):
    """Liberty files of the timer, the cell libraries without their leakage groups unless leakage is asked for."""
    if leakage:
        return [library_dir() / name for name in LIBRARIES]
    folder = build / "liberty"
    folder.mkdir(parents=True, exist_ok=True)
    paths = []
    for name in LIBRARIES:
        if name in MACRO_LIBRARIES:
            paths.append(library_dir() / name)
            continue
        source = library_dir() / name
        with (gzip.open(source, "rt") if name.endswith(".gz") else open(source)) as handle:
            text = handle.read()
        kept, position = [], 0
        for match in LEAKAGE_GROUP.finditer(text):
            if match.start() < position:
                continue
            depth, end = 0, match.end() - 1
            while True:
                depth += {"{": 1, "}": -1}.get(text[end], 0)
                if depth == 0:
                    break
                end += 1
            kept.append(text[position:match.start()])
            position = end + 1
        kept.append(text[position:])
        paths.append(folder / name.removesuffix(".gz"))
        paths[-1].write_text("".join(kept))
    return paths


def run(command, log, env=None):
    start = time.monotonic()
    with open(log, "w") as handle:
        status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, env=env, cwd=REPO_ROOT).returncode
    return status, time.monotonic() - start


def closing_line(log):
    lines = [line.strip() for line in Path(log).read_text(errors="replace").splitlines() if line.strip()]
    return lines[-1] if lines else "(empty log)"


def simulate(occupancy, netlist, build, threads, mode):
    folder = build / occupancy
    folder.mkdir(parents=True, exist_ok=True)
    window_ps = (WINDOW[0] * CLOCK_PS, WINDOW[1] * CLOCK_PS)
    activity = folder / "activity.saif"
    for stale in (activity, folder / "pins.saif", folder / "unknown.txt", folder / "power.rpt"):
        stale.unlink(missing_ok=True)

    # GATE-LEVEL RUN
    # Cycle N of the testbench falls at N clock periods, and the run ends at the stop cycle.
    command = [sys.executable, str(REPO_ROOT / "dv" / "tests" / "gate" / "run.py"), "--power", occupancy,
               "--power-mode", mode,
               "--first-cycle", str(FIRST_REGION_CYCLE), "--warmup", str(WARMUP_REGIONS), "--regions", str(REGIONS),
               "--stop-cycle", str(WINDOW[1]),
               "--netlist", str(netlist), "--build", str(folder / "sim"), "--threads", str(threads),
               "--activity", str(activity), "--activity-from", str(window_ps[0])]
    status, seconds = run(command, folder / "sim.log")
    print(f"power: {occupancy}: gate-level run {seconds:.0f} s, {closing_line(folder / 'sim.log')}")
    if status != 0 or not activity.is_file():
        raise SystemExit(f"power: {occupancy}: the gate-level run failed, see {folder / 'sim.log'}")
    with open(activity, errors="replace") as handle:
        duration = re.search(r"\(DURATION (\d+)\)", handle.read(4096))
    if not duration or int(duration.group(1)) != window_ps[1] - window_ps[0]:
        found = duration.group(1) if duration else "none"
        raise SystemExit(f"power: {occupancy}: activity covers {found} ps, the window is "
                         f"{window_ps[1] - window_ps[0]} ps")

    # ACTIVITY ON THE DRIVING PINS
    command = [sys.executable, str(Path(__file__).parent / "saif_pins.py"), "--netlist", str(netlist),
               "--activity", str(activity), "--output", str(folder / "pins.saif"), "--unknown",
               str(folder / "unknown.txt"), "--liberty", *[str(library_dir() / name) for name in LIBRARIES]]
    status, seconds = run(command, folder / "saif_pins.log")
    print(f"power: {occupancy}: {closing_line(folder / 'saif_pins.log')} ({seconds:.0f} s)")
    if status != 0:
        raise SystemExit(f"power: {occupancy}: activity conversion failed, see {folder / 'saif_pins.log'}")
    return int(re.search(r"(\d+) driver pins", closing_line(folder / "saif_pins.log")).group(1))


def analyse(occupancy, netlist, build, written, threads, libraries):
    folder = build / occupancy
    env = dict(os.environ)
    env.update({"POWER_LIBERTY": " ".join(str(path) for path in libraries), "POWER_NETLIST": str(netlist),
                "POWER_ACTIVITY": str(folder / "pins.saif"), "POWER_REPORT": str(folder / "power.rpt")})
    command = ["sta", "-threads", str(threads), "-no_init", "-no_splash", "-exit",
               str(Path(__file__).parent / "power.tcl")]
    status, seconds = run(command, folder / "sta.log", env)
    if status != 0 or not (folder / "power.rpt").is_file():
        raise SystemExit(f"power: {occupancy}: report_power failed, see {folder / 'sta.log'}")
    steps = ", ".join(f"{name} {float(time):.0f} s" for name, time in STEP.findall((folder / "sta.log").read_text()))
    print(f"power: {occupancy}: timer {seconds:.0f} s ({steps})")
    return read_report(occupancy, build, written)


def read_report(occupancy, build, written):
    """Groups of report_power, in W, after checking that every written pin record was annotated."""
    report = build / occupancy / "power.rpt"
    rows = {}
    for line in report.read_text().splitlines():
        match = ROW.match(line)
        if match:
            rows[match.group(1)] = [float(value) for value in match.groups()[1:]]
    annotation = [ANNOTATED.match(line.strip()) for line in Path(f"{report}.annotation").read_text().splitlines()]
    annotation = [match for match in annotation if match]
    if "Total" not in rows or "Macro" not in rows or len(annotation) != 1:
        raise SystemExit(f"power: {occupancy}: could not read {report} or its annotation summary")
    annotated = int(annotation[0].group(1))
    print(f"power: {occupancy}: {annotated} pins annotated from {written} pin records")
    if annotated < written:
        raise SystemExit(f"power: {occupancy}: only {annotated} of {written} pin records were annotated")
    internal, switching, leakage, _ = rows["Total"]
    return {"internal": internal, "switching": switching, "leakage": leakage,
            "dynamic": internal + switching, "macro_dynamic": rows["Macro"][0] + rows["Macro"][1],
            "unknown": read_unknown(build / occupancy / "unknown.txt")}


def read_unknown(path):
    """Count of the nets at X in the window, and the count of each unit."""
    if not path.is_file():
        raise SystemExit(f"power: {path} is missing")
    lines = [line.split() for line in path.read_text().splitlines()]
    if not lines or lines[0][0] != "nets":
        raise SystemExit(f"power: {path} has no count")
    # A unit name can hold a space, as in "(no load)", so the count is the last field
    return int(lines[0][1]), [(" ".join(fields[1:-1]), int(fields[-1])) for fields in lines if fields[0] == "unit"]


def written_records(build, occupancy):
    log = build / occupancy / "saif_pins.log"
    match = re.search(r"(\d+) driver pins", closing_line(log)) if log.is_file() else None
    if not match:
        raise SystemExit(f"power: {occupancy}: no pin count in {log}")
    return int(match.group(1))


def main():
    parser = argparse.ArgumentParser(description="Dynamic power at quarter and full occupancy from gate-level activity.")
    parser.add_argument("--netlist", type=Path, default=REPO_ROOT / "build" / "synth" / "avp_top.v")
    parser.add_argument("--build", type=Path, default=REPO_ROOT / "build" / "power")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--mode", choices=MODES, default="default",
                        help="pileup mode of both workloads: default (fixed constants, as released) or median")
    parser.add_argument("--only", choices=OCCUPANCIES, help="measure one occupancy, for a trial")
    parser.add_argument("--activity-only", action="store_true",
                        help="stop after the gate-level runs and the pin activity, for a trial; no power is reported")
    parser.add_argument("--report-only", action="store_true", help="summarize the reports of an earlier run")
    parser.add_argument("--no-leakage", action="store_true",
                        help="leave the leakage groups of the cells out, which saves about a quarter of the timer's "
                             "time, for a trial; dynamic power is unchanged and cell leakage is not measured")
    args = parser.parse_args()
    if not args.netlist.is_file():
        raise SystemExit(f"power: netlist {args.netlist} is missing")
    if "FLOW_HOME" not in os.environ:
        raise SystemExit("power: FLOW_HOME must point at OpenROAD-flow-scripts for the ASAP7 libraries")
    netlist = args.netlist.resolve()
    build = args.build.resolve()

    results = {}
    if args.report_only:
        for occupancy in OCCUPANCIES:
            results[occupancy] = read_report(occupancy, build, written_records(build, occupancy))
        return summarize(results, build, args.mode, leakage=not args.no_leakage)

    libraries = None if args.activity_only else timer_libraries(build, not args.no_leakage)

    # The runs are simulated one after the other, and the timer of each starts
    # as soon as its activity is written, so the two timers run side by side.
    with ThreadPoolExecutor(max_workers=len(OCCUPANCIES)) as timer:
        pending = {}
        for occupancy in [args.only] if args.only else OCCUPANCIES:
            written = simulate(occupancy, netlist, build, args.threads, args.mode)
            if args.activity_only:
                continue
            pending[occupancy] = timer.submit(analyse, occupancy, netlist, build, written, args.threads, libraries)
        for occupancy, future in pending.items():
            results[occupancy] = future.result()
    if args.activity_only:
        print("power: activity only, no timer run")
        return 0
    return summarize(results, build, args.mode, leakage=not args.no_leakage)


def summarize(results, build, mode, leakage=True):
    lines = [f"mode: {mode}",
             f"window: cycles {WINDOW[0]} to {WINDOW[1]} ({WINDOW_INTERVALS} region intervals at {CLOCK_PS} ps), "
             f"after {WARMUP_REGIONS} full regions and {SETTLE_INTERVALS} of the occupancy",
             f"{'occupancy':10} {'internal W':>12} {'switching W':>12} {'dynamic W':>12} {'leakage W':>12} "
             f"{'macros, dynamic W':>18}"]
    for occupancy, power in results.items():
        leaked = f"{power['leakage']:12.6e}" if leakage else f"{'-':>12}"
        lines.append(f"{occupancy:10} {power['internal']:12.6e} {power['switching']:12.6e} "
                     f"{power['dynamic']:12.6e} {leaked} {power['macro_dynamic']:18.6e}")
    status = 0
    if len(results) == len(OCCUPANCIES):
        ratio = results["quarter"]["dynamic"] / results["full"]["dynamic"]
        verdict = "met" if ratio <= TARGET else "NOT met"
        lines.append(f"dynamic power, quarter against full: {100 * ratio:.1f}% (target at most "
                     f"{100 * TARGET:.0f}%, {verdict})")
        # The macro models charge every clock edge whether or not the macro is
        # enabled, so the cells alone are given beside the target figure.
        cells = [results[name]["dynamic"] - results[name]["macro_dynamic"] for name in ("quarter", "full")]
        lines.append(f"cells without the RAM macros, quarter against full: {100 * cells[0] / cells[1]:.1f}% "
                     "(not the target figure)")
        status = 0 if ratio <= TARGET else 1
    else:
        lines.append("one occupancy only: no ratio")

    # NETS AT X
    # The activity counts no change into or out of X, so such a net adds
    # nothing to the figures for the time it spends at X.
    for occupancy, power in results.items():
        count, groups = power["unknown"]
        if count == 0:
            lines.append(f"{occupancy}: no net was at X in the window")
        else:
            lines.append(f"{occupancy}: {count} nets were at X for part of the window and count as quiet while X, "
                         "by unit: " + ", ".join(f"{unit} {number}" for unit, number in groups))
    (build / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return status


if __name__ == "__main__":
    sys.exit(main())
