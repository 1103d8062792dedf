#!/usr/bin/env bash
# Runs make targets in order, one line per target, and closes with a count.
# Targets listed in dv/known_failures.list are reported but do not fail the run.
set -u
build=${BUILD:-build}
mkdir -p "$build/logs"
known=$(sed -e 's/#.*//' dv/known_failures.list 2>/dev/null)
passed=0
failed=0
known_failed=0
for target in "$@"; do
  log="$build/logs/$target.log"
  start=$(date +%s)
  if make --no-print-directory "$target" > "$log" 2>&1; then
    echo "PASS $target ($(( $(date +%s) - start )) s)"
    passed=$((passed + 1))
  elif grep -qx "$target" <<< "$known"; then
    echo "KNOWN-FAIL $target ($(( $(date +%s) - start )) s)"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL $target ($(( $(date +%s) - start )) s)"
    tail -n 25 "$log" | sed -e 's/^/    /'
    failed=$((failed + 1))
  fi
done
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
