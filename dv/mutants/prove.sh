#!/usr/bin/env bash
# =============================================================================
# prove.sh  Prove a mutant of the table equivalent with eqy
# =============================================================================
set -euo pipefail

usage="usage: prove.sh ID"
[ $# -eq 1 ] || { echo "$usage"; exit 1; }
id=$1
cd "$(dirname "$0")/../.."
root=$(pwd)
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}

fail() {
  echo "prove: FAILED, $1"
  exit 1
}

row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || fail "no row $id in $table"
IFS=$'\t' read -r _ _ file number old new _ <<< "$row"

# One setup per module of the mutated file, or one per parameter set. A row
# whose fault is equivalent only at the values that are read has SymbiYosys
# setups of its own (rowID.sby, rowID.NAME.sby), which replace the module's.
module=$(basename "$file" .sv)
configs=()
for config in dv/mutants/eqy/row"$id".sby dv/mutants/eqy/row"$id".*.sby; do
  if [ -f "$config" ]; then
    configs+=("$config")
  fi
done
if [ ${#configs[@]} -eq 0 ]; then
  for config in dv/mutants/eqy/"$module".eqy dv/mutants/eqy/"$module".*.eqy; do
    if [ -f "$config" ]; then
      configs+=("$config")
    fi
  done
fi
[ ${#configs[@]} -ne 0 ] || fail "no setup dv/mutants/eqy/$module.eqy or row$id.sby"

# -----------------------------------------------------------------------------
# Mutated copy
# -----------------------------------------------------------------------------

# The fault is applied as run.sh applies it, following a line that moved
work=build/mutants/proof-$id
rm -rf "$work"
mkdir -p "$work/gate"
cp -r rtl "$work/gate/rtl"
current=$(sed -n "${number}p" "$work/gate/$file")
if [ "$(sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' <<< "$current")" != "$old" ]; then
  matches=$(awk -v old="$old" '{ line = $0; gsub(/^[ \t]+|[ \t]+$/, "", line) } line == old { print NR }' \
    "$work/gate/$file")
  [ "$(wc -w <<< "$matches")" -eq 1 ] || fail "row $id is stale, its line is not found once in $file"
  number=$matches
  current=$(sed -n "${number}p" "$work/gate/$file")
fi
indent=$(sed -e 's/[^[:space:]].*//' <<< "$current")
NEW="$indent$new" perl -i -pe 'if ($. == '"$number"') { $_ = "$ENV{NEW}\n" }' "$work/gate/$file"
cmp -s "$file" "$work/gate/$file" && fail "row $id leaves $file unchanged"

# Every RTL file but the bound checkers, the unit wrappers, and the macro
# models as libraries
write_list() {
  local tree=$1 source
  for source in rtl/*.sv; do
    case $source in
      *_checker.sv) ;;
      *) echo "$tree/$source" ;;
    esac
  done
  for source in syn/*.sv; do
    echo "$root/$source"
  done
  grep -v -e '^\s*#' -e '^\s*$' rtl/mem_models.f | sed "s|^|-v $tree/|"
}
write_list "$root" > "$work/gold.f"
write_list "$root/$work/gate" > "$work/gate.f"
cp dv/mutants/eqy/*.sv "$work/"

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------

# Anything but a proof of every partition fails, an unknown result included.
# PROVE_JOBS partitions of a setup are proved at once, one when it is unset.
status=0
for config in "${configs[@]}"; do
  name=$(basename "$config" | sed 's/\.[a-z]*$//' | tr -c 'A-Za-z0-9_\n' '_')
  if [[ $config == *.sby ]]; then
    if (cd "$work" && sby -f -d "$name" "$root/$config" > "$name.log" 2>&1) \
        && grep -q 'DONE (PASS' "$work/$name.log"; then
      echo "prove: row $id, $config proved ($(grep -o 'successful proof[^.]*' "$work/$name.log" | tail -1))"
    else
      echo "prove: row $id, $config not proved, see $work/$name.log"
      status=1
    fi
  elif (cd "$work" && eqy ${PROVE_JOBS:+-j "$PROVE_JOBS"} -f -d "$name" "$root/$config" > "$name.log" 2>&1) \
      && [ -f "$work/$name/PASS" ]; then
    echo "prove: row $id, $config proved ($(grep -c 'Proved equivalence' "$work/$name.log") partitions)"
  else
    echo "prove: row $id, $config not proved, see $work/$name.log"
    status=1
  fi
done
[ $status -eq 0 ] || fail "row $id is not proved equivalent"
echo "prove: row $id is equivalent"
