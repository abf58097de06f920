#!/usr/bin/env bash
# Gate-level checks of a synthesized netlist: run_gl.sh NETLIST WORK, of dpf_top, or of dpf_tf_top with BLOCK=tf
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
orbit_bx=${ORBIT_BX:-3564}
case ${BLOCK:-dpf} in
  dpf)
    top=dpf_top
    regions=${REGIONS:-6}
    tracks=${TRACKS:-24}
    build=(REGIONS="$regions" TRK="$tracks")
    unit_cells=${GL_UNIT_CELLS:-0}
    test_run=(dv/run_top.sh "$regions" "$tracks" full_occupancy)
    size="r$regions t$tracks"
    packages=()
    reset_tb=dpf_gl_reset_tb
    ;;
  tf)
    top=dpf_tf_top
    n_qpt=${N_QPT:-16}
    n_phi=${N_PHI:-32}
    n_stubs=${N_STUBS:-64}
    build=(QPT="$n_qpt" PHI="$n_phi" STUBS="$n_stubs")
    unit_cells=${GL_UNIT_CELLS:-400000}
    test_run=(dv/tf/run_tf.sh "$n_qpt" "$n_phi" "$n_stubs" full_occupancy)
    size="q$n_qpt p$n_phi s$n_stubs"
    packages=(rtl/dpf_base_pkg.sv rtl/dpf_tf_tables_pkg.sv rtl/dpf_tf_pkg.sv)
    reset_tb=tf_gl_reset_tb
    ;;
  *)
    echo "ERROR: BLOCK must be dpf or tf" >&2
    exit 2
    ;;
esac

# Macros of the platform that the RTL instantiates, with simulation models of their Liberty ports
macros=(fakeregfile_128x64)
models=()
for macro in "${macros[@]}"; do
  models+=("dv/gl/$macro.v")
done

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

# Library builds and Icarus take several GB each on a machine shared with synthesis and layout, so each waits for
# its memory, and gives up after GL_WAIT_MINUTES
wait_for_memory() {
  local deadline=$(($(date +%s) + ${GL_WAIT_MINUTES:-60} * 60))
  while [ "$(awk '/^MemAvailable:/ { print int($2 / 1048576) }' /proc/meminfo)" -lt "$1" ]; do
    [ "$(date +%s)" -lt "$deadline" ] || return 1
    sleep 20
  done
}

