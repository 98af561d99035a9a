#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw mutant lines and faults into the table
# ============================================================================
# Usage: dv/mutants/draw.sh [--since COMMIT] [SEED [COUNT]]
# Reads the RTL as committed at HEAD. A later draw with another seed only
# appends rows, and skips lines already in the table. With --since, only
# lines added or changed between COMMIT and HEAD are drawn.
set -euo pipefail
export LC_ALL=C
cd "$(dirname "$0")/../.."

since=
if [ "${1:-}" = --since ]; then
  since=${2:?"draw.sh: --since needs a commit"}
  git rev-parse --verify -q "$since^{commit}" >/dev/null ||
    { echo "draw.sh: no commit $since" >&2; exit 1; }
  shift 2
fi
seed=${1:-evora-nmp-mutants}
count=${2:-30}
table=dv/mutants/mutants.tsv

# ============================================================================
# Units and their tests
# ============================================================================
unit_of() {
  case $1 in
    rtl/host/*)                          echo host ;;
    rtl/amap/*)                          echo amap ;;
    rtl/common/*)                        echo common ;;
    rtl/chan/evn_sched*.sv)              echo sched ;;
    rtl/chan/evn_cmdarb*.sv | rtl/chan/evn_refresh*.sv) echo cmdref ;;
    rtl/rob/*)                           echo rob ;;
    rtl/pool/*)                          echo pool ;;
    rtl/ecc/*)                           echo ecc ;;
    rtl/top/*)                           echo top ;;
  esac
}

test_of() {
  local fragment=dv/unit/$1/tests.mk
  if [ -f "$fragment" ]; then
    awk '$1 == "TESTS" && $2 == "+=" { print $3; exit }' "$fragment"
  else
    echo top_smoke
  fi
}

# ============================================================================
# Fixed operator list
# ============================================================================
# A line takes the first operator below that it holds, and the class of that
# entry. Binary operators need a space on each side, as formatted RTL has, so
# index arithmetic inside part selects is never drawn. Ranges, cast widths,
# strings and comments are masked before the search.
read -r -d '' operators <<'AWK' || true
function op(class, kind, pattern, offset, length_, text) {
  count++
  CLASS[count] = class; KIND[count] = kind; PATTERN[count] = pattern
  OFFSET[count] = offset; LENGTH[count] = length_; TEXT[count] = text
}

function fill(n,   s) { s = ""; while (n-- > 0) s = s "#"; return s }

function mask(s,   p) {
  while (match(s, /"[^"]*"/)) s = substr(s, 1, RSTART - 1) fill(RLENGTH) substr(s, RSTART + RLENGTH)
  while (match(s, /\/\*.*\*\//)) s = substr(s, 1, RSTART - 1) fill(RLENGTH) substr(s, RSTART + RLENGTH)
  if ((p = index(s, "//")) > 0) s = substr(s, 1, p - 1) fill(length(s) - p + 1)
  while (match(s, /\[[^][]*:[^][]*\]/)) s = substr(s, 1, RSTART - 1) fill(RLENGTH) substr(s, RSTART + RLENGTH)
  while (match(s, /\([^()]*\)'/)) s = substr(s, 1, RSTART - 1) fill(RLENGTH) substr(s, RSTART + RLENGTH)
  return s
}

# A nonblocking assignment is the first <= after a plain target, which a
# case label may precede.
function target(s) {
  while (match(s, /\[[^][]*\]/)) s = substr(s, 1, RSTART - 1) substr(s, RSTART + RLENGTH)
  sub(/^[ ]*[A-Za-z0-9_']+[ ]*:/, "", s)
  return s ~ /^[ ]*[A-Za-z_][A-Za-z0-9_.#]*[ ]*$/
}

function next_at(s, k, from,   rest, p) {
  rest = substr(s, from)
  if (KIND[k] == "text") { p = index(rest, PATTERN[k]); return p ? from + p - 1 : 0 }
  return match(rest, PATTERN[k]) ? from + RSTART - 1 : 0
}

# A fill constant that is the whole value of an assignment is mostly a
# default that later lines override, so it is left out to avoid drawing
# equivalent faults.
function fill_value(s, p,   before) {
  before = substr(s, 1, p - 1)
  if (substr(s, p + 2) !~ /^[ ]*;[ #]*$/ || !sub(/[ ]*<?=[ ]*$/, "", before)) return 0
  return target(before)
}

function find(s, k,   p) {
  for (p = next_at(s, k, 1); p; p = next_at(s, k, p + 1)) {
    if (PATTERN[k] == " <= " && target(substr(s, 1, p - 1))) continue
    if (OFFSET[k] && fill_value(s, p + OFFSET[k])) continue
    return p + OFFSET[k]
  }
  return 0
}

function trim(s) { sub(/^[ ]+/, "", s); sub(/[ ]+$/, "", s); return s }

BEGIN {
  op("control", "text",  " && ",           0, 4, " || ")
  op("control", "text",  " || ",           0, 4, " && ")
  op("control", "text",  " == ",           0, 4, " != ")
  op("control", "text",  " != ",           0, 4, " == ")
  op("control", "text",  " >= ",           0, 4, " > ")
  op("control", "text",  " <= ",           0, 4, " < ")
  op("control", "text",  " > ",            0, 3, " >= ")
  op("control", "text",  " < ",            0, 3, " <= ")
  op("control", "regex", "![^=]",          0, 1, "")
  op("data",    "text",  " + ",            0, 3, " - ")
  op("data",    "text",  " - ",            0, 3, " + ")
  op("data",    "text",  " << ",           0, 4, " >> ")
  op("data",    "text",  " >> ",           0, 4, " << ")
  op("data",    "text",  " ^ ",            0, 3, " | ")
  op("data",    "text",  " & ",            0, 3, " | ")
  op("data",    "text",  " | ",            0, 3, " & ")
  op("data",    "regex", "~[^&|^]",        0, 1, "")
  op("control", "text",  "1'b1",           0, 4, "1'b0")
  op("control", "text",  "1'b0",           0, 4, "1'b1")
  op("data",    "regex", "[^A-Za-z0-9_#]'1", 1, 2, "'0")
  op("data",    "regex", "[^A-Za-z0-9_#]'0", 1, 2, "'1")
}

# Assertion code under `ifndef SYNTHESIS
/^[ ]*`if(n)?def/ { if (skip) depth++; else if ($0 ~ /`ifndef[ ]+SYNTHESIS/) { skip = 1; depth = 0 }; next }
/^[ ]*`endif/     { if (skip && depth) depth--; else skip = 0; next }
skip              { next }

{ text = mask($0); match($0, /^[ ]*/); indent = RLENGTH }

