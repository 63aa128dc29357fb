#!/usr/bin/env python3
import argparse
import importlib.util
import os
import sys
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO_ROOT / "dv"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import simrun  # noqa: E402
import program as programs  # noqa: E402
from avp_env import CLOCK_PS  # noqa: E402
from avp_model import fields as F  # noqa: E402
from replay import replay  # noqa: E402

TESTBENCH = "avp_gate_tb"
CELL_GROUPS = ["AO", "INVBUF", "OA", "SEQ", "SIMPLE"]

# SIZES OF THE RTL (avp_params.vh)
HOLDING_FIFO = 352
TAGS = 8


def cell_models():
    """Verilog models of the ASAP7 regular-VT cells, used where the platform keeps them."""
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        raise SystemExit("FLOW_HOME must point at OpenROAD-flow-scripts for the ASAP7 cell models")
    folder = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = []
    for group in CELL_GROUPS:
        found = sorted(folder.glob(f"asap7sc7p5t_{group}_RVT_*.v"))
        if len(found) != 1:
            raise SystemExit(f"expected one {group} cell model in {folder}, found {len(found)}")
        models += found
    return models


def gate_simulator():
    """SIM when set, else the first simulator with a netlist helper tools/<sim>_gate.py."""
    names = [os.environ["SIM"].lower()] if os.environ.get("SIM") else simrun.simulators()
    for sim in names:
        location = simrun.TOOLS_DIR / f"{sim}_gate.py"
        if location.is_file():
            spec = importlib.util.spec_from_file_location(f"{sim}_gate", location)
            helper = importlib.util.module_from_spec(spec)
            spec.loader.exec_module(helper)
            return sim, helper
    raise SystemExit(f"no simulator among {', '.join(names)} has a netlist helper in tools/")


def check(result, name, passed, text):
    print(f"gate: {name}: {text}")
    (result.passed if passed else result.failed).append(f"gate.{name}")


def check_warmup(result, regions, warmup):
    """The warm-up writes every tag, neighbor entry, holding FIFO entry and sorter and delay buffer entry."""
    regions = regions[:warmup]
    pushed = sum(len(region.pv) for region in regions)
    held = min((len(region.ranked) for region in regions), default=0)
    lists = {position % 2 for position, region in enumerate(regions) if len(region.neighbors) == F.NBR_MAX}
    check(result, "warmup", len(regions) == warmup >= TAGS and pushed >= HOLDING_FIFO and held == F.KMAX
          and len(lists) == 2,
          f"{len(regions)} of {warmup} warm-up regions completed (every tag needs {TAGS}), {pushed} charged "
          f"pushed into the holding FIFO of {HOLDING_FIFO}, at least {held} of {F.KMAX} entries ranked in each, "
          f"{len(lists)} of 2 neighbor buffers filled to {F.NBR_MAX}")


def check_drained(result, frame_ends, warmup, window_cycle):
    """The last word of the last warm-up region leaves before the window opens."""
    last = [ends[warmup - 1] if len(ends) >= warmup else None for ends in frame_ends]
    check(result, "drained", None not in last and max(last) < window_cycle,
          f"last warm-up frame ends at cycles {last}, window opens at cycle {window_cycle}")


def check_median(result, regions, expected=None):
    """Median regions whose zones take their own median and zones that fall back, as the model decided.

    Without expected, every completed region must be a median region, and a
    run of full regions, which leave no row slot to the PU charged, passes
    with every zone fallen back.
    """
    median = [region for region in regions if region.median is not None and not region.bad]
    expected = len(regions) if expected is None else expected
    zones = [zone for region in median for zone in region.median.zones]
    own = sum(not zone.fallback for zone in zones)
    below = sum(zone.fallback and zone.n > 0 for zone in zones)
    empty = sum(zone.n == 0 for zone in zones)
    limits = sorted({region.record.medmin for region in median})
    mixed = own > 0 and below + empty > 0
    check(result, "median", len(median) == expected > 0 and (mixed or expected == len(regions)),
          f"{len(median)} of {expected} median regions, MEDMIN {limits}, {own} zones on their own median, "
          f"{below} below MEDMIN and {empty} without samples fell back")


