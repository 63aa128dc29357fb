#!/usr/bin/env bash
set -uo pipefail

if [ $# -lt 2 ]; then
  echo "usage: tools/pnr_all.sh UNIT_LIST OUTPUT_DIR [UNIT ...]" >&2
  exit 2
fi
list=$1
out=$2
shift 2
wanted=" $* "

mkdir -p "$out"
summary="$out/summary.txt"
: > "$summary"
failures=0
done_units=" "
while read -r unit parameters; do
  case $unit in
    ''|'#'*) continue ;;
  esac
  if [ -n "${wanted// /}" ] && [[ $wanted != *" $unit "* ]]; then
    continue
  fi

  done_units+="$unit "

  # LAYOUT
  # shellcheck disable=SC2086
  if bash tools/pnr.sh "$unit" "$out/$unit" $parameters > "$out/$unit.log" 2>&1; then
    layout=PASS
  else
    layout=FAIL
    failures=$((failures + 1))
  fi

  # EQUIVALENCE OF THE ROUTED NETLIST
  # shellcheck disable=SC2086
  if [ "$layout" = FAIL ]; then
    equivalence="not run"
  elif bash tools/eqcheck.sh "$unit" "$out/$unit" $parameters >> "$out/$unit.log" 2>&1; then
    equivalence=PASS
  else
    equivalence=FAIL
    failures=$((failures + 1))
  fi
  echo "$unit ${parameters:-default}: layout $layout, equivalence $equivalence" | tee -a "$summary"
done < "$list"

# UNITS ASKED FOR BUT NOT IN THE LIST
for unit in $wanted; do
  if [[ $done_units != *" $unit "* ]]; then
    echo "$unit: not in $list, so not laid out" | tee -a "$summary"
    failures=$((failures + 1))
  fi
done
if [ "$done_units" = " " ]; then
  echo "pnr: no unit was laid out" | tee -a "$summary"
  failures=$((failures + 1))
fi

echo "pnr: $failures failures, details in $out"
[ "$failures" -eq 0 ]
