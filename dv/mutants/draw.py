#!/usr/bin/env python3
import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "table.csv"
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test"]
WRAPPERS = {"avp_clock_gate", "avp_ram_1r1w", "avp_ram_1rw", "avp_reset_sync", "avp_top"}
CONTROL_NAMES = re.compile(r"\b\w*(valid|ready|last|state|cnt|count|ptr|full|empty|busy|en|we|re|sel|flag|err|start|done|bank|phase)\w*\b")
RESET_OPEN = re.compile(r"\bif\s*\(\s*!\s*rst_n\s*\)")


# FAULT OPERATORS
def invert_condition(code):
    match = re.search(r"\bif\s*\((.*)\)", code)
    if match and "rst_n" not in match.group(1):
        return code[: match.start(1)] + f"!({match.group(1)})" + code[match.end(1):]
    return None


def swap_pair(left, right):
    def apply(code):
        for old, new in ((left, right), (right, left)):
            index = code.find(old)
            if index >= 0:
                return code[:index] + new + code[index + len(old):]
        return None
    return apply


def inside_brackets(code, index):
    return code[:index].count("[") > code[:index].count("]")


def off_by_one(code):
    # Width arithmetic such as WIDTH-1 is left alone, because changing it
    # breaks the build instead of the function.
    for match in re.finditer(r"(\w+|\))\s*([+-])\s*(\d*'[dh])?1\b", code):
        left = match.group(1)
        if inside_brackets(code, match.start()) or re.fullmatch(r"[A-Z][A-Z0-9_]*", left):
            continue
        sign = "-" if match.group(2) == "+" else "+"
        return code[: match.start(2)] + sign + code[match.start(2) + 1:]
    return None


def compare_bound(code):
    # A <= at the top level of a statement is an assignment, not a compare
    head, separator, tail = code.partition("<=")
    keyword = re.match(r"\s*(if|else|assign|while)\b", code)
    if not separator or keyword or head.count("(") != head.count(")"):
        head, separator, tail = "", "", code
    match = re.search(r"(?<![<>=!])(<|>)(?![<>=])|(<=|>=)", tail)
    if not match:
        return None
    old = match.group(0)
    new = {"<": "<=", ">": ">=", "<=": "<", ">=": ">"}[old]
    return head + separator + tail[: match.start()] + new + tail[match.end():]


def constant_flip(code):
    for match in re.finditer(r"1'b([01])", code):
        # Zero extension in {{N{1'b0}}, value} is padding, not logic
        if code[match.end():].startswith("}}") and "{{" in code[: match.start()]:
            continue
        bit = "0" if match.group(1) == "1" else "1"
        return code[: match.start()] + f"1'b{bit}" + code[match.end():]
    return None


def drop_reset_value(code):
    match = re.match(r"^(\s*)([\w\[\]:.]+)\s*<=\s*(.+);", code)
    if match:
        return f"{match.group(1)}{match.group(2)} <= {match.group(2)};" + code[match.end():]
    return None


OPERATORS = [
    ("invert_condition", invert_condition),
    ("equal_not_equal", swap_pair("==", "!=")),
    ("off_by_one", off_by_one),
    ("compare_bound", compare_bound),
    ("and_or", swap_pair("&&", "||")),
    ("constant_flip", constant_flip),
]
RESET_OPERATORS = [("drop_reset_value", drop_reset_value)]


def unit_files(pattern):
    files = []
    for path in sorted((REPO_ROOT / "rtl").glob(pattern)):
        first = path.read_text(errors="replace").splitlines()[:1]
        if path.stem in WRAPPERS or (first and "generated" in first[0].lower()):
            continue
        files.append(path)
    return files


