#!/usr/bin/env bash
# Run every proof in formal/
#
# usage: formal/run.sh BUILD_FOLDER
# The tasks of every .sby file run FORMAL_JOBS at a time (four by default),
# and each one's status and run time are printed as it finishes. Any status
# other than PASS fails the run.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:?usage: formal/run.sh BUILD_FOLDER}")
limit=${FORMAL_TIMEOUT:-900}
jobs=${FORMAL_JOBS:-4}

# Fail on a missing tool
for tool in sby yosys yosys-smtbmc bitwuzla; do
  if ! command -v "$tool" >/dev/null; then
    echo "[formal] FAIL: $tool not found"
    exit 1
  fi
done

mkdir -p "$build"
rm -f "$build"/*.status

# Run one task, stopped after the time limit, and note its status
run_task() {
  local proof=$1 task=$2 started=$SECONDS log rc status
  log=$build/${proof}_$task.log
  echo "[formal] running $proof $task"
  # Each task gets a work folder of its own (-d). With --prefix, the tasks of
  # one .sby file share a status database, and a task that starts while
  # another of the same file runs can fail at once on it.
  (cd "$root/formal" && timeout "$limit" sby -f -d "$build/${proof}_$task" "$proof.sby" "$task") >"$log" 2>&1
  rc=$?
  status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$log" | tail -1)
  if [ "$rc" = 124 ]; then
    status=TIMEOUT
  elif [ -z "$status" ]; then
    status=ERROR
  fi
  [ "$rc" = 0 ] || [ "$status" != PASS ] || status=ERROR
  echo "$status" >"$build/${proof}_$task.status"
  echo "[formal] $proof $task: $status in $((SECONDS - started)) s"
  if [ "$status" != PASS ]; then
    grep -E 'failed assertion|unreached cover|ERROR' "$log" | head -10
  fi
}
export -f run_task
export root build limit

# List the tasks, longest first as recorded in formal/run_times.txt
for sby_file in "$root"/formal/*.sby; do
  proof=$(basename "$sby_file" .sby)
  awk -v proof="$proof" '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print proof, $1 }' "$sby_file"
done | awk -v table="$root/formal/run_times.txt" '
  BEGIN { while ((getline line < table) > 0) if (line !~ /^#/ && split(line, field, " ") == 3) cost[field[1] " " field[2]] = field[3] }
  { print (($0 in cost) ? cost[$0] : 0) "\t" $0 }' |
  sort -t "$(printf '\t')" -k1,1 -g -r | cut -f2 >"$build/tasks.txt"

count=$(grep -c . "$build/tasks.txt")
xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "$1"' <"$build/tasks.txt"

# Fail when nothing ran, or when any task did not pass
if [ "$count" = 0 ]; then
  echo "[formal] FAIL: no proof found"
  exit 1
fi
passed=$(cat "$build"/*.status 2>/dev/null | grep -c '^PASS$')
if [ "$passed" != "$count" ]; then
  echo "[formal] FAIL: $((count - passed)) of $count tasks"
  exit 1
fi
echo "[formal] PASS: $count tasks"