def main():
    parser = argparse.ArgumentParser(description="The synthesized top in a file-driven testbench, checked against the model.")
    parser.add_argument("--netlist", type=Path, default=REPO_ROOT / "build" / "synth" / "avp_top.v")
    parser.add_argument("--build", type=Path, default=REPO_ROOT / "build" / "gate")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--power", choices=sorted(programs.OCCUPANCY), help="run the power workload instead")
    parser.add_argument("--power-mode", choices=sorted(programs.POWER_MODES), default="default",
                        help="power workload: pileup mode of every region")
    parser.add_argument("--first-cycle", type=int, help="power workload: cycle of the first region")
    parser.add_argument("--warmup", type=int, default=0, help="power workload: full regions sent first")
    parser.add_argument("--regions", type=int, help="power workload: regions of the occupancy after the warm-up")
    parser.add_argument("--stop-cycle", type=int, help="power workload: last cycle of the run")
    parser.add_argument("--activity", type=Path, help="write the switching activity of the top to this SAIF file")
    parser.add_argument("--activity-from", type=int, default=0, help="start of the activity window, ps")
    args = parser.parse_args()

    if not args.netlist.is_file():
        print(f"gate: netlist {args.netlist} is missing")
        simrun.finish(simrun.Result(failed=["gate.netlist"]))
    if args.power:
        if None in (args.first_cycle, args.regions, args.stop_cycle):
            raise SystemExit("--power needs --first-cycle, --regions and --stop-cycle")
        stimulus = programs.power(args.power, args.first_cycle, args.warmup, args.regions, args.stop_cycle,
                                  mode=args.power_mode)
    else:
        stimulus = programs.signoff()
    build = args.build.resolve()
    stimulus.write_files(build)

    # SIMULATION
    # The checkers bind to RTL internals, which the netlist no longer has, so none is listed.
    sim, helper = gate_simulator()
    sources = ([Path(__file__).resolve().parent / f"{TESTBENCH}.v", args.netlist.resolve()] + cell_models()
               + [REPO_ROOT / model for model in simrun.MACRO_MODELS.values()])
    plusargs = [f"+stimulus={build}", f"+reset_release={programs.RESET_RELEASE}", f"+stop_cycle={stimulus.stop_cycle}"]
    trace = build / "trace.txt"
    trace.unlink(missing_ok=True)
    status, seconds = helper.run(sources, TESTBENCH, build, plusargs, args.threads, activity=args.activity,
                                 activity_scope=f"{TESTBENCH}.dut", activity_from=args.activity_from)
    print(f"gate: {sim} ran {stimulus.stop_cycle} cycles in {seconds:.0f} s, exit status {status}")
    if status != 0 or not trace.is_file():
        print(f"gate: the simulation failed, see {build / 'sim.log'}")
        simrun.finish(simrun.Result(failed=["gate.simulation"]))
    lines = sum(1 for _ in open(trace))
    if lines != stimulus.stop_cycle:
        print(f"gate: the trace has {lines} cycles, expected {stimulus.stop_cycle}")
        simrun.finish(simrun.Result(failed=["gate.trace"]))

    # COMPARISON WITH THE MODEL
    board, unknown, unknown_data, unknown_at_start, commit_cycle, frame_ends = replay(trace, programs.RESET_RELEASE)
    result = simrun.Result()
    first_region = min(cycle for beats in stimulus.beats for cycle, _, _ in beats if cycle > programs.SYNC_CYCLE)
    mode = args.power_mode if args.power else "default"
    check(result, f"{mode}_mode", commit_cycle is not None and commit_cycle < first_region,
          f"configuration committed at cycle {commit_cycle}, first region released at cycle {first_region}")
    text = (f"{len(board.results)} regions, {board.frames_checked} frames, {board.words_checked} words, "
            f"{board.latency_checked} latency checks, {board.reads_checked} register reads, "
            f"{len(board.errors)} errors")
    for error in board.errors[:10]:
        print(f"gate: {error}")
    check(result, "latency", board.latency_checked > 0, f"{board.latency_checked} latency checks")
    if args.power:
        check(result, "model", not board.errors and board.words_checked > 0, text)
        if args.power_mode == "median":
            check_median(result, board.results)
        if args.warmup:
            check_warmup(result, board.results, args.warmup)
            check_drained(result, frame_ends, args.warmup, args.activity_from // CLOCK_PS)
    else:
        check(result, "model", not board.errors and board.frames_checked > 0 and not any(board.leftovers()),
              f"{text}, unmatched words {board.leftovers()}")
        print(f"gate: ports unknown at the first falling edge: {', '.join(unknown_at_start) or 'none'}")
        check(result, "control_known", not unknown,
              f"every control output known on all {stimulus.stop_cycle} cycles, reset released at cycle "
              f"{programs.RESET_RELEASE}" if not unknown else
              "unknown: " + ", ".join(f"{name} at cycle {cycle} {phase}" for name, (cycle, phase) in unknown.items()))
        check_median(result, board.results, stimulus.notes["median_regions"])
        check(result, "tdata_known", unknown_data == 0, f"{unknown_data} valid output words with unknown bits")
        even = [result.t0 for result in board.results if result.t0 >= stimulus.notes["even_from"]]
        even = even[:stimulus.notes["even_regions"]]
        spacing = [b - a for a, b in zip(even, even[1:])]
        check(result, "interval", len(even) == stimulus.notes["even_regions"]
              and spacing[1:] == [F.INTERVAL] * (len(spacing) - 1),
              f"T0 spacing of the evenly spread full regions {spacing}")
    simrun.finish(result)


if __name__ == "__main__":
    main()