def candidates(path):
    """Lines that some operator changes, each with its kind and the mutants it allows."""
    rows = []
    in_reset = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        code = line.split("//")[0].rstrip()
        # Declarations and the bounds of unrolled loops carry no logic to fault
        if not code.strip() or code.lstrip().startswith(("`", "input", "output", "parameter", "localparam", "wire", "reg", "integer", "module", "for", "genvar")):
            continue
        if RESET_OPEN.search(code):
            in_reset = True
            continue
        if in_reset and re.search(r"\belse\b|\bend\s*$|^\s*end\b", code) and "<=" not in code:
            in_reset = False
        operators = RESET_OPERATORS if in_reset else OPERATORS
        mutants = []
        for name, operator in operators:
            new = operator(code)
            if new is not None and new != code:
                mutants.append((name, new + line[len(code):]))
        if not mutants:
            continue
        control = in_reset or bool(re.search(r"\b(if|case|else)\b|\?", code)) or bool(CONTROL_NAMES.search(code.split("<=")[0].split("=")[0]))
        rows.append((number, "control" if control else "data", line, mutants))
    return rows


def test_for(path):
    for script in sorted((REPO_ROOT / "dv" / "tests" / "unit").glob("*/run.py")):
        if path.stem in script.read_text(errors="replace"):
            return f"unit/{script.parent.name}"
    return "top"


def seeded_stream(seed, size=1 << 16):
    handle = tempfile.NamedTemporaryFile(prefix="draw_", delete=False)
    block = hashlib.sha256(seed.encode()).digest()
    written = 0
    while written < size:
        handle.write(block)
        written += len(block)
        block = hashlib.sha256(block).digest()
    handle.close()
    return handle.name


def shuffled(keys, source):
    text = "\n".join(keys) + "\n"
    result = subprocess.run(["shuf", f"--random-source={source}"], input=text, capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults for the mutant table.")
    parser.add_argument("--count", type=int, default=30, help="rows to add, half of them in control logic")
    parser.add_argument("--control", type=int, default=None,
                        help="rows of the count to draw from control lines, half of the count rounded up by default")
    parser.add_argument("--seed", default="avens-puppi-mutants", help="seed of the random stream given to shuf")
    parser.add_argument("--table", default=str(TABLE), help="table to extend")
    parser.add_argument("--files", default="avp_*.v", help="RTL files to draw from, a pattern in rtl/, for the share of one unit")
    args = parser.parse_args()

    table = Path(args.table)
    rows = []
    if table.is_file():
        with open(table, newline="") as handle:
            rows = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in rows}

    # CANDIDATE LINES BY KIND
    pool = {"control": {}, "data": {}}
    for path in unit_files(args.files):
        relative = str(path.relative_to(REPO_ROOT))
        for number, kind, line, mutants in candidates(path):
            if (relative, str(number)) not in taken:
                pool[kind][f"{relative}:{number}"] = (path, number, line, mutants)

    # DRAW WITH SHUF
    # A later draw uses a new seed and adds rows, so the stream is named by the
    # seed and the number of rows already in the table.
    source = seeded_stream(f"{args.seed}:{len(rows)}")
    control = args.count - args.count // 2 if args.control is None else args.control
    if not 0 <= control <= args.count:
        parser.error(f"--control {control} is outside 0 to {args.count}")
    want = {"control": control, "data": args.count - control}
    added = []
    for kind in ("control", "data"):
        keys = shuffled(sorted(pool[kind]), source) if pool[kind] else []
        for key in keys[: want[kind]]:
            path, number, line, mutants = pool[kind][key]
            pick = int(hashlib.sha256(f"{args.seed}:{key}".encode()).hexdigest(), 16) % len(mutants)
            operator, new = mutants[pick]
            added.append({
                "file": str(path.relative_to(REPO_ROOT)),
                "line": str(number),
                "kind": kind,
                "operator": operator,
                "old": line.strip(),
                "new": new.strip(),
                "test": test_for(path),
            })
        if len(keys) < want[kind]:
            print(f"draw: only {len(keys)} {kind} lines to draw from, {want[kind]} wanted")
    Path(source).unlink()

    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for offset, row in enumerate(added):
        row["id"] = str(next_id + offset)
    table.parent.mkdir(parents=True, exist_ok=True)
    with open(table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows + added)
    print(f"draw: {len(added)} rows added to {table}, {len(rows) + len(added)} in all")
    return 0


if __name__ == "__main__":
    sys.exit(main())
