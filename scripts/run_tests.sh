#!/usr/bin/env bash
# Run every self-checking test and print the totals
#
# Unit tests are the folders dv/unit/*/ with a tb.f. Top-level tests are the
# lines of dv/tests/top_tests.txt, run on one build of dv/tb from its build
# folder, after dv/tests/prepare_top.sh (if present) has written generated
# inputs into the folder inputs/ there. A test whose
# folder holds a file expected_fail, or whose line carries
# "# expected-fail: reason", is a known issue: it runs and is reported, but
# does not count as a failure. A test that runs past its time limit fails.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
build=${BUILD_DIR:-$root/build/test}
jobs=${TEST_JOBS:-$(nproc)}
results=$build/results
rm -rf "$results"
mkdir -p "$results"
export BUILD_DIR=$build
export SIM_JOBS=1

run_unit() {
  local dir=$1 name
  name=$(basename "$dir")
  if timeout 1200 scripts/sim.sh "$dir" >"$results/$name.log" 2>&1 && grep -q "^TEST PASSED" "$results/$name.log"; then
    echo "pass $name" >"$results/$name.result"
  else
    echo "fail $name" >"$results/$name.result"
  fi
  echo "[test] $(cat "$results/$name.result")"
}
export -f run_unit
export results

# One result name for each line of the top-level list
top_key() {
  echo "$1" | sed 's/[+=]//g; s#/#_#g; s/ *$//; s/ \+/_/g'
}
export -f top_key

# Unit tests, in the background beside the top-level build and tests
units=$(find dv/unit -mindepth 2 -maxdepth 2 -name tb.f -printf '%h\n' 2>/dev/null | sort)
echo "[test] unit tests: $(echo "$units" | grep -c . ) on $jobs jobs"
units_pid=""
if [ -n "$units" ]; then
  echo "$units" | xargs -P "$jobs" -I{} bash -c 'run_unit {}' &
  units_pid=$!
fi

# Top-level tests
if [ -s dv/tests/top_tests.txt ]; then
  echo "[test] building the top-level testbench"
  prepared=1
  if [ -f dv/tests/prepare_top.sh ]; then
    echo "[test] generating top-level inputs"
    mkdir -p "$build/tb/inputs"
    bash dv/tests/prepare_top.sh "$build/tb/inputs" >"$results/top_prepare.log" 2>&1 || prepared=0
  fi
  if [ "$prepared" -eq 0 ]; then
    tail -30 "$results/top_prepare.log"
    echo "fail top_prepare" >"$results/top_prepare.result"
  elif SIM_BUILD_ONLY=1 SIM_JOBS=$jobs scripts/sim.sh dv/tb >"$results/tb_build.log" 2>&1; then
    run_top() {
      local line=$1 name args test
      args=${line%%#*}
      read -r test rest <<<"$args"
      [ -n "$test" ] || { echo "fail unparsed-line" >"$results/top_unparsed.result"; return; }
      name=$(top_key "$args")
      (cd "$BUILD_DIR/tb" && timeout 900 ./sim_tb +verilator+rand+reset+2 "+test=$test" $rest) \
        >"$results/top_$name.log" 2>&1
      if grep -q "^TEST PASSED" "$results/top_$name.log" && ! grep -q "^TEST FAILED" "$results/top_$name.log"; then
        echo "pass top_$name" >"$results/top_$name.result"
      else
        echo "fail top_$name" >"$results/top_$name.result"
      fi
      echo "[test] $(cat "$results/top_$name.result")"
    }
    export -f run_top
    grep -v '^\s*$' dv/tests/top_tests.txt | grep -v '^\s*#' | tr '\n' '\0' |
      xargs -0 -P "$jobs" -I{} bash -c 'run_top "{}"'
  else
    tail -30 "$results/tb_build.log"
    echo "fail top_build" >"$results/top_build.result"
  fi
fi

# Wait for the unit tests
if [ -n "$units_pid" ]; then
  wait "$units_pid"
fi

# Python model self-tests
if [ -f dv/py/mnr_model_selftest.py ]; then
  echo "[test] python model self-test"
  if python3 dv/py/mnr_model_selftest.py >"$results/py_selftest.log" 2>&1; then
    echo "pass py_selftest" >"$results/py_selftest.result"
  else
    echo "fail py_selftest" >"$results/py_selftest.result"
  fi
  echo "[test] $(cat "$results/py_selftest.result")"
fi

# Totals, with known issues apart
passed=0
failed=0
known=0
for result in "$results"/*.result; do
  [ -e "$result" ] || continue
  read -r verdict name <"$result"
  expected=""
  case $name in
    top_*)
      expected=$(while read -r line; do
        [ "top_$(top_key "${line%%#*}")" = "$name" ] && echo "$line" | grep -o 'expected-fail:.*'
      done <dv/tests/top_tests.txt | head -1)
      ;;
    *) [ -f "dv/unit/$name/expected_fail" ] && expected="expected-fail: $(head -1 "dv/unit/$name/expected_fail")" ;;
  esac
  if [ "$verdict" = pass ]; then
    passed=$((passed + 1))
    [ -n "$expected" ] && echo "[test] $name passes but is listed as a known issue"
  elif [ -n "$expected" ]; then
    known=$((known + 1))
    echo "[test] known issue $name: ${expected#expected-fail: }"
  else
    failed=$((failed + 1))
    echo "[test] FAILED $name (log: ${result%.result}.log)"
  fi
done
echo "[test] known issues that ran and failed: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
