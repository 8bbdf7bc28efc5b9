#!/usr/bin/env bash
# =============================================================================
# gate_sim.sh  Run a testbench on the gate netlist in the team simulator
# =============================================================================
set -euo pipefail

netlist=$1
out_dir=$2
bench=$3
seed=$4
plusargs=$5
shift 5
cells=("$@")
test_list=dv/tests/top.list
test_name=${GATE_TEST:-top_block_64x32}

[ -f "$netlist" ] || { echo "gate: FAILED, netlist $netlist does not exist"; exit 1; }
[ ${#cells[@]} -gt 1 ] || { echo "gate: FAILED, no cell models"; exit 1; }
bench_list=dv/tb/$bench.f
[ -f "$bench_list" ] || { echo "gate: FAILED, file list $bench_list does not exist"; exit 1; }
mkdir -p "$out_dir"

# Netlist, macro and cell models, then the testbench; the bound checkers and
# the RTL stay out
{
  echo rtl/dgv_pkg.sv
  echo "$netlist"
  grep -v -e '^\s*#' -e '^\s*$' rtl/mem_models.f
  for cell in "${cells[@]}"; do echo "-v $cell"; done
  echo +define+DGV_GATE_NETLIST
  echo +incdir+dv/tb
  grep -v -e '^\s*#' -e '^\s*$' -e '^-f' -e '^+incdir' "$bench_list"
} > "$out_dir/files.f"

c_sources=()
if [ "$bench" = tb_top ]; then
  row=$(awk -v name="$test_name" '$1 == name' "$test_list")
  [ -n "$row" ] || { echo "gate: FAILED, no test $test_name in $test_list"; exit 1; }
  IFS=',' read -r -a c_sources <<< "$(awk '{ print $4 }' <<< "$row")"
fi
include_dirs=()
for source in "${c_sources[@]}"; do include_dirs+=(--c-include "$(dirname "$source")"); done

# Cells run without their timing, from unknown values
status=0
poppy sim --cache "$out_dir/cache" -f "$out_dir/files.f" "${c_sources[@]}" "${include_dirs[@]}" --top "$bench" --seed "$seed" \
  -nospecify $plusargs > "$out_dir/sim.log" 2>&1 || status=$?
tail -5 "$out_dir/sim.log"
if [ $status -ne 0 ] || ! grep -q 'TEST PASSED' "$out_dir/sim.log"; then
  echo "gate: FAILED $bench (exit $status), see $out_dir/sim.log"
  exit 1
fi
echo "gate: passed $bench"
