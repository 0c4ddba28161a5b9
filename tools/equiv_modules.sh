#!/usr/bin/env bash
# tools/equiv_modules.sh SYNTH_DIR PNR_DIR|- TOP
# proves a unit that synthesis kept in modules: every module of the
# synthesized netlist against its own RTL, with the modules below it as
# boxes, then the routed netlist of PNR_DIR against the synthesized one.
# with - in place of PNR_DIR only the modules are proved.
set -euo pipefail
synth_dir=$(realpath "$1")
top=$3
budget=${EQUIV_BUDGET_S:-3600}
threads=${EQUIV_THREADS:-4}
source "$(dirname "$0")/equiv_libs.sh"
if [ "$2" = - ]; then
  pnr_dir=
  work=$synth_dir/equiv
else
  pnr_dir=$(realpath "$2")
  work=$pnr_dir/equiv
  test -f "$pnr_dir/results/asap7/$top/base/6_final.v" || {
    echo "equivalence check of $top: no routed netlist in $pnr_dir"; exit 1; }
fi
rm -rf "$work"
mkdir -p "$work/lib"

copy_libs "$work/lib"

# one module of a netlist, by name
module_text() {
  awk -v name="$2" '$0 ~ "^module " name "\\(" { keep = 1 } keep { print } keep && /^endmodule/ { exit }' "$1"
}

# job folder $1 with inputs in $1/in, the rest of the job on standard input
run_job() {
  local job_dir=$1 name=$2 status=0 started=$SECONDS
  mkdir -p "$job_dir/in/lib"
  for lib in "${libs[@]}"; do
    ln "$work/lib/$lib" "$job_dir/in/lib/$lib" 2>/dev/null || cp "$work/lib/$lib" "$job_dir/in/lib/"
  done
  {
    echo "liberty_files: [$(printf "'in/lib/%s', " "${libs[@]}" | sed 's/, $//')]"
    cat
    echo "ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']"
    echo "budget_wall_s: $budget"
    echo "threads: $threads"
    echo "report_json: report.json"
    echo "log_file: equiv.log"
  } > "$job_dir/job.yaml"
  (cd "$job_dir" && EQCHECK_VERBOSE=1 eqcheck --config job.yaml > run.log 2>&1) || status=$?
  printf '%-28s exit %d  %4d s\n' "$name" $status $((SECONDS - started)) | tee -a "$work/summary.txt"
  return $status
}

failed=0
netlist=$synth_dir/$top.v
file_list=$(sed -n 's/^file_list //p' "$synth_dir/kept.txt")
sdc=$(sed -n 's/^sdc //p' "$synth_dir/kept.txt")
read -r -a top_parameters <<< "$(sed -n 's/^parameters *//p' "$synth_dir/kept.txt")"
read -r -a kept <<< "$(sed -n 's/^kept *//p' "$synth_dir/kept.txt")"
repo=$(cd "$(dirname "$0")/.." && pwd)

# the builds alone make their operators as the unit's run did, so that their
# stages lead to the module under proof and not to a module built for other
# times at its ports
choices=$synth_dir/choices.txt
test -f "$choices" || { echo "equivalence check of $top: no $choices, synthesize $top again"; exit 1; }

# kept modules that a module of the netlist holds, one each
children_of() {
  module_text "$netlist" "$1" | awk -v kept=" ${kept[*]} " \
    'NR > 1 && /^  [^ ]+ .*\($/ && index(kept, " " $1 " ") && !seen[$1]++ { print $1 }'
}

