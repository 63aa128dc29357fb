#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNER_LINE = re.compile(r"^corner (\S+) setup (\S+) hold (\S+)$")
CELLS = re.compile(r"(\d+) cells, (\d+) of them registers")


def main():
    parser = argparse.ArgumentParser(description="Summarize one routed unit from the flow's logs and reports.")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--flow", required=True, help="WORK_HOME of the flow run")
    parser.add_argument("--synth", required=True, help="synthesis output folder of the unit")
    parser.add_argument("--parameters", default="default")
    args = parser.parse_args()

    logs = Path(args.flow) / "logs" / "asap7" / args.unit / "base"
    reports = Path(args.flow) / "reports" / "asap7" / args.unit / "base"
    problems = []

    # SYNTHESIS
    synth_cells = synth_registers = "-"
    report = Path(args.synth) / "report.txt"
    match = CELLS.search(report.read_text()) if report.is_file() else None
    if match:
        synth_cells, synth_registers = match.groups()
    else:
        problems.append(f"no cell count in {report}")

    # ROUTING
    route = json.loads((logs / "5_2_route.json").read_text())
    final = json.loads((logs / "6_report.json").read_text())
    nets = route.get("detailedroute__route__net", "-")
    drc = route.get("detailedroute__route__drc_errors", "-")
    special = route.get("detailedroute__route__net__special", 0)
    design_nets = final.get("finish__design__nets")
    if not isinstance(nets, int) or design_nets != nets + special:
        problems.append(f"routed nets {nets} and {special} special nets, but the design has {design_nets}")
    drc_file = reports / "5_route_drc.rpt"
    drc_lines = len(drc_file.read_text().splitlines()) if drc_file.is_file() else None
    if drc != 0 or drc_lines:
        problems.append(f"router DRC: {drc} errors, {drc_lines} report lines")
    if final.get("finish__timing__drv__setup_violation_count") or final.get("finish__timing__drv__hold_violation_count"):
        problems.append("setup or hold violations in the final report")

    # CORNERS
    corners = {}
    log = logs / "corner_slack.log"
    for line in log.read_text().splitlines() if log.is_file() else []:
        match = CORNER_LINE.match(line.strip())
        if match:
            corners[match.group(1)] = (float(match.group(2)), float(match.group(3)))
    if not corners:
        problems.append(f"no corner slack in {log}")
    for corner, (setup, hold) in corners.items():
        if setup < 0 or hold < 0:
            problems.append(f"negative slack at {corner}: setup {setup}, hold {hold}")

    print(f"unit: {args.unit}")
    print(f"parameters: {args.parameters}")
    print(f"synthesis cells: {synth_cells} ({synth_registers} registers)")
    print(f"placed instances: {final.get('finish__design__instance__count__stdcell', '-')} standard cells, "
          f"{final.get('finish__design__instance__count__macros', '-')} macros")
    print(f"core area: {final.get('finish__design__core__area', '-')} um2")
    print(f"routed nets: {nets}")
    print(f"router DRC errors: {drc}")
    for corner, (setup, hold) in corners.items():
        print(f"{corner}: setup slack {setup:.1f} ps, hold slack {hold:.1f} ps")
    for text in problems:
        print(f"FAIL {text}")
    print("PASS" if not problems else "FAIL")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
