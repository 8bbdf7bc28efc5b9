#!/usr/bin/env bash
# =============================================================================
# run.sh
# Runs the formal proofs in parallel and fails on anything but a pass
# =============================================================================

set -euo pipefail

usage="usage: run.sh output-folder [proof[_task] ...]"
output=${1:?$usage}
shift

here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$output"
output=$(cd "$output" && pwd)

jobs=${FORMAL_JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-1200}

# A proof that cannot run fails
for tool in sby yosys yosys-smtbmc bitwuzla yices-smt2 yosys-abc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: FAILED, $tool not found"
    exit 1
  fi
done

# ---------------------------------------------------------------------------
# Runs
# ---------------------------------------------------------------------------
# Every line of proofs.list is one run: an .sby file, its task, the unit and
# its sizes. Arguments pick runs by file name or by file and task.
runs=()
while read -r proof task unit sizes; do
  name=${proof}_$task
  if [ $# -gt 0 ]; then
    wanted=0
    for pattern in "$@"; do
      if [ "$pattern" = "$proof" ] || [ "$pattern" = "$name" ]; then
        wanted=1
      fi
    done
    [ "$wanted" -eq 1 ] || continue
  fi
  runs+=("$proof|$task|$unit|$sizes")
done < <(grep -v -e '^\s*#' -e '^\s*$' "$here/proofs.list")

if [ ${#runs[@]} -eq 0 ]; then
  echo "formal: FAILED, no proof matches $*"
  exit 1
fi

# Value of an option for one task, from "task: name value" or "name value"
option() {
  awk -v task="$2" -v name="$3" '
    /^\[/ { section = $0; next }
    section != "[options]" { next }
    $1 == task ":" && $2 == name { print $3; exit }
    $1 == name { print $2; exit }
  ' "$1"
}

# First engine line of one task
engine() {
  awk -v task="$2" '
    /^\[/ { section = $0; next }
    section != "[engines]" || NF == 0 { next }
    $1 == task ":" { $1 = ""; sub(/^ /, ""); print; exit }
    $1 !~ /:$/ { print; exit }
  ' "$1"
}

# ---------------------------------------------------------------------------
# One run
# ---------------------------------------------------------------------------
run_one() {
  local proof=$1 task=$2
  local name=${proof}_$task
  local start status seconds
  start=$(date +%s)
  rm -rf "${output:?}/$name"
  if (cd "$here" && timeout --kill-after=30 "$limit" sby -f -d "$output/$name" "$proof.sby" "$task") \
    > "$output/$name.log" 2>&1 < /dev/null; then
    status=$(awk 'NR == 1 { print $1 }' "$output/$name/status" 2> /dev/null || echo ERROR)
    grep -q 'DONE (PASS, rc=0)' "$output/$name.log" || status=ERROR
  else
    code=$?
    status=$(awk 'NR == 1 { print $1 }' "$output/$name/status" 2> /dev/null || echo ERROR)
    if [ "$status" = PASS ]; then
      status=ERROR
    fi
    if [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
      status=TIMEOUT
    fi
  fi
  seconds=$(($(date +%s) - start))
  cpu=$(sed -n 's/.*summary: Elapsed process time.*(\([0-9]*\)).*/\1/p' "$output/$name.log" | tail -1)
  echo "$status $seconds ${cpu:--}" > "$output/$name.result"
}

# Runs start in list order, which puts the longest first, so that the slowest
# one does not start last
running=0
for entry in "${runs[@]}"; do
  IFS='|' read -r proof task unit sizes <<< "$entry"
  rm -f "$output/${proof}_$task.result"
  if [ ! -f "$here/$proof.sby" ]; then
    continue
  fi
  if [ "$running" -ge "$jobs" ]; then
    wait -n || true
    running=$((running - 1))
  fi
  run_one "$proof" "$task" &
  running=$((running + 1))
done
wait || true

# ---------------------------------------------------------------------------
# Summary
# ---------------------------------------------------------------------------
passed=0
failed=0
summary="$output/summary.txt"
format="%-18s %-14s %-34s %-14s %-6s %-8s %-8s %s\n"

{
  # shellcheck disable=SC2059
  printf "$format" proof unit sizes mode depth result seconds "cpu s"
  for entry in "${runs[@]}"; do
    IFS='|' read -r proof task unit sizes <<< "$entry"
    name=${proof}_$task
    file="$here/$proof.sby"
    mode=- depth=- status=ERROR seconds=- cpu=-
    if [ -f "$file" ]; then
      mode=$(option "$file" "$task" mode)
      case $mode in
        bmc) depth=$(option "$file" "$task" depth) ;;
        cover) depth=$(option "$file" "$task" depth) ;;
        prove)
          case $(engine "$file" "$task") in
            abc\ pdr*) mode="prove, PDR" ;;
            *)
              mode="prove, k-ind"
              depth=$(option "$file" "$task" depth)
              ;;
          esac
          ;;
      esac
      if [ -f "$output/$name.result" ]; then
        read -r status seconds cpu < "$output/$name.result"
      fi
    else
      status=MISSING
    fi
    [ -n "$depth" ] || depth=-
    # shellcheck disable=SC2059
    printf "$format" "$name" "$unit" "$sizes" "$mode" "$depth" "$status" "$seconds" "$cpu"
  done
} > "$summary"

for entry in "${runs[@]}"; do
  IFS='|' read -r proof task unit sizes <<< "$entry"
  name=${proof}_$task
  status=$(awk -v name="$name" '$1 == name { print $(NF - 2) }' "$summary")
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

cat "$summary"
for entry in "${runs[@]}"; do
  IFS='|' read -r proof task unit sizes <<< "$entry"
  name=${proof}_$task
  if ! grep -q "^$name .* PASS " "$summary"; then
    echo "formal: FAIL $name, log $output/$name.log"
    grep -E 'failed assertion|Assert failed|Unreached cover|ERROR' "$output/$name.log" 2> /dev/null \
      | head -5 || true
  fi
done

echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
