#!/usr/bin/env bash
# Usage: dv/mutants/run.sh [ID or UNIT ...]
set -uo pipefail
table=$(realpath "${MUTANT_TABLE:-$(dirname "$0")/mutants.tsv}")
cd "$(dirname "$0")/../.."
root=$PWD
waivers=$root/dv/mutants/waivers.tsv
build=${BUILD:-build}
[[ $build = /* ]] || build=$root/$build
work=$build/mutants
results=${MUTANT_RESULTS:-$build/results}
limit=${MUTANT_TIMEOUT:-1800}
top_limit=${MUTANT_TOP_TIMEOUT:-2700}
parallel=${MUTANT_PARALLEL:-1}
jobs=${JOBS:-2}
top_jobs=${MUTANT_TOP_JOBS:-$jobs}

# A top-level row builds the whole testbench again for its mutant, so it has its own limit and
# compiles with the job count of make test, which sets how Verilator groups its C++ files.
is_top() { [[ $1 = run-top-* ]]; }
limit_of() { if is_top "$1"; then echo "$top_limit"; else echo "$limit"; fi; }
jobs_of() { if is_top "$1"; then echo "$top_jobs"; else echo "$jobs"; fi; }

# TREE
# Tracked files and new files not yet added, so that a mutant sees the tree that make sees.
tree_files() {
  local skip=()
  [[ $build = "$root"/* ]] && skip=(":(exclude)${build#"$root"/}")
  git ls-files -z -co --exclude-standard -- . "${skip[@]}" |
    while IFS= read -r -d '' path; do
      [ -e "$path" ] && [[ $root/$path != "$build"/* ]] && printf '%s\0' "$path"
    done
}

copy_tree() {
  mkdir -p "$1"
  tree_files | tar --null -T - -cf - | tar -xf - -C "$1"
}

code_at() {
  perl -ne "if (\$. == $2) { s{\\s*//.*\$}{}; s/^\\s+//; print; exit }" "$1"
}

# RUNS
# timeout gives every run its own process group, and stop() ends those groups when the mutants
# check is itself stopped, because they would outlive it otherwise.
bounded() {
  local dir=$1 cwd=$2 seconds=$3 log=$4 code
  shift 4
  (cd "$cwd" && exec timeout --kill-after=10 "$seconds" "$@") >"$log" 2>&1 &
  echo $! >"$dir/pid"
  wait $!
  code=$?
  rm -f "$dir/pid"
  return $code
}

