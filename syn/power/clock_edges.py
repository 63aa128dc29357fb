#!/usr/bin/env python3
import argparse
import collections
import re
from pathlib import Path

INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\(\s*$")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\)\s*,?\s*$")
NET = re.compile(r"\((\S+) \(T0 \d+\) \(T1 \d+\) \(TX \d+\) \(TC (\d+)\)")
OUTPUTS = {"Y", "QN", "Q", "CON", "SN", "GCLK"}
CLOCK_PORT = "clk"


def read_netlist(path):
    """Flip-flops with their clock nets, and the driver of every net."""
    drivers = {}
    flops = []
    cell = None
    pins = {}
    with open(path) as handle:
        for line in handle:
            if cell is None:
                match = INSTANCE.match(line)
                if match and match.group(1) not in ("module", "wire", "input", "output"):
                    cell = (match.group(1), match.group(2).lstrip("\\"))
                    pins = {}
                continue
            match = PIN.match(line)
            if match:
                pins[match.group(1)] = match.group(2).strip()
            elif line.strip().startswith(");"):
                for pin, net in pins.items():
                    if pin in OUTPUTS:
                        drivers[net] = (cell[0], pins)
                if cell[0].startswith("DFF"):
                    flops.append((cell[1], pins.get("CLK")))
                cell = None
    return flops, drivers


def clock_root(net, drivers):
    # Buffers and inverters of the clock tree are passed, so the root is the
    # clock port or the output of a clock gate.
    for _ in range(64):
        cell = drivers.get(net)
        if cell is None or not cell[0].startswith(("BUF", "INV")):
            return net
        net = cell[1]["A"]
    raise SystemExit(f"clock_edges: no root found for {net}")


def toggles(path):
    counts = {}
    with open(path) as handle:
        for line in handle:
            for match in NET.finditer(line):
                counts.setdefault(match.group(1).replace("\\", ""), int(match.group(2)))
    return counts


def group_name(flop, root):
    if root == CLOCK_PORT:
        unit = flop.split(".")[0] if flop.startswith("u_") else "(top)"
        return f"{unit}, free-running clock"
    return re.sub(r"\[\d+\]", "[]", flop.split("$")[0]).rsplit(".", 1)[0]


def main():
    parser = argparse.ArgumentParser(description="Flip-flop clock edges of a netlist per group, from the SAIF of make power.")
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--activity", type=Path, nargs="+", required=True, help="activity.saif of each occupancy")
    parser.add_argument("--rows", type=int, default=20)
    args = parser.parse_args()

    flops, drivers = read_netlist(args.netlist)
    roots = {}
    groups = collections.defaultdict(lambda: collections.Counter())
    for flop, clock in flops:
        if clock not in roots:
            roots[clock] = clock_root(clock, drivers)
        groups[group_name(flop, roots[clock])][roots[clock]] += 1

    # RISING EDGES IN THE WINDOW
    edges = []
    for path in args.activity:
        counts = toggles(path)
        missing = {root for root in roots.values() if root not in counts}
        if missing:
            raise SystemExit(f"clock_edges: {len(missing)} clock roots have no record in {path}")
        edges.append({name: sum(counts[root] // 2 * number for root, number in members.items())
                      for name, members in groups.items()})

    # With two runs or more, the last column gives the edges of the first run
    # as a share of the last, which is near 100% for a group that does not scale.
    header = f"{'group':60} {'flops':>7}" + "".join(f" {path.parent.name + ' edges':>16}" for path in args.activity)
    share = len(edges) > 1
    print(header + (f" {'first/last':>10}" if share else ""))
    order = sorted(groups, key=lambda name: -edges[0][name])
    for name in order[:args.rows]:
        ratio = f" {100 * edges[0][name] / edges[-1][name]:9.0f}%" if share and edges[-1][name] else ""
        print(f"{name:60} {sum(groups[name].values()):7}" + "".join(f" {run[name]:16,}" for run in edges) + ratio)
    free = sum(number for name in groups for root, number in groups[name].items() if root == CLOCK_PORT)
    print(f"{'all flip-flops':60} {len(flops):7}" + "".join(f" {sum(run.values()):16,}" for run in edges))
    print(f"on the free-running clock: {free} flip-flops, {len(set(roots.values())) - 1} gated clocks")


if __name__ == "__main__":
    main()
