#!/usr/bin/env bash
# Chain test of the track finder into Dahlia-PF at the default builds, exit code is the result
set -euo pipefail
cd "$(dirname "$0")/../../.."

build_root=$(realpath -m "${BUILD_DIR:-build}")
dir=$build_root/tf/chain
out=$dir/test
mkdir -p "$dir"

# Both designs share some files, so each file is listed once
list=$dir/chain_rtl.f
cat rtl/dpf.f rtl/dpf_chk.f rtl/dpf_tf.f rtl/dpf_tf_chk.f | grep -v -e '^//' -e '^[[:space:]]*$' | awk '!seen[$0]++' >"$list"
dv/build_sim.sh "$dir/sim" chain_tb_top -GORBIT_BX=72 -f "$list" -f dv/tf/chain/chain_tb.f

rm -rf "$out"
mkdir -p "$out"
python3 dv/tf/chain/chain_gen.py --out "$out"
"$dir/sim/Vchain_tb_top" +tf_stim="$out/tf.stim" +tf_exp="$out/tf.exp" +dpf_stim="$out/dpf.stim" \
  +dpf_exp="$out/dpf.exp" +verilator+rand+reset+2 +verilator+seed+1 2>&1 | tee "$out/sim.log"
exit "${PIPESTATUS[0]}"
