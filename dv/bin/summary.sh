#!/usr/bin/env bash
# Count the recorded results and print the closing line.
build=${BUILD:-build}
pass=0; fail=0; xfail=0
for f in "$build"/results/*; do
  [ -f "$f" ] || continue
  case $(cut -d' ' -f1 "$f") in
    PASS|XPASS) pass=$((pass + 1)) ;;
    XFAIL) xfail=$((xfail + 1)) ;;
    *) fail=$((fail + 1)); cat "$f" ;;
  esac
done
[ $xfail -gt 0 ] && echo "known failures (dv/tests/known_failures.txt): $xfail"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ] && [ $pass -gt 0 ]
