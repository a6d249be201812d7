#!/bin/bash
# Model-check the index engine protocol with rumur
set -euo pipefail

out=${1:-build/murphi}
here=$(cd "$(dirname "$0")" && pwd)
limit=300

if ! command -v rumur >/dev/null 2>&1; then
  echo "model: FAIL rumur not found (Debian package rumur)"
  exit 1
fi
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
  "pipeline_two|index_pipeline.m|pass|$stages2|$arrivals3"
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
  local name=$1 model=$2 expect=$3
  shift 3
  local edits=() flags=()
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
    flags=(--threads 1)
  fi
  rumur "${flags[@]}" --pack-state off --deadlock-detection stuck -o "$out/$name.c" "$out/$name.m" \
    > "$out/$name.gen.log" 2>&1
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
}

check() {
  local name=$1 expect=$2 rc=0 start end states
  start=$(date +%s)
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1 || rc=$?
  end=$(date +%s)
  states=$(grep -o '[0-9]* states, [0-9]* rules fired' "$out/$name.log" | head -n 1 || true)
  if [ "$rc" -eq 124 ]; then
    echo "model: FAIL $name did not finish within $limit s"
    return 1
  fi
  if [ "$expect" = pass ]; then
    if [ "$rc" -eq 0 ] && grep -q 'No error found' "$out/$name.log"; then
      echo "model: PASS $name ($states, $((end - start)) s)"
      return 0
    fi
    echo "model: FAIL $name, see $out/$name.log"
    grep -m 1 -A 2 'error trace for\|violated' "$out/$name.log" || true
    return 1
  fi
  if [ "$rc" -ne 0 ] && grep -q "$expect" "$out/$name.log"; then
    echo "model: PASS $name finds: $expect ($((end - start)) s)"
    return 0
  fi
  echo "model: FAIL $name should fail with: $expect, see $out/$name.log"
  return 1
}

# build everything in parallel, then check one at a time because every checker uses all cores
pids=()
for run in "${runs[@]}"; do
  IFS='|' read -r -a fields <<< "$run"
  build "${fields[@]}" &
  pids+=($!)
done
failures=0
for pid in "${pids[@]}"; do
  wait "$pid" || failures=$((failures + 1))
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
