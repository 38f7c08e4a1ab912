#!/usr/bin/env bash
# Coverage check of a test run
#
# usage: scripts/coverage.sh [DATA_DIR]
# DATA_DIR defaults to results/coverage of BUILD_DIR (build/test by default).
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
build=$(realpath -m "${BUILD_DIR:-$root/build/test}")
data=$(realpath -m "${1:-$build/results/coverage}")
results=$(dirname "$data")
report=$results/coverage_report
misses=dv/coverage/known_misses.txt
target=90

fail() {
  echo "[coverage] FAILED: $*"
  exit 1
}

command -v verilator_coverage >/dev/null || fail "verilator_coverage not found"
[ -r "$misses" ] || fail "cannot read $misses"

# Check that every run that passed left a readable coverage file
[ -d "$data" ] || fail "no coverage folder $data, run make test COVERAGE=1 first"
shopt -s nullglob
files=("$data"/*.dat)
[ ${#files[@]} -gt 0 ] || fail "no coverage file in $data"
for file in "${files[@]}"; do
  [ -r "$file" ] && [ "$(head -1 "$file")" = "# SystemC::Coverage-3" ] ||
    fail "unreadable coverage file $file"
done
for result in "$results"/*.result; do
  read -r verdict name <"$result"
  [ "$verdict" = pass ] || continue
  case $name in
    top_*) ;;
    *) [ -f "dv/unit/$name/tb.f" ] || continue ;;
  esac
  [ -f "$data/$name.dat" ] || fail "$name passed but left no coverage file"
done

# Merge the runs
echo "[coverage] merging ${#files[@]} coverage files from $data"
rm -rf "$report"
mkdir -p "$report"
verilator_coverage --write "$report/merged.dat" "${files[@]}" ||
  fail "verilator_coverage could not merge the files"
verilator_coverage --annotate "$report/annotated" "$report/merged.dat" >"$report/annotate.log" ||
  fail "verilator_coverage could not annotate the sources"

# Sum lines and branches of each RTL file over every instance. A line counts
# as hit when any block on it ran. Verilator files the arms of an if or case as
# line or branch points depending on the block, so every arm counts as a
# branch whatever its type.
tr -d "'" <"$report/merged.dat" | awk -F '\001' '
  /^C / {
    count = $NF; sub(/.* /, "", count)
    file = ""; type = ""; line = ""; column = ""; name = ""; span = ""
    for (i = 2; i <= NF; i++) {
      split($i, pair, "\002"); key = pair[1]; value = pair[2]
      if (key == "f") file = value
      else if (key == "t") type = value
      else if (key == "l") line = value
      else if (key == "n") column = value
      else if (key == "o") name = value
      else if (key == "S") span = value
    }
    sub(/^(.*\/)?rtl\//, "rtl/", file)
    if (file !~ /^rtl\//) next
    if (type != "line" && type != "branch") next
    if (span != "" && name !~ /^cond_/) {
      parts = split(span, range, ",")
      for (j = 1; j <= parts; j++) {
        ends = split(range[j], bound, "-")
        last = ends > 1 ? bound[2] : bound[1]
        for (k = bound[1] + 0; k <= last + 0; k++) {
          key = file SUBSEP k
          lines[key] = lines[key] || count > 0
          line_file[key] = file
        }
      }
    }
    if (name ~ /^(if|else|elsif|case|cond_then|cond_else)$/) {
      key = file SUBSEP line SUBSEP column SUBSEP name
      branches[key] = branches[key] || count > 0
      branch_file[key] = file
    }
  }
  END {
    for (key in lines) { f = line_file[key]; files[f] = 1; lt[f]++; lh[f] += lines[key] }
    for (key in branches) { f = branch_file[key]; files[f] = 1; bt[f]++; bh[f] += branches[key] }
    for (f in files) print f, lh[f] + 0, lt[f] + 0, bh[f] + 0, bt[f] + 0
  }' | sort >"$report/rtl_files.txt" || fail "the coverage data could not be summed"
[ -s "$report/rtl_files.txt" ] || fail "no RTL file in the coverage data"

# Check that the runs compiled every RTL file with a process in it
while read -r file; do
  case $file in '' | [+-]*) continue ;; esac
  grep -qE '^\s*always' "$file" || continue
  grep -q "^$file " "$report/rtl_files.txt" || fail "$file is in no run, so the figures leave it out"
done <rtl/mnr_top.f
awk -v totals="$report/totals.txt" '
  function percent(hit, total) { return total ? sprintf("%5.1f%%", 100 * hit / total) : "     -" }
  function row(name, lh, lt, bh, bt) {
    printf "%-40s %6d/%-6d %s %6d/%-6d %s\n", name, lh, lt, percent(lh, lt), bh, bt, percent(bh, bt)
  }
  BEGIN { printf "%-40s %-20s %-20s\n", "RTL file", "lines", "branches" }
  {
    row($1, $2, $3, $4, $5)
    folder = $1; sub(/\/[^\/]*$/, "", folder)
    if (!(folder in flt)) order[++folders] = folder
    flh[folder] += $2; flt[folder] += $3; fbh[folder] += $4; fbt[folder] += $5
    tlh += $2; tlt += $3; tbh += $4; tbt += $5
  }
  END {
    print ""
    for (i = 1; i <= folders; i++) { f = order[i]; row(f "/", flh[f], flt[f], fbh[f], fbt[f]) }
    row("total", tlh, tlt, tbh, tbt)
    printf "total lines %d %d\ntotal branches %d %d\n", tlh, tlt, tbh, tbt >totals
  }' "$report/rtl_files.txt" | tee "$report/rtl.txt"
[ -s "$report/totals.txt" ] || fail "the line report gave no totals"

# List the labelled cover properties of the checkers
awk '
  FNR == 1 { module = FILENAME; sub(/.*\//, "", module); sub(/\.sv$/, "", module) }
  /cover property/ {
    label = $0; sub(/cover property.*/, "", label)
    if (label !~ /[a-z]/) label = previous
    gsub(/[ :]/, "", label)
    print (label ~ /^[a-z_0-9]+$/) ? module "." label : "unlabelled " FILENAME ":" FNR
  }
  { previous = $0 }' rtl/checkers/*.sv | sort -u >"$report/cover_points.txt"
