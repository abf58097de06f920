#!/usr/bin/env bash
# Every self-checking test: register header, model self-checks, unit and top-level testbenches, weight accuracy
set -uo pipefail
cd "$(dirname "$0")/.."
build=${1:-build}
mkdir -p "$build"
passed=0
failed=0

step() {
  local name=$1
  shift
  echo "== $name"
  if "$@"; then
    passed=$((passed + 1))
    echo "== $name: passed"
  else
    failed=$((failed + 1))
    echo "== $name: FAILED"
  fi
}

step regs dv/tests/regs/run.sh "$build/regs"
step model python3 -m unittest discover -s dv/model -p 'test_*.py'
step weight python3 dv/model/weight_accuracy.py
step unit scripts/run_units.sh "$build/unit"
step top scripts/run_tops.sh "$build"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