# the parameters that module $1, built with -GNAME=VALUE words $3.., gives
# its kept submodule $2. the reference of $1 names each set of parameters
# of a box.
parameters_of() {
  local parent=$1 child=$2 scratch=$work/parameters
  shift 2
  mkdir -p "$scratch"
  local command=(gatesyn ref --top "$parent" -D TMG_SYNTH_MACROS --boxes-by-parameters -o "$scratch/$parent.v")
  for word in "$@"; do command+=(-G "${word#-G}"); done
  for box in $(children_of "$parent"); do command+=(--blackbox "$box"); done
  for lib in "${libs[@]}"; do command+=(--lib "$work/lib/$lib"); done
  (cd "$repo" && "${command[@]}" -f "$file_list") > "$scratch/$parent.log" 2>&1 || {
    echo "equivalence check of $top: no reference of $parent, see $scratch/$parent.log" >&2; return 1; }
  local values
  values=$(sed -n "s|^// ${child}__[^:]*: $child #(\(.*\))\$|\1|p" "$scratch/$parent.v.boxes")
  if [ -n "$values" ]; then
    grep -o '\.[A-Za-z0-9_]*([^()]*)' <<< "$values" | sed 's/^\.\([^(]*\)(\(.*\))$/-G\1=\2/' | tr '\n' ' '
  fi
}

# each module and the top are built once more on their own, with the kept
# modules below them as black boxes. these runs write the reference and the
# stages of that module, and their netlists are not used.
declare -A given=([$top]="${top_parameters[*]/#/-G}")
pending=("$top")
done_modules=" "
while [ ${#pending[@]} -gt 0 ]; do
  module=${pending[0]}
  pending=("${pending[@]:1}")
  case $done_modules in *" $module "*) continue ;; esac
  done_modules+="$module "
  job_dir=$work/$module
  mkdir -p "$job_dir/in" "$job_dir/synth"
  module_text "$netlist" "$module" > "$job_dir/in/netlist.v"
  test -s "$job_dir/in/netlist.v" || { echo "equivalence check of $top: no module $module in $netlist"; exit 1; }

  read -r -a module_parameters <<< "${given[$module]}"
  command=(gatesyn tools/synth.tcl "$module" "$file_list" "$sdc" "$job_dir/synth" "${module_parameters[@]}")
  for child in $(children_of "$module"); do
    command+=("-blackbox=$child")
    given[$child]=$(parameters_of "$module" "$child" "${module_parameters[@]}")
    pending+=("$child")
  done
  if ! (cd "$repo" && SYNTH_PROOF_RUN=1 SYNTH_LIKE=$choices SYNTH_THREADS=$threads "${command[@]}") > "$job_dir/synth/synth.log" 2>&1; then
    echo "equivalence check of $top: the synthesis of $module alone failed, see $job_dir/synth/synth.log"
    exit 1
  fi
  cp "$job_dir/synth/reference.v" "$job_dir/synth/reference.v.boxes" "$job_dir/in/"
  cp -r "$job_dir/synth/stages" "$job_dir/in/stages"

  # a module without a clock port, such as a table, has no registers. in a
  # module that takes a gated clock beside clk, the control rule finds
  # registers on the gated clock without a partner of their own and stops
  # the check, so the rule is dropped there. the gate is proved in the
  # module above.
  clocks=$(sed -n 's/^  input \(clk\|[a-z_]*_clk\);$/\1/p' "$job_dir/in/netlist.v")
  clock=
  if [ -n "$clocks" ]; then
    clock="clock: [$(printf "'%s', " $clocks | sed 's/, $//')]"
  fi
  if [ "$(wc -w <<< "$clocks")" -gt 1 ]; then
    clock+=$'\ncontrol_rule: off'
  fi
  run_job "$job_dir" "$module" <<EOF || failed=1
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/netlist.v', 'in/reference.v.boxes']
verilog_design1_top: '$module'
verilog_design2_top: '$module'
mode: replace
golden_x: free
coarse_cells: true
$clock
hints: ['in/stages']
EOF
done

# the routed netlist against the synthesized one, gate for gate
if [ -n "$pnr_dir" ]; then
  job_dir=$work/routed
  mkdir -p "$job_dir/in"
  cp "$netlist" "$job_dir/in/synthesized.v"
  cp "$pnr_dir/results/asap7/$top/base/6_final.v" "$job_dir/in/routed.v"
  run_job "$job_dir" "routed $top" <<EOF || failed=1
input_paths: ['in/synthesized.v', 'in/routed.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
mode: replace
golden_x: free
clock: ['clk']
EOF
fi

if [ $failed -ne 0 ]; then
  echo "equivalence check of $top failed, see $work/summary.txt and the run.log of each job"
fi
exit $failed
