#!/bin/sh
# ARGUMENTS
dir=$1
top=$2
build=$3
shift 3

fail() {
  echo "synth $build: FAIL, $1 ($dir)"
  exit 1
}

# REPORT SECTIONS
[ -s "$dir/results.txt" ] || fail "no results.txt"
[ -s "$dir/$top.stat" ] || fail "no cell counts"
for clock in "$@"; do
  grep -q 'slack' "$dir/paths_$clock.txt" 2>/dev/null || fail "no timed path into $clock"
done
estimate=$(grep -h 'FLOW-040' "$dir/$top.log" | sed -n 's/.* is met with \([0-9.]*\) ps to spare.*/\1/p')
[ -n "$estimate" ] || fail "the layout estimate (FLOW-040) is missing or misses the clock"

# FIGURES
awk -v build="$build" -v estimate="$estimate" '
  $1 == "cells" { cells = $2 }
  $1 == "area" { area = $2 }
  $1 == "worst" && $2 == "slack" { slack = $3 }
  END {
    number = "^-?[0-9]+([.][0-9]+)?$"
    if (cells !~ number || area !~ number || slack !~ number) {
      print "synth " build ": FAIL, cells, area or worst slack missing from results.txt"
      exit 1
    }
    printf "synth %s: %d cells, area %.0f um^2, worst setup slack %.1f ps with ideal clocks, " \
      "%s ps to spare by the layout estimate\n", build, cells, area, slack, estimate
    if (slack < 0) {
      print "synth " build ": FAIL, negative setup slack (failing.txt lists the endpoints)"
      exit 1
    }
  }' "$dir/results.txt"
