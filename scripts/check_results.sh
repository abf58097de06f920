#!/usr/bin/env bash
# Fold a results folder into one verdict; failures listed in dv/known_issues.txt do not fail it
set -uo pipefail
cd "$(dirname "$0")/.."
results=$1
known=dv/known_issues.txt
passed=0
failed=0
known_failed=0
for status in "$results"/*.status; do
  [ -e "$status" ] || { echo "no results in $results"; exit 1; }
  tag=$(basename "$status" .status)
  code=$(cat "$status")
  if [ "$code" = "0" ]; then
    passed=$((passed + 1))
  elif grep -q "^$tag " "$known" 2>/dev/null; then
    known_failed=$((known_failed + 1))
    echo "known issue: $tag (exit $code), see $known"
  else
    failed=$((failed + 1))
    echo "FAILED: $tag (exit $code), log $results/$tag.log"
  fi
done
echo "$(basename "$results"): $passed passed, $failed failed, $known_failed known issues"
[ "$failed" -eq 0 ]
