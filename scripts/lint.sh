#!/usr/bin/env bash
# Verilator -Wall and slang on shipped builds: lint.sh OUT NAME:REGIONS:TRACKS...
set -euo pipefail
cd "$(dirname "$0")/.."
out=$1
shift
files=$(scripts/filelist.sh rtl/dpf.f rtl/dpf_chk.f | tr '\n' ' ')

# Largest builds first
for spec in "$@"; do
  IFS=: read -r name regions tracks <<<"$spec"
  echo "$((regions * tracks)) verilator_$name - verilator --lint-only -Wall --timing --top-module dpf_top" \
    "-GN_REGIONS=$regions -GN_TRK=$tracks $files"
  echo "0 slang_$name - slang --quiet --top dpf_top -G N_REGIONS=$regions -G N_TRK=$tracks $files"
done | sort -k1,1nr -s | cut -d' ' -f2- | scripts/run_jobs.sh "$out"
