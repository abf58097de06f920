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
# Verilator has no UDP support, and with the cells as modules it needs about 22 kB a cell and inlines them in a
# time that grows faster than a module's cell count. So Yosys replaces every cell by its Liberty function, one
# module at a time because a whole netlist takes it over 10 GB, and leaves the units as instances. The top is
# renamed for the testbench's shell, and long port concatenations are split over lines, because Verilator takes at
# most 40,000 tokens on a line.
start=$(date +%s)
wait_for_slot() {
  while [ "$(jobs -rp | wc -l)" -ge "$1" ]; do
    wait -n || true
  done
}
python3 dv/gl/split_netlist.py "$netlist" "$work/modules" >"$work/modules.txt"
cp dv/gl/dpf_gl_probe.v "$work/modules/"
echo dpf_gl_probe >>"$work/modules.txt"
rm -rf "$work/logic"
mkdir -p "$work/logic"
while read -r module children; do
  stubs=""
  for child in $children; do
    stubs+=" $work/modules/$child.v"
  done
  yosys -q -l "$work/logic/$module.log" -p "read_liberty -ignore_miss_func ${libs[*]};
    ${stubs:+read_verilog -lib$stubs;} read_verilog $work/modules/$module.v; hierarchy -top $module; flatten;
    opt_clean -purge; write_verilog -noattr $work/logic/$module.v" >/dev/null 2>&1 &
  wait_for_slot "${BUILD_JOBS:-3}"
done <"$work/modules.txt"
wait
converted=pass
while read -r module children; do
  [ -s "$work/logic/$module.v" ] || {
    echo "ERROR: module $module not converted, see $work/logic/$module.log" >&2
    converted=FAIL
  }
done <"$work/modules.txt"
awk 'sub(/^module dpf_top\(/, "module dpf_top_netlist(") { renamed = 1 }
  length($0) > 10000 { gsub(/ , /, " ,\n    ") }
  { print }
  END { exit !renamed }' "$work/logic/dpf_top.v" >"$work/dpf_top_netlist.v" || converted=FAIL

# Units as libraries
# Verilated whole, the converted netlist takes over 15 GB just to parse. So every unit under the top is verilated
# and compiled on its own into a library (Verilator's protected-library flow), largest first, and the top
# instantiates their wrappers. The wrappers carry port names such as cands.valid unescaped, so every dotted name
# in them is escaped.
subtree() {
  echo "$1"
  for child in $(awk -v module="$1" '$1 == module { $1 = ""; print }' "$work/modules.txt"); do
    subtree "$child"
  done
}
build_unit() {
  local unit=$1
  local dir=$work/lib/$unit
  rm -rf "$dir"
  mapfile -t files < <(subtree "$unit" | sort -u | sed "s|.*|$work/logic/&.v|")
  verilator --cc --lib-create "$unit" --top-module "$unit" -O2 --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style "${files[@]}" --Mdir "$dir" >"$dir.log" 2>&1 &&
    make -C "$dir" -f "V$unit.mk" "lib$unit.a" -j "${BUILD_JOBS:-3}" OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
      >>"$dir.log" 2>&1 &&
    sed -i '/^ *\/\//!s/\b\([A-Za-z_][A-Za-z0-9_]*\(\.[A-Za-z0-9_]\+\)\+\)/\\\1 /g' "$dir/$unit.sv" &&
    touch "$dir/built"
}
mapfile -t units < <(awk '$1 == "dpf_top" { $1 = ""; print }' "$work/modules.txt" | tr ' ' '\n' | grep . |
  while read -r unit; do
    echo "$(subtree "$unit" | sort -u | sed "s|.*|$work/modules/&.v|" | xargs cat | wc -c) $unit"
  done | sort -k1,1nr | cut -d' ' -f2)
mkdir -p "$work/lib"
for unit in "${units[@]}"; do
  build_unit "$unit" &
  wait_for_slot "${UNIT_JOBS:-2}"
done
wait
build_unit dpf_gl_probe || true
for unit in "${units[@]}"; do
  [ -f "$work/lib/$unit/built" ] || {
    echo "ERROR: unit $unit did not build, see $work/lib/$unit.log" >&2
    converted=FAIL
  }
done

# Random initial values
# The probe's 16 flops are built like a unit. Under +verilator+rand+reset+2 they must differ between two seeds and
# from their value without the option, as the top-level test's own flops do. Without it they are zero inside, which
# reads as 00ff because the low eight are QN flops behind an inverter.
probe_flops() {
  "$work/probe/Vdpf_gl_probe_tb" "$@" | awk '/^probe flops/ { print $3 }'
}
probe=FAIL
echo "probe library not built, see $work/lib/dpf_gl_probe.log" >"$work/probe.log"
if [ -f "$work/lib/dpf_gl_probe/built" ] &&
  dv/build_sim.sh "$work/probe" dpf_gl_probe_tb "$work/lib/dpf_gl_probe/dpf_gl_probe.sv" \
    "$work/lib/dpf_gl_probe/libdpf_gl_probe.a" "$root/dv/gl/dpf_gl_probe_tb.sv" >"$work/probe.log" 2>&1; then
  zero=$(probe_flops)
  first=$(probe_flops +verilator+rand+reset+2 +verilator+seed+1)
  second=$(probe_flops +verilator+rand+reset+2 +verilator+seed+2)
  echo "probe flops: no option $zero, seed 1 $first, seed 2 $second" >>"$work/probe.log"
  if [ -n "$zero" ] && [ -n "$first" ] && [ -n "$second" ] && [ "$first" != "$second" ] &&
    [ "$first" != "$zero" ] && [ "$second" != "$zero" ]; then
    probe=pass
  fi
fi
[ $probe = pass ] || status=1
echo "gl random initial values in unit libraries: $probe ($(tail -n 1 "$work/probe.log"))"

cat >"$work/gl.f" <<LIST
-Wno-fatal
+define+DPF_NETLIST_REGIONS=$regions
+define+DPF_NETLIST_TRK=$tracks
+define+DPF_NETLIST_ORBIT_BX=$orbit_bx
$work/dpf_top_netlist.v
$(for unit in "${units[@]}"; do echo "$work/lib/$unit/$unit.sv"; echo "$work/lib/$unit/lib$unit.a"; done)
$root/dv/gl/dpf_top.sv
LIST

# A build that outgrows the machine must fail instead of starving it
if [ $converted = pass ] && (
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
