#!/usr/bin/env python3
import argparse
import collections
import gzip
import re
import sys
from pathlib import Path

# The static timer annotates a SAIF record only where it names a pin, so the
# activity of each net of the flat netlist is moved onto the output pin that
# drives it. Load pins then take the activity of their driver.

INSTANCE_START = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*?)\),?\s*$")
PORT_DECLARATION = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")
RECORD = re.compile(r"^\((\S+) (\(T0 \d+\) \(T1 \d+\) \(TX \d+\) \(TC \d+\)(?: \(IG \d+\))?)\)$")
DURATION = re.compile(r"^\(DURATION (\d+)\)$")
TIMESCALE = re.compile(r"^\(TIMESCALE (\d+ ?\w+)\)$")
UNKNOWN_TIME = re.compile(r"\(TX (\d+)\)")
PORTS = "(ports)"


def open_text(path):
    return gzip.open(path, "rt") if str(path).endswith(".gz") else open(path)


def output_pins(libraries):
    """Output pins and buses of every cell in the Liberty files."""
    outputs = {}
    for library in libraries:
        cell = None
        pin = None
        with open_text(library) as handle:
            for line in handle:
                match = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if match:
                    cell = match.group(1)
                    outputs.setdefault(cell, set())
                    continue
                match = re.match(r"\s*(pin|bus)\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if match:
                    pin = match.group(2)
                    continue
                if cell and pin and re.match(r"\s*direction\s*:\s*\"?output\"?\s*;", line):
                    outputs[cell].add(pin)
    return outputs


def net_names(expression):
    """Bit nets of a connection, most significant first."""
    expression = expression.strip()
    if expression.startswith("{"):
        return [part.strip() for part in expression.strip("{} ").split(",")]
    return [expression]


def plain_name(name):
    name = name.strip()
    return name[1:] if name.startswith("\\") else name


def saif_name(name):
    """Netlist name as the timer looks it up in SAIF: brackets escaped, no leading backslash."""
    return plain_name(name).replace("[", "\\[").replace("]", "\\]")


def read_netlist(path, outputs):
    """Ports, driving pins with their nets, and the instances that load each net."""
    ports, drivers = [], []
    loads = collections.defaultdict(list)
    instance = None
    cell = None
    with open(path) as handle:
        for line in handle:
            if instance is None:
                match = PORT_DECLARATION.match(line)
                if match:
                    direction, high, low, name = match.groups()
                    if high is None:
                        ports.append(name)
                    else:
                        step = 1 if int(high) >= int(low) else -1
                        ports += [f"{name}[{bit}]" for bit in range(int(low), int(high) + step, step)]
                    continue
                match = INSTANCE_START.match(line)
                if match and match.group(1) not in ("module", "input", "output", "wire"):
                    cell, instance = match.group(1), match.group(2)
                    if cell not in outputs:
                        raise SystemExit(f"cell {cell} of {instance} is in no Liberty file")
                continue
            if line.strip() == ");":
                instance = None
                continue
            match = CONNECTION.match(line)
            if not match:
                raise SystemExit(f"unread netlist line: {line.strip()[:120]}")
            pin, expression = match.groups()
            nets = net_names(expression)
            if pin not in outputs[cell]:
                for net in nets:
                    loads[plain_name(net)].append(instance)
                continue
            if len(nets) == 1 and not expression.strip().startswith("{"):
                drivers.append((instance, pin, nets[0]))
            else:
                width = len(nets)
                for position, net in enumerate(nets):
                    drivers.append((instance, f"{pin}[{width - 1 - position}]", net))
    return ports, drivers, loads


def read_activity(path):
    records, duration, timescale = {}, None, None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            match = RECORD.match(line)
            if match:
                records[match.group(1).replace("\\", "")] = match.group(2)
                continue
            match = DURATION.match(line)
            if match:
                duration = int(match.group(1))
            match = TIMESCALE.match(line)
            if match:
                timescale = match.group(1)
    return records, duration, timescale


def unit_of(instance):
    name = plain_name(instance)
    return name.split(".", 1)[0] if "." in name else None


def unknown_nets(records, drivers, loads, ports):
    """Nets at X for part of the window, each with the unit it belongs to.

    Only registers and macros keep hierarchical names in the flat netlist. A
    net driven by an unnamed cell is counted to the unit whose named cells its
    fan-out reaches first, by majority, because a unit's input logic is placed
    in the unit that reads it.
    """
    driver_of = {}
    driven_by = collections.defaultdict(list)
    for instance, _, net in drivers:
        driver_of[plain_name(net)] = instance
        driven_by[instance].append(plain_name(net))
    outputs = set(ports)
    units = {}

    def unit_of_net(net):
        if net in units:
            return units[net]
        units[net] = None
        owner = unit_of(driver_of[net]) if net in driver_of else PORTS
        if owner is None:
            reached = collections.Counter()
            for load in loads.get(net, []):
                unit = unit_of(load)
                if unit is None:
                    unit = collections.Counter(filter(None, map(unit_of_net, driven_by[load]))).most_common(1)
                    unit = unit[0][0] if unit else None
                if unit:
                    reached[unit] += 1
            if net in outputs:
                reached[PORTS] += 1
            owner = min(reached, key=lambda name: (-reached[name], name)) if reached else "(no load)"
        units[net] = owner
        return owner

    sys.setrecursionlimit(100000)
    found = {}
    for net, record in records.items():
        if int(UNKNOWN_TIME.search(record).group(1)) > 0:
            found[net] = unit_of_net(net)
    return found


def write_unknown(path, found):
    groups = collections.Counter(found.values())
    with open(path, "w") as handle:
        handle.write(f"nets {len(found)}\n")
        for unit, count in sorted(groups.items(), key=lambda item: (-item[1], item[0])):
            handle.write(f"unit {unit} {count}\n")
        for net in sorted(found):
            handle.write(f"net {net} {found[net]}\n")


def main():
    parser = argparse.ArgumentParser(description="Move net activity of a flat netlist onto its driving pins.")
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--activity", type=Path, required=True, help="SAIF of the simulator, nets of the top")
    parser.add_argument("--liberty", type=Path, nargs="+", required=True)
    parser.add_argument("--top", default="avp_top")
    parser.add_argument("--output", type=Path, required=True)
    parser.add_argument("--unknown", type=Path, help="write the nets at X for part of the window, by unit")
    args = parser.parse_args()

    outputs = output_pins(args.liberty)
    ports, drivers, loads = read_netlist(args.netlist, outputs)
    records, duration, timescale = read_activity(args.activity)
    if duration is None or timescale is None or not records:
        raise SystemExit(f"{args.activity} has no duration, time scale or net records")

    # CONSTANT NETS
    # Nets that the simulator left out are named in the summary and fail the run.
    missing = []
    by_instance = {}
    for instance, pin, net in drivers:
        record = records.get(plain_name(net))
        if record is None:
            missing.append(net)
            continue
        by_instance.setdefault(instance, []).append((saif_name(pin), record))
    port_records = [(saif_name(port), records.get(port)) for port in ports]
    missing += [name for name, record in port_records if record is None]

    # WRITE
    with open(args.output, "w") as handle:
        handle.write('(SAIFILE\n(SAIFVERSION "2.0")\n(DIRECTION "backward")\n(DIVIDER / )\n'
                     f"(TIMESCALE {timescale})\n(DURATION {duration})\n(INSTANCE {args.top}\n(NET\n")
        for name, record in port_records:
            if record is not None:
                handle.write(f"({name} {record})\n")
        handle.write(")\n")
        for instance, pins in by_instance.items():
            handle.write(f"(INSTANCE {saif_name(instance)}\n(NET\n")
            for pin, record in pins:
                handle.write(f"({pin} {record})\n")
            handle.write(")\n)\n")
        handle.write(")\n)\n")

    # NETS AT X
    unknown = ""
    if args.unknown:
        found = unknown_nets(records, drivers, loads, ports)
        write_unknown(args.unknown, found)
        unknown = f", {len(found)} nets at X for part of the window"

    annotated = sum(len(pins) for pins in by_instance.values())
    print(f"saif_pins: {len(records)} net records, duration {duration} x {timescale}, {annotated} driver pins and "
          f"{len(ports) - sum(1 for _, record in port_records if record is None)} ports written, "
          f"{len(missing)} without a record{unknown}")
    for name in missing[:20]:
        print(f"saif_pins: no record for {name}")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
