#!/usr/bin/env bash
# =============================================================================
# run.sh
# Runs the formal proofs and fails on anything but a pass
# =============================================================================

set -euo pipefail

usage="usage: run.sh output-folder [proof ...]"
output=${1:?$usage}
shift

here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$output"
output=$(cd "$output" && pwd)

# A proof that cannot run fails
for tool in sby yosys yosys-smtbmc bitwuzla yosys-abc; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: FAILED, $tool not found"
    exit 1
  fi
done

if [ $# -gt 0 ]; then
  proofs=("$@")
else
  proofs=()
  for file in "$here"/*.sby; do
    proofs+=("$(basename "$file" .sby)")
  done
fi

# ---------------------------------------------------------------------------
# Proofs
# ---------------------------------------------------------------------------
passed=0
failed=0

# Value of an option for one task, from "task: name value" or "name value"
option() {
  awk -v task="$2" -v name="$3" '
    /^\[/ { section = $0; next }
    section != "[options]" { next }
    $1 == task ":" && $2 == name { print $3; exit }
    $1 == name { print $2; exit }
  ' "$1"
}

for proof in "${proofs[@]}"; do
  file="$here/$proof.sby"
  if [ ! -f "$file" ]; then
    echo "formal: FAIL $proof (no file $proof.sby)"
    failed=$((failed + 1))
    continue
  fi

  tasks=$(awk '/^\[/ { section = $0; next } section == "[tasks]" && NF { print $1 }' "$file")
  for task in ${tasks:-none}; do
    name=$proof
    task_arg=()
    if [ "$task" != none ]; then
      name=${proof}_$task
      task_arg=("$task")
    fi

    start=$(date +%s)
    if (cd "$here" && sby -f -d "$output/$name" "$proof.sby" "${task_arg[@]}") \
      > "$output/$name.log" 2>&1 < /dev/null; then
      status=$(awk 'NR == 1 { print $1 }' "$output/$name/status" 2> /dev/null || echo ERROR)
    else
      status=$(awk 'NR == 1 { print $1 }' "$output/$name/status" 2> /dev/null || echo ERROR)
      [ "$status" = PASS ] && status=ERROR
    fi
    seconds=$(($(date +%s) - start))

    # Bounded proofs and cover runs name their depth in the file
    mode=$(option "$file" "$task" mode)
    depth=$(option "$file" "$task" depth)
    case $mode in
      bmc) scope="bounded, depth $depth" ;;
      cover) scope="cover, depth $depth" ;;
      *) scope="unbounded" ;;
    esac

    if [ "$status" = PASS ]; then
      echo "formal: PASS $name ($scope, $seconds s)"
      passed=$((passed + 1))
    else
      echo "formal: FAIL $name ($status, $scope, $seconds s, log $output/$name.log)"
      grep -E 'failed assertion|Assert failed|Unreached cover|ERROR' "$output/$name.log" | head -5 || true
      failed=$((failed + 1))
    fi
  done
done

echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
