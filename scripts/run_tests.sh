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
#
# TEST_JOBS sets the number of parallel runs, all cores by default. Tests
# start in the order of dv/tests/run_times.txt, longest first, so that no long
# test starts last, and scripts/sim.sh takes its optimization level from there.
# COVERAGE=1 builds every test with coverage, and each run that ends cleanly
# leaves its data in the folder coverage/ of the results folder.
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
export results

# Give every run its own coverage file, by an absolute path because the runs
# start in their build folders
coverage=""
if [ "${COVERAGE:-0}" = 1 ]; then
  coverage=$(realpath -m "$results/coverage")
  mkdir -p "$coverage"
  echo "[test] collecting coverage in $coverage"
fi
export COVERAGE coverage

# Sort "key<TAB>item" lines by the recorded seconds of the key, longest first.
# A key without a record goes first, because a new test may be a long one.
longest_first() {
  awk -F '\t' -v table=dv/tests/run_times.txt '
    BEGIN { while ((getline line < table) > 0) if (split(line, field, "\t") >= 3 && line !~ /^#/) cost[field[1]] = field[2] + field[3] }
    { print (($1 in cost) ? cost[$1] : 1e9) "\t" $2 }' |
    sort -t "$(printf '\t')" -k1,1 -g -r -s | cut -f2-
}

# Note an item's verdict and seconds, and report both
record() {
  local verdict=$1 name=$2 build_seconds=$3 run_seconds=$4
  echo "$verdict $name" >"$results/$name.result"
  printf '%s\t%s\t%s\n' "$name" "$build_seconds" "$run_seconds" >"$results/$name.time"
  echo "[test] $verdict $name ($((build_seconds + run_seconds)) s)"
}
export -f record

run_unit() {
  local dir=$1 name started built compilers verdict=fail
  name=$(basename "$dir")

  # Give a build of over 200 s four compilers, because it holds up the end of a run
  compilers=$(awk -F '\t' -v name="$name" '$1 == name && !/^#/ { build = $2 }
    END { print (build > 200) ? 4 : 1 }' dv/tests/run_times.txt 2>/dev/null)

  started=$SECONDS
  SIM_COVERAGE_FILE=${coverage:+$coverage/$name.dat} SIM_JOBS=${compilers:-1} \
    timeout 3600 scripts/sim.sh "$dir" >"$results/$name.log" 2>&1 &&
    grep -q "^TEST PASSED" "$results/$name.log" && verdict=pass
  built=$(sed -n 's/^\[sim\] built .* in \([0-9]*\) s$/\1/p' "$results/$name.log")
  built=${built:-$((SECONDS - started))}
  [ "$built" -le $((SECONDS - started)) ] || built=$((SECONDS - started))
  record "$verdict" "$name" "$built" "$((SECONDS - started - built))"
}
export -f run_unit

# One result name for each line of the top-level list
top_key() {
  echo "$1" | sed 's/[+=]//g; s#/#_#g; s/ *$//; s/ \+/_/g'
}
export -f top_key

run_top() {
  local line=$1 name args test rest started verdict=fail
  args=${line%%#*}
  read -r test rest <<<"$args"
  [ -n "$test" ] || { echo "fail unparsed-line" >"$results/top_unparsed.result"; return; }
  name=top_$(top_key "$args")
  started=$SECONDS
  (cd "$BUILD_DIR/tb" && timeout 3600 ./sim_tb +verilator+rand+reset+2 "+test=$test" $rest \
    ${coverage:+"+verilator+coverage+file+$coverage/$name.dat"}) \
    >"$results/$name.log" 2>&1
  if grep -q "^TEST PASSED" "$results/$name.log" && ! grep -q "^TEST FAILED" "$results/$name.log"; then
    verdict=pass
  fi
  record "$verdict" "$name" 0 "$((SECONDS - started))"
}
export -f run_top

# Python model self-test, beside everything else
selftest_pid=""
if [ -f dv/py/mnr_model_selftest.py ]; then
  (
    started=$SECONDS
    verdict=fail
    python3 dv/py/mnr_model_selftest.py >"$results/py_selftest.log" 2>&1 && verdict=pass
    record "$verdict" py_selftest 0 "$((SECONDS - started))"
  ) &
  selftest_pid=$!
fi

# Unit tests, in the background beside the top-level build and tests
units=$(find dv/unit -mindepth 2 -maxdepth 2 -name tb.f -printf '%h\n' 2>/dev/null | sort)
echo "[test] unit tests: $(echo "$units" | grep -c .) on $jobs jobs"
units_pid=""
if [ -n "$units" ]; then
  echo "$units" | awk '{ n = split($0, part, "/"); print part[n] "\t" $0 }' | longest_first |
    xargs -P "$jobs" -I{} bash -c 'run_unit {}' &
  units_pid=$!
fi

# Top-level tests, with the inputs written beside the build
if [ -s dv/tests/top_tests.txt ]; then
  echo "[test] building the top-level testbench"
  started=$SECONDS
  prepare_pid=""
  if [ -f dv/tests/prepare_top.sh ]; then
    echo "[test] generating top-level inputs"
    mkdir -p "$build/tb/inputs"
    bash dv/tests/prepare_top.sh "$build/tb/inputs" >"$results/top_prepare.log" 2>&1 &
    prepare_pid=$!
  fi
  built=0
  SIM_BUILD_ONLY=1 SIM_JOBS=$jobs scripts/sim.sh dv/tb >"$results/tb_build.log" 2>&1 && built=1
  prepared=1
  if [ -n "$prepare_pid" ]; then
    wait "$prepare_pid" || prepared=0
  fi
  echo "[test] top-level build and inputs ready ($((SECONDS - started)) s)"
  if [ "$prepared" -eq 0 ]; then
    tail -30 "$results/top_prepare.log"
    echo "fail top_prepare" >"$results/top_prepare.result"
  elif [ "$built" -eq 0 ]; then
    tail -30 "$results/tb_build.log"
    echo "fail top_build" >"$results/top_build.result"
  else
    grep -v '^\s*$' dv/tests/top_tests.txt | grep -v '^\s*#' |
      while IFS= read -r line; do printf 'top_%s\t%s\n' "$(top_key "${line%%#*}")" "$line"; done |
      longest_first | tr '\n' '\0' | xargs -0 -P "$jobs" -I{} bash -c 'run_top "{}"'
  fi
fi

# Wait for the unit tests and the self-test
[ -n "$units_pid" ] && wait "$units_pid"
[ -n "$selftest_pid" ] && wait "$selftest_pid"

# Keep every item's seconds in the form of dv/tests/run_times.txt, with the
# top-level build under the name tb and the sum of its runs
{
  cat "$results"/*.time 2>/dev/null
  awk -F '\t' '/^top_/ { run += $3 } END { printf "tb\t%d\t%d\n", build, run }' \
    build="$(sed -n 's/^\[sim\] built .* in \([0-9]*\) s$/\1/p' "$results/tb_build.log" 2>/dev/null)" \
    "$results"/top_*.time 2>/dev/null
} | sort >"$results/run_times.txt"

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