# A stopped check still reports, and its unfinished rows count as failed to evaluate.
stop() {
  local file
  trap - TERM INT
  for file in "$work"/*/pid; do
    [ -f "$file" ] && kill -TERM -- "-$(cat "$file")" 2>/dev/null
  done
  [ ${#rows[@]} -gt 0 ] && report >"$work/report.txt" && cat "$work/report.txt"
  exit 143
}
rows=()
trap stop TERM INT

# The first line of the logs that matches, with the commands that make echoes left out. grep -m1
# ends the pipe early, so its status is not used.
evidence() {
  local dir=$1 pattern=$2
  { cat "$dir/run.log"; find "$dir/build" -name '*.log' -exec cat {} + 2>/dev/null; } |
    grep -vE '^(%Warning|[[:space:]]|verilator|c\+\+|ccache|gcc|g\+\+|make|ar |PYTHON|python|cd |/|FAIL  )' |
    grep -m1 -E "$pattern" | cut -c1-100
  return 0
}

# A run is passed, killed, not built or broken. Only a message of the testbench, an assertion or
# a check counts as a kill. A time-out, a crash or a failure without such a message is broken.
classify() {
  local dir=$1 code=$2 seconds=$3 crash build kill
  if [ "$code" -eq 0 ]; then
    echo "pass"
    return
  fi
  crash=$(evidence "$dir" 'Segmentation fault|core dumped|Bus error|Illegal instruction|Floating point exception|internal compiler error|Killed|No space left|Cannot allocate memory|bad_alloc|Internal Error')
  build=$(evidence "$dir" '%Error: Exiting due to|%Error(-[A-Z0-9_]+)?: [^ ]+:[0-9]+:[0-9]+:|\.(c|cc|cpp|h):[0-9]+:[0-9]+: error:|undefined reference|ld returned')
  kill=$(evidence "$dir" 'BLY_[A-Z]+ FAIL|%Fatal|Assertion failed|[Ww]atchdog')
  [ -n "$kill" ] || kill=$(evidence "$dir" '%Error|[Mm]ismatch|\bFAIL\b|[0-9]+ errors')
  if [ "$code" -eq 124 ] || [ "$code" -eq 137 ] || grep -qs 'time-out' "$dir"/build/results/*.result; then
    echo "broken time-out after $seconds s"
  elif [ -n "$crash" ]; then
    echo "broken crash: $crash"
  elif [ -n "$build" ] || grep -qs '^fail' "$dir/build/results/top-build.result"; then
    echo "build ${build:-top-build failed}"
  elif [ -n "$kill" ]; then
    echo "fail $kill"
  else
    echo "broken exit code $code with no failure message"
  fi
}

run_test() {
  local dir=$1 test=$2 start code
  start=$(date +%s)
  bounded "$dir" "$dir/tree" "$(limit_of "$test")" "$dir/run.log" \
    env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory BUILD="$dir/build" \
    JOBS="$(jobs_of "$test")" "$test"
  code=$?
  classify "$dir" $code $(($(date +%s) - start))
}

# Logs are kept and the copy and its build are removed, unless MUTANT_KEEP is set.
tidy() {
  mkdir -p "$1/logs"
  find "$1/build" -name '*.log' -size -10M 2>/dev/null | while read -r log; do
    cp "$log" "$1/logs/$(echo "${log#"$1"/build/}" | tr / _)"
  done
  [ -n "${MUTANT_KEEP:-}" ] || rm -rf "$1/tree" "$1/build"
}

# BASELINES
# A test that passed in make test on this tree is not run again. Its result must be newer than
# every file of the tree that a test reads, so that a result from before an edit is never taken.
newest=$(tree_files | grep -zvE '^(doc/|README|\.ci/|dv/mutants/)' | xargs -0 stat -c %Y -- 2>/dev/null |
  sort -n | tail -n 1)

reused() {
  local result=$results/${1#run-}.result
  [ -f "$result" ] && [ "$(cut -d' ' -f1 "$result")" = pass ] &&
    [ "$(stat -c %Y "$result")" -gt "${newest:-0}" ]
}

baseline() {
  local test=$1 dir=$work/baseline-$1
  rm -rf "$dir"
  mkdir -p "$dir"
  if reused "$test"; then
    echo "pass taken from make test ($results/${test#run-}.result)" >"$dir/result"
  elif copy_tree "$dir/tree"; then
    run_test "$dir" "$test" >"$dir/result"
    tidy "$dir"
  else
    echo "broken copy of the tree failed" >"$dir/result"
  fi
}

# PROOFS
# A survivor with an equivalence configuration is compared with the original, by eqy for an .eqy
# file or by Yosys equiv passes for a .ys script. An undecided or failed proof leaves it a survivor.
substitute() {
  sed -e "s|@TREE@|$1/tree|g" -e "s|@ORIGINAL@|$1/original.sv|g" -e "s|@MUTATED@|$1/tree/$2|g" "$3"
}

prove() {
  local dir=$1 id=$2 file=$3 config=$root/dv/mutants/eqy/$2 code
  if [ -f "$config.ys" ]; then
    substitute "$dir" "$file" "$config.ys" >"$dir/equivalence.ys"
    bounded "$dir" "$dir" "$limit" "$dir/equivalence.out" \
      env TMPDIR=/tmp yosys -q -l "$dir/equivalence.log" equivalence.ys
    code=$?
    if [ $code -eq 0 ] && awk '/Executing EQUIV_STATUS/ { proven = 0 }
      /Equivalence successfully proven/ { proven = 1 } END { exit !proven }' "$dir/equivalence.log"; then
      echo "equivalent Yosys equiv_status passed"
      return
    fi
  else
    substitute "$dir" "$file" "$config.eqy" >"$dir/equivalence.eqy"
    bounded "$dir" "$dir" "$limit" "$dir/equivalence.log" \
      env TMPDIR=/tmp eqy -f equivalence.eqy -d "$dir/equivalence"
    code=$?
    if [ $code -eq 0 ] && grep -q 'Successfully proved designs equivalent' "$dir/equivalence.log"; then
      echo "equivalent eqy proved it"
      return
    fi
  fi
  if [ $code -eq 124 ] || [ $code -eq 137 ]; then
    echo "survived the test, proof timed out after $limit s"
  else
    echo "survived the test, proof failed or undecided"
  fi
}

# MUTANTS
mutant() {
  local id=$1 file=$2 line=$3 test=$7 old=$8 new=$9
  local dir=$work/$id start outcome verdict
  start=$(date +%s)
  rm -rf "$dir"
  mkdir -p "$dir"
  outcome=$(cat "$work/baseline-$test/result" 2>/dev/null || echo "broken no baseline result")
  if [ "${outcome%% *}" != pass ]; then
    verdict="broken baseline ${outcome#* }"
  elif ! copy_tree "$dir/tree"; then
    verdict="broken copy of the tree failed"
  elif [ ! -f "$dir/tree/$file" ] || [ "$(code_at "$dir/tree/$file" "$line")" != "$old" ]; then
    verdict="broken line gone, the row must follow its line or leave the table"
  else
    cp "$dir/tree/$file" "$dir/original.sv"
    MUTANT_NEW=$new perl -i -pe "if (\$. == $line) {
      my (\$indent) = /^(\\s*)/; my (\$comment) = m{(\\s*//.*)\$};
      \$_ = \$indent . \$ENV{MUTANT_NEW} . (\$comment // '') . \"\\n\" }" "$dir/tree/$file"
    diff -u "$dir/original.sv" "$dir/tree/$file" >"$dir/change.diff"
    if [ "$(code_at "$dir/tree/$file" "$line")" != "$new" ]; then
      verdict="broken the change did not apply"
    else
      outcome=$(run_test "$dir" "$test")
      case ${outcome%% *} in
        pass) verdict="survived the test passed" ;;
        fail) verdict="killed ${outcome#* }" ;;
        build) verdict="not-built ${outcome#* }" ;;
        *) verdict="broken ${outcome#* }" ;;
      esac
      if [ "${verdict%% *}" = survived ] && { [ -f "$root/dv/mutants/eqy/$id.eqy" ] ||
        [ -f "$root/dv/mutants/eqy/$id.ys" ]; }; then
        verdict=$(prove "$dir" "$id" "$file")
      fi
    fi
  fi
  [ -d "$dir/tree" ] && tidy "$dir"
  printf '%s\t%s\n' "$(($(date +%s) - start))" "$verdict" >"$dir/result"
}

