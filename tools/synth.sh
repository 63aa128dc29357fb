#!/usr/bin/env bash
set -euo pipefail

if [ $# -lt 4 ]; then
  echo "usage: tools/synth.sh TOP FILELIST SDC OUTPUT_DIR [PARAMETER=VALUE ...]" >&2
  exit 2
fi
top=$1
filelist=$2
sdc=$3
out=$4
shift 4

if ! command -v gatesyn >/dev/null; then
  echo "synth: gatesyn is not on PATH" >&2
  exit 1
fi
for file in "$filelist" "$sdc"; do
  if [ ! -f "$file" ]; then
    echo "synth: $file is missing" >&2
    exit 1
  fi
done

source tools/synth_libs.sh

mkdir -p "$out"
status=0
SYNTH_LIBS="${libs[*]}" SYNTH_THREADS=${SYNTH_THREADS:-4} \
  gatesyn tools/synth.tcl "$top" "$filelist" "$sdc" "$out" "$@" > "$out/synth.log" 2>&1 || status=$?

# PORT TO PORT PATHS
# gatesyn writes one Endpoint line per path, or "no path is found".
port_paths=unknown
if [ -f "$out/paths_port_to_port.txt" ]; then
  if grep -q '^no path is found' "$out/paths_port_to_port.txt"; then
    port_paths=0
  elif grep -q '^Endpoint ' "$out/paths_port_to_port.txt"; then
    port_paths=$(grep -c '^Endpoint ' "$out/paths_port_to_port.txt")
  fi
fi

# SUMMARY
summary=$(grep -E '^Note: \[FLOW-040\]' "$out/synth.log" | tail -n 1 || true)
latest=$(grep -E '^Note: \[FLOW-046\]' "$out/synth.log" | tail -n 1 || true)
{
  echo "top: $top"
  echo "parameters: ${*:-default}"
  echo "corner: ASAP7 slow, RVT"
  echo "seed: ${SYNTH_SEED:-0}"
  # FLOW-042: a clock out of reach, which makes the slack no timing figure
  if grep -q 'FLOW-042' "$out/synth.log"; then
    echo "clock out of reach (FLOW-042): yes"
  else
    echo "clock out of reach (FLOW-042): no"
  fi
  echo "status: $status"
  echo "result: ${summary#*] }"
  echo "latest path: ${latest#*] }"
  if [ -f "$out/worst_slack.txt" ]; then
    echo "worst slack, ideal clock: $(tr -s ' \n' ' ' < "$out/worst_slack.txt")"
  fi
  echo "input to output paths: $port_paths"
} > "$out/report.txt"
# WORST ENDPOINTS, AND THE WORST OF EACH UNIT
if [ -f "$out/paths_end.txt" ]; then
  awk -F'[ ,]+' '/^Endpoint / {
      unit = ($2 ~ /^u_/) ? substr($2, 1, index($2, ".") - 1) : "(port)"
      line = sprintf("%9s  %-16s %s from %s", $4, unit, $2, $NF)
      if (count < 10) { print line > worst; count++ }
      if (!(unit in seen)) { seen[unit] = 1; print line > per_unit }
    }' worst="$out/paths_worst10.txt" per_unit="$out/paths_per_unit.txt" "$out/paths_end.txt"
fi

grep -E '^(ERROR|Warning)' "$out/synth.log" | grep -v 'SV-276\|SV-248' || true
cat "$out/report.txt"
if [ -f "$out/paths_worst10.txt" ]; then
  echo "worst endpoints, ideal clock (slack ps, unit, endpoint, start):"
  cat "$out/paths_worst10.txt"
  echo "worst endpoint of each unit:"
  cat "$out/paths_per_unit.txt"
fi
if [ "$status" -ne 0 ] || [ -z "$summary" ]; then
  echo "synth: failed, see $out/synth.log" >&2
  exit 1
fi
# The full design registers every port, so make synth asks for no such path.
if [ "${SYNTH_NO_PORT_PATHS:-0}" = 1 ] && [ "$port_paths" != 0 ]; then
  echo "synth: input to output paths: $port_paths, see $out/paths_port_to_port.txt" >&2
  exit 1
fi
