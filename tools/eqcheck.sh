#!/usr/bin/env bash
set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: tools/eqcheck.sh UNIT PNR_OUTPUT_DIR [PARAMETER=VALUE ...]" >&2
  exit 2
fi
unit=$1
pnr=$(cd "$2" && pwd)
shift 2

for tool in gatesyn eqcheck; do
  if ! command -v "$tool" >/dev/null; then
    echo "eqcheck: $tool is not on PATH" >&2
    exit 1
  fi
done
netlist="$pnr/flow/results/asap7/$unit/base/6_final.v"
if [ ! -f "$netlist" ]; then
  echo "eqcheck: $netlist is missing, so the layout of $unit has not finished" >&2
  exit 1
fi

# The checker refuses inputs in its working folder, so they go one folder below.
work="$pnr/equivalence"
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"

# LIBRARIES, AS IN SYNTHESIS
lib_dir=${ASAP7_LIB_DIR:-${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}/platforms/asap7/lib/NLDM}
libs=(
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/fakeram7_256x32.lib"
  "$lib_dir/fakeregfile_128x64.lib"
)
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
parameter_args=()
for parameter in "$@"; do
  parameter_args+=(-G "$parameter")
done

# REFERENCE FROM THE RTL
gatesyn ref --top "$unit" "${lib_args[@]}" -D AVP_RAM_MACROS "${parameter_args[@]}" \
  --findings "$work/in/ref.findings" -o "$work/in/ref.v" -f "$pnr/synth/units.f" > "$work/ref.log" 2>&1

hints=""
if [ -d "$pnr/synth/stages" ]; then
  cp -r "$pnr/synth/stages" "$work/in/stages"
  hints="hints: ['in/stages']"
fi
golden=("'in/ref.v'")
candidate=("'in/net.v'")
if [ -f "$work/in/ref.v.boxes" ]; then
  golden+=("'in/ref.v.boxes'")
  candidate+=("'in/ref.v.boxes'")
fi
lib_list=$(printf "'%s', " "${libs[@]}")

# The clock gate wrapper is a latch that is open while clk is low and an AND
# with clk, so its gated clock reads clk both ways, and every gated clock
# counts as a clock of its own. The latch timing is checked by the timer, so
# the form is allowed and the pulse rule is off wherever the unit has one.
gates=""
if grep -q 'en_latch' "$work/in/net.v"; then
  gates=$'logic_that_cancels: allow\ncontrol_rule: off'
fi

# Where the RTL leaves a value unknown (a read past the end of an array), the
# netlist may hold any value there, as the findings of the reference tell.
golden_x=free
if grep -q '^x ' "$work/in/ref.findings"; then
  golden_x=dont_care
fi

# JOB
cat > "$work/job.yaml" <<JOB
input_paths:
  - [$(IFS=,; echo "${golden[*]}")]
  - [$(IFS=,; echo "${candidate[*]}")]
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
$hints
$gates
budget_wall_s: ${EQCHECK_WALL_S:-1800}
threads: ${EQCHECK_THREADS:-2}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

status=0
(cd "$work" && eqcheck --config job.yaml) > "$work/run.log" 2>&1 || status=$?
tail -n 5 "$work/run.log"
case $status in
  0) echo "equivalence of $unit: PASS" ;;
  1) echo "equivalence of $unit: FAIL, the routed netlist differs from the RTL" ;;
  2) echo "equivalence of $unit: FAIL, no answer within the budget" ;;
  *) echo "equivalence of $unit: FAIL, the check could not run (status $status)" ;;
esac
exit "$status"