# Reset branches
in_reset          { if ($0 ~ /^[ ]*end/ && indent == reset_indent) in_reset = 0; next }
text ~ /^[ ]*if \(!i_rst_n\) begin[ #]*$/ { in_reset = 1; reset_indent = indent; next }

# Assertions and system tasks, to the end of the statement
statement || text ~ /(^|[^A-Za-z0-9_])(assert|assume|cover|\$fatal|\$error|\$warning|\$info|\$display)([^A-Za-z0-9_]|$)/ {
  statement = (text !~ /;/); next
}

# Declarations, headers, port lists, loops and generate blocks
text ~ /^[ ]*(input|output|inout|logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|typedef|import|module|endmodule|package|function|task)([^A-Za-z0-9_]|$)/ { next }
text ~ /^[ ]*([.)]|#\(|for[ ]*\()/ || text ~ /begin[ ]*:[ ]*[A-Za-z_]/ { next }
/\t/ { next }

{
  for (k = 1; k <= count; k++) {
    if ((p = find(text, k)) == 0) continue
    mutant = substr($0, 1, p - 1) TEXT[k] substr($0, p + LENGTH[k])
    print unit "\t" file "\t" NR "\t" CLASS[k] "\t" trim($0) "\t" trim(mutant)
    next
  }
}
AWK

# ============================================================================
# Candidate lines
# ============================================================================
# One line per candidate: unit, file, line, class, old text, new text.
candidates() {
  local file unit
  for file in $(git ls-tree -r --name-only HEAD rtl | grep '\.sv$'); do
    unit=$(unit_of "$file")
    [ -n "$unit" ] || continue
    git show "HEAD:$file" | awk -v unit="$unit" -v file="$file" "$operators"
  done
}

# Lines of HEAD added or changed since a commit, as file and line
changed_lines() {
  git diff -U0 --no-color --no-renames "$1" HEAD -- rtl | awk '
    /^\+\+\+ / { file = substr($0, 7); next }
    /^@@ / {
      split($3, span, ","); first = substr(span[1], 2) + 0
      lines = (2 in span) ? span[2] + 0 : 1
      for (i = 0; i < lines; i++) print file "\t" first + i
    }'
}

# Candidates on the changed lines only, when a commit is given
limit_lines() {
  if [ -z "$since" ]; then
    cat
  else
    awk -F'\t' 'FILENAME == ARGV[1] { changed[$0] = 1; next } (($2 "\t" $3) in changed)' \
      <(changed_lines "$since") -
  fi
}

# ============================================================================
# Shares per unit and class
# ============================================================================
# Each class gets half the rows, split over the units by their candidate
# counts with largest remainders. A unit left with no row takes one from the
# unit furthest above its quota.
shares() {
  awk -F'\t' -v half=$((count / 2)) '
    !($1 in seen) { seen[$1] = 1; unit[++units] = $1 }
    { n[$1, $4]++; total[$4]++ }
    END {
      split("control data", class, " ")
      for (k = 1; k <= 2; k++) {
        c = class[k]; given = 0
        for (i = 1; i <= units; i++) {
          u = unit[i]; q[u, c] = half * n[u, c] / total[c]
          seats[u, c] = int(q[u, c]); given += seats[u, c]
        }
        for (; given < half; given++) {
          best = unit[1]
          for (i = 2; i <= units; i++)
            if (q[unit[i], c] - seats[unit[i], c] > q[best, c] - seats[best, c]) best = unit[i]
          seats[best, c]++
        }
      }
      for (i = 1; i <= units; i++) {
        u = unit[i]
        if (seats[u, "control"] + seats[u, "data"] > 0) continue
        c = (q[u, "control"] >= q[u, "data"]) ? "control" : "data"
        donor = ""
        for (j = 1; j <= units; j++) {
          v = unit[j]
          if (seats[v, c] > 1 && (donor == "" || seats[v, c] - q[v, c] > seats[donor, c] - q[donor, c]))
            donor = v
        }
        if (donor != "") { seats[donor, c]--; seats[u, c]++ }
      }
      for (i = 1; i <= units; i++)
        for (k = 1; k <= 2; k++) print unit[i] "\t" class[k] "\t" seats[unit[i], class[k]]
    }'
}

random_bytes() {
  openssl enc -aes-256-ctr -md sha256 -pass pass:"$1" -nosalt </dev/zero 2>/dev/null
}

# ============================================================================
# Draw
# ============================================================================
[ $((count % 2)) -eq 0 ] || { echo "draw.sh: COUNT must be even" >&2; exit 1; }

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

candidates | limit_lines | sort -u >"$work/all"
touch "$work/taken"
[ -f "$table" ] && awk -F'\t' '!/^#/ && NF >= 8 { print $3 "\t" $6 }' "$table" >"$work/taken"
awk -F'\t' 'FILENAME == ARGV[1] { taken[$0] = 1; next } !(($2 "\t" $5) in taken)' \
  "$work/taken" "$work/all" >"$work/free"
shares <"$work/free" >"$work/shares"

if [ ! -s "$table" ]; then
  {
    printf '# %s\n' "$(printf '=%.0s' {1..76})"
    printf '# mutants.tsv : deliberate RTL faults for mutation testing\n'
    printf '# %s\n' "$(printf '=%.0s' {1..76})"
    printf '# Each row is a deliberate test bug. It is applied only to a copy of the\n'
    printf '# RTL, and the product never carries it.\n'
    printf '# id\tunit\tfile\tline\tclass\told\tnew\ttest\n'
  } >"$table"
fi
last=$(awk -F'\t' '!/^#/ && NF >= 8 { sub(/^m/, "", $1); if ($1 + 0 > n) n = $1 + 0 } END { print n + 0 }' "$table")

shuf --random-source=<(random_bytes "$seed") "$work/free" |
  awk -F'\t' 'FILENAME == ARGV[1] { want[$1, $2] = $3; next }
    got[$1, $4] < want[$1, $4] { got[$1, $4]++; print }' "$work/shares" - |
  sort -t$'\t' -k1,1 -k2,2 -k3,3n |
  while IFS=$'\t' read -r unit file line class old new; do
    last=$((last + 1))
    printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' \
      "$last" "$unit" "$file" "$line" "$class" "$old" "$new" "$(test_of "$unit")"
  done >>"$table"

awk -F'\t' '!/^#/ { print $2 "\t" $5 }' "$table" | sort | uniq -c
