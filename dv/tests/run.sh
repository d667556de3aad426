#!/usr/bin/env bash
# Run the tests of dv/tests/tests.list in the simulator and in Verilator
#
# usage: dv/tests/run.sh [NAME...]     (no names: every test)
# The command templates SIM_RUN, SIM_ELAB, VLT_BUILD and VLT_RUN come from
# tools/flow.mk through make. Other settings come from the environment.
set -u

list=${TEST_LIST:-dv/tests/tests.list}
known=${KNOWN_LIST:-dv/tests/known_issues.list}
out=${TEST_OUT:-build/test}
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-600}
build_limit=${BUILD_TIMEOUT:-2400}
engines=${ENGINES:-sim vlt}
results=${RESULTS:-}
self=$(realpath "$0")
for template in SIM_RUN SIM_ELAB VLT_BUILD VLT_RUN; do
  [ -n "${!template:-}" ] || {
    echo "$template is not set: run this through make"
    exit 2
  }
done

# name|filelist|top|dut|seed|engines|plusargs for each wanted test (engines=sim,vlt on a line
# narrows the engines for that test; an engine left out there is reported in the summary)
parse_list() {
  sed -e 's/#.*//' "$list" | awk -v want=" $* " '
    NF == 0 { next }
    NF < 3 { print "BAD|" $0; next }
    want != "  " && index(want, " " $1 " ") == 0 { next }
    {
      split($1, words, "_")
      dut = "rbx_" words[1]
      seed = 0
      engines = ""
      plusargs = ""
      for (i = 4; i <= NF; i++) {
        if ($i ~ /^dut=/) dut = substr($i, 5)
        else if ($i ~ /^seed=/) seed = substr($i, 6)
        else if ($i ~ /^engines=/) engines = substr($i, 9)
        else plusargs = plusargs " " $i
      }
      print $1 "|" $2 "|" $3 "|" dut "|" seed "|" engines "|" plusargs
    }'
}

# fixed seed from the test name unless the list gives one
name_seed() {
  printf '%s' "$1" | cksum | awk '{ print $1 % 1000000 + 1 }'
}

build_key() {
  printf '%s.%s' "$1" "$2" | tr -c 'A-Za-z0-9_.\n' '_'
}

# one Verilator build per file list and top
do_build() {
  export filelist=$1 top=$2
  export obj=$out/vlt/$(build_key "$filelist" "$top")
  mkdir -p "$obj"
  rm -f "$obj.ok"
  if [ -f "$filelist" ] &&
    timeout -k 10 "$build_limit" bash -c 'eval "exec $VLT_BUILD"' >"$obj.log" 2>&1 </dev/null; then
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
  export obj=$out/vlt/$(build_key "$filelist" "$top")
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
      sim) timeout -k 10 "$limit" bash -c 'eval "exec $SIM_RUN"' >>"$log" 2>&1 </dev/null ;;
      vlt) timeout -k 10 "$limit" bash -c 'eval "exec $VLT_RUN"' >>"$log" 2>&1 </dev/null ;;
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
tests=$(parse_list "$@")
if grep -q '^BAD|' <<<"$tests"; then
  grep '^BAD|' <<<"$tests" | sed 's/^BAD|/malformed line in tests.list: /'
  tests=$(grep -v '^BAD|' <<<"$tests")
  bad=1
else
  bad=0
fi
if [ -z "$tests" ]; then
  echo "no tests to run"
  [ -n "$results" ] && echo "FAIL   no tests in $list" >>"$results"
  echo "0 passed, 1 failed"
  exit 1
fi
for name in $(cut -d'|' -f1 <<<"$tests"); do
  rm -f "$out/$name/"*.result
done

# Verilator builds, then every run
if [[ " $engines " == *" vlt "* ]]; then
  awk -F'|' -v all="$engines" '{ e = ($6 == "") ? all : $6; if (e ~ /vlt/) print $2 "|" $3 }' <<<"$tests" |
    sort -u | tr '|' '\n' |
    xargs -r -d '\n' -n 2 -P "$jobs" "$self" --build
fi
# engines of one test: the global list, narrowed by the line's engines= token
test_engines() {
  local e
  for e in $engines; do
    [ -z "$1" ] || [[ ",$1," == *",$e,"* ]] && printf '%s ' "$e"
  done
}

while IFS='|' read -r name filelist top dut seed teng plusargs; do
  for engine in $(test_engines "$teng"); do
    printf '%s\n' "$engine" "$name" "$filelist" "$top" "$dut" "$seed" "$plusargs"
  done
done <<<"$tests" | xargs -d '\n' -n 7 -P "$jobs" "$self" --run

# report
passed=0
failed=$bad
known_count=0
while IFS='|' read -r name _ _ _ _ teng _; do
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
    [ -n "$teng" ] && line="$line (engines: $teng only)"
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

[ $known_count -gt 0 ] && echo "$known_count known issues"
echo "$passed passed, $failed failed"
[ $failed = 0 ]