# REPORT
killed=0 equivalent=0 waived=0 survived=0 not_built=0 broken=0
report() {
  local row field id verdict seconds outcome detail
  printf '%-4s %-24s %-18s %6s  %s\n' row test outcome seconds detail
  for row in "${rows[@]}"; do
    IFS=$'\t' read -r -a field <<<"$row"
    if [ "${field[0]}" = unparsed ]; then
      printf '%-4s %-24s %-18s %6s  %s\n' - - "failed to evaluate" - "table line ${field[1]} unparsed"
      broken=$((broken + 1))
      continue
    fi
    id=${field[0]}
    seconds=-
    verdict="broken no result, the row did not finish"
    if [ -f "$work/$id/result" ]; then
      IFS=$'\t' read -r seconds verdict <"$work/$id/result"
    fi
    detail=${verdict#* }
    case ${verdict%% *} in
      killed) outcome=killed; killed=$((killed + 1)) ;;
      equivalent) outcome="proved equivalent"; equivalent=$((equivalent + 1)) ;;
      survived)
        if grep -q "^$id"$'\t' "$waivers" 2>/dev/null; then
          outcome=waived; waived=$((waived + 1))
          detail="$detail, waived in dv/mutants/waivers.tsv"
        else
          outcome=survived; survived=$((survived + 1))
        fi
        ;;
      not-built)
        outcome="not built"; not_built=$((not_built + 1))
        detail="the baseline builds and the mutant does not: $detail"
        ;;
      *) outcome="failed to evaluate"; broken=$((broken + 1)) ;;
    esac
    printf '%-4s %-24s %-18s %6s  %s\n' "$id" "${field[6]}" "$outcome" "$seconds" "$detail"
  done
  echo
  echo "killed $killed, proved equivalent $equivalent, waived $waived, survived $survived," \
    "not built $not_built, failed to evaluate $broken, of ${#rows[@]} rows"

  # At most two survivors may be waived, each with its reason in dv/mutants/waivers.tsv.
  local verdict_line="mutants pass"
  if [ $survived -gt 0 ] || [ $broken -gt 0 ] || [ $waived -gt 2 ]; then
    verdict_line="mutants fail:"
    [ $survived -eq 0 ] || verdict_line+=" $survived survived unwaived,"
    [ $broken -eq 0 ] || verdict_line+=" $broken not evaluated,"
    [ $waived -le 2 ] || verdict_line+=" $waived waived where at most 2 may be,"
    verdict_line=${verdict_line%,}
  fi
  echo "$verdict_line"
}
# ROW SELECTION
# Top-level rows start first and rows with a proof next, because they take longest.
mapfile -t rows < <(awk -F '\t' -v picks="$*" '
  BEGIN { n = split(picks, list, " "); for (i = 1; i <= n; i++) wanted[list[i]] = 1 }
  /^#/ || !NF { next }
  NF != 9 { print "unparsed\t" FNR; next }
  n == 0 || wanted[$1] || wanted[$4] { print }' "$table")
[ ${#rows[@]} -gt 0 ] || { echo "no rows selected from $table" >&2; exit 1; }
mkdir -p "$work"
rm -f "$work/report.txt"

order() {
  local row field rank
  for row in "${rows[@]}"; do
    IFS=$'\t' read -r -a field <<<"$row"
    rank=2
    [ "${field[0]}" = unparsed ] && rank=3
    [ -f "$root/dv/mutants/eqy/${field[0]}.eqy" ] || [ -f "$root/dv/mutants/eqy/${field[0]}.ys" ] && rank=1
    is_top "${field[6]:-}" && rank=0
    printf '%s\t%s\n' "$rank" "$row"
  done | sort -s -t $'\t' -k1,1n | cut -f2-
}

throttle() { while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done; }

tests=$(printf '%s\n' "${rows[@]}" | awk -F '\t' 'NF == 9 { print $7 }' | sort -u)
for test in $tests; do
  throttle
  baseline "$test" &
done
wait

while IFS= read -r row; do
  IFS=$'\t' read -r -a field <<<"$row"
  [ "${field[0]}" = unparsed ] && continue
  throttle
  mutant "${field[@]}" &
done < <(order)
wait

report >"$work/report.txt"
cat "$work/report.txt"
[ "$(tail -n 1 "$work/report.txt")" = "mutants pass" ]
