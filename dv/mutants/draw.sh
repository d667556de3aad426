#!/usr/bin/env bash
# Draw mutant lines for the named units and append them to mutants.tsv
#
# usage: dv/mutants/draw.sh UNIT[:FILE[:LINES]]...
# A unit is the RTL in rtl/units/rbx_UNIT.v and rtl/units/rbx_UNIT_*.v, a shared module
# rtl/common/rbx_UNIT.v, or the top level rtl/rbx_UNIT.v. UNIT:FILE draws from that one file of
# the unit only. Every file drawn from gets at least one row and the unit at least MUTANT_MIN
# rows, half of them in control logic where the lines allow. Rows already in the table count, so
# a unit that has them gets only the missing ones and later draws only add rows. The draw is
# reproducible because shuf reads a byte stream seeded by the unit and file names.
#
# UNIT:FILE:LINES draws MUTANT_MIN rows from part of one file. LINES is a list of ranges
# (120-180,212-218) or else an extended regular expression that a line's code must match
# (ref_|switch). Only the unit's rows already on those lines count, and the seed takes LINES
# as well, so the same part gives the same rows.
set -eu

here=$(dirname "$0")
table=${MUTANT_TABLE:-$here/mutants.tsv}
operators=$here/operators.txt
minimum=${MUTANT_MIN:-6}
control_pattern='(^|[^a-z_])(if|case|casez)[ (]|\?|state|_en([^a-z]|$)|_enable|_valid|_ack|_pending|_lock|_start|_done|_busy'

# fixed byte stream for shuf --random-source
stream() {
  python3 -c '
import hashlib, sys
seed = sys.argv[1].encode()
for i in range(16384):
    sys.stdout.buffer.write(hashlib.sha256(seed + str(i).encode()).digest())
' "$1" 2>/dev/null
}

# "list": operators that change TEXT; "apply NAME": TEXT after that operator
mutate() {
  python3 - "$operators" "$@" <<'EOF'
import re, sys

def plus_one(m):
    width, base, digits = int(m.group(1)), m.group(2), m.group(3).replace("_", "")
    radix = {"d": 10, "h": 16, "b": 2}[base]
    value = (int(digits, radix) + 1) % (1 << width)
    text = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]
    return "%d'%s%s" % (width, base, text)

def index(m):
    n = int(m.group(1))
    return "[%d]" % (n - 1 if n > 0 else n + 1)

ops = []
for row in open(sys.argv[1]):
    if row.startswith("#") or not row.strip():
        continue
    name, pattern, replacement = row.rstrip("\n").split("\t")
    ops.append((name, re.compile(pattern), replacement))

def apply(op, text):
    name, pattern, replacement = op
    if replacement == "@plus_one":
        return pattern.sub(plus_one, text, count=1)
    if replacement == "@index":
        return pattern.sub(index, text, count=1)
    return pattern.sub(replacement, text, count=1)

mode, text = sys.argv[2], sys.argv[-1]
for op in ops:
    if mode == "list" and apply(op, text) != text:
        print(op[0])
    if mode == "apply" and op[0] == sys.argv[3]:
        print(apply(op, text))
EOF
}

