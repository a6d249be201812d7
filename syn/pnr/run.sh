#!/usr/bin/env bash
# Lay out the units of Stord-CDC and its delta engine with the stock flow and check the results.
# usage: syn/pnr/run.sh [-s|-l|-r] OUTDIR [RUN...]
#   -s stops after synthesis, -l only writes each run's file list, -r writes
#   the sign-off report of a finished run again with the current signoff.tcl
set -euo pipefail
stop=finish
case ${1:-} in
  -s) stop=synth; shift ;;
  -l) stop=list; shift ;;
  -r) stop=resign; shift ;;
esac
out=$(realpath -m "${1:?usage: run.sh [-s|-l|-r] OUTDIR [RUN...]}")
shift
root=$(realpath "$(dirname "$0")/../..")
[ "$stop" = list ] || : "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"

# Sizes are localparams of sd_params.vh, so a reduced run gets its own copy of
# that file with the listed values changed, ahead of rtl/include. A run that
# lists a module under stand-in reads syn/pnr/stand_in/<module>.v in place of
# the module's RTL file. Density is the global placement density, hold the hold
# repair margin in ps and move the farthest any legalization may move a cell,
# in um (move_limit.tcl), and halo the space kept clear around each RAM macro,
# in um (2 by default). The builder's gathers and rotates left 9,801 routing
# violations after the first pass at 40% and 0.5, so it is spread thinner. In
# delta_store the macro placer boxes one target window macro into a corner, and
# its 112 tie cells found no legal site within the default 27 um. Its RAMs have
# every pin on one edge, and with 2 um halos the placer turned pin edges to
# face each other across 4 um, too narrow for the clock buffers of the macros,
# whose clocks then arrived 260 ps after their data flops' and failed hold by
# 338 ps after CTS. At 10 um the macro placer finds no tiling of the die.
# run               top module          build  util  density hold  move  halo  sizes  stand-in
runs="
loop_rabin          sd_loop             rabin  40    -       25    -     -     -  -
loop_gear           sd_loop             gear   40    -       25    -     -     -  -
front               sd_pnr_front        rabin  40    -       25    -     -     -  -
regs                sd_regs             gear   40    -       -     -     -     -  -
sha_bank            sd_sha_bank         rabin  40    -       -     -     -     SD_NUM_ENGINES=1,SD_ENGINE_W=1,SD_NUM_SLOTS=2,SD_SLOT_W=1  -
index_match_harness sd_pnr_index_match  rabin  40    -       -     -     -     -  -
index_rd_harness    sd_pnr_index_rd     rabin  40    -       25    -     -     -  -
index_wr_harness    sd_pnr_index_wr     rabin  40    -       -     -     -     -  -
index_post_harness  sd_pnr_index_post   rabin  40    -       -     -     -     -  -
index_free          sd_index_free       rabin  40    -       -     -     -     -  -
index_probe         sd_index_probe      rabin  40    -       -     -     -     -  -
index_wb            sd_index_wb         rabin  40    -       -     -     -     -  -
record              sd_record           rabin  40    -       25    -     -     SD_NUM_TAGS=8  -
builder             sd_block_builder    rabin  25    0.35    -     -     -     -  -
staging             sd_staging          rabin  40    -       -     100   -     SD_NUM_TAGS=8,SD_NUM_SLOTS=2,SD_SLOT_W=1  sd_block_builder
delta_ingress       sd_delta_ingress    delta  40    -       -     -     -     -  -
delta_anchor        sd_delta_anchor     delta  40    -       -     -     -     -  -
delta_sketch        sd_delta_sketch     delta  40    -       -     -     -     -  -
delta_table         sd_delta_table      delta  40    -       -     -     -     -  -
delta_store         sd_delta_store      delta  40    -       25    100   5     -  -
delta_match         sd_delta_match      delta  40    -       -     -     -     -  -
delta_emit          sd_delta_emit       delta  40    -       -     -     -     -  -
delta_result        sd_delta_result     delta  40    -       25    -     -     -  -
delta_regs          sd_delta_regs       delta  40    -       25    -     -     -  -
"

names=${*:-$(echo "$runs" | awk 'NF { print $1 }')}
commit=$(git -C "$root" rev-parse --short HEAD)

# A run names one commit, so its sources must be committed.
if [ "$stop" != list ] && [ "$stop" != resign ] && [ -n "$(git -C "$root" status --porcelain -- rtl syn/pnr)" ]; then
  echo "pnr: uncommitted changes under rtl or syn/pnr"
  exit 1
fi