if grep -q '^unlabelled' "$report/cover_points.txt"; then
  grep '^unlabelled' "$report/cover_points.txt"
  fail "every cover property needs a label"
fi
[ -s "$report/cover_points.txt" ] || fail "no cover property in rtl/checkers"

# Add up the hits of every cover point over its instances
tr -d "'" <"$report/merged.dat" | awk -F '\001' '
  $0 ~ /\001t\002user/ {
    count = $NF; sub(/.* /, "", count)
    for (i = 2; i <= NF; i++) {
      split($i, pair, "\002")
      if (pair[1] == "page") { module = pair[2]; sub(/^v_user\//, "", module) }
      if (pair[1] == "o") name = pair[2]
    }
    hits[module "." name] += count
  }
  END { for (point in hits) print point, hits[point] }' | sort >"$report/cover_hits.txt"

# Compare with the target and the known misses
missed=0
missed_names=""
unlisted=0
note_miss() {
  local name=$1 text=$2 reason
  missed=$((missed + 1))
  missed_names="$missed_names $name"
  reason=$(awk -v name="$name" '$1 == name { sub(/^[^#]*#[ ]*/, ""); print; exit }' "$misses")
  if [ -n "$reason" ]; then
    echo "[coverage] known miss $name: $text ($reason)"
  else
    unlisted=$((unlisted + 1))
    echo "[coverage] MISSED $name: $text"
  fi
}
while read -r kind type hit total; do
  [ "$kind" = total ] || fail "unexpected line in the sums: $kind $type"
  [ "$total" -gt 0 ] || fail "no $type counted in rtl/"
  if [ $((hit * 100)) -lt $((target * total)) ]; then
    note_miss "${type}_total" "$hit of $total $type, below $target%"
  else
    echo "[coverage] $type: $hit of $total, $((hit * 100 / total))% against $target%"
  fi
done <"$report/totals.txt"
points=0
hit_points=0
while read -r point; do
  points=$((points + 1))
  count=$(awk -v point="$point" '$1 == point { print $2 }' "$report/cover_hits.txt")
  if [ -z "$count" ]; then
    note_miss "$point" "cover point not in any run"
  elif [ "$count" -eq 0 ]; then
    note_miss "$point" "cover point never hit"
  else
    hit_points=$((hit_points + 1))
    echo "[coverage] cover $point: $count"
  fi
done <"$report/cover_points.txt"

# Report listed misses that are met, and entries without a reason
while read -r name rest; do
  case $name in '' | '#'*) continue ;; esac
  [[ $rest == '#'*[a-zA-Z]* ]] || fail "$misses lists $name without a reason"
  [[ " $missed_names " == *" $name "* ]] ||
    echo "[coverage] $name is listed in $misses but met, so its line can go"
done <"$misses"

echo "[coverage] cover points hit: $hit_points of $points"
echo "[coverage] misses: $missed, of which $((missed - unlisted)) known and $unlisted not listed"
echo "[coverage] report in $report"
[ "$unlisted" -eq 0 ]
