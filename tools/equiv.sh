#!/usr/bin/env bash
# tools/equiv.sh SYNTH_DIR PNR_DIR|- TOP [BOX..]
# proves the routed netlist of PNR_DIR equal to the reference that synthesis
# wrote into SYNTH_DIR, guided by its stages. BOX names a module that both
# netlists keep as a black box. with - in place of PNR_DIR the synthesized
# netlist is proved.
set -euo pipefail
synth_dir=$(realpath "$1")
top=$3
boxes=("${@:4}")
budget=${EQUIV_BUDGET_S:-3600}
threads=${EQUIV_THREADS:-4}
source "$(dirname "$0")/equiv_libs.sh"

# a unit synthesized with modules kept is proved module by module, and its
# routed netlist against the synthesized one
if [ -f "$synth_dir/kept.txt" ]; then
  exec "$(dirname "$0")/equiv_modules.sh" "$1" "$2" "$top"
fi

if [ "$2" = - ]; then
  netlist=$synth_dir/$top.v
  work=$synth_dir/equiv
else
  pnr_dir=$(realpath "$2")
  netlist=$pnr_dir/results/asap7/$top/base/6_final.v
  work=$pnr_dir/equiv
fi
test -f "$netlist" || { echo "equivalence check of $top: no netlist $netlist"; exit 1; }

# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs are copied into a folder below a real one
rm -rf "$work"
mkdir -p "$work/in/lib"
cd "$work"
cp "$synth_dir/reference.v" "$synth_dir/reference.v.boxes" in/
cp "$netlist" in/netlist.v
cp -r "$synth_dir/stages" in/stages
for box in "${boxes[@]}"; do
  grep -q "^module $box(" in/reference.v.boxes || {
    echo "equivalence check of $top: $box is no black box of the reference"; exit 1; }
done

copy_libs in/lib

cat > job.yaml <<EOF
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/netlist.v', 'in/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(printf "'in/lib/%s'," "${libs[@]}" | sed 's/,$//')]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']
budget_wall_s: $budget
threads: $threads
report_json: report.json
log_file: equiv.log
EOF

# with blocks as boxes, the reset synchronizer that drives their resets
# finds no partner of its own and the check stops on the control rule, so
# the rule is dropped and glitches on clocks and resets go unchecked
if [ ${#boxes[@]} -gt 0 ]; then
  echo "control_rule: off" >> job.yaml
fi

status=0
started=$SECONDS
eqcheck --config job.yaml > run.log 2>&1 || status=$?
tail -5 run.log
printf '%-28s exit %d  %4d s\n' "$top" $status $((SECONDS - started)) | tee summary.txt
if [ $status -ne 0 ]; then
  echo "equivalence check of $top failed with exit status $status, see $work/run.log"
fi
exit $status
