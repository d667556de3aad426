#!/usr/bin/env bash
# Run the tests of dv/tests/tests.list in the simulator and in Verilator
#
# usage: dv/tests/run.sh [NAME...]     (no names: every test)
# The command templates SIM_RUN, SIM_ELAB, VLT_BUILD and VLT_RUN come from
# tools/flow.mk through make. Other settings come from the environment.
#
# Builds and runs share JOBS slots and start longest first, by the CPU times
# in dv/tests/durations.tsv (or in the output folder, once measured there), so
# that the last task to end is a short one. A run or build without a measured
# time gets a guess by its kind.
set -u

list=${TEST_LIST:-dv/tests/tests.list}
known=${KNOWN_LIST:-dv/tests/known_issues.list}
out=${TEST_OUT:-build/test}
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-600}
build_limit=${BUILD_TIMEOUT:-2400}
engines=${ENGINES:-sim vlt}
results=${RESULTS:-}
durations=${TEST_DURATIONS:-dv/tests/durations.tsv}
shared=${VLT_SHARED:-dv/tests/vlt_builds.list}
self=$(realpath "$0")
TIMEFORMAT='%R %U %S'
export TIMEFORMAT
for template in SIM_RUN SIM_ELAB VLT_BUILD VLT_RUN; do
  [ -n "${!template:-}" ] || {
    echo "$template is not set: run this through make"
    exit 2
  }
done

# name|filelist|top|dut|seed|engines|plusargs|long for each wanted test. engines=sim,vlt on a
# line narrows the engines for that test, and long=vlt moves the runs in those engines out of
# make test into make test-long (TEST_MODE=long), outside CI. An engine left out is reported in
# the summary.
parse_list() {
  sed -e 's/#.*//' "$list" | TEST_MODE=${TEST_MODE:-} awk -v want=" $* " '
    function minus(a, b,   n, i, parts, out) {
      n = split(a, parts, ",")
      out = ""
      for (i = 1; i <= n; i++)
        if (index("," b ",", "," parts[i] ",") == 0) out = out (out == "" ? "" : ",") parts[i]
      return out
    }
    NF == 0 { next }
    NF < 3 { print "BAD|" $0; next }
    want != "  " && index(want, " " $1 " ") == 0 { next }
    {
      split($1, words, "_")
      dut = "rbx_" words[1]
      seed = 0
      engines = ""
      long = ""
      plusargs = ""
      for (i = 4; i <= NF; i++) {
        if ($i ~ /^dut=/) dut = substr($i, 5)
        else if ($i ~ /^seed=/) seed = substr($i, 6)
        else if ($i ~ /^engines=/) engines = substr($i, 9)
        else if ($i ~ /^long=/) long = substr($i, 6)
        else plusargs = plusargs " " $i
      }
      if (long != "") {
        all = engines == "" ? "sim,vlt" : engines
        if (ENVIRON["TEST_MODE"] == "long") engines = minus(all, minus(all, long))
        else engines = minus(all, long)
        if (engines == "") next
      } else if (ENVIRON["TEST_MODE"] == "long") next
      print $1 "|" $2 "|" $3 "|" dut "|" seed "|" engines "|" plusargs "|" long
    }'
}

# fixed seed from the test name unless the list gives one
name_seed() {
  printf '%s' "$1" | cksum | awk '{ print $1 % 1000000 + 1 }'
}

build_key() {
  printf '%s.%s' "${1#"$out/vlt/"}" "$2" | tr -c 'A-Za-z0-9_.\n' '_'
}

# File list of the Verilator build of a test's file list. The lists on one line of
# dv/tests/vlt_builds.list share one build from the union of their lines, which
# write_shared_lists puts in $out/vlt.
vlt_list() {
  local name
  name=$(awk -v l="$1" '!/^#/ { for (i = 2; i <= NF; i++) if ($i == l) { print $1; exit } }' "$shared" 2>/dev/null)
  if [ -n "$name" ]; then
    printf '%s' "$out/vlt/$name.f"
  else
    printf '%s' "$1"
  fi
}

