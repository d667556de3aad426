#!/usr/bin/env bash
# Apply rows of dv/mutants/mutants.tsv to a copy of rtl/ and run their tests in the simulator
#
# usage: dv/mutants/run.sh [ID...]     (no ids: the rows in dv/mutants/ci.list)
#        dv/mutants/run.sh --tests [ID...]     (the full campaign's tests of each row, nothing run)
# Each row runs against the test it names. With MUTANT_MODE=full (no ids: every row) it runs
# instead against the unit tests whose file list holds its file and then the top-level tests of
# every build that holds it, the builds with two uplink channels first, until one of them kills
# it. A file whose modules only the second channel instances skips the one-channel builds.
# MUTANT_SCOPE=unit leaves the top-level tests out.
set -u

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
ci_rows=${MUTANT_CI:-dv/mutants/ci.list}
known=${KNOWN_LIST:-dv/tests/known_issues.list}
durations=${TEST_DURATIONS:-dv/tests/durations.tsv}
mode=${MUTANT_MODE:-ci}
scope=${MUTANT_SCOPE:-all}
out=$(realpath -m "${MUTANT_OUT:-build/mutants}")
jobs=${JOBS:-$(nproc)}
results=${RESULTS:-}
root=$(pwd)
self=$(realpath "$0")

# one mutant: writes its verdict to $out/ID.result. TESTS is one test or several, run in turn
# until one kills the mutant. A build error or a wall-clock time-out is no kill.
one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 tests=$6
  local work=$out/$id verdict="" test result timed_out=""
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
    for test in $tests; do
      (cd "$work" && ENGINES=sim CHECK_BUILD=1 JOBS=1 TEST_OUT="$work/test" \
        RESULTS="" "$root/dv/tests/run.sh" "$test") >>"$work/run.log" 2>&1
      result=$(cat "$work/test/$test/sim.result" 2>/dev/null)
      if grep -qE "^(PASS   $test( |\$)|KNOWN  $test:)" "$work/run.log"; then
        continue
      elif grep -q "BUILD_ERROR" <<<"$result"; then
        verdict=BUILD_ERROR
      elif grep -q "timed out" <<<"$result"; then
        timed_out="$timed_out $test"
        continue
      elif grep -q "^FAIL   $test:" "$work/run.log"; then
        verdict="KILLED by $test"
      else
        verdict="NOT_RUN test $test, see $work/run.log"
      fi
      break
    done
    if [ -z "$verdict" ] && [ -n "$timed_out" ]; then
      verdict="TIMED_OUT in${timed_out}, no kill"
    elif [ -z "$verdict" ]; then
      verdict=SURVIVED
    fi
  fi
  echo "$verdict" >"$out/$id.result"
}

# every source file a file list names, through its -f lines
expand_list() {
  local item rest
  [ -f "$1" ] || return 0
  sed -e 's/#.*//' "$1" | while read -r item rest; do
    case $item in
      -f | -F) expand_list "$rest" ;;
      +* | -* | "") ;;
      *) echo "$item" ;;
    esac
  done
}

