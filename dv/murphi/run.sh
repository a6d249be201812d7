#!/bin/bash
# Model-check the index engine protocol with rumur
set -euo pipefail

out=${1:-build/murphi}
jobs=${2:-2}
here=$(cd "$(dirname "$0")" && pwd)

# Five minutes of CPU time per thread is the limit for a model. The wall-clock
# time-out is three times that, so a loaded machine does not fail a model that
# fits, while a hung verifier still fails.
limit=300
wall_limit=$((3 * limit))
threads=2
memory_mib=4096

# rumur is the Debian package rumur
for tool in rumur cc timeout prlimit; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: FAIL $tool not found"
    exit 1
  fi
done
mkdir -p "$out"

stages2='s/^  COMPARE_STAGES: 1;/  COMPARE_STAGES: 2;/'
wb2='s/^  WB_ENTRIES: 1;/  WB_ENTRIES: 2;/'
arrivals3='s/^  ARRIVALS: 4;/  ARRIVALS: 3;/'
# four arrivals cannot fill a chain of two buckets of two entries
no_chain_cover='/^cover "a chain error is reported"/,/;$/d'
# two write-back entries are never all busy with two home buckets
no_handoff_cover='/^cover "a probe waits for a write-back entry"/,/;$/d'
off() {
  echo "s/^  $1: true;/  $1: false;/"
}

# One run per line: name, model, expected outcome ("pass" or the property that must fail), edits.
# Each bypass is also removed alone and must give its counterexample, so none of them is dead.
runs=(
  "message|index_message.m|pass"
  "message_cap2|index_message.m|pass|s/^  BUCKET_ENTRIES: 1;/  BUCKET_ENTRIES: 2;/|s/^  DIGESTS: 4;/  DIGESTS: 5;/|s/^  ARRIVALS: 5;/  ARRIVALS: 4;/|$no_chain_cover"
  "pipeline|index_pipeline.m|pass"
  "pipeline_two|index_pipeline.m|pass|$stages2"
  "pipeline_wb2|index_pipeline.m|pass|$wb2|$arrivals3|$no_handoff_cover"
  "pipeline_two_wb2|index_pipeline.m|pass|$stages2|$wb2|$arrivals3|$no_handoff_cover"
  "no_retire_mask|index_pipeline.m|hand-off chains are complete and acyclic|$(off RETIRE_MASK)"
  "no_handoff_redirect|index_pipeline.m|every tag in flight is in exactly one place|$(off HANDOFF_REDIRECT)"
  "two_no_retire_mask|index_pipeline.m|hand-off chains are complete and acyclic|$stages2|$(off STAGE2_RETIRE_MASK)"
  "two_no_handoff_forward|index_pipeline.m|every tag in flight is in exactly one place|$stages2|$(off STAGE2_HANDOFF_FORWARD)"
  "two_no_alloc_forward|index_pipeline.m|a digest is primary of at most one live entry|$stages2|$(off STAGE2_ALLOC_FORWARD)"
)