write_shared_lists() {
  local name lists
  mkdir -p "$out/vlt"
  sed -e 's/#.*//' "$shared" 2>/dev/null | while read -r name lists; do
    [ -n "$lists" ] || continue
    # shellcheck disable=SC2086
    sed -e 's/#.*//' -e '/^[[:space:]]*$/d' $lists | awk '!seen[$0]++' >"$out/vlt/$name.f.new"
    if cmp -s "$out/vlt/$name.f.new" "$out/vlt/$name.f"; then
      rm "$out/vlt/$name.f.new"
    else
      mv "$out/vlt/$name.f.new" "$out/vlt/$name.f"
    fi
  done
}

# one Verilator build per file list and top
do_build() {
  export filelist=$1 top=$2
  export obj=$out/vlt/$(build_key "$filelist" "$top")
  mkdir -p "$obj"
  rm -f "$obj.ok"
  rm -f "$obj.time"
  if [ -f "$filelist" ]; then
    { time timeout -k 10 "$build_limit" bash -c 'eval "exec $VLT_BUILD"' >"$obj.log" 2>&1 </dev/null; } 2>"$obj.time" &&
      touch "$obj.ok"
  fi
}

# one test on one engine; writes ENGINE.result as PASS or FAIL with a reason
do_run() {
  local engine=$1 name=$2 filelist=$3 top=$4 dut=$5 seed=$6 plusargs=$7
  local dir=$out/$name log reason="" status
  dir=$out/$name
  log=$dir/$engine.log
  mkdir -p "$dir"
  [ "$seed" = 0 ] && seed=$(name_seed "$name")
  export filelist top dut seed plusargs
  export cache=$dir/sim-cache
  export covfile=$dir/vlt-coverage.dat
  [ "$engine" = vlt ] && rm -f "$covfile"
  rm -f "$dir/$engine.time"
  export obj=$out/vlt/$(build_key "$(vlt_list "$filelist")" "$top")
  : >"$log"

  if [ ! -f "$filelist" ]; then
    reason="file list $filelist not found"
  elif [ "$engine" = sim ] && ! grep -rqsE "^\s*module\s+$dut\b" rtl; then
    reason="DUT module $dut not found in rtl/"
  elif [ "$engine" = sim ] && [ -n "${CHECK_BUILD:-}" ] &&
    ! timeout -k 10 "$limit" bash -c 'eval "exec $SIM_ELAB"' >"$log" 2>&1; then
    reason="BUILD_ERROR"
  elif [ "$engine" = vlt ] && [ ! -f "$obj.ok" ]; then
    reason="Verilator build failed, see $obj.log"
  else
    case $engine in
      sim) { time timeout -k 10 "$limit" bash -c 'eval "exec $SIM_RUN"' >>"$log" 2>&1 </dev/null; } 2>"$dir/$engine.time" ;;
      vlt) { time timeout -k 10 "$limit" bash -c 'eval "exec $VLT_RUN"' >>"$log" 2>&1 </dev/null; } 2>"$dir/$engine.time" ;;
    esac
    status=$?
    if [ $status = 124 ]; then
      reason="timed out after ${limit} s"
    elif [ $status != 0 ]; then
      reason="exit status $status"
    elif grep -q '^TEST FAILED' "$log"; then
      reason="TEST FAILED line"
    elif ! grep -qx "TEST PASSED: $name" "$log"; then
      reason="no TEST PASSED line"
    fi
  fi

  if [ -z "$reason" ]; then
    echo PASS >"$dir/$engine.result"
  else
    echo "FAIL $engine: $reason ($log)" >"$dir/$engine.result"
  fi
}

case ${1:-} in
  --build)
    shift
    do_build "$@"
    exit 0
    ;;
  --run)
    shift
    do_run "$@"
    exit 0
    ;;
esac

mkdir -p "$out"
RUNTIME_CACHE=${RUNTIME_CACHE:-$(realpath -m "$out/vlt/runtime")}
export RUNTIME_CACHE
tests=$(parse_list "$@")
if grep -q '^BAD|' <<<"$tests"; then
  grep '^BAD|' <<<"$tests" | sed 's/^BAD|/malformed line in tests.list: /'
  tests=$(grep -v '^BAD|' <<<"$tests")
  bad=1
