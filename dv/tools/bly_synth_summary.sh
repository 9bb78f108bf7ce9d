#!/usr/bin/env bash
# Usage: bly_synth_summary.sh SYNTH_DIR RESULTS TOP MODULE...
# Collects the cells, area, peak memory and worst setup slack of every module of make synth, and of
# the linked top, into SYNTH_DIR/summary.txt, and fails when a report or one of its lines is missing.
# A module below a unit has its port paths timed in a parent, so it fails as well when no module
# timed with the port budgets links its netlist.
set -u
out=$1
results=$2
top=$3
shift 3

# Each value is taken in a subshell, so a missing one is recorded in a file.
missing="$out/summary.missing"
rm -f "$missing"
take() {
  local value
  value=$(awk "$2" "$1" 2>/dev/null | head -n 1)
  if [ -z "$value" ]; then
    echo "missing: $3 in $1" | tee -a "$missing" >&2
    value="-"
  fi
  printf '%s' "$value"
}

cells='/^ +[0-9.E+]+ +[0-9.E+]+ +cells$/ { print $1 }'
area='/^ +Chip area for module/ { print $NF }'
total_cells='/design hierarchy/ { whole = 1 } whole && /^ +[0-9.E+]+ +[0-9.E+]+ +cells$/ { print $1 }'
total_area='/^ +Chip area for top module/ { print $NF }'
memory='/^End of script\./ { for (i = 1; i < NF; i++) if ($i == "MEM:") print $(i + 1) }'
slack='/^worst slack max (-?[0-9.]+|none)$/ { print $NF }'
below='/^port paths: left to the parent$/ { print "parent" } /^port paths: unit budgets$/ { print "budgets" }'

# The first module with port budgets whose timing links the netlist.
timed_in() {
  local module=$1 parent
  shift
  for parent in "$@" "$top"; do
    if [ "$(awk "$below" "$results/sta-$parent.log" 2>/dev/null | head -n 1)" = budgets ] &&
      grep -qx "$module" "$out/$parent.boxes.txt" 2>/dev/null; then
      printf '%s' "$parent"
      return
    fi
  done
  echo "missing: no module timed with port budgets links $module" | tee -a "$missing" >&2
  printf '%s' "-"
}

row='%-22s %10s %14s %10s %12s  %s\n'
{
  printf "$row" module cells "area (um2)" "peak (MB)" "slack (ps)" "port paths timed in"
  for module in "$@"; do
    verdict=$(take "$results/sta-$module.log" "$below" "verdict")
    ports=$module
    if [ "$verdict" = parent ]; then
      ports=$(timed_in "$module" "$@")
    fi
    printf "$row" "$module" \
      "$(take "$out/$module.stat.txt" "$cells" "cell count")" \
      "$(take "$out/$module.stat.txt" "$area" "chip area")" \
      "$(take "$results/synth-$module.log" "$memory" "peak memory")" \
      "$(take "$results/sta-$module.log" "$slack" "worst slack")" "$ports"
  done
  printf "$row" "$top (glue)" \
    "$(take "$out/$top.stat.txt" "$cells" "cell count")" \
    "$(take "$out/$top.stat.txt" "$area" "chip area")" \
    "$(take "$results/synth-$top.log" "$memory" "peak memory")" "-" "-"
  printf "$row" "whole design" \
    "$(take "$out/$top.total.txt" "$total_cells" "cell count of the hierarchy")" \
    "$(take "$out/$top.total.txt" "$total_area" "chip area of the hierarchy")" "-" \
    "$(take "$results/sta-$top.log" "$slack" "worst slack of the linked top")" "$top"
} >"$out/summary.txt"

[ ! -s "$missing" ]
