#!/usr/bin/env bash
# =============================================================================
# synth.sh  Run synthesis of one top into its build folder
# =============================================================================
set -euo pipefail

top=$1
filelist=$2
out_dir=$3
shift 3
params="$*"
platform=${PLATFORM_DIR:-/opt/orfs/flow/platforms/asap7}
root=$(pwd)

[ -f "$filelist" ] || { echo "synth: FAILED, file list $filelist does not exist"; exit 1; }
[ -d "$platform" ] || { echo "synth: FAILED, no platform in $platform"; exit 1; }

source tools/synth_files.sh
sources=$(synth_sources "$filelist" "$root")
libs="$(synth_libs "$platform") ${SYNTH_BLOCK_LIBS:-}"
lefs=$(synth_lefs "$platform")

rm -rf "$out_dir"
mkdir -p "$out_dir"
export SYNTH_TOP=$top SYNTH_OUT=$root/$out_dir SYNTH_SOURCES="$sources" SYNTH_PARAMS="$params"
export SYNTH_LIBS="$libs" SYNTH_LEFS="$lefs" SYNTH_SDC=$root/syn/dgv_top.sdc
export SYNTH_THREADS=${SYNTH_THREADS:-3}
export TMPDIR=/tmp

start=$(date +%s)
gatesyn tools/synth.tcl > "$out_dir/synth.log" 2>&1 || {
  tail -20 "$out_dir/synth.log"; echo "synth: FAILED, see $out_dir/synth.log"; exit 1; }

grep -E '\sfake(ram7|regfile)_' "$out_dir/cells.txt" > "$out_dir/macros.txt" || true
echo "synth: $top in $(( $(date +%s) - start )) s, reports in $out_dir"
cat "$out_dir/results.txt"
grep -h 'FLOW-04[0-6]' "$out_dir/synth.log" || true
echo "macros:"
cat "$out_dir/macros.txt"
