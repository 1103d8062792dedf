#!/usr/bin/env bash
# Runs make targets in order and prints one line per target and a closing count.
# Targets listed in dv/known_failures.list are reported but do not fail the run.
set -u
known=$(sed -e 's/#.*//' dv/known_failures.list 2>/dev/null)
passed=0
failed=0
known_failed=0
for target in "$@"; do
  if make --no-print-directory "$target" > /dev/null 2>&1; then
    echo "PASS $target"
    passed=$((passed + 1))
  elif grep -qx "$target" <<< "$known"; then
    echo "KNOWN-FAIL $target"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL $target"
    failed=$((failed + 1))
  fi
done
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
