#!/usr/bin/env bash
# Run every proof in formal/
#
# usage: formal/run.sh BUILD_FOLDER
# Each task of each .sby file runs in turn and its status and run time are
# printed as it finishes. Any status other than PASS fails the run.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:?usage: formal/run.sh BUILD_FOLDER}")
limit=${FORMAL_TIMEOUT:-600}

# Fail on a missing tool
for tool in sby yosys yosys-smtbmc bitwuzla; do
  if ! command -v "$tool" >/dev/null; then
    echo "[formal] FAIL: $tool not found"
    exit 1
  fi
done

mkdir -p "$build"
failed=0
count=0

for sby_file in "$root"/formal/*.sby; do
  proof=$(basename "$sby_file" .sby)
  tasks=$(awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $1 }' "$sby_file")

  for task in $tasks; do
    count=$((count + 1))
    started=$SECONDS
    log=$build/${proof}_$task.log
    echo "[formal] running $proof $task"

    # Run one task, stopped after the time limit
    (cd "$root/formal" && timeout "$limit" sby -f --prefix "$build/$proof" "$proof.sby" "$task") >"$log" 2>&1
    rc=$?
    status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$log" | tail -1)
    if [ "$rc" = 124 ]; then
      status=TIMEOUT
    elif [ -z "$status" ]; then
      status=ERROR
    fi

    echo "[formal] $proof $task: $status in $((SECONDS - started)) s"
    if [ "$status" != PASS ] || [ "$rc" != 0 ]; then
      failed=$((failed + 1))
      grep -E 'failed assertion|unreached cover|ERROR' "$log" | head -10
    fi
  done
done

# Fail when nothing ran
if [ "$count" = 0 ]; then
  echo "[formal] FAIL: no proof found"
  exit 1
fi

if [ "$failed" != 0 ]; then
  echo "[formal] FAIL: $failed of $count tasks"
  exit 1
fi
echo "[formal] PASS: $count tasks"
