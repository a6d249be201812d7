#!/usr/bin/env bash
# Synthesize sd_top or sd_delta for ASAP7 with the stock flow and time it at the slow corner.
# usage: syn/synth.sh OUTDIR rabin|gear|delta [flat|units]
set -euo pipefail
out=$(realpath -m "${1:?usage: syn/synth.sh OUTDIR rabin|gear|delta [flat|units]}")
build=${2:?build missing}
mode=${3:-flat}
root=$(realpath "$(dirname "$0")/..")
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
case $build in
  rabin|gear) top=sd_top; nickname=sd_top_$build ;;
  delta) top=sd_delta; nickname=sd_delta ;;
  *) echo "synth: unknown build $build"; exit 1 ;;
esac
case $mode in flat|units) ;; *) echo "synth: unknown mode $mode"; exit 1 ;; esac
mkdir -p "$out"

commit=$(git -C "$root" rev-parse --short HEAD)
if [ -n "$(git -C "$root" status --porcelain -- rtl syn)" ]; then
  commit="$commit+modified"
fi

# expand the build's file list into paths and defines
flist=$out/files_$build.txt
expand() {
  while read -r line; do
    case $line in
      -f\ *) expand < "$root/${line#-f }" ;;
      +*|'') ;;
      *) echo "$root/$line" ;;
    esac
  done
}
expand < "$root/rtl/sd_$build.f" > "$flist"
define=SD_BUILD_$(echo "$build" | tr a-z A-Z)

# The units run keeps each unit of the top as its own module and times nothing.
if [ "$mode" = units ]; then
  export SYNTH_CANONICALIZE_TCL=$root/syn/keep_units.tcl
fi

export TMPDIR=/tmp
start=$(date +%s)
make -C "$FLOW_HOME" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" \
  SD_ROOT="$root" SD_FILE_LIST="$flist" SD_BUILD="$build" SD_BUILD_DEFINE="$define" \
  SD_TOP="$top" SD_NICKNAME="$nickname" \
  WORK_HOME="$out" NUM_CORES="$(nproc)" synth
minutes=$(( ($(date +%s) - start + 59) / 60 ))

netlist=$out/results/asap7/$nickname/base/1_2_yosys.v
[ -s "$netlist" ] || { echo "synth: no netlist produced"; exit 1; }
summary=$out/summary_${build}_$mode.txt

if [ "$mode" = units ]; then
  yosys -q -p "read_verilog $netlist; hierarchy -top $top; tee -q -o $out/stat_units.json stat -json" \
    > "$out/stat_units.log" 2>&1 || { echo "synth: stat of the units netlist failed"; exit 1; }
  {
    echo "commit $commit"
    echo "build $build"
    echo "synthesis_minutes $minutes"
    python3 "$root/syn/units.py" "$out/stat_units.json" "$top"
  } > "$summary.tmp" || { echo "synth: unit table incomplete"; exit 1; }
  mv "$summary.tmp" "$summary"
  cat "$summary"
  exit 0
fi

report=$out/sta_$build.txt
SD_NETLIST=$netlist SD_ROOT=$root SD_TOP=$top sta -no_splash -exit "$root/syn/sta.tcl" > "$report" 2>&1 \
  || { echo "synth: sta failed, see $report"; exit 1; }

# every figure must be found, or the run fails
field() {
  local value
  value=$(sed -n "s/^$1 \(max \)\?\(-\?[0-9][0-9.]*\)\$/\2/p" "$report" | tail -n 1)
  [ -n "$value" ] || { echo "synth: no '$1' line in $report" >&2; return 1; }
  echo "$value"
}
slack=$(field "worst slack")
tns=$(field tns)
cells=$(field cells)
flops=$(field flops)
macros=$(field macros)
grep -q "slack (\(MET\|VIOLATED\))" "$report" || { echo "synth: no path in $report"; exit 1; }
{
  echo "commit $commit"
  echo "build $build"
  echo "synthesis_minutes $minutes"
  echo "worst_slack_ps $slack"
  echo "tns_ps $tns"
  echo "cells $cells"
  echo "flops $flops"
  echo "macros $macros"
} > "$summary"
cat "$summary"
if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
  echo "synth: $build misses 575 MHz by $slack ps"
  exit 1
fi
