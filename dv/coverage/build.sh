#!/usr/bin/env bash
# ============================================================================
# build.sh : one Verilator coverage build of a testbench
# ============================================================================
# Usage: build.sh DIR TOP FILELIST JOBS "PARAMETERS" [C_SOURCE...]
set -euo pipefail

target=$1/sim
dir=$1
top=$2
filelist=$3
jobs=$4
params=$5
shift 5

start=$(date +%s)
mkdir -p "$dir/obj"
dir=$(cd "$dir" && pwd)
log=$dir/build.log
: > "$log"

# C model as C, not C++
objects=()
include=$(verilator --getenv VERILATOR_ROOT)/include/vltstd
for source in "$@"; do
  object=$dir/$(basename "$source" .c).o
  gcc -O2 -c -I"$include" "$source" -o "$object" >> "$log" 2>&1
  objects+=("$object")
done

# Build speed
# Verilator's own optimization took over ten minutes on the top-level
# testbench, so it is turned off. The C++ of the evaluation loop and the
# runtime library is compiled with COV_OPT, the run-once setup code without
# optimization. COV_OPT stays at -O0 until a higher level is timed against
# it, because the builds take most of the target's time. Testbench tasks stay inlined, because with -fno-inline-funcs
# the device model's self-test and the top-level reset test failed where
# they pass inlined.
opt=${COV_OPT:--O0}
speed=(-O0 --output-groups 8)

# shellcheck disable=SC2086
verilator dv/coverage/coverage.vlt --main --exe --timing --assert \
  --coverage-line --coverage-user --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN "${speed[@]}" \
  -f "$filelist" --top-module "$top" $params "${objects[@]}" -LDFLAGS -lm \
  -Mdir "$dir/obj" -o "$dir/sim" >> "$log" 2>&1

make -C "$dir/obj" -f "V$top.mk" -j "$jobs" \
  OPT_FAST="$opt" OPT_SLOW=-O0 OPT_GLOBAL="$opt" >> "$log" 2>&1

# A source edited while the build ran must make the next make build again.
touch -d "@$start" "$dir/sim"

# Sources of this build, for make
{
  printf '%s:' "$target"
  sed -e 's/^.*: //' "$dir/obj/V${top}__ver.d" | tr ' ' '\n' | grep -v '^/' | grep . | sort -u | tr '\n' ' '
  find rtl dv -name '*.f' | sort | tr '\n' ' '
  printf '%s\n' "$*"
} > "$dir/sources.mk"

# Only the executable is kept, because a top-level build leaves some
# hundreds of megabytes of generated C++ and objects.
rm -rf "$dir/obj"
