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

# shellcheck disable=SC2086
verilator dv/coverage/coverage.vlt --main --exe --timing --assert \
  --coverage-line --coverage-user --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
  -f "$filelist" --top-module "$top" $params "${objects[@]}" -LDFLAGS -lm \
  -Mdir "$dir/obj" -o "$dir/sim" >> "$log" 2>&1

# The test sequence of a top-level testbench becomes one function of several
# megabytes, which the C++ compiler takes far too long over when optimizing.
# Such files are compiled without optimization ahead of the rest, with the
# plain header in place of the precompiled one, whose flags would not match.
cd "$dir/obj"
make -s -f "V$top.mk" "V${top}__pch.h.fast.gch" "V${top}__pch.h.slow.gch" >> "$log" 2>&1
compile=$(make -s -f "V$top.mk" --eval 'cov-flags: ; @echo $(CXX) $(CXXFLAGS) $(CPPFLAGS)' cov-flags)
find . -name '*.cpp' ! -name '*__Slow*' -size +4M | while read -r source; do
  # shellcheck disable=SC2086
  $compile -O0 -include "V${top}__pch.h" -c "$source" -o "${source%.cpp}.o" >> "$log" 2>&1
done
make -f "V$top.mk" -j "$jobs" >> "$log" 2>&1

# A source edited while the build ran must make the next make build again.
touch -d "@$start" "$dir/sim"

# Sources of this build, for make
cd - > /dev/null
{
  printf '%s:' "$target"
  sed -e 's/^.*: //' "$dir/obj/V${top}__ver.d" | tr ' ' '\n' | grep -v '^/' | grep . | sort -u | tr '\n' ' '
  find rtl dv -name '*.f' | sort | tr '\n' ' '
  printf '%s\n' "$*"
} > "$dir/sources.mk"
