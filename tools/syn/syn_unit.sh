#!/usr/bin/env bash
set -euo pipefail

if [ "$#" -lt 4 ]; then
  echo "usage: $0 TOP SDC OUT_DIR RTL_FILE..." >&2
  exit 2
fi

top="$1"
sdc="$2"
out="$3"
shift 3

: "${FLOW_HOME:?FLOW_HOME is not set}"
lib_dir="$FLOW_HOME/platforms/asap7/lib/NLDM"
vt="${ASAP7_VT:-RVT}"

# Slow corner, one threshold voltage, standard cells only
libs=()
for group in AO_${vt}_SS_nldm_211120.lib.gz INVBUF_${vt}_SS_nldm_220122.lib.gz \
  OA_${vt}_SS_nldm_211120.lib.gz SEQ_${vt}_SS_nldm_220123.lib SIMPLE_${vt}_SS_nldm_211120.lib.gz; do
  lib="$lib_dir/asap7sc7p5t_$group"
  if [ ! -f "$lib" ]; then
    echo "missing library $lib" >&2
    exit 1
  fi
  libs+=(--lib "$lib")
done

mkdir -p "$out"
threads="$(nproc)"

# The platform keeps the x1p, xp, scan and clock gate cells out of synthesis
gatesyn --top "$top" "${libs[@]}" --threads "$threads" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc "$sdc" --same-polarity --effort "${SYN_EFFORT:-high}" \
  --stat "$out/$top.stat" -o "$out/$top.v" \
  +incdir+rtl/include "$@" 2>&1 | tee "$out/$top.log"
exit "${PIPESTATUS[0]}"
