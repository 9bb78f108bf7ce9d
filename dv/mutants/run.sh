#!/usr/bin/env bash
# Usage: dv/mutants/run.sh [UNIT or ID ...]
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
work=${BUILD:-build}/mutants
[[ $work = /* ]] || work=$root/$work
limit=${MUTANT_TIMEOUT:-1800}
parallel=${MUTANT_PARALLEL:-1}
jobs=${JOBS:-2}

# Tracked files and new files not yet added, so that a mutant sees the tree that make sees.
copy_tree() {
  mkdir -p "$1"
  local skip=()
  [[ $work = "$root"/* ]] && skip=(":(exclude)${work#"$root"/}")
  git ls-files -z -co --exclude-standard -- . "${skip[@]}" |
    while IFS= read -r -d '' path; do
      [ -e "$path" ] && [[ $root/$path != "$work"/* ]] && printf '%s\0' "$path"
    done |
    tar --null -T - -cf - | tar -xf - -C "$1"
}

code_at() {
  perl -ne "if (\$. == $2) { s{\\s*//.*\$}{}; s/^\\s+//; print; exit }" "$1"
}

# A test run that stops with an error from Verilator or the C++ compiler did not build.
classify() {
  local log=$1 code=$2
  if [ "$code" -eq 0 ]; then
    echo "pass"
  elif [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
    echo "not-built time-out after $limit s"
  elif grep -qE '%Error: Exiting due to|%Error: Internal Error|\.(cpp|h):[0-9]+:[0-9]+: error:' "$log"; then
    echo "not-built $(grep -m1 -E '%Error|error:' "$log" | cut -c1-100)"
  else
    echo "fail $(grep -vE '^(%Warning|[[:space:]:]|verilator|c\+\+|gcc|make|ar|PYTHON|python|cd|/)|\+verilator\+' "$log" |
      grep -m1 -iE 'assert|watchdog|mismatch|fail|error' | cut -c1-100)"
  fi
}

run_test() {
  local dir=$1 test=$2
  (cd "$dir/tree" && timeout --kill-after=10 "$limit" env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
    make --no-print-directory BUILD="$dir/build" JOBS="$jobs" "$test") >"$dir/run.log" 2>&1
  classify "$dir/run.log" $?
}

baseline() {
  local test=$1 dir=$work/baseline-$1
  rm -rf "$dir"
  if copy_tree "$dir/tree"; then
    run_test "$dir" "$test" >"$dir/result"
  else
    echo "copy-failed" >"$dir/result"
  fi
  tidy "$dir"
}

tidy() {
  [ -n "${MUTANT_KEEP:-}" ] || rm -rf "$1/tree" "$1/build"
}

# A survivor with an equivalence configuration is compared with the original, by eqy for an .eqy
# file or by Yosys equiv passes for a .ys script. An undecided or failed proof leaves it a survivor.
prove() {
  local dir=$1 id=$2 file=$3 config=$root/dv/mutants/eqy/$2
  if [ -f "$config.ys" ]; then
    substitute "$dir" "$file" "$config.ys" >"$dir/equivalence.ys"
    if (cd "$dir" && timeout --kill-after=10 "$limit" env TMPDIR=/tmp yosys -q \
      -l "$dir/equivalence.log" equivalence.ys) >"$dir/equivalence.out" 2>&1 &&
      awk '/Executing EQUIV_STATUS/ { proven = 0 } /Equivalence successfully proven/ { proven = 1 }
        END { exit !proven }' "$dir/equivalence.log"; then
      echo "equivalent"
    else
      echo "survived"
    fi
    return
  fi
  substitute "$dir" "$file" "$config.eqy" >"$dir/equivalence.eqy"
  if (cd "$dir" && timeout --kill-after=10 "$limit" env TMPDIR=/tmp eqy -f equivalence.eqy \
    -d "$dir/equivalence") >"$dir/equivalence.log" 2>&1 &&
    grep -q 'Successfully proved designs equivalent' "$dir/equivalence.log"; then
    echo "equivalent"
  else
    echo "survived"
  fi
}

substitute() {
  sed -e "s|@TREE@|$1/tree|g" -e "s|@ORIGINAL@|$1/original.sv|g" -e "s|@MUTATED@|$1/tree/$2|g" "$3"
}