# expand a build's file list into paths
expand() {
  while read -r line; do
    case $line in
      -f\ *) expand < "$root/${line#-f }" ;;
      +*|'') ;;
      *) echo "$root/$line" ;;
    esac
  done
}

export TMPDIR=/tmp
dirs=()
failed=0
for name in $names; do
  read -r _ unit build util density hold move halo sizes stand_ins < <(echo "$runs" | awk -v n="$name" '$1 == n')
  [ -n "${unit:-}" ] || { echo "pnr: unknown run $name"; exit 1; }
  dir=$out/$name
  define=SD_BUILD_$(echo "$build" | tr a-z A-Z)

  # A finished run keeps its files and commit. Only 6_signoff.rpt is written
  # again, from the routed design and its extracted parasitics.
  if [ "$stop" = resign ]; then
    [ -s "$dir/results/asap7/$name/base/6_final.spef" ] \
      || { echo "pnr: $name: no finished run in $dir"; exit 1; }
    echo "pnr: $name: sign-off report again with $(git -C "$root" rev-parse --short HEAD)"
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" \
      SD_ROOT="$root" SD_FILE_LIST="$dir/files.txt" SD_UNIT="$unit" SD_RUN="$name" \
      SD_BUILD_DEFINE="$define" SD_UTIL="$util" SD_DENSITY="${density#-}" SD_HOLD_MARGIN="${hold#-}" SD_MAX_MOVE="${move#-}" SD_HALO="${halo#-}" \
      SD_PARAMS_DIR="$dir/include" WORK_HOME="$dir" NUM_CORES="${NUM_CORES:-4}" \
      RUN_SCRIPT="$root/syn/pnr/signoff_final.tcl" LOG_DIR="$dir/signoff_again" RUN_LOG_NAME_STEM=openroad run \
      > "$dir/signoff_again.log" 2>&1 \
      || { echo "pnr: $name: sign-off failed, see $dir/signoff_again.log"; failed=1; }
    dirs+=("$dir")
    continue
  fi

  mkdir -p "$dir"
  expand < "$root/rtl/sd_$build.f" > "$dir/files.txt"
  [ "$build" = delta ] || ls "$root"/syn/pnr/*.v >> "$dir/files.txt"
  for module in ${stand_ins//,/ }; do
    [ "$module" = - ] && continue
    grep -q "/$module\.v$" "$dir/files.txt" \
      || { echo "pnr: $name: no RTL file for $module"; exit 1; }
    sed -i "\|/$module\.v$|d" "$dir/files.txt"
    echo "$root/syn/pnr/stand_in/$module.v" >> "$dir/files.txt"
  done
  [ "$stop" = list ] && continue
  # check.py takes reports older than commit.txt as left from an earlier run,
  # so a run resumed at the same commit keeps the file of its first start
  [ "$(cat "$dir/commit.txt" 2>/dev/null)" = "$commit" ] || echo "$commit" > "$dir/commit.txt"
  mkdir -p "$dir/include"
  cp "$root/rtl/include/sd_params.vh" "$dir/include/"
  for size in ${sizes//,/ }; do
    [ "$size" = - ] && continue
    grep -q "localparam integer ${size%=*} = " "$dir/include/sd_params.vh" \
      || { echo "pnr: $name: no localparam ${size%=*}"; exit 1; }
    sed -i "s/localparam integer ${size%=*} = .*;/localparam integer ${size%=*} = ${size#*=};/" \
      "$dir/include/sd_params.vh"
  done
  echo "pnr: $name ($unit, $build build, sizes $sizes, stand-in $stand_ins, commit $commit)"
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    SD_ROOT="$root" SD_FILE_LIST="$dir/files.txt" SD_UNIT="$unit" SD_RUN="$name" \
    SD_BUILD_DEFINE="$define" SD_UTIL="$util" SD_DENSITY="${density#-}" SD_HOLD_MARGIN="${hold#-}" SD_MAX_MOVE="${move#-}" SD_HALO="${halo#-}" SD_PARAMS_DIR="$dir/include" WORK_HOME="$dir" \
    NUM_CORES="${NUM_CORES:-4}" "$stop" > "$dir/flow.log" 2>&1 \
    || { echo "pnr: $name: flow failed, see $dir/flow.log"; failed=1; }
  dirs+=("$dir")
done

# A flow that failed after its reports, or a sign-off that failed before
# rewriting its own, can leave a run that check.py passes, so it fails here.
[ "$stop" = finish ] || [ "$stop" = resign ] || exit $failed
python3 "$root/syn/pnr/check.py" "${dirs[@]}" || failed=1
exit $failed
