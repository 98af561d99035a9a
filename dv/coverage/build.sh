#!/usr/bin/env bash
# ============================================================================
# build.sh : one Verilator build of a testbench
# ============================================================================
# Usage: build.sh DIR TOP FILELIST JOBS "PARAMETERS" [C_SOURCE...]
# BUILD_KIND=coverage (default) adds line and cover-point coverage, and
# BUILD_KIND=plain leaves it out. BUILD_SLOTS names lock files, and the build
# waits until it holds one of them.
set -euo pipefail

target=$1/sim
dir=$1
top=$2
filelist=$3
jobs=$4
params=$5
shift 5

start=$(date +%s)
stamp=$(date +%s.%N)
mkdir -p "$dir/obj"
dir=$(cd "$dir" && pwd)
log=$dir/build.log
: > "$log"

# Build slot
for slot in ${BUILD_SLOTS:-}; do
  mkdir -p "$(dirname "$slot")"
done
if [ -n "${BUILD_SLOTS:-}" ]; then
  held=0
  while [ $held -eq 0 ]; do
    for slot in $BUILD_SLOTS; do
      exec 9>> "$slot"
      if flock -n 9; then held=1; break; fi
      exec 9>&-
    done
    [ $held -eq 1 ] || sleep 5
  done
  echo "slot $slot taken after $(( $(date +%s) - start )) s" >> "$log"
fi
slot_start=$(date +%s)

# C model as C, not C++
objects=()
include=$(verilator --getenv VERILATOR_ROOT)/include/vltstd
for source in "$@"; do
  object=$dir/$(basename "$source" .c).o
  gcc -O2 -c -I"$include" "$source" -o "$object" >> "$log" 2>&1
  objects+=("$object")
done

# Build speed
# Loops are unrolled only when short. Fully unrolled, the queue and checker
# loops over 64 entries gave single functions of several MB and more than
# half of the C++ of the top-level testbench. Verilator's two lifetime
# passes and its data-flow graph pass are turned off, because on the
# top-level testbench they took 170 s and 50 s of its 380 s and barely
# changed the output. With full unrolling and those passes on, Verilator
# itself passed 5 GB on the four-channel testbench. The C++ of the model is
# compiled at -O1, because at -O0 the loops of the channel run through
# helper calls and a four-channel run was ten times slower. The runtime
# library is small and takes -O2.
#
# The plain build of the performance runs unrolls loops of up to 64 passes
# and 4,000 statements in all, which takes the inner loops over the queue
# entries but not the loops around them. Left as a loop, the third index of
# the age-order checker's transitive check, whose body is empty at 64
# entries, still counted to 64 for every pair of entries and took about 30%
# of a four-channel run.
opt=${COV_OPT:--O1}
unroll=(--unroll-count 4 --unroll-stmts 200)
kind=()
if [ "${BUILD_KIND:-coverage}" = coverage ]; then
  kind=(dv/coverage/coverage.vlt --coverage-line --coverage-user)
else
  unroll=(--unroll-count 64 --unroll-stmts 4000)
fi
speed=("${unroll[@]}" -fno-life -fno-life-post -fno-dfg --output-split-cfuncs 500)

# shellcheck disable=SC2086
/usr/bin/time -f "verilator: %e s wall, %U s user" \
  verilator "${kind[@]}" --main --exe --timing --assert \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN "${speed[@]}" \
  -f "$filelist" --top-module "$top" $params "${objects[@]}" -LDFLAGS -lm \
  -Mdir "$dir/obj" -o "$dir/sim" >> "$log" 2>&1
verilated=$(date +%s)

/usr/bin/time -f "compile: %e s wall, %U s user" \
  make -C "$dir/obj" -f "V$top.mk" -j "$jobs" \
  OPT_FAST="$opt" OPT_SLOW=-O0 OPT_GLOBAL=-O2 >> "$log" 2>&1
echo "times: verilator $(( verilated - slot_start )) s, compile $(( $(date +%s) - verilated )) s" >> "$log"

# A source edited while the build ran must make the next make build again.
touch -d "@$stamp" "$dir/sim"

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
