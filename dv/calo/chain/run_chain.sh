#!/usr/bin/env bash
# Chain tests of the calorimeter trigger and the track finder into Dahlia-PF: run_chain.sh chain|particles
set -euo pipefail
cd "$(dirname "$0")/../../.."

test=${1:-}
case "$test" in
  chain | particles) ;;
  *)
    echo "usage: $0 chain|particles" >&2
    exit 2
    ;;
esac

build_root=$(realpath -m "${BUILD_DIR:-build}")
dir=$build_root/calo/chain
out=$dir/$test
mkdir -p "$dir"

# The three designs share some files, so each file is listed once
list=$dir/chain_rtl.f
cat rtl/dpf.f rtl/dpf_chk.f rtl/dpf_tf.f rtl/dpf_tf_chk.f rtl/dpf_calo.f rtl/dpf_calo_chk.f |
  grep -v -e '^//' -e '^[[:space:]]*$' | awk '!seen[$0]++' >"$list"
SIM_OPT=${SIM_OPT:--Og} dv/build_sim.sh "$dir/sim" chain_tb_top -GORBIT_BX=72 -f "$list" -f dv/calo/chain/chain_tb.f

rm -rf "$out"
mkdir -p "$out"
python3 dv/calo/chain/chain_gen.py --test "$test" --out "$out"
extra=()
[ "$test" = chain ] || extra=(+particles="$out/particles.exp")
"$dir/sim/Vchain_tb_top" +tf_stim="$out/tf.stim" +tf_exp="$out/tf.exp" +calo_stim="$out/calo.stim" \
  +calo_exp="$out/calo.exp" +dpf_stim="$out/dpf.stim" +dpf_exp="$out/dpf.exp" "${extra[@]}" \
  +verilator+rand+reset+2 +verilator+seed+1 2>&1 | tee "$out/sim.log"
exit "${PIPESTATUS[0]}"