# Reset from X in Icarus, with the platform's cell models
reset_check() {
  local start result
  start=$(date +%s)
  if ! wait_for_memory "${GL_ICARUS_GB:-15}"; then
    result="not run, less than ${GL_ICARUS_GB:-15} GB available"
    status=1
  elif iverilog -g2012 -o "$work/reset_tb.vvp" -s "$reset_tb" "$stdcell"/*RVT*.v "$stdcell/empty.v" \
    "${models[@]}" "$netlist" "dv/gl/$reset_tb.sv" >"$work/reset_build.log" 2>&1 &&
    vvp -n "$work/reset_tb.vvp" >"$work/reset.log" 2>&1 &&
    grep -q "^control outputs known" "$work/reset.log"; then
    result=pass
  else
    result=FAIL
    status=1
  fi
  echo "gl reset from X: $result in $(($(date +%s) - start)) s"
}

# GL_CHECKS=test or reset runs one check alone, so the two can be scheduled apart on a busy machine
checks=${GL_CHECKS:-all}
case $checks in
  all | test) ;;
  reset)
    reset_check
    echo "gl full_occupancy $size orbit $orbit_bx: not run (GL_CHECKS=reset)"
    exit $status
    ;;
  *)
    echo "ERROR: GL_CHECKS must be all, test or reset" >&2
    exit 2
    ;;
esac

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
python3 dv/gl/split_netlist.py --top "$top" "${macros[@]/#/--macro=}" "$netlist" "$work/modules" >"$work/modules.txt"
cp dv/gl/dpf_gl_probe.v "$work/modules/"
echo dpf_gl_probe >>"$work/modules.txt"
rm -rf "$work/logic"
mkdir -p "$work/logic"
cp "${models[@]}" "$work/modules/"
cp "${models[@]}" "$work/logic/"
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
awk -v top="$top" 'index($0, "module " top "(") == 1 { sub(/\(/, "_netlist("); renamed = 1 }
  length($0) > 10000 { gsub(/ , /, " ,\n    ") }
  { print }
  END { exit !renamed }' "$work/logic/$top.v" >"$work/${top}_netlist.v" || converted=FAIL

# Units as libraries
# Verilated whole, the converted netlist takes over 15 GB just to parse. So every unit under the top is verilated
# and compiled on its own into a library (Verilator's protected-library flow), largest first, and the top
# instantiates their wrappers. The wrappers carry port names such as cands.valid unescaped, so every dotted name
# in them is escaped.
children() {
  awk -v module="$1" '$1 == module { $1 = ""; print }' "$work/modules.txt"
}
subtree() {
  echo "$1"
  for child in $(children "$1"); do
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

# A unit of more than unit_cells cells would take more memory than the machine has to spare, so its own cells are
# built with the top and each of its children becomes a library instead
cells() {
  subtree "$1" | sort -u | sed "s|.*|$work/modules/&.v|" | xargs cat | awk '/_ASAP7_75t_/ { n++ } END { print n + 0 }'
}
select_units() {
  local module
  for module in $(children "$1"); do
    if [ "$unit_cells" -gt 0 ] && [ -n "$(children "$module")" ] && [ "$(cells "$module")" -gt "$unit_cells" ]; then
      echo "split $module"
      select_units "$module"
    else
      echo "unit $module"
    fi
  done
}
select_units "$top" >"$work/units.txt"
mapfile -t split < <(awk '$1 == "split" { print $2 }' "$work/units.txt")
mapfile -t units < <(awk '$1 == "unit" { print $2 }' "$work/units.txt" |
  while read -r unit; do
    echo "$(subtree "$unit" | sort -u | sed "s|.*|$work/modules/&.v|" | xargs cat | wc -c) $unit"
  done | sort -k1,1nr | cut -d' ' -f2)
for module in "${split[@]}"; do
  awk 'length($0) > 10000 { gsub(/ , /, " ,\n    ") } { print }' "$work/logic/$module.v" >"$work/$module.v" ||
    converted=FAIL
done
mkdir -p "$work/lib"
for unit in "${units[@]}"; do
  wait_for_memory "${GL_UNIT_GB:-6}" || {
    echo "ERROR: less than ${GL_UNIT_GB:-6} GB available for the library of $unit" >&2
    break
  }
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

{
  echo "-Wno-fatal"
  for define in "${build[@]}" ORBIT_BX="$orbit_bx"; do
    echo "+define+DPF_NETLIST_$define"
  done
  for file in "${packages[@]}"; do
    echo "$root/$file"
  done
  echo "$work/${top}_netlist.v"
  for module in "${split[@]}"; do
    echo "$work/$module.v"
  done
  for unit in "${units[@]}"; do
    echo "$work/lib/$unit/$unit.sv"
    echo "$work/lib/$unit/lib$unit.a"
  done
  echo "$root/dv/gl/$top.sv"
} >"$work/gl.f"

# A build that outgrows the machine must fail instead of starving it
if [ $converted = pass ] && (
  ulimit -v $((${GL_MEMORY_GB:-20} * 1024 * 1024))
  RTL_F=$work/gl.f CHK_F='' BUILD_DIR=$work ORBIT_BX=$orbit_bx BUILD_JOBS=${BUILD_JOBS:-3} "${test_run[@]}"
) >"$work/full_occupancy.log" 2>&1; then
  result=pass
else
  result=FAIL
  status=1
fi
echo "gl full_occupancy $size orbit $orbit_bx: $result in $(($(date +%s) - start)) s"

if [ "$checks" = test ]; then
  echo "gl reset from X: not run (GL_CHECKS=test)"
else
  reset_check
fi
exit $status
