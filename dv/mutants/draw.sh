#!/usr/bin/env bash
# Draw mutant lines for the named units and append them to mutants.tsv
#
# usage: dv/mutants/draw.sh UNIT...
# A unit that already has rows is skipped, so later draws only add rows. The
# draw is reproducible because shuf reads a byte stream seeded by the unit name.
set -eu

here=$(dirname "$0")
table=${MUTANT_TABLE:-$here/mutants.tsv}
operators=$here/operators.txt

# rows and control-logic rows of each unit's share of the 30
share() {
  case $1 in
    ddc | acq | tcd) echo "3 2" ;;
    agc | cpll | rdll) echo "3 1" ;;
    xnco | racq | rgen | dlmod | meas | regs) echo "2 1" ;;
    *) return 1 ;;
  esac
}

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
  awk -v OFS='\t' '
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
      class = text ~ /(^|[^a-z_])(if|case|casez)[ (]|\?|state|_en([^a-z]|$)|_enable|_valid|_ack|_pending|_lock|_start|_done|_busy/ ? "control" : "data"
      print FILENAME, FNR, class
    }' "$@"
}

[ $# -gt 0 ] || {
  echo "usage: $0 UNIT..." >&2
  exit 1
}
[ -f "$table" ] || printf 'id\tunit\tfile\tline\told\tnew\ttest\n' >"$table"
next_id=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")

for unit in "$@"; do
  read -r rows control < <(share "$unit") || {
    echo "unknown unit $unit" >&2
    exit 1
  }
  # A unit that has its share is skipped. One that lost rows because their lines are gone gets
  # only the missing rows, control ones first where its control share is short.
  read -r have have_control < <(awk -F'\t' -v u="$unit" '
    $2 == u {
      n++
      if ($5 ~ /(^|[^a-z_])(if|case|casez)[ (]|\?|state|_en([^a-z]|$)|_enable|_valid|_ack|_pending|_lock|_start|_done|_busy/) c++
    }
    END { print n + 0, c + 0 }' "$table")
  if [ "$have" -ge "$rows" ]; then
    echo "$unit: already drawn, skipped"
    continue
  fi
  rows=$((rows - have))
  control=$((control > have_control ? control - have_control : 0))
  [ $control -le $rows ] || control=$rows
  # generated constant tables are left out
  files=$(for file in rtl/units/rbx_"$unit".v rtl/units/rbx_"$unit"_*.v; do
    [ -f "$file" ] && ! head -n 1 "$file" | grep -qiE '^// *generated' && echo "$file"
  done || true)
  [ -n "$files" ] || {
    echo "$unit: no RTL files in rtl/units" >&2
    exit 1
  }
  test_name=$(sed 's/#.*//' dv/tests/tests.list 2>/dev/null |
    awk -v u="$unit" '$1 ~ "^(rbx_)?" u "(_|$)" { print $1; exit }')
  all=$(candidates $files)

  drawn=0
  for class in control data; do
    want=$control
    [ $class = data ] && want=$((rows - drawn))
    # fall back to the other class when one runs out
    for pool in "$class" any; do
      [ $want -gt 0 ] || break
      while IFS=$'\t' read -r file line _; do
        [ $want -gt 0 ] || break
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
          "$text" "$new" "${test_name:--}" >>"$table"
        echo "M$(printf %02d "$next_id") $unit $file:$line $op"
        next_id=$((next_id + 1))
        want=$((want - 1))
        drawn=$((drawn + 1))
      done < <(awk -F'\t' -v c="$pool" 'c == "any" || $3 == c' <<<"$all" |
        shuf --random-source=<(stream "$unit:$pool"))
    done
  done
  [ $drawn = "$rows" ] || echo "$unit: only $drawn of $rows lines could be drawn" >&2
done
