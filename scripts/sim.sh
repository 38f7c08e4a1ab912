#!/usr/bin/env bash
# Build and run one Verilator testbench
#
# usage: scripts/sim.sh TEST_DIR [plusargs...]
# TEST_DIR holds tb.f (its file list, paths from the repository root) and
# top.txt (the top module name). BUILD_DIR picks the build folder, and
# SIM_BUILD_ONLY=1 stops after the build. A test folder may hold prepare.sh,
# which writes generated inputs into the folder it is given and prints the
# plusargs that point the test at them. SIM_OPT sets the C++ optimization of
# the model's evaluation code, and SIM_CCACHE=0 turns off ccache where it is
# installed. COVERAGE=1 adds line, branch and cover point coverage, and the run
# writes its data to SIM_COVERAGE_FILE (coverage.dat in the build folder by
# default).
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
test_dir=${1:?usage: sim.sh TEST_DIR [plusargs...]}
shift
name=$(basename "$test_dir")
# Resolve a relative build folder from where the script was called, because
# Verilator runs from the repository root
build=$(realpath -m "${BUILD_DIR:-$root/build/sim}")/$name
top=$(cat "$root/$test_dir/top.txt")
jobs=${SIM_JOBS:-2}

# Optimize harder where the recorded run took over 60 s, because -O2 costs
# more compile time than it saves on a short run
times=$root/dv/tests/run_times.txt
[ -f "$times" ] || times=/dev/null
opt=${SIM_OPT:-$(awk -F '\t' -v name="$name" '$1 == name && !/^#/ { run = $3 }
  END { print (run > 60) ? "-O2" : "-O1" }' "$times")}

# Keep run-once code at -O1, because initial processes of a testbench land there
make_flags="OPT_FAST=$opt OPT_GLOBAL=$opt OPT_SLOW=-O1"

# Share objects between builds through ccache, also across folders
if [ "${SIM_CCACHE:-1}" != 0 ] && command -v ccache >/dev/null; then
  make_flags="$make_flags OBJCACHE=ccache"
  export CCACHE_NOHASHDIR=1
  export CCACHE_BASEDIR=$root
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-2G}
fi

# Instrument the design alone, because dv/coverage/exclusions.vlt leaves out
# the testbench and the checkers. Split the generated functions, because gcc
# takes tens of minutes over the one function that registers all points.
coverage_build=()
coverage_run=()
if [ "${COVERAGE:-0}" = 1 ]; then
  coverage_build=(--coverage-line --coverage-user dv/coverage/exclusions.vlt
    --output-split-cfuncs 2000)
  coverage_run=("+verilator+coverage+file+${SIM_COVERAGE_FILE:-$build/coverage.dat}")
  echo "[sim] instrumenting $name for coverage"
fi

# Split the generated functions into pieces of about 2,000 statements,
# because gcc optimizes a very large function poorly and the model then runs
# several times slower
mkdir -p "$build"
echo "[sim] building $name in $build at $opt"
started=$SECONDS
(cd "$root" && verilator --binary --timing --assert -O2 \
  -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
  --x-assign unique --x-initial unique --output-split-cfuncs 2000 \
  "${coverage_build[@]}" \
  -MAKEFLAGS "$make_flags" --build-jobs "$jobs" \
  -Mdir "$build/obj" --top-module "$top" \
  -f "$test_dir/tb.f" -o "$build/sim_$name" >"$build/build.log" 2>&1) || {
  tail -40 "$build/build.log"
  echo "[sim] build failed: $name"
  exit 2
}
echo "[sim] built $name in $((SECONDS - started)) s"

if [ -n "${SIM_BUILD_ONLY:-}" ]; then
  exit 0
fi

# Generate the test's inputs
extra=()
if [ -f "$root/$test_dir/prepare.sh" ]; then
  echo "[sim] preparing inputs of $name"
  read -r -a extra < <(cd "$root" && bash "$test_dir/prepare.sh" "$build/inputs")
fi

echo "[sim] running $name ${extra[*]} $*"
cd "$build"
started=$SECONDS
set +e
"./sim_$name" +verilator+rand+reset+2 "${coverage_run[@]}" "${extra[@]}" "$@" 2>&1 | tee "$build/run.log"
status=${PIPESTATUS[0]}
set -e
echo "[sim] ran $name in $((SECONDS - started)) s"

# Report a run that stopped without a verdict, for example on an assertion
if [ "$status" -ne 0 ] && ! grep -q "^TEST FAILED" "$build/run.log"; then
  echo "TEST FAILED $name: simulation exited with status $status"
fi
exit "$status"
