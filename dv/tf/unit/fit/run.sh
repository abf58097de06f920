#!/usr/bin/env bash
# Fit lane unit test: run.sh BUILD_DIR N_QPT N_PHI, exit code is the result
set -euo pipefail
cd "$(dirname "$0")/../../../.."

if [ $# -ne 3 ]; then
  echo "usage: $0 BUILD_DIR N_QPT N_PHI" >&2
  exit 2
fi
n_qpt=$2
n_phi=$3
work=$(realpath -m "$1")/unit/tf_fit_q${n_qpt}_p${n_phi}
prefix=$work/test
mkdir -p "$work"

fail() {
  echo "$1" >&2
  echo "0 passed, 1 failed"
  exit 1
}

BUILD_JOBS=${BUILD_JOBS:-2} dv/build_sim.sh "$work" tb_fit -GN_QPT="$n_qpt" -GN_PHI="$n_phi" \
  -f dv/tf/unit/fit/files.f || fail "ERROR: build failed"

rm -f "$prefix".*
python3 dv/tf/unit/fit/gen_fit.py --n-qpt "$n_qpt" --n-phi "$n_phi" --seed "${SEED:-1}" --out "$prefix" ||
  fail "ERROR: gen_fit.py failed"
[ -s "$prefix.stim" ] || fail "ERROR: gen_fit.py wrote no stimulus"

status=0
"$work/Vtb_fit" "+stim=$prefix.stim" +verilator+rand+reset+2 +verilator+seed+1 >"$prefix.log" 2>&1 ||
  status=$?
grep -v "passed, .* failed" "$prefix.log" | tail -n 30
summary=$(grep -E "^[0-9]+ passed, [0-9]+ failed" "$prefix.log" | tail -n 1 || true)
if [ -z "$summary" ]; then
  echo "0 passed, 1 failed"
  exit 1
fi
if [ "$status" -ne 0 ] && [[ $summary == *" 0 failed" ]]; then
  passed=${summary%% passed*}
  echo "$passed passed, 1 failed"
  exit 1
fi
echo "$summary"
[[ $summary == *" 0 failed" ]] || exit 1
exit "$status"
