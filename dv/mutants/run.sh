#!/usr/bin/env bash
# =============================================================================
# run.sh  Run mutants of the table against their catching tests
# =============================================================================
set -euo pipefail

usage="usage: run.sh ID|all|ci"
[ $# -eq 1 ] || { echo "$usage"; exit 1; }
selection=$1
cd "$(dirname "$0")/../.."
root=$(pwd)
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
jobs=${MUTANT_JOBS:-4}
timeout=${MUTANT_TIMEOUT:-300}
sim=${SIM:-verilator}
python=${PYTHON:-python3}
object_cache=${OBJECT_CACHE:-$root/build/ccache}
counters=--counters
[ "$sim" = verilator ] || counters=

# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------

# Builds a copy of the tree under build/mutants/ID with the fault in its rtl/
# and prints "ID status": killed, survived, no build, timeout or stale
run_one() {
  local id=$1 file=$2 number=$3 old=$4 new=$5 test_name=$6
  local copy=build/mutants/$id entry current indent status matches
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl "$copy/rtl"
  for entry in *; do
    [ "$entry" = rtl ] || [ "$entry" = build ] || ln -s "$root/$entry" "$copy/$entry"
  done

  # A line that moved since the draw is followed when its text occurs exactly once
  current=$(sed -n "${number}p" "$copy/$file")
  if [ "$(sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' <<< "$current")" != "$old" ]; then
    matches=$(awk -v old="$old" '{ line = $0; gsub(/^[ \t]+|[ \t]+$/, "", line) } line == old { print NR }' "$copy/$file")
    if [ "$(wc -w <<< "$matches")" -ne 1 ]; then
      echo "$id stale"
      return
    fi
    number=$matches
    current=$(sed -n "${number}p" "$copy/$file")
  fi
  indent=$(sed -e 's/[^[:space:]].*//' <<< "$current")
  NEW="$indent$new" perl -i -pe 'if ($. == '"$number"') { $_ = "$ENV{NEW}\n" }' "$copy/$file"

  # The copy compiles through the object cache (OBJECT_CACHE, else the tree's
  # own), so its unchanged files reuse the objects of the test builds, and it
  # is built with their coverage counters to match them. Its objects are
  # deleted after the run, because the whole table would otherwise fill several
  # gigabytes. The test stops at its first mismatch or failed assertion.
  "$python" tools/run_tests.py --root "$copy" --sim "$sim" --test "$test_name" --jobs 2 \
    --timeout "$timeout" --summary "$copy/summary.txt" --object-cache "$object_cache" --prune \
    $counters --plusarg +STOP_AT_ERROR > "$copy/run.log" 2>&1 || true
  status=$(awk -v name="$test_name" '$2 == name { print $5 }' "$copy/summary.txt" 2>/dev/null || true)
  case $status in
    FAIL) echo "$id killed" ;;
    PASS) echo "$id survived" ;;
    NOBUILD) echo "$id no build" ;;
    TIMEOUT) echo "$id timeout" ;;
    *) echo "$id error" ;;
  esac
}
export -f run_one
export root python sim timeout object_cache counters

# -----------------------------------------------------------------------------
# Selection
# -----------------------------------------------------------------------------

ci_units=" $(grep -v -e '^\s*#' -e '^\s*$' dv/mutants/ci_units.list | tr '\n' ' ' || true) "
rows=$(awk -F '\t' -v selection="$selection" -v units="$ci_units" '
  $1 !~ /^[0-9]+$/ { next }
  selection == "all" || $1 == selection ||
  (selection == "ci" && index(units, " " $2 " ") && $8 != "equivalent" && $8 != "no build")' "$table")

if [ -z "$rows" ]; then
  if [ "$selection" = ci ]; then
    echo "mutants: no rows of units joined in CI (dv/mutants/ci_units.list)"
    exit 0
  fi
  echo "mutants: FAILED, no row matches $selection"
  exit 1
fi

# A survivor of its drawn test that a later test kills has a comment line
# "# Row ID survives TEST and is killed by TEST", and runs the later test
killing_test() {
  awk -v id="$1" -v test="$2" '
    /^# Row [0-9]+ survives [A-Za-z0-9_]+ and is killed by [A-Za-z0-9_]+/ && $3 == id {
      test = $10
      sub(/[.,]$/, "", test)
    }
    END { print test }' "$table"
}

mkdir -p build/mutants
results=build/mutants/results.txt
printf '%s\n' "$rows" | while IFS=$'\t' read -r id _ file number old new test_name _; do
  test_name=$(killing_test "$id" "$test_name")
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$number" "$old" "$new" "$test_name"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | sort -n > "$results"

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

cat "$results"
awk '{ $1 = ""; sub(/^ /, ""); count[$0]++ } END { for (s in count) printf "mutants: %d %s\n", count[s], s }' "$results"

# The table keeps the last result, except in CI. A proved row keeps its status
# unless a test kills it, because its test column may name its proof.
if [ "$selection" != ci ]; then
  awk -F '\t' -v OFS='\t' 'NR == FNR { id = status = $0; sub(/ .*/, "", id); sub(/^[^ ]+ /, "", status)
      result[id] = status; next }
    $1 in result && !($8 == "equivalent" && result[$1] != "killed") { $8 = result[$1] }
    { print }' "$results" "$table" > "$table.new"
  mv "$table.new" "$table"
fi

# In CI every selected mutant must be killed
if [ "$selection" = ci ] && grep -q -v ' killed$' "$results"; then
  echo "mutants: FAILED, a mutant of a unit joined in CI was not killed"
  exit 1
fi
