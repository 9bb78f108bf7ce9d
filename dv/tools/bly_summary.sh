#!/usr/bin/env bash
# Usage: bly_summary.sh RESULTS KNOWN_ISSUES NAME...
set -u
results=$1
known=$2
shift 2

passed=0
failed=0
unknown=0
# A check with no result did not run, so it fails.
for name in "$@"; do
  if [ -f "$results/$name.result" ] && [ "$(cut -d' ' -f1 "$results/$name.result")" = pass ]; then
    passed=$((passed + 1))
    continue
  fi
  failed=$((failed + 1))
  if [ ! -f "$results/$name.result" ]; then
    echo "FAIL  $name did not run (a step it needs failed)"
  fi
  reason=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ /, ""); print; exit }' "$known" 2>/dev/null)
  if [ -n "$reason" ]; then
    echo "known issue: $name: $reason"
  else
    unknown=$((unknown + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $unknown -eq 0 ]
