#!/usr/bin/env bash
set -euo pipefail

if [ $# -ne 4 ]; then
  echo "usage: tools/synth.sh TOP FILELIST SDC OUTPUT_DIR" >&2
  exit 2
fi
top=$1
filelist=$2
sdc=$3
out=$4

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

# ASAP7 SLOW CORNER, REGULAR VT
lib_dir=${ASAP7_LIB_DIR:-${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}/platforms/asap7/lib/NLDM}
libs=(
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
lib_args=()
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || { echo "synth: $lib is missing" >&2; exit 1; }
  lib_args+=(--lib "$lib")
done

# The RAM wrappers stay black boxes until they map to the PDK's macros,
# because arrays over 4,096 bits are refused as registers. Their pins are
# then timed from the tool's default budget, and their area is not counted.
mkdir -p "$out"
status=0
gatesyn \
  --top "$top" \
  "${lib_args[@]}" \
  --dont-use '*x1p*_ASAP7*' \
  --dont-use '*xp*_ASAP7*' \
  --dont-use 'SDF*' \
  --dont-use 'ICG*' \
  --sdc "$sdc" \
  --reset rst_n \
  --same-polarity \
  --blackbox avp_ram_1rw \
  --blackbox avp_ram_1r1w \
  --threads "$(nproc)" \
  -I rtl/include \
  -f "$filelist" \
  --stat "$out/cells.txt" \
  -o "$out/$top.v" > "$out/synth.log" 2>&1 || status=$?

# SUMMARY
summary=$(grep -E '^Note: \[FLOW-040\]' "$out/synth.log" | tail -n 1 || true)
latest=$(grep -E '^Note: \[FLOW-046\]' "$out/synth.log" | tail -n 1 || true)
{
  echo "top: $top"
  echo "corner: ASAP7 slow, RVT"
  echo "status: $status"
  echo "result: ${summary#*] }"
  echo "latest path: ${latest#*] }"
} > "$out/report.txt"
grep -E '^(ERROR|Warning)' "$out/synth.log" || true
cat "$out/report.txt"
if [ "$status" -ne 0 ] || [ -z "$summary" ]; then
  echo "synth: failed, see $out/synth.log" >&2
  exit 1
fi
