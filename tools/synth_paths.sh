#!/usr/bin/env bash
set -euo pipefail

if [ $# -ne 4 ]; then
  echo "usage: tools/synth_paths.sh TOP SDC SYNTH_DIR COUNT" >&2
  exit 2
fi
top=$1
sdc=$2
dir=$3
count=$4

if ! command -v gatesyn >/dev/null; then
  echo "synth-paths: gatesyn is not on PATH" >&2
  exit 1
fi
for file in "$sdc" "$dir/$top.v" "$dir/paths_end.txt"; do
  if [ ! -f "$file" ]; then
    echo "synth-paths: $file is missing, run make synth first" >&2
    exit 1
  fi
done

source tools/synth_libs.sh

# WORST REGISTER ENDPOINTS
# One bit of each register, in the order of the synthesis report. Latch
# enables are left out, because a latch that borrows time reports 0.0.
awk -F'[ ,]+' -v count="$count" '
  /^Endpoint / && $2 !~ /\$_DLATCH/ {
    register = $2
    sub(/(\[[0-9]+\])?\$.*$/, "", register)
    if (!(register in seen) && taken < count) {
      seen[register] = 1
      taken++
      print $2 > ends
      print $4 > slacks
    }
  }' ends="$dir/paths_register_ends.txt" slacks="$dir/paths_register_slacks.txt" "$dir/paths_end.txt"
if [ ! -s "$dir/paths_register_ends.txt" ]; then
  echo "synth-paths: no register endpoint in $dir/paths_end.txt" >&2
  exit 1
fi

status=0
SYNTH_LIBS="${libs[*]}" gatesyn tools/synth_paths.tcl "$top" "$dir/$top.v" "$sdc" "$dir/paths_register_ends.txt" \
  > "$dir/paths_registers.txt" 2>&1 || status=$?
if [ "$status" -ne 0 ] || grep -q '^ERROR' "$dir/paths_registers.txt"; then
  echo "synth-paths: failed, see $dir/paths_registers.txt" >&2
  exit 1
fi

# DEPTH OF EACH PATH
# Cells between the launching register and the endpoint. The slack of the
# netlist read back can differ from the synthesis report, whose wires are
# estimated before the netlist is written.
awk '
  FNR == NR { synth[FNR] = $1; next }
  /^Endpoint / { end = $2; sub(/,$/, "", end); cells = -1; start = "" }
  /^Startpoint / { start = $2; sub(/,$/, "", start) }
  / -> / { cells++ }
  /slack \((met|violated)\)/ {
    found++
    printf "%9s %10s %5d  %s from %s\n", synth[found], $1, cells, end, start
  }
  END { exit (found == length(synth)) ? 0 : 1 }
' "$dir/paths_register_slacks.txt" "$dir/paths_registers.txt" > "$dir/paths_register_depth.txt" || {
  echo "synth-paths: a path report is missing, see $dir/paths_registers.txt" >&2
  exit 1
}
echo "worst register endpoints (slack ps in synthesis, read back, cells, endpoint, start):"
cat "$dir/paths_register_depth.txt"
