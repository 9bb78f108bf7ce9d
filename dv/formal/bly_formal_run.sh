#!/usr/bin/env bash
# Usage: bly_formal_run.sh OUT SECONDS proof NAME.sby
#        bly_formal_run.sh OUT SECONDS sim NAME BINARY ARGS...
set -u
out=$1
limit=$2
kind=$3
shift 3
mkdir -p "$out"

# PROOF
if [ "$kind" = proof ]; then
  sby_file=$1
  name=$(basename "$sby_file" .sby)
  mode=$(awk '$1 == "mode" { print $2 }' "$sby_file")
  depth=$(awk '$1 == "depth" { print $2 }' "$sby_file")
  engine=$(awk '/^\[engines\]/ { getline; print $1, $2 }' "$sby_file")
  if [ "$mode" = bmc ]; then
    scope="bounded, depth ${depth:-20}"
  elif [ "$engine" = "abc pdr" ]; then
    scope="unbounded (pdr)"
  else
    scope="unbounded (k-induction, k ${depth:-20})"
  fi
  start=$(date +%s)
  (cd "$(dirname "$sby_file")" && TMPDIR=/tmp timeout --kill-after=10 "$limit" \
    sby -f -d "$out/$name" "$(basename "$sby_file")") >"$out/$name.log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))
  verdict=$(cat "$out/$name/status" 2>/dev/null | awk '{ print $1 }')
  # Anything but a clean PASS, a time-out included, is a failure.
  if [ $code -eq 0 ] && [ "$verdict" = PASS ]; then
    printf 'PASS  %-32s %-34s %4d s\n' "$name" "$scope" "$seconds"
    exit 0
  fi
  [ $code -eq 124 ] && verdict="TIMEOUT after $limit s"
  printf 'FAIL  %-32s %-34s %4d s  %s (log %s)\n' "$name" "$scope" "$seconds" \
    "${verdict:-ERROR}" "$out/$name.log"
  grep -E "failed assertion|Assert failed|ERROR" "$out/$name.log" | head -n 5 | sed 's/^/      | /'
  exit 1
fi

# SIMULATION
name=$1
shift
start=$(date +%s)
timeout --kill-after=10 "$limit" "$@" >"$out/$name.log" 2>&1
code=$?
seconds=$(( $(date +%s) - start ))
summary=$(grep -m1 "BLY_FORMAL_SIM cycles" "$out/$name.log" | awk '{ print $3, "cycles" }')
if [ $code -eq 0 ] && grep -q "BLY_FORMAL_SIM PASS" "$out/$name.log"; then
  printf 'PASS  %-32s %-34s %4d s\n' "$name" "simulation, ${summary:-?}" "$seconds"
  exit 0
fi
printf 'FAIL  %-32s %-34s %4d s  exit code %d (log %s)\n' "$name" "simulation, ${summary:-?}" \
  "$seconds" "$code" "$out/$name.log"
grep -E "%Error|FAIL" "$out/$name.log" | head -n 5 | sed 's/^/      | /'
exit 1
