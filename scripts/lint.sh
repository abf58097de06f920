#!/usr/bin/env bash
# Verilator -Wall and slang on shipped builds: lint.sh OUT SPEC..., where SPEC is NAME:REGIONS:TRACKS for Dahlia-PF,
# tf_NAME:N_QPT:N_PHI:N_STUBS for the track finder and calo_NAME:N_ETA:N_CORE:N_JETS:OUT_DELAY for the calorimeter
# trigger
set -euo pipefail
cd "$(dirname "$0")/.."
out=$1
shift
files=$(scripts/filelist.sh rtl/dpf.f rtl/dpf_chk.f | tr '\n' ' ')
tf_files=$(scripts/filelist.sh rtl/dpf_tf.f rtl/dpf_tf_chk.f | tr '\n' ' ')
calo_files=
if [[ " $* " == *" calo_"* ]]; then
  calo_files=$(scripts/filelist.sh rtl/dpf_calo.f rtl/dpf_calo_chk.f | tr '\n' ' ')
fi

# Largest builds first
for spec in "$@"; do
  if [[ $spec == tf_* ]]; then
    IFS=: read -r name qpt phi stubs <<<"$spec"
    params="N_QPT=$qpt N_PHI=$phi N_STUBS=$stubs"
    echo "$((qpt * phi / 4)) verilator_$name - verilator --lint-only -Wall --timing --top-module dpf_tf_top" \
      "${params//N_/-GN_} $tf_files"
    echo "0 slang_$name - slang --quiet --top dpf_tf_top ${params//N_/-G N_} $tf_files"
  elif [[ $spec == calo_* ]]; then
    IFS=: read -r name eta core jets delay <<<"$spec"
    params="-GN_ETA=$eta -GN_CORE=$core -GN_JETS=$jets -GOUT_DELAY=$delay"
    echo "$((eta * (core + 14) / 4)) verilator_$name - verilator --lint-only -Wall --timing --top-module dpf_calo_top" \
      "$params $calo_files"
    echo "0 slang_$name - slang --quiet --top dpf_calo_top ${params//-G/-G } $calo_files"
  else
    IFS=: read -r name regions tracks <<<"$spec"
    echo "$((regions * tracks)) verilator_$name - verilator --lint-only -Wall --timing --top-module dpf_top" \
      "-GN_REGIONS=$regions -GN_TRK=$tracks $files"
    echo "0 slang_$name - slang --quiet --top dpf_top -G N_REGIONS=$regions -G N_TRK=$tracks $files"
  fi
done | sort -k1,1nr -s | cut -d' ' -f2- | scripts/run_jobs.sh "$out"
