#!/usr/bin/env bash
# Usage: bly_check.sh RESULTS NAME SECONDS [--expect TEXT] COMMAND ARGS...
set -u
results=$1
name=$2
limit=$3
shift 3
expect=""
if [ "${1:-}" = "--expect" ]; then
  expect=$2
  shift 2
fi

mkdir -p "$results"
log="$results/$name.log"
start=$(date +%s)
timeout --kill-after=10 "$limit" "$@" >"$log" 2>&1
code=$?
seconds=$(( $(date +%s) - start ))

# A time-out, a crash or a run that never printed its verdict is a failure.
status=pass
reason=""
if [ $code -eq 124 ] || [ $code -eq 137 ]; then
  status=fail
  reason="time-out after ${limit} s"
elif [ $code -ne 0 ]; then
  status=fail
  reason="exit code $code"
elif [ -n "$expect" ] && ! grep -qF -- "$expect" "$log"; then
  status=fail
  reason="no '$expect' line in the log"
fi

printf '%s %s %s\n' "$status" "$seconds" "$reason" >"$results/$name.result"
if [ $status = pass ]; then
  printf 'PASS  %-40s %5d s\n' "$name" "$seconds"
else
  printf 'FAIL  %-40s %5d s  %s (log %s)\n' "$name" "$seconds" "$reason" "$log"
  tail -n 15 "$log" | sed 's/^/      | /'
fi
[ $status = pass ]