# Counterexample runs use one thread, so the search order and the first error are repeatable.
build() {
  local name=$1 model=$2 expect=$3 count=$threads
  shift 3
  local edits=()
  for expr in "$@"; do
    if sed -e "$expr" "$here/$model" | cmp -s - "$here/$model"; then
      echo "model: FAIL edit '$expr' does not apply to $model"
      return 1
    fi
    edits+=(-e "$expr")
  done
  if [ ${#edits[@]} -gt 0 ]; then
    sed "${edits[@]}" "$here/$model" > "$out/$name.m"
  else
    cp "$here/$model" "$out/$name.m"
  fi
  if [ "$expect" != pass ]; then
    count=1
  fi
  rm -f "$out/$name"
  if ! rumur --threads "$count" --pack-state off --deadlock-detection stuck \
    -o "$out/$name.c" "$out/$name.m" > "$out/$name.gen.log" 2>&1; then
    echo "model: FAIL rumur did not generate $name, see $out/$name.gen.log"
    return 1
  fi
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1; then
    echo "model: FAIL $name did not compile, see $out/$name.cc.log"
    return 1
  fi
}

check() {
  local name=$1 expect=$2 rc=0 count bound states wall user system per_thread first figures
  local TIMEFORMAT='%R %U %S'

  # a bounded search is never complete, so it fails
  count=$(sed -n 's/^enum { THREADS = \([0-9]*\)ul };$/\1/p' "$out/$name.c")
  bound=$(sed -n 's/^#define BOUND \([0-9]*\)$/\1/p' "$out/$name.c")
  if [ -z "$count" ] || [ "$bound" != 0 ]; then
    echo "model: FAIL $name has no thread count or a search bound in $out/$name.c"
    return 1
  fi

  { time prlimit --as=$((memory_mib * 1024 * 1024)) timeout "$wall_limit" "$out/$name" \
    > "$out/$name.log" 2>&1; } 2> "$out/$name.time" || rc=$?
  # bash puts a line of its own ahead of the figures when a signal ends the run
  read -r wall user system < <(tail -n 1 "$out/$name.time") || true
  states=$(sed -n 's/^\t\([0-9]*\) states, [0-9]* rules fired in [0-9]*s\.$/\1/p' "$out/$name.log")
  if ! [[ "${wall:-} ${user:-} ${system:-}" =~ ^[0-9.]+\ [0-9.]+\ [0-9.]+$ ]]; then
    echo "model: FAIL $name has no time figures in $out/$name.time"
    return 1
  fi
  per_thread=$(awk -v u="$user" -v s="$system" -v n="$count" 'BEGIN { printf "%.0f", (u + s) / n }')
  figures="$states states, $count threads, wall $wall s, user $user s, CPU per thread $per_thread s"
  if [ "$rc" -eq 124 ]; then
    echo "model: FAIL $name did not finish within $wall_limit s of wall time"
    return 1
  fi
  if grep -q 'out of memory' "$out/$name.log"; then
    echo "model: FAIL $name ran out of its $memory_mib MiB"
    return 1
  fi
  if ! grep -q '^Status:$' "$out/$name.log" || [ -z "$states" ]; then
    echo "model: FAIL $name stopped (exit $rc) before its summary, see $out/$name.log"
    return 1
  fi
  if [ "$expect" = pass ]; then
    if [ "$rc" -ne 0 ] || ! grep -q '^	No error found\.$' "$out/$name.log"; then
      echo "model: FAIL $name, see $out/$name.log"
      grep -m 1 -A 2 'error trace for\|violated\| not hit' "$out/$name.log" || true
      return 1
    fi
    if [ "$per_thread" -gt "$limit" ]; then
      echo "model: FAIL $name took more than $limit s of CPU time per thread ($figures)"
      return 1
    fi
    echo "model: PASS $name ($figures)"
    return 0
  fi

  # the first error reported must be the expected property
  first=$(sed -n '/^The following is the error trace for the error:$/{n;n;p;q}' "$out/$name.log")
  if [ "$rc" -eq 1 ] && grep -q '^	1 error(s) found\.$' "$out/$name.log" &&
    [ "$first" = "	invariant \"$expect\" failed" ]; then
    echo "model: PASS $name finds: $expect ($figures)"
    return 0
  fi
  echo "model: FAIL $name should fail with: $expect, see $out/$name.log"
  return 1
}

# build in parallel, then check one at a time
failures=0
running=0
for run in "${runs[@]}"; do
  IFS='|' read -r -a fields <<< "$run"
  if [ "$running" -ge "$jobs" ]; then
    wait -n || failures=$((failures + 1))
    running=$((running - 1))
  fi
  build "${fields[@]}" &
  running=$((running + 1))
done
while [ "$running" -gt 0 ]; do
  wait -n || failures=$((failures + 1))
  running=$((running - 1))
done
if [ "$failures" -ne 0 ]; then
  echo "model: FAIL $failures model(s) did not build"
  exit 1
fi

for run in "${runs[@]}"; do
  IFS='|' read -r -a fields <<< "$run"
  check "${fields[0]}" "${fields[2]}" || failures=$((failures + 1))
done
if [ "$failures" -ne 0 ]; then
  echo "model: $failures run(s) failed"
  exit 1
fi
echo "model: all runs passed"