else
  bad=0
fi
# a name asked for that the list does not hold is a failure, not a silent skip
if [ -z "${ALLOW_EMPTY:-}" ]; then
  for name in "$@"; do
    if ! sed -e 's/#.*//' "$list" | awk -v n="$name" '$1 == n { found = 1 } END { exit !found }'; then
      echo "no test $name in $list"
      [ -n "$results" ] && echo "FAIL   no test $name in $list" >>"$results"
      bad=1
    fi
  done
fi
if [ -z "$tests" ] && [ -n "${ALLOW_EMPTY:-}" ]; then
  echo "no tests to run in $list"
  [ "$bad" = 0 ] || exit 1
  exit 3
elif [ -z "$tests" ]; then
  echo "no tests to run"
  [ -n "$results" ] && echo "FAIL   no tests in $list" >>"$results"
  echo "0 passed, 1 failed"
  exit 1
fi
for name in $(cut -d'|' -f1 <<<"$tests"); do
  rm -f "$out/$name/"*.result
done

# engines of one test: the global list, narrowed by the line's engines= token
test_engines() {
  local e
  for e in $engines; do
    [ -z "$1" ] || [[ ",$1," == *",$e,"* ]] && printf '%s ' "$e"
  done
}

# CPU seconds of every build and run measured in $out: NAME ENGINE SECONDS
measured_times() {
  local file name engine
  for file in "$out"/*/sim.time "$out"/*/vlt.time "$out"/vlt/*.time; do
    [ -s "$file" ] || continue
    case $file in
      "$out"/vlt/*) name=$(basename "$file" .time) engine=build ;;
      *) name=$(basename "$(dirname "$file")") engine=$(basename "$file" .time) ;;
    esac
    awk -v n="$name" -v e="$engine" 'NF == 3 { printf "%s\t%s\t%.0f\n", n, e, $2 + $3 }' "$file"
  done
}

write_shared_lists

# measured times here take the place of the committed ones
declare -A cost=()
while IFS=$'\t' read -r name engine seconds; do
  [ -n "$seconds" ] && cost["$name $engine"]=$seconds
done < <(sed -e '/^#/d' "$durations" 2>/dev/null; measured_times)

# A run or build without a measured time gets a guess by its kind: top-level work is long, and
# Verilator runs it several times slower than the simulator.
guess() {
  case $1:$2 in
    build:*/vlt/* | build:dv/tb/*) echo 600 ;;
    build:*) echo 60 ;;
    vlt:dv/tb/*) echo 300 ;;
    sim:dv/tb/*) echo 60 ;;
    vlt:*) echo 60 ;;
    *) echo 20 ;;
  esac
}

# One task a line, longest first: rank|kind|build it waits for|arguments. A build ranks with
# the longest run that waits for it.
declare -A build_rank=() build_args=()
while IFS='|' read -r name filelist top dut seed teng plusargs _; do
  for engine in $(test_engines "$teng"); do
    run_cost=${cost["$name $engine"]:-$(guess "$engine" "$filelist")}
    key=-
    if [ "$engine" = vlt ]; then
      list=$(vlt_list "$filelist")
      key=$(build_key "$list" "$top")
      build_cost=${cost["$key build"]:-$(guess build "$list")}
      # a build whose measured times add up to zero still needs a rank of its own
      [ -n "${build_rank[$key]:-}" ] && [ "${build_rank[$key]}" -ge $((build_cost + run_cost)) ] ||
        build_rank[$key]=$((build_cost + run_cost))
      build_args[$key]="$list|$top"
    fi
    printf '%s|run|%s|%s|%s|%s|%s|%s|%s|%s\n' "$run_cost" "$key" "$engine" "$name" "$filelist" \
      "$top" "$dut" "$seed" "$plusargs"
  done
done <<<"$tests" >"$out/tasks.txt"
for key in "${!build_rank[@]}"; do
  printf '%s|build|-|%s\n' "${build_rank[$key]}" "${build_args[$key]}"
done >>"$out/tasks.txt"
mapfile -t task_list < <(sort -t'|' -k1,1nr "$out/tasks.txt")

declare -A built=() running=()
state=()
left=${#task_list[@]}
while [ "$left" -gt 0 ]; do
  # start the first ready task in rank order while a slot is free
  while [ ${#running[@]} -lt "$jobs" ]; do
    pick=""
    for index in "${!task_list[@]}"; do
      [ -z "${state[$index]:-}" ] || continue
      IFS='|' read -r _ kind need _ <<<"${task_list[$index]}"
      [ "$need" = - ] || [ -n "${built[$need]:-}" ] || continue
      pick=$index
      break
    done
    [ -n "$pick" ] || break
    state[$pick]=running
    IFS='|' read -r -a fields <<<"${task_list[$pick]}"
    if [ "${fields[1]}" = build ]; then
      "$self" --build "${fields[3]}" "${fields[4]}" &
    else
      "$self" --run "${fields[3]}" "${fields[4]}" "${fields[5]}" "${fields[6]}" "${fields[7]}" \
        "${fields[8]}" "${fields[9]:-}" &
    fi
    running[$!]=$pick
  done
  [ ${#running[@]} -gt 0 ] || break
  wait -n -p finished
  index=${running[$finished]}
  unset "running[$finished]"
  state[$index]=done
  left=$((left - 1))
  IFS='|' read -r -a fields <<<"${task_list[$index]}"
  [ "${fields[1]}" = build ] && built[$(build_key "${fields[3]}" "${fields[4]}")]=1
done

# report
passed=0
failed=$bad
known_count=0
while IFS='|' read -r name _ _ _ _ teng _ long; do
  fails=""
  for engine in $(test_engines "$teng"); do
    result=$(cat "$out/$name/$engine.result" 2>/dev/null || echo "FAIL $engine: no result")
    [ "$result" = PASS ] || fails="$fails; ${result#FAIL }"
  done
  fails=${fails#; }
  reason=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ /, ""); print; exit }' "$known" 2>/dev/null)
  listed=$(awk -v n="$name" '$1 == n { print "yes"; exit }' "$known" 2>/dev/null)
  if [ -z "$fails" ]; then
    passed=$((passed + 1))
    line="PASS   $name"
    if [ -n "$long" ] && [ "${TEST_MODE:-}" != long ]; then
      line="$line (engines: $teng here, $long in make test-long)"
    elif [ -n "$teng" ]; then
      line="$line (engines: $teng only)"
    fi
    [ -n "$listed" ] && line="$line (listed as a known issue, now passes)"
  elif [ -n "$listed" ]; then
    known_count=$((known_count + 1))
    line="KNOWN  $name: $fails [$reason]"
  else
    failed=$((failed + 1))
    line="FAIL   $name: $fails"
  fi
  echo "$line"
  [ -n "$results" ] && echo "$line" >>"$results"
done <<<"$tests"

# CPU time of this run's tasks, and every time measured in $out for the next run's order
measured_times | sort >"$out/durations.tsv"
awk -F'|' '$2 == "build" { print $4 "|" $5 } $2 == "run" { print $5 "|" $4 }' "$out/tasks.txt" |
  while IFS='|' read -r a b; do
    if [ "$b" = sim ] || [ "$b" = vlt ]; then
      cat "$out/$a/$b.time" 2>/dev/null | awk -v k=run '{ print k, $2 + $3 }'
    else
      cat "$out/vlt/$(build_key "$a" "$b").time" 2>/dev/null | awk -v k=build '{ print k, $2 + $3 }'
    fi
  done | awk '{ cpu[$1] += $2; n[$1]++ }
    END {
      printf "CPU time: %d builds %.1f min, %d runs %.1f min, about %.0f min on two cores\n",
        n["build"], cpu["build"] / 60, n["run"], cpu["run"] / 60, (cpu["build"] + cpu["run"]) / 120
    }'

[ $known_count -gt 0 ] && echo "$known_count known issues"
echo "$passed passed, $failed failed"
[ $failed = 0 ]
