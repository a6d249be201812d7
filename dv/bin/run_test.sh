#!/usr/bin/env bash
# Run one test, keep its log and record PASS, FAIL or XFAIL.
# usage: run_test.sh NAME TIMEOUT_SECONDS COMMAND [ARGS...]
set -u
name=$1
limit=$2
shift 2
build=${BUILD:-build}
mkdir -p "$build/logs" "$build/results"
log="$build/logs/$name.log"
known=dv/tests/known_failures.txt

start=$(date +%s)
timeout "$limit" "$@" >"$log" 2>&1
rc=$?
secs=$(( $(date +%s) - start ))

# a pass needs a clean exit and the test's own pass line
if [ $rc -eq 0 ] && grep -q "^SD_TEST_RESULT: PASS" "$log" && ! grep -q "^SD_TEST_RESULT: FAIL" "$log"; then
  verdict=PASS
else
  verdict=FAIL
  [ $rc -eq 124 ] && echo "run_test: wall-clock limit of $limit s reached" >>"$log"
fi

if [ -f "$known" ] && grep -q "^$name[[:space:]]" "$known"; then
  [ $verdict = FAIL ] && verdict=XFAIL || verdict=XPASS
fi

echo "$verdict $name ${secs}s" | tee "$build/results/$name"
if [ $verdict = FAIL ]; then
  tail -n 20 "$log"
  exit 1
fi
exit 0
