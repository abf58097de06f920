#!/usr/bin/env bash
# Gate-level checks of a synthesized dpf_top netlist: run_gl.sh NETLIST WORK
set -euo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
if [ $# -ne 2 ]; then
  echo "usage: $0 NETLIST WORK" >&2
  exit 2
fi
netlist=$(realpath -e "$1")
work=$(realpath -m "$2")
export TMPDIR=/tmp

# Build of the netlist, the synthesis defaults unless given
regions=${REGIONS:-6}
tracks=${TRACKS:-24}
orbit_bx=${ORBIT_BX:-3564}

stdcell=$FLOW_HOME/platforms/asap7/verilog/stdcell
liberty=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=(
  "$liberty/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz"
  "$liberty/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz"
  "$liberty/asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz"
  "$liberty/asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz"
  "$liberty/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib"
)
for file in "${libs[@]}"; do
  [ -f "$file" ] || { echo "ERROR: missing $file" >&2; exit 1; }
done
mkdir -p "$work"
status=0

# Top-level test in Verilator
# Verilator has no UDP support, so the cells are modelled from their Liberty functions instead. Yosys reads
# only the libraries, because it needs about 10 GB to read a full netlist. The netlist's top is renamed for the
# testbench's shell, and its long port concatenations are split over lines, because Verilator takes at most
# 40,000 tokens on a line.
start=$(date +%s)
yosys -q -l "$work/cells.log" -p "read_liberty -ignore_miss_func ${libs[*]}; write_verilog -noattr $work/cells.v"
grep -q "^module dpf_top(" "$netlist" || { echo "ERROR: no module dpf_top in $netlist" >&2; exit 1; }
awk 'sub(/^module dpf_top\(/, "module dpf_top_netlist(") { renamed = 1 }
  length($0) > 10000 { gsub(/ , /, " ,\n    ") }
  { print }
  END { exit !renamed }' "$netlist" >"$work/dpf_top_netlist.v"
cat >"$work/gl.f" <<LIST
-Wno-fatal
+define+DPF_NETLIST_REGIONS=$regions
+define+DPF_NETLIST_TRK=$tracks
+define+DPF_NETLIST_ORBIT_BX=$orbit_bx
$work/cells.v
$work/dpf_top_netlist.v
$root/dv/gl/dpf_top.sv
LIST

# Verilator needs about 22 kB a cell, so the 1.5 million cells of the default build need more memory than a
# 24 GB machine has. The limit makes such a build fail instead of starving the machine.
if (
  ulimit -v $((${GL_MEMORY_GB:-20} * 1024 * 1024))
  RTL_F=$work/gl.f CHK_F='' BUILD_DIR=$work ORBIT_BX=$orbit_bx BUILD_JOBS=${BUILD_JOBS:-3} \
    dv/run_top.sh "$regions" "$tracks" full_occupancy
) >"$work/full_occupancy.log" 2>&1; then
  result=pass
else
  result=FAIL
  status=1
fi
echo "gl full_occupancy r$regions t$tracks orbit $orbit_bx: $result in $(($(date +%s) - start)) s"

# Reset from X in Icarus, with the platform's cell models
start=$(date +%s)
if iverilog -g2012 -o "$work/reset_tb.vvp" -s dpf_gl_reset_tb "$stdcell"/*RVT*.v "$stdcell/empty.v" "$netlist" \
  dv/gl/dpf_gl_reset_tb.sv >"$work/reset_build.log" 2>&1 &&
  vvp -n "$work/reset_tb.vvp" >"$work/reset.log" 2>&1 &&
  grep -q "^control outputs known" "$work/reset.log"; then
  result=pass
else
  result=FAIL
  status=1
fi
echo "gl reset from X: $result in $(($(date +%s) - start)) s"
exit $status
