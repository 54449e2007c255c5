#!/usr/bin/env bash
# Runs the listed tests of one harness build and tallies the results.
# Each line of the list is a test name and its extra options.
set -u
exe=$1
list=${2:-$(dirname "$0")/tests.list}
log_dir=$(dirname "$exe")/logs
mkdir -p "$log_dir"
passed=0
failed=0
while read -r name args; do
  [ -z "$name" ] && continue
  log="$log_dir/$name$(echo "$args" | tr -c 'A-Za-z0-9\n' '_').log"
  # shellcheck disable=SC2086
  if "$exe" --test "$name" $args > "$log" 2>&1; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  tail -n 1 "$log"
done < "$list"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
