#!/usr/bin/env bash
# Synthesize sd_top for ASAP7 with the stock flow and time it at the slow corner.
# usage: syn/synth.sh OUTDIR [rabin|gear]
set -euo pipefail
out=$(realpath -m "${1:-build/synth}")
build=${2:-rabin}
root=$(realpath "$(dirname "$0")/..")
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
mkdir -p "$out"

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

export TMPDIR=/tmp
make -C "$FLOW_HOME" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" \
  SD_ROOT="$root" SD_FILE_LIST="$flist" SD_BUILD="$build" SD_BUILD_DEFINE="$define" \
  WORK_HOME="$out" NUM_CORES="$(nproc)" synth

netlist=$(find "$out" -name 1_2_yosys.v | head -n 1)
[ -n "$netlist" ] || { echo "synth: no netlist produced"; exit 1; }
SD_NETLIST=$netlist SD_OUT=$out SD_ROOT=$root sta -no_splash -exit "$root/syn/sta.tcl" | tee "$out/sta_$build.txt"
grep -q "^worst slack" "$out/sta_$build.txt" || { echo "synth: timing report incomplete"; exit 1; }
