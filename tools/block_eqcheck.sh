#!/usr/bin/env bash
# ============================================================================
# block_eqcheck.sh : eqcheck of a routed block against its RTL
# ============================================================================
# tools/block_eqcheck.sh OUT_DIR NETLIST FILE_LIST TOP [NAME=VALUE ..]
# Writes the reference with gatesyn ref, the job file and OUT_DIR/result.rpt
# with the exit status of eqcheck. Libraries come from SYNTH_LIBS. Only exit
# 0 is a proof; 1 is a difference and 2 no answer. EQCHECK_RESET names an
# active-low reset, held for one edge, after which the designs are compared;
# without it the netlist must match from every power-up state. EQCHECK_X=any
# lets an x of the RTL (a read past the end of an array) match any value.
# EQCHECK_UNSET=paired compares both designs after that reset (mode reset,
# unset_registers: coupled). A register that the reset leaves unset then
# powers up equal to its partner in the other design, and one without a
# partner must never show at an output or a macro pin.
# EQCHECK_BOXES names modules laid out as hard blocks, which both designs keep
# as black boxes and compare at their pins.
# EQCHECK_HINTS names the folder of inner stages that the block's synthesis
# wrote (gatesyn -stages). It is copied in and given as hints, which guide
# the search for register partners and are not believed.
# EQCHECK_BUDGET_S caps the run's wall time (1800 s by default, since the
# channel was left undecided at 900 s on a loaded machine and proved in
# about 630 s of a longer run). EQCHECK_THREADS sets its threads (4).

set -u -o pipefail

if [ $# -lt 4 ]; then
  echo "usage: block_eqcheck.sh OUT_DIR NETLIST FILE_LIST TOP [NAME=VALUE ..]" >&2
  exit 1
fi
out_dir=$1
netlist=$2
file_list=$3
top=$4
shift 4

# eqcheck refuses paths through symbolic links and inputs in its own folder
rm -rf "$out_dir"
mkdir -p "$out_dir/in" "$out_dir/out"
out_dir=$(realpath "$out_dir")
if [ ! -f "$netlist" ]; then
  echo "eqcheck_exit none (no routed netlist $netlist)" > "$out_dir/result.rpt"
  exit 1
fi
netlist=$(realpath "$netlist")
file_list=$(realpath "$file_list")

mode=replace
unset_registers=""
case ${EQCHECK_UNSET:-} in
  "") ;;
  paired) mode=reset; unset_registers=coupled ;;
  picked) unset_registers=chosen_after_reset ;;
  *)
    echo "eqcheck_exit none (unknown EQCHECK_UNSET ${EQCHECK_UNSET})" > "$out_dir/result.rpt"
    exit 1 ;;
esac
if [ -n "$unset_registers" ] && { [ -z "${EQCHECK_RESET:-}" ] || [ "${EQCHECK_X:-}" = any ]; }; then
  echo "eqcheck_exit none (EQCHECK_UNSET needs EQCHECK_RESET and strict x)" > "$out_dir/result.rpt"
  exit 1
fi

expand_list() {
  local line
  while read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=${line%%#*}
    line=$(echo "$line" | xargs)
    [ -z "$line" ] && continue
    case $line in
      "-f "*) expand_list "${line#-f }" ;;
      *) realpath "$line" ;;
    esac
  done < "$1"
}

# ============================================================================
# Reference and netlist
# ============================================================================
lib_args=()
lib_list=""
for lib in $SYNTH_LIBS; do
  lib_args+=(--lib "$lib")
  lib_list+="${lib_list:+, }'$lib'"
done
param_args=()
for param in "$@"; do
  param_args+=("-G$param")
done
for box in ${EQCHECK_BOXES:-}; do
  param_args+=(--blackbox "$box")
done
mapfile -t sources < <(expand_list "$file_list")

if ! gatesyn ref --top "$top" "${lib_args[@]}" "${param_args[@]}" \
       -o "$out_dir/in/ref.v" --findings "$out_dir/in/findings.txt" \
       "${sources[@]}" > "$out_dir/ref.log" 2>&1; then
  echo "eqcheck_exit none (reference not written, log: $out_dir/ref.log)" > "$out_dir/result.rpt"
  exit 1
fi
cp "$netlist" "$out_dir/in/net.v"
if [ -n "${EQCHECK_HINTS:-}" ]; then
  if [ ! -f "$EQCHECK_HINTS/ladder.txt" ]; then
    echo "eqcheck_exit none (no stages in $EQCHECK_HINTS)" > "$out_dir/result.rpt"
    exit 1
  fi
  cp -r "$EQCHECK_HINTS" "$out_dir/in/stages"
fi

# ============================================================================
# Job
# ============================================================================
cat > "$out_dir/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: $mode
golden_x: $([ "${EQCHECK_X:-}" = any ] && echo dont_care || echo free)
coarse_cells: true
clock: ['i_clk']
budget_wall_s: ${EQCHECK_BUDGET_S:-1800}
threads: ${EQCHECK_THREADS:-4}
report_json: 'out/report.json'
log_file: 'out/eqcheck.log'
EOF
if [ -n "${EQCHECK_RESET:-}" ]; then
  printf 'reset: {%s: 0}\nreset_cycles: 1\n' "$EQCHECK_RESET" >> "$out_dir/job.yaml"
fi
if [ -n "$unset_registers" ]; then
  echo "unset_registers: $unset_registers" >> "$out_dir/job.yaml"
fi
if [ -n "${EQCHECK_HINTS:-}" ]; then
  echo "hints: ['in/stages']" >> "$out_dir/job.yaml"
fi

cd "$out_dir" || exit 1
start=$(date +%s)
eqcheck --config job.yaml > eqcheck.out 2>&1
status=$?
{
  echo "eqcheck_exit $status"
  echo "elapsed_s $(( $(date +%s) - start ))"
  if [ -n "${EQCHECK_RESET:-}" ]; then
    echo "eqcheck_reset $EQCHECK_RESET"
  fi
  if [ "${EQCHECK_X:-}" = any ]; then
    echo "eqcheck_x any"
  fi
  if [ -n "${EQCHECK_UNSET:-}" ]; then
    echo "eqcheck_unset $EQCHECK_UNSET"
  fi
  for box in ${EQCHECK_BOXES:-}; do
    echo "eqcheck_box $box"
  done
  if [ -n "${EQCHECK_HINTS:-}" ]; then
    echo "eqcheck_hints stages"
  fi
} > result.rpt
exit 0
