#!/usr/bin/env bash
# Verilator testbench build: build_sim.sh DIR TOP [VERILATOR_ARGUMENT...], binary DIR/VTOP
set -euo pipefail
cd "$(dirname "$0")/.."
dir=$(realpath -m "$1")
top=$2
shift 2
mkdir -p "$dir"

# Runs of one build share it, so they queue here
exec 9>"$dir/.lock"
flock 9

failed() {
  rm -f "$dir/V$top"
  tail -n 40 "$dir/build.log" >&2
  echo "ERROR: build failed, see $dir/build.log" >&2
  exit 1
}

# Verilator skips its run when the command and every input are unchanged, and make then finds nothing
# to do, so a build that is up to date costs well under a second
verilator --cc --exe --main --timing --assert -O2 \
  --x-assign unique --x-initial unique --timescale 1ns/1ps \
  --top-module "$top" "$@" --Mdir "$dir/obj" -o "$dir/V$top" >"$dir/build.log" 2>&1 || failed

# The generated C++ is compiled with -O0 unless SIM_OPT asks for more. Make does not see a change of
# flags, so the objects go when the level changes.
opt=${SIM_OPT:--O0}
if [ "$(cat "$dir/obj/opt" 2>/dev/null)" != "$opt" ]; then
  rm -f "$dir"/obj/*.gch "$dir"/obj/*.o "$dir"/obj/*.a "$dir/V$top"
  echo "$opt" >"$dir/obj/opt"
fi
make_args=(-C "$dir/obj" -f "V$top.mk" OPT_FAST="$opt" OPT_SLOW=-O0 OPT_GLOBAL="$opt")
if ! make -q "${make_args[@]}" >/dev/null 2>&1; then
  # Files emptied below must be made again before anything is compiled or linked against them
  find "$dir/obj" -maxdepth 1 \( -name '*.gch' -o -name '*.o' -o -name '*.a' \) -size 0 -delete
  make "${make_args[@]}" -j "${BUILD_JOBS:-$(nproc)}" >>"$dir/build.log" 2>&1 || failed
fi

# The precompiled headers, objects and archive are most of a build folder (150 MB of 155 MB for a small
# testbench, 230 MB of 280 MB for a top level). They are emptied once the binary is linked, with their
# times kept, so that make still finds an unchanged build up to date.
for file in "$dir"/obj/*.gch "$dir"/obj/*.o "$dir"/obj/*.a; do
  [ -s "$file" ] || continue
  touch -r "$file" "$file.time"
  : >"$file"
  touch -r "$file.time" "$file"
  rm -f "$file.time"
done