# modules that rbx_top instances only in the second channel's generate branch
channel1_modules() {
  awk '
    /begin : g_rx1/ { inside = 1 }
    /begin : g_no_rx1/ { inside = 0 }
    /^ *rbx_[a-z0-9_]+ +(#|u_)/ { if (inside) second[$1] = 1; else first[$1] = 1 }
    END { for (name in second) if (!(name in first)) print name }' rtl/rbx_top.v
}

# The tests of the full campaign for one file of a unit: the unit's own tests, the other unit
# tests whose file list holds the file, then the top-level tests with two uplink channels and
# those with one, each group shortest first by its simulator time. A file of channel 1 only
# leaves out the one-channel top level, where its modules are not built.
campaign_tests() {
  local file=$1 unit=$2 modules dual_only=1 module
  modules=" $(grep -oE '^\s*module\s+[A-Za-z0-9_]+' "$file" | awk '{ print $2 }' | tr '\n' ' ') "
  [ -n "${modules// /}" ] || dual_only=0
  for module in $modules; do
    grep -qxF "$module" <<<"$channel1_only" || dual_only=0
  done
  # the campaign runs in the simulator only
  sed 's/#.*//' dv/tests/tests.list | awk 'NF >= 3 {
      split($1, words, "_"); dut = "rbx_" words[1]
      for (i = 4; i <= NF; i++) {
        if ($i ~ /^dut=/) dut = substr($i, 5)
        if ($i ~ /^engines=/ && $i !~ /sim/) next
      }
      print $1, $2, dut }' |
    while read -r name list dut; do
      grep -qxF "$file" "$lists/$(tr '/' '_' <<<"$list")" || continue
      # a test that fails unmutated can kill nothing
      ! grep -q "^$name " "$known" 2>/dev/null || continue
      case $list in
        dv/tb/*) group=3 ;;
        *) group=1 ;;
      esac
      if [ $group = 3 ] && grep -q '^+define+RBX_CHANNELS=2' "$list"; then
        group=2
      fi
      [ $group = 3 ] && [ $dual_only = 1 ] && continue
      [ $group = 1 ] || [ "$scope" != unit ] || continue
      if [ $group = 1 ] && { [[ $name == "$unit" || $name == "$unit"_* ]] || [[ $modules == *" $dut "* ]]; }; then
        group=0
      fi
      seconds=$(awk -v n="$name" '$1 == n && $2 == "sim" { print $3; exit }' "$durations" 2>/dev/null)
      echo "$group ${seconds:-600} $name"
    done | sort -k1,1n -k2,2n -k3,3 | awk '{ printf "%s ", $3 }'
}

if [ "${1:-}" = --one ]; then
  shift
  one "$@"
  exit 0
fi
list_only=""
if [ "${1:-}" = --tests ]; then
  shift
  list_only=1
  mode=full
fi

mkdir -p "$out"
want=" $* "
if [ $# = 0 ] && [ "$mode" != full ]; then
  want=" $(sed -e 's/#.*//' "$ci_rows" 2>/dev/null | tr -s ' \n' ' ') "
fi
rows=$(awk -F'\t' -v want="$want" '
  /^#/ || NF == 0 || $1 == "id" { next }
  want != "  " && index(want, " " $1 " ") == 0 { next }
  { print }' "$table")

# the full campaign's tests for each row, from the file lists of tests.list
if [ "$mode" = full ]; then
  lists=$out/lists
  mkdir -p "$lists"
  channel1_only=$(channel1_modules)
  for list in $(sed 's/#.*//' dv/tests/tests.list | awk 'NF >= 3 { print $2 }' | sort -u); do
    expand_list "$list" >"$lists/$(tr '/' '_' <<<"$list")"
  done
  rows=$(while IFS=$'\t' read -r id unit file line old new test; do
    tests=$(campaign_tests "$file" "$unit")
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$old" "$new" "${tests:-$test}"
  done <<<"$rows")
fi
if [ -n "$list_only" ]; then
  awk -F'\t' '{ print $1 ":", $7 }' <<<"$rows"
  exit 0
fi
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

# rows whose first test is longest start first, so that the last to end is a short one
rm -f "$out"/*.result
while IFS=$'\t' read -r id _ file line old new tests; do
  seconds=$(awk -v n="${tests%% *}" '$1 == n && $2 == "sim" { print $3; exit }' "$durations" 2>/dev/null)
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "${seconds:-600}" "$id" "$file" "$line" "$old" "$new" "$tests"
done <<<"$rows" | sort -t$'\t' -k1,1nr |
  awk -F'\t' '{ printf "%s\n%s\n%s\n%s\n%s\n%s\n", $2, $3, $4, $5, $6, $7 }' |
  xargs -d '\n' -n 6 -P "$jobs" "$self" --one

while IFS=$'\t' read -r id unit file line old new test; do
  verdict=$(cat "$out/$id.result" 2>/dev/null || echo "NOT_RUN")
  case $verdict in
    KILLED*)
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
  [ "$mode" != full ] || test="$(wc -w <<<"$test") tests"
  report=$(printf '%-6s %s %s %s:%s %s: %s' "$status" "$id" "$unit" "$file" "$line" "$test" "$verdict")
  echo "$report"
  [ -n "$results" ] && echo "$report" >>"$results"
done <<<"$rows"

# killed, survived and equivalent rows of each unit. A row with an eqy proof in dv/mutants/equiv,
# or listed as a proved equivalent survivor, counts as equivalent whatever its run gave.
while IFS=$'\t' read -r id unit _; do
  verdict=$(cat "$out/$id.result" 2>/dev/null || echo NOT_RUN)
  if [ -f "dv/mutants/equiv/$id.eqy" ] || grep -q "^$id mutant survives: equivalent" "$known" 2>/dev/null; then
    echo "$unit equivalent"
  else
    echo "$unit ${verdict%% *}"
  fi
done <<<"$rows" | awk '
  { unit[$1] = 1; count[$1, $2]++ }
  END {
    printf "%-12s %7s %9s %11s %6s\n", "unit", "killed", "survived", "equivalent", "other"
    for (u in unit) {
      other = 0
      for (key in count) {
        split(key, part, SUBSEP)
        if (part[1] == u && part[2] != "KILLED" && part[2] != "SURVIVED" && part[2] != "equivalent") other += count[key]
      }
      printf "%-12s %7d %9d %11d %6d\n", u, count[u, "KILLED"], count[u, "SURVIVED"], count[u, "equivalent"], other
    }
  }' | (read -r header; echo "$header"; sort) | tee "$out/units.txt"

[ $known_count -gt 0 ] && echo "$known_count survivors waived or listed as known issues"
echo "$passed passed, $failed failed"
[ $failed = 0 ]
