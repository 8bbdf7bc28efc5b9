#!/usr/bin/env bash
# =============================================================================
# equiv.sh  Equivalence of a routed netlist and its RTL
# =============================================================================
set -euo pipefail

top=$1
filelist=$2
netlist=$3
budget=${EQUIV_BUDGET_S:-3600}
threads=${EQUIV_THREADS:-2}
platform=${PLATFORM_DIR:-/opt/orfs/flow/platforms/asap7}
root=$(pwd -P)
stages=build/synth/$top/stages
work=$root/build/equiv/$top

fail() {
  echo "equiv: FAILED, $top: $1"
  exit 1
}
[ -f "$filelist" ] || fail "file list $filelist does not exist"
[ -f "$netlist" ] || fail "netlist $netlist does not exist"
[ -d "$stages" ] || fail "no synthesis stages in $stages, run make synth TOP=$top"

# Same sources and libraries as synthesis
source tools/synth_files.sh
sources=$(synth_sources "$filelist" "$root")
libs=$(synth_libs "$platform")

# The checker refuses inputs in its working folder and paths through links,
# so every input is a copy one folder below it
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"
lib_list=""
for lib in $libs; do
  name=$(basename "$lib" .gz)
  case $lib in
    *.gz) gzip -dc "$lib" > "$work/in/$name" ;;
    *) cp "$lib" "$work/in/$name" ;;
  esac
  lib_list="$lib_list${lib_list:+, }'in/$name'"
done

# Reference of the RTL, with the hard blocks of the unit as black boxes at
# their pins in both designs
gatesyn ref --top "$top" $(for lib in $libs; do echo --lib "$work/in/$(basename "$lib" .gz)"; done) \
  $(for block in ${EQUIV_BLOCKS:-}; do echo --blackbox "$block"; done) \
  -o "$work/in/ref.v" --findings "$work/ref_findings.txt" $sources > "$work/ref.log" 2>&1 \
  || { tail -20 "$work/ref.log"; fail "reference not written, see $work/ref.log"; }

cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $budget
threads: $threads
report_json: 'report.json'
EOF

# Only exit 0 is a proof; 2 is no answer and fails as well
status=0
(cd "$work" && eqcheck --config job.yaml > equiv.log 2>&1) || status=$?
tail -5 "$work/equiv.log"
[ $status -eq 0 ] || fail "exit $status, see $work/equiv.log"
echo "equiv: $top proved equal to its RTL"
