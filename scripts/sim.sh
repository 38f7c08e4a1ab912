#!/usr/bin/env bash
# Build and run one Verilator testbench
#
# usage: scripts/sim.sh TEST_DIR [plusargs...]
# TEST_DIR holds tb.f (its file list, paths from the repository root) and
# top.txt (the top module name). BUILD_DIR picks the build folder, and
# SIM_BUILD_ONLY=1 stops after the build. A test folder may hold prepare.sh,
# which writes generated inputs into the folder it is given and prints the
# plusargs that point the test at them.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
test_dir=${1:?usage: sim.sh TEST_DIR [plusargs...]}
shift
name=$(basename "$test_dir")
build=${BUILD_DIR:-$root/build/sim}/$name
top=$(cat "$root/$test_dir/top.txt")
jobs=${SIM_JOBS:-2}

mkdir -p "$build"
echo "[sim] building $name in $build"
(cd "$root" && verilator --binary --timing --assert -O2 \
  -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
  --x-assign unique --x-initial unique \
  -CFLAGS -O1 --build-jobs "$jobs" \
  -Mdir "$build/obj" --top-module "$top" \
  -f "$test_dir/tb.f" -o "$build/sim_$name" >"$build/build.log" 2>&1) || {
  tail -40 "$build/build.log"
  echo "[sim] build failed: $name"
  exit 2
}

if [ -n "${SIM_BUILD_ONLY:-}" ]; then
  echo "[sim] built $name"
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
set +e
"./sim_$name" +verilator+rand+reset+2 "${extra[@]}" "$@" 2>&1 | tee "$build/run.log"
status=${PIPESTATUS[0]}
set -e

# Report a run that stopped without a verdict, for example on an assertion
if [ "$status" -ne 0 ] && ! grep -q "^TEST FAILED" "$build/run.log"; then
  echo "TEST FAILED $name: simulation exited with status $status"
fi
exit "$status"