mutant() {
  local id=$1 file=$2 line=$3 test=$7 old=$8 new=$9
  local dir=$work/$id verdict
  rm -rf "$dir"
  if ! copy_tree "$dir/tree"; then
    echo "copy-failed" >"$dir/result"
    return
  fi

  if [ ! -f "$dir/tree/$file" ] || [ "$(code_at "$dir/tree/$file" "$line")" != "$old" ]; then
    verdict="line-gone"
  else
    cp "$dir/tree/$file" "$dir/original.sv"
    MUTANT_NEW=$new perl -i -pe "if (\$. == $line) {
      my (\$indent) = /^(\\s*)/; my (\$comment) = m{(\\s*//.*)\$};
      \$_ = \$indent . \$ENV{MUTANT_NEW} . (\$comment // '') . \"\\n\" }" "$dir/tree/$file"
    diff -u "$dir/original.sv" "$dir/tree/$file" >"$dir/change.diff"
    if [ "$(code_at "$dir/tree/$file" "$line")" != "$new" ]; then
      verdict="apply-failed"
    else
      run_test "$dir" "$test" >"$dir/outcome"
      case $(cut -d' ' -f1 "$dir/outcome") in
        pass) verdict="survived" ;;
        fail) verdict="killed" ;;
        *) verdict="not-built" ;;
      esac
      if [ "$verdict" = survived ] && { [ -f "$root/dv/mutants/eqy/$id.eqy" ] ||
        [ -f "$root/dv/mutants/eqy/$id.ys" ]; }; then
        verdict=$(prove "$dir" "$id" "$file")
      fi
    fi
  fi
  tidy "$dir"
  echo "$verdict" >"$dir/result"
}

# ROW SELECTION
mapfile -t rows < <(awk -F '\t' -v picks="$*" '
  BEGIN { n = split(picks, list, " "); for (i = 1; i <= n; i++) wanted[list[i]] = 1 }
  /^#/ || !NF { next }
  NF != 9 { print "unparsed\t" FNR; next }
  n == 0 || wanted[$1] || wanted[$4] { print }' "$table")
[ ${#rows[@]} -gt 0 ] || { echo "no rows selected from $table" >&2; exit 1; }
mkdir -p "$work"

# RUNS
tests=$(printf '%s\n' "${rows[@]}" | awk -F '\t' 'NF == 9 { print $7 }' | sort -u)
throttle() { while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done; }
for test in $tests; do
  throttle
  baseline "$test" &
done
wait

# A mutant is only run against a test that passes on the unchanged tree.
for row in "${rows[@]}"; do
  IFS=$'\t' read -r -a field <<<"$row"
  [ "${field[0]}" = unparsed ] && continue
  if [ "$(cut -d' ' -f1 "$work/baseline-${field[6]}/result" 2>/dev/null)" != pass ]; then
    mkdir -p "$work/${field[0]}"
    echo "baseline-fails" >"$work/${field[0]}/result"
    continue
  fi
  throttle
  mutant "${field[@]}" &
done
wait

# REPORT
killed=0 survived=0 not_built=() waived=() broken=0
for row in "${rows[@]}"; do
  IFS=$'\t' read -r -a field <<<"$row"
  if [ "${field[0]}" = unparsed ]; then
    echo "table line ${field[1]}: unparsed"
    broken=$((broken + 1))
    continue
  fi
  id=${field[0]} test=${field[6]}
  verdict=$(cat "$work/$id/result" 2>/dev/null || echo "no-result")
  printf '%-4s %-11s %-14s %s:%s\n' "$id" "$test" "$verdict" "${field[1]}" "${field[2]}"
  case $verdict in
    killed | equivalent) killed=$((killed + 1)) ;;
    survived)
      if grep -q "^$id"$'\t' dv/mutants/waivers.tsv 2>/dev/null; then
        waived+=("$id")
      else
        survived=$((survived + 1))
      fi
      ;;
    not-built) not_built+=("$id") ;;
    *) broken=$((broken + 1)) ;;
  esac
done

[ ${#not_built[@]} -eq 0 ] || echo "not built: ${not_built[*]}"
[ $broken -eq 0 ] || echo "not evaluated: $broken"
[ ${#waived[@]} -eq 0 ] || echo "waived: ${waived[*]}"
# At most two survivors may be waived, each with its reason in dv/mutants/waivers.tsv.
[ ${#waived[@]} -le 2 ] || survived=$((survived + ${#waived[@]}))
echo "$killed passed, $survived failed"
[ $survived -eq 0 ] && [ $broken -eq 0 ]
