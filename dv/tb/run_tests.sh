#!/usr/bin/env bash
set -u
exe=$1
list=${2:-$(dirname "$0")/tests.list}
jobs=${JOBS:-$(nproc)}
log_dir=$(dirname "$exe")/logs
mkdir -p "$log_dir"

run_one() {
  local exe=$1 log_dir=$2 name=$3
  shift 3
  local log
  log="$log_dir/${name}$(echo "$*" | tr -c 'A-Za-z0-9' '_').log"
  if "$exe" --test "$name" "$@" > "$log" 2>&1; then
    echo "PASS" > "$log.result"
  else
    echo "FAIL" > "$log.result"
  fi
  tail -n 1 "$log"
}
export -f run_one

grep -v '^\s*$' "$list" | xargs -P "$jobs" -I{} bash -c "run_one '$exe' '$log_dir' {}"

passed=$(cat "$log_dir"/*.result 2>/dev/null | grep -c PASS)
failed=$(cat "$log_dir"/*.result 2>/dev/null | grep -c FAIL)
rm -f "$log_dir"/*.result
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
