#!/usr/bin/env bash
# Apply each row of dv/mutants/mutants.tsv to a copy of rtl/ and run its test
#
# usage: dv/mutants/run.sh [ID...]     (no ids: every row)
set -u

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
known=${KNOWN_LIST:-dv/tests/known_issues.list}
out=$(realpath -m "${MUTANT_OUT:-build/mutants}")
jobs=${JOBS:-$(nproc)}
results=${RESULTS:-}
root=$(pwd)
self=$(realpath "$0")

# one mutant: writes its verdict to $out/ID.result
one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local work=$out/$id verdict
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$root/rtl" "$work/rtl"
  for entry in "$root"/* "$root"/.[!.]*; do
    case ${entry##*/} in
      rtl | build | .git) ;;
      *) ln -s "$entry" "$work/${entry##*/}" ;;
    esac
  done

  if [ ! -f "$work/$file" ] || [[ $file != rtl/* ]]; then
    verdict="NOT_FOUND file $file"
  elif ! OLD=$old NEW=$new LINE=$line awk '
      NR == ENVIRON["LINE"] {
        at = index($0, ENVIRON["OLD"])
        if (at == 0) { found = 0; print; next }
        found = 1
        $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"]))
      }
      { print }
      END { exit found ? 0 : 1 }' "$work/$file" >"$work/mutated" 2>/dev/null; then
    verdict="NOT_FOUND old text at $file:$line"
  else
    mv "$work/mutated" "$work/$file"
    (cd "$work" && ENGINES=sim CHECK_BUILD=1 JOBS=1 TEST_OUT="$work/test" \
      RESULTS="" "$root/dv/tests/run.sh" "$test") >"$work/run.log" 2>&1
    if grep -qE "^PASS   $test( |\$)" "$work/run.log"; then
      verdict=SURVIVED
    elif grep -q "BUILD_ERROR" "$work/test/$test/sim.result" 2>/dev/null; then
      verdict=BUILD_ERROR
    elif grep -q "^FAIL   $test:" "$work/run.log"; then
      verdict=KILLED
    else
      verdict="NOT_RUN test $test, see $work/run.log"
    fi
  fi
  echo "$verdict" >"$out/$id.result"
}

if [ "${1:-}" = --one ]; then
  shift
  one "$@"
  exit 0
fi

mkdir -p "$out"
rows=$(awk -F'\t' -v want=" $* " '
  /^#/ || NF == 0 || $1 == "id" { next }
  want != "  " && index(want, " " $1 " ") == 0 { next }
  { print }' "$table")
if [ -z "$rows" ]; then
  echo "no mutants in $table"
  echo "0 passed, 0 failed"
  exit 0
fi

waived=$(awk -F'\t' '!/^#/ && NF >= 2 && $1 != "id" { print $1 }' "$waivers" 2>/dev/null)
failed=0
passed=0
known_count=0
if [ "$(printf '%s' "$waived" | grep -c .)" -gt 2 ]; then
  echo "FAIL   waivers: more than two rows in $waivers"
  [ -n "$results" ] && echo "FAIL   mutant waivers: more than two" >>"$results"
  failed=1
fi

rm -f "$out"/*.result
awk -F'\t' '{ printf "%s\n%s\n%s\n%s\n%s\n%s\n", $1, $3, $4, $5, $6, $7 }' <<<"$rows" |
  xargs -d '\n' -n 6 -P "$jobs" "$self" --one

while IFS=$'\t' read -r id unit file line old new test; do
  verdict=$(cat "$out/$id.result" 2>/dev/null || echo "NOT_RUN")
  case $verdict in
    KILLED)
      passed=$((passed + 1))
      status=PASS
      ;;
    SURVIVED)
      if grep -qx "$id" <<<"$waived"; then
        known_count=$((known_count + 1))
        status=KNOWN
        verdict="SURVIVED (waived)"
      elif grep -q "^$id " "$known" 2>/dev/null; then
        known_count=$((known_count + 1))
        status=KNOWN
        verdict="SURVIVED (listed known issue)"
      else
        failed=$((failed + 1))
        status=FAIL
      fi
      ;;
    *)
      failed=$((failed + 1))
      status=FAIL
      ;;
  esac
  report=$(printf '%-6s %s %s %s:%s %s: %s' "$status" "$id" "$unit" "$file" "$line" "$test" "$verdict")
  echo "$report"
  [ -n "$results" ] && echo "$report" >>"$results"
done <<<"$rows"

[ $known_count -gt 0 ] && echo "$known_count survivors waived or listed as known issues"
echo "$passed passed, $failed failed"
[ $failed = 0 ]
