#!/usr/bin/env bash
# Usage: bly_summary.sh RESULTS KNOWN_ISSUES NAME...
set -u
results=$1
known=$2
shift 2

# KNOWN ISSUES
# A line is a check, the class of failure it excuses, an optional quoted extended regular
# expression that the failure's message must match, and the reason. The class weakness marks a
# listed weakness that no check shows, and it excuses nothing.
classes=" decisions timing budget decoder header stimulus watchdog other assertion missed weakness "
line_pattern='^([^[:space:]#]+)[[:space:]]+([a-z]+)[[:space:]]+("([^"]*)"[[:space:]]+)?([^[:space:]].*)$'
parsed=$(mktemp)
trap 'rm -f "$parsed"' EXIT
bad_lines=0
if [ ! -f "$known" ]; then
  echo "FAIL  known issues $known is missing"
  bad_lines=1
else
  while IFS= read -r line || [ -n "$line" ]; do
    case $line in '' | '#'*) continue ;; esac
    if [[ $line =~ $line_pattern ]] && [[ $classes == *" ${BASH_REMATCH[2]} "* ]]; then
      printf '%s\t%s\t%s\t%s\n' "${BASH_REMATCH[1]}" "${BASH_REMATCH[2]}" "${BASH_REMATCH[4]}" \
        "${BASH_REMATCH[5]}" >>"$parsed"
    else
      echo "FAIL  known issue line not understood: $line"
      bad_lines=$((bad_lines + 1))
    fi
  done <"$known"
fi

# FAILURES OF ONE CHECK
# Prints one line per failure as class, tab, message. A top-level test gives its error lines, each
# with its class, and the assertions that stopped it. It must end in a verdict whose counts equal
# its error lines, or in an assertion. A measurement or coverage check gives its missed verdicts.
# Anything else is a crash, a stop at the error limit or an unparsed line, which no known issue
# excuses.
failures() {
  local name=$1 log=$2
  awk -v name="$name" -v classes="$classes" '
    function item(kind, text) { print kind "\t" text }
    BEGIN { top = name ~ /^top-/ }
    top && /^BLY_TB ERROR / {
      if (match($0, /^BLY_TB ERROR [a-z]+ [0-9]+: /)) {
        split($0, word, " ")
        if (index(classes, " " word[3] " ") && word[3] != "assertion" && word[3] != "missed" &&
            word[3] != "weakness") {
          item(word[3], substr($0, RLENGTH + 1))
          seen[word[3]]++
          next
        }
      }
      item("unparsed", $0)
      next
    }
    top && /^BLY_TB FAIL / {
      if (/^BLY_TB FAIL stopped/) item("stopped", $0)
      verdict = 1
      counts = $0
      sub(/^[^:]*: /, "", counts)
      n = split(counts, pair, " ")
      if (n == 0) item("unparsed", $0)
      for (i = 1; i <= n; i++) {
        if (split(pair[i], part, "=") != 2 || part[2] !~ /^[0-9]+$/ ||
            !index(classes, " " part[1] " ")) {
          item("unparsed", $0)
          continue
        }
        stated[part[1]] = part[2] + 0
      }
      next
    }
    top && /^BLY_TB PASS/ { passed = 1; next }
    top && /%Error: .*Assertion failed in / {
      text = $0
      sub(/^.*Assertion failed in /, "", text)
      item("assertion", text)
      asserted = 1
      next
    }
    top && /^%Error: .*Verilog \$stop/ { next }
    top && /%Fatal: .*too many errors$/ { next }
    top && /%Error|%Fatal|Segmentation fault|core dumped|Aborted/ { item("crash", $0); next }
    !top && /^BLY_MEASURE .*missed$/ { item("missed", $0); next }
    !top && /^coverage: .*target missed$/ { item("missed", $0); next }
    !top && /^ *MISSED / { item("missed", $0); next }
    END {
      if (top) {
        if (passed && !verdict) item("crash", "a pass line, but the run failed")
        else if (!verdict && !asserted) item("crash", "no verdict line")
        for (kind in stated)
          if (stated[kind] != seen[kind] + 0)
            item("unparsed", "verdict counts " stated[kind] " " kind " errors, the log has " seen[kind] + 0)
        for (kind in seen)
          if (verdict && !(kind in stated))
            item("unparsed", "the verdict has no count of " kind " errors")
      }
    }
  ' "$log"
}

# Each failure needs a line of its check, of its class, whose pattern matches its message. The
# failures left over are printed and fail the run.
judge() {
  local name=$1
  awk -F '\t' -v name="$name" '
    FNR == NR {
      if ($1 == name && $2 != "weakness") {
        lines++
        kind[lines] = $2
        pattern[lines] = $3
        reason[lines] = $4
      }
      next
    }
    {
      for (i = 1; i <= lines; i++)
        if (kind[i] == $1 && (pattern[i] == "" || $2 ~ pattern[i])) {
          used[i]++
          next
        }
      left++
      if (left <= 10) printf "FAIL  %s: %s: %s\n", name, $1, $2
    }
    END {
      if (left > 10) printf "FAIL  %s: %d more failures not excused\n", name, left - 10
      for (i = 1; i <= lines; i++)
        if (used[i])
          printf "known issue: %s: %s%s (%d): %s\n", name, kind[i],
            pattern[i] == "" ? "" : " \"" pattern[i] "\"", used[i], reason[i]
      exit left != 0
    }
  ' "$parsed" -
}

# CHECKS
passed=0
failed=0
unknown=$bad_lines
for name in "$@"; do
  result="$results/$name.result"
  log="$results/$name.log"
  if [ -f "$result" ] && [ "$(cut -d' ' -f1 "$result")" = pass ]; then
    passed=$((passed + 1))
    if awk -F '\t' -v n="$name" '$1 == n && $2 != "weakness" { found = 1 } END { exit !found }' \
      "$parsed"; then
      echo "note  $name passed, its known issue is no longer seen"
    fi
    continue
  fi
  failed=$((failed + 1))

  # A check with no result did not run, and one with no log left nothing to judge.
  if [ ! -f "$result" ]; then
    echo "FAIL  $name did not run (a step it needs failed)"
    unknown=$((unknown + 1))
    continue
  fi
  if grep -q ' time-out ' "$result"; then
    echo "FAIL  $name: $(cut -d' ' -f3- "$result")"
    unknown=$((unknown + 1))
    continue
  fi
  if [ ! -f "$log" ]; then
    echo "FAIL  $name left no log"
    unknown=$((unknown + 1))
    continue
  fi
  list=$(failures "$name" "$log")
  if [ -z "$list" ]; then
    echo "FAIL  $name: $(cut -d' ' -f3- "$result"), and no failure in its log that a known issue could name"
    unknown=$((unknown + 1))
    continue
  fi
  judge "$name" <<<"$list" || unknown=$((unknown + 1))
done

echo "$passed passed, $failed failed"
[ $unknown -eq 0 ]
