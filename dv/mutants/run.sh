#!/usr/bin/env bash
# ============================================================================
# run.sh : apply one mutant to a copy and run its test
# ============================================================================
# Usage: dv/mutants/run.sh ID
# Prints one line, "ID UNIT RESULT TEST", where RESULT is killed, survived,
# build-error, line-gone, time-out or no-test. Only killed exits with 0.
set -uo pipefail
cd "$(dirname "$0")/../.."

id=$1
# Wall-clock limit of one row. It only ends a hung run, and a row that
# reaches it is not killed. The rows run beside the tests and the
# performance runs of make test, where a four-channel base run took up to
# 1,200 s on a loaded machine, so the limit is an hour.
limit=${MUTANT_TIMEOUT:-3600}
copy=${MUTANT_DIR:-build/mutants}/$id

IFS=$'\t' read -r _ unit file line _ old new test _ \
  < <(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' dv/mutants/mutants.tsv)
[ -n "${test:-}" ] || { echo "$id no such row"; exit 1; }
test=${MUTANT_TEST:-$test}

report() {
  echo "$id $unit $1 $test"
  [ "$1" = killed ]
  exit
}

# ============================================================================
# Copy and fault
# ============================================================================
rm -rf "$copy"
mkdir -p "$copy"
rsync -a --exclude="/build*" --exclude=/.git ./ "$copy/"

# The old text is sought over the whole file and the match nearest the
# recorded line wins, because edits above it move the line.
OLD=$old NEW=$new awk -v at="$line" '
  { text[NR] = $0; body = $0; sub(/^[ ]+/, "", body); sub(/[ ]+$/, "", body)
    if (body == ENVIRON["OLD"] && (!best || (NR - at) ^ 2 < (best - at) ^ 2)) best = NR }
  END {
    if (!best) exit 3
    match(text[best], /^[ ]*/)
    text[best] = substr(text[best], 1, RLENGTH) ENVIRON["NEW"]
    for (i = 1; i <= NR; i++) print text[i]
  }' "$file" >"$copy/$file" || report line-gone

# ============================================================================
# Build and test
# ============================================================================
# The mutated design must first pass the same elaboration check as the
# product, so a fault that does not build is never taken for a failing test.
make -C "$copy" -s BUILD=build elab-one_channel >"$copy/elab.log" 2>&1 || report build-error

# The first error already fails the test, so the run ends there. The test
# runs in the simulator of make test, which compiles a changed copy in
# seconds where a Verilator build of the testbench takes minutes. Its run on
# the unchanged RTL, which the row waits for, may have been in Verilator.
timeout -k 10 "$limit" make -C "$copy" BUILD=build SIM_ERROR_LIMIT=1 TEST_VERILATOR=0 "build/test/$test.status" \
  >"$copy/make.log" 2>&1
case $? in
  0)       ;;
  124|137) report time-out ;;
  *)       report no-test ;;
esac

case $(cat "$copy/build/test/$test.status" 2>/dev/null) in
  fail) report killed ;;
  pass) report survived ;;
  *)    report no-test ;;
esac