# file, line and class of every code line that could carry a fault
candidates() {
  PATTERN=$control_pattern awk -v OFS='\t' '
    /\t/ { next }
    {
      text = $0
      sub(/\/\/.*/, "", text)
      gsub(/^ +| +$/, "", text)
    }
    text == "" || text ~ /^(module|endmodule|input|output|inout|integer|genvar|localparam|parameter|`|\.|\)|always|default|for |function|task)/ { next }
    text ~ /^(begin|end|else|else begin|end else|end else begin|endcase|endgenerate|endfunction|endtask|generate)$/ { next }
    text ~ /^(wire|reg) / && text !~ / = / { next }
    text ~ /rst_n|^\/\*|^\*/ { next }
    {
      class = text ~ ENVIRON["PATTERN"] ? "control" : "data"
      print FILENAME, FNR, class
    }' "$@"
}

# RTL files of a unit, generated constant tables left out
unit_files() {
  local file
  for file in rtl/units/rbx_"$1".v rtl/units/rbx_"$1"_*.v rtl/common/rbx_"$1".v rtl/rbx_"$1".v; do
    [ -f "$file" ] && ! head -n 1 "$file" | grep -qiE '^// *generated' && echo "$file"
  done
  return 0
}

# every source file a file list names, through its -f lines
expand_list() {
  local item
  [ -f "$1" ] || return 0
  sed -e 's/#.*//' "$1" | while read -r item rest; do
    case $item in
      -f | -F) expand_list "$rest" ;;
      +* | -* | "") ;;
      *) echo "$item" ;;
    esac
  done
}

# The test named in a new row: a unit test of the unit or of a module in the file, else the first
# unit test whose file list holds the file, else the first top-level test that does.
first_test() {
  local unit=$1 file=$2 name list dut pass modules
  modules=$(grep -oE '^\s*module\s+[A-Za-z0-9_]+' "$file" | awk '{ print $2 }')
  for pass in own unit top; do
    while read -r name list dut; do
      case $pass:$list in
        top:dv/tb/*) ;;
        top:* | *:dv/tb/*) continue ;;
      esac
      if [ $pass = own ]; then
        [[ $name == "$unit" || $name == "$unit"_* ]] || grep -qxF "$dut" <<<"$modules" || continue
      fi
      if expand_list "$list" | grep -qxF "$file"; then
        echo "$name"
        return
      fi
    done < <(sed 's/#.*//' dv/tests/tests.list | awk 'NF >= 3 {
      split($1, words, "_"); dut = "rbx_" words[1]
      for (i = 4; i <= NF; i++) if ($i ~ /^dut=/) dut = substr($i, 5)
      print $1, $2, dut }')
  done
  echo -
}

is_control() {
  grep -qE "$control_pattern" <<<"$1"
}

# whether a line of a file lies in LINES, by its ranges or by its code matching the expression
in_part() {
  local file=$1 line=$2 lines=$3 range text
  [ -n "$lines" ] || return 0
  if [[ $lines =~ ^[0-9]+-[0-9]+(,[0-9]+-[0-9]+)*$ ]]; then
    for range in ${lines//,/ }; do
      [ "$line" -lt "${range%-*}" ] || [ "$line" -gt "${range#*-}" ] || return 0
    done
    return 1
  fi
  text=$(sed -n "${line}p" "$file" | sed -e 's|//.*||')
  grep -qE -- "$lines" <<<"$text"
}

[ $# -gt 0 ] || {
  echo "usage: $0 UNIT[:FILE[:LINES]]...   (LINES: FIRST-LAST[,FIRST-LAST...] or a regular expression)" >&2
  exit 1
}
[ -f "$table" ] || printf 'id\tunit\tfile\tline\told\tnew\ttest\n' >"$table"
next_id=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")

for arg in "$@"; do
  unit=${arg%%:*}
  only=""
  lines=""
  [ "$arg" = "$unit" ] || only=${arg#*:}
  if [[ $only == *:* ]]; then
    lines=${only#*:}
    only=${only%%:*}
  fi
  files=$(unit_files "$unit")
  [ -z "$only" ] || files=$(grep -E "/${only%.v}\.v\$" <<<"$files" || true)
  [ -n "$files" ] || {
    echo "$arg: no RTL files" >&2
    exit 1
  }
  if [ -n "$lines" ] && [ "$(grep -c . <<<"$files")" != 1 ]; then
    echo "$arg: LINES needs one file" >&2
    exit 1
  fi
  seed=$unit${lines:+:$lines}

  # rows the unit has, in all and in control logic, on the lines drawn from
  unit_rows=$(awk -F'\t' -v u="$unit" '$2 == u' "$table" | while IFS=$'\t' read -r row; do
    IFS=$'\t' read -r _ _ row_file row_line _ <<<"$row"
    [ -z "$lines" ] || { [ "$row_file" = "$files" ] && in_part "$row_file" "$row_line" "$lines"; } || continue
    printf '%s\n' "$row"
  done)
  have=$(grep -c . <<<"$unit_rows" || true)
  have_control=0
  while IFS=$'\t' read -r _ _ _ _ old _; do
    [ -n "$old" ] || continue
    ! is_control "$old" || have_control=$((have_control + 1))
  done <<<"$unit_rows"

  # Each file of the unit gets its part of the minimum, rounded up. The rows missing from each
  # file drawn from are taken in turns, so that the control rows spread over the files.
  all_files=$(unit_files "$unit" | wc -l)
  [ -z "$lines" ] || all_files=1
  part=$(((minimum + all_files - 1) / all_files))
  plan=$(while read -r file; do
    rows=$(awk -F'\t' -v f="$file" '$3 == f' <<<"$unit_rows" | wc -l)
    for ((i = rows; i < part; i++)); do
      printf '%s\t%s\n' "$i" "$file"
    done
  done < <(shuf --random-source=<(stream "$seed:files") <<<"$files") |
    sort -s -t$'\t' -k1,1n | cut -f2)
  want=$(grep -c . <<<"$plan" || true)
  if [ "$want" -eq 0 ]; then
    echo "$arg: already drawn, skipped"
    continue
  fi
  control=$(((have + want + 1) / 2 - have_control))
  [ $control -ge 0 ] || control=0

  drawn=0
  left=$want
  while read -r file; do
    class=data
    [ $((2 * control)) -lt "$left" ] || class=control
    left=$((left - 1))
    done_row=0
    # fall back to the other class when one runs out in this file
    for pool in $class any; do
      while IFS=$'\t' read -r _ line line_class; do
        if awk -F'\t' -v f="$file" -v l="$line" '$3 == f && $4 == l { found = 1 } END { exit !found }' "$table"; then
          continue
        fi
        text=$(sed -n "${line}p" "$file" | sed -e 's|//.*||' -e 's/^ *//' -e 's/ *$//')
        ops=$(mutate list "$text")
        [ -n "$ops" ] || continue
        # constants are everywhere, so they are changed only where nothing else applies
        others=$(grep -vx const_plus_one <<<"$ops" || true)
        [ -z "$others" ] || ops=$others
        op=$(shuf -n 1 --random-source=<(stream "$unit:$file:$line") <<<"$ops")
        new=$(mutate apply "$op" "$text")
        printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" \
          "$text" "$new" "$(first_test "$unit" "$file")" >>"$table"
        echo "M$(printf %02d "$next_id") $unit $file:$line $line_class $op"
        next_id=$((next_id + 1))
        [ "$line_class" != control ] || control=$((control - 1))
        drawn=$((drawn + 1))
        done_row=1
        break
      done < <(candidates "$file" | awk -F'\t' -v c="$pool" 'c == "any" || $3 == c' |
        while IFS=$'\t' read -r candidate_file candidate_line candidate_class; do
          ! in_part "$candidate_file" "$candidate_line" "$lines" ||
            printf '%s\t%s\t%s\n' "$candidate_file" "$candidate_line" "$candidate_class"
        done | shuf --random-source=<(stream "$seed:$file:$pool"))
      [ $done_row = 0 ] || break
    done
    [ $done_row = 1 ] || echo "$unit: no line left to draw in $file" >&2
  done <<<"$plan"
  [ "$drawn" = "$want" ] || echo "$unit: only $drawn of $want rows could be drawn" >&2
done
