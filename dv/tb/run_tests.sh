#!/usr/bin/env bash
# Runs every CI test of one harness build and tallies the results.
set -u
exe=$1
shift
log_dir=$(dirname "$exe")/logs
mkdir -p "$log_dir"
passed=0
failed=0
for test in $("$exe" --list --ci); do
  if "$exe" --test "$test" "$@" > "$log_dir/$test.log" 2>&1; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  tail -n 1 "$log_dir/$test.log"
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
