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

# Sources of the file list; the macro models stay out, the macros come from Liberty
flatten() {
  local line
  while read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=${line%%#*}
    read -r -a words <<< "$line"
    [ ${#words[@]} -eq 0 ] && continue
    case ${words[0]} in
      -f|-F) flatten "${words[1]}" ;;
      -*|+*) ;;
      *) echo "${words[0]}" ;;
    esac
  done < "$1"
}
sources=$(flatten "$filelist" | grep -v '^rtl/mem/' | sed "s|^|$root/|" | tr '\n' ' ')

# Slow corner RVT cells, then the macros, since the first library sets the units
lib_dir=$platform/lib/NLDM
libs="$(ls $lib_dir/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib.gz $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)"
libs="$libs $(ls $lib_dir/fakeregfile_*.lib $lib_dir/fakeram7_{256x256,64x256,256x32,128x64,2048x39}.lib)"
lefs="$platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef"
lefs="$lefs $(ls $platform/lef/fakeregfile_*.lef $platform/lef/fakeram7_{256x256,64x256,256x32,128x64,2048x39}.lef)"

rm -rf "$out_dir"
mkdir -p "$out_dir"
export SYNTH_TOP=$top SYNTH_OUT=$root/$out_dir SYNTH_SOURCES="$sources" SYNTH_PARAMS="$params"
export SYNTH_LIBS="$libs" SYNTH_LEFS="$lefs" SYNTH_SDC=$root/syn/dgv_top.sdc
export SYNTH_THREADS=${SYNTH_THREADS:-$(nproc)}
export TMPDIR=/tmp

start=$(date +%s)
gatesyn tools/synth.tcl > "$out_dir/synth.log" 2>&1 || {
  tail -20 "$out_dir/synth.log"; echo "synth: FAILED, see $out_dir/synth.log"; exit 1; }

grep -E '\sfake(ram7|regfile)_' "$out_dir/cells.txt" > "$out_dir/macros.txt" || true
echo "synth: $top in $(( $(date +%s) - start )) s, reports in $out_dir"
cat "$out_dir/results.txt"
echo "macros:"
cat "$out_dir/macros.txt"
