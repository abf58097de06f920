#!/usr/bin/env bash
# Verilator -Wall and slang on every shipped build
set -euo pipefail
cd "$(dirname "$0")/.."
files=$(grep -v '^//' rtl/dpf.f | grep -v '^$')
chk=$(grep -v '^//' rtl/dpf_chk.f | grep -v '^$')
status=0
for spec in "$@"; do
  IFS=: read -r name regions tracks <<<"$spec"
  echo "lint ${name}: N_REGIONS=${regions} N_TRK=${tracks}"
  if ! verilator --lint-only -Wall --timing --top-module dpf_top \
      -GN_REGIONS="${regions}" -GN_TRK="${tracks}" $files $chk; then
    echo "lint ${name}: verilator failed"
    status=1
  fi
  if ! slang --quiet --top dpf_top -G N_REGIONS="${regions}" -G N_TRK="${tracks}" $files $chk; then
    echo "lint ${name}: slang failed"
    status=1
  fi
done
exit $status
