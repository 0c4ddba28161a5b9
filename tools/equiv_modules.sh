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

# a kept module that the unit holds with several sets of parameters is
# written in variants, one module <name>__<hash> for each set. the kept
# module of a module of the netlist:
base_of() {
  local base=${1%__*}
  if [ "$base" != "$1" ] && [[ ${1##*__} =~ ^[0-9a-f]+$ ]] && [[ " ${kept[*]} " == *" $base "* ]]; then
    echo "$base"
  else
    echo "$1"
  fi
}

# instance and module of each kept instance in module $1 of the netlist
kept_instances() {
  module_text "$netlist" "$1" | awk -v kept=" ${kept[*]} " \
    'NR > 1 && /^  [^ ]+ .*\($/ { base = $1; sub(/__[0-9a-f]+$/, "", base); if (index(kept, " " base " ")) print $2, $1 }'
}

# kept modules that a module of the netlist holds, one line each with the
# netlist's name of the module and its first instance
children_of() {
  kept_instances "$1" | awk '!seen[$2]++ { print $2, $1 }'
}

# instance and module of each box instance in reference file $1
box_instances() {
  awk 'FNR == NR { if (sub(/^module /, "")) { sub(/\(.*/, ""); box[$0] = 1 } next }
    /^  [^ ]+ .*\($/ && ($1 in box) { print $2, $1 }' "$1.boxes" "$1"
}

# the box of reference file $1 that stands at instance $2
box_at() {
  box_instances "$1" | awk -v instance="$2" '$1 == instance { print $2; exit }'
}

# the parameters that module $1 of the netlist, built with -GNAME=VALUE
# words $4.., gives its kept submodule $2, found at its instance $3. the
# reference of $1 names each set of parameters of a box.
parameters_of() {
  local parent=$1 child=$2 instance=$3 scratch=$work/parameters
  shift 3
  mkdir -p "$scratch"
  if [ ! -f "$scratch/$parent.v.boxes" ]; then
    local command=(gatesyn ref --top "$(base_of "$parent")" -D TMG_SYNTH_MACROS --boxes-by-parameters -o "$scratch/$parent.v")
    for word in "$@"; do command+=(-G "${word#-G}"); done
    for box in $(children_of "$parent" | awk '{ print $1 }'); do command+=(--blackbox "$(base_of "$box")"); done
    for lib in "${libs[@]}"; do command+=(--lib "$work/lib/$lib"); done
    (cd "$repo" && "${command[@]}" -f "$file_list") > "$scratch/$parent.log" 2>&1 || {
      rm -f "$scratch/$parent.v.boxes"
      echo "equivalence check of $top: no reference of $parent, see $scratch/$parent.log" >&2; return 1; }
  fi
  local box values
  box=$(box_at "$scratch/$parent.v" "$instance")
  test -n "$box" || {
    echo "equivalence check of $top: no box at $instance in the reference of $parent" >&2; return 1; }
  values=$(sed -n "s|^// $box: $(base_of "$child") #(\(.*\))\$|\1|p" "$scratch/$parent.v.boxes")
  if [ -n "$values" ]; then
    grep -o '\.[A-Za-z0-9_]*([^()]*)' <<< "$values" | sed 's/^\.\([^(]*\)(\(.*\))$/-G\1=\2/' | tr '\n' ' '
  fi
}

# sources of file list $1, nested -f lists included, as synth.tcl reads them
list_sources() {
  local words i=0
  read -r -d '' -a words < <(sed 's|//.*||' "$1") || true
  while [ $i -lt ${#words[@]} ]; do
    if [ "${words[$i]}" = -f ]; then
      i=$((i + 1))
      list_sources "${words[$i]}"
    else
      echo "${words[$i]}"
    fi
    i=$((i + 1))
  done
}

# the unit run's record of its operators goes by module name, so a variant
# is built alone from a copy of the sources in folder $3 in which module $2
# takes the variant's name $1 and nothing else changes. the file list of the
# copy is $3/files.f.
variant_sources() {
  local module=$1 base=$2 folder=$3 source path copy found=0
  local header="^module $base([^A-Za-z0-9_\$]|\$)"
  mkdir -p "$folder"
  : > "$folder/files.f"
  for source in $(cd "$repo" && list_sources "$file_list"); do
    path=$source
    [[ $path = /* ]] || path=$repo/$source
    if grep -Eq "$header" "$path"; then
      copy=$folder/$(basename "$source")
      sed -E "s/$header/module $module\1/" "$path" > "$copy"
      if [ "$(diff "$path" "$copy" | grep -c '^>')" != 1 ]; then
        echo "equivalence check of $top: the copy of $source for $module differs in more than its module line"
        return 1
      fi
      echo "$copy" >> "$folder/files.f"
      found=$((found + 1))
    else
      echo "$source" >> "$folder/files.f"
    fi
  done
  if [ $found != 1 ]; then
    echo "equivalence check of $top: $found sources of $file_list define $base"
    return 1
  fi
}

# the unit's netlist and the reference of a build alone name the variants of
# a box by hashes of their own, so the netlist's instances of module $1 take
# the names of the boxes that stand at the same instances of reference $2.
# a module of the netlist that stands for two boxes fails the check.
rename_boxes() {
  local module=$1 reference=$2 text=$3
  local pairs
  pairs=$(awk 'FNR == NR { box[$1] = $2; next }
    !($1 in box) { print "no box at " $1 > "/dev/stderr"; bad = 1; next }
    ($2 in name) && name[$2] != box[$1] { print $2 " stands for " name[$2] " and " box[$1] > "/dev/stderr"; bad = 1; next }
    { name[$2] = box[$1] }
    END { for (module in name) if (module != name[module]) print module, name[module]; exit bad }' \
    <(box_instances "$reference") <(kept_instances "$module")) || {
    echo "equivalence check of $top: the kept instances of $module do not match the boxes of its reference"; return 1; }
  while read -r from to; do
    if [ -n "$from" ]; then
      sed -i "s/^  $from /  $to /" "$text"
    fi
  done <<< "$pairs"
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
  base=$(base_of "$module")
  job_dir=$work/$module
  mkdir -p "$job_dir/in" "$job_dir/synth"
  module_text "$netlist" "$module" > "$job_dir/in/netlist.v"
  test -s "$job_dir/in/netlist.v" || { echo "equivalence check of $top: no module $module in $netlist"; exit 1; }

  read -r -a module_parameters <<< "${given[$module]}"
  build_list=$file_list
  if [ "$module" != "$base" ]; then
    variant_sources "$module" "$base" "$job_dir/sources" || exit 1
    build_list=$job_dir/sources/files.f
  fi
  command=(gatesyn tools/synth.tcl "$module" "$build_list" "$sdc" "$job_dir/synth" "${module_parameters[@]}")
  boxes=" "
  while read -r child instance; do
    [ -n "$child" ] || continue
    case $boxes in *" $(base_of "$child") "*) ;; *)
      boxes+="$(base_of "$child") "
      command+=("-blackbox=$(base_of "$child")") ;;
    esac
    given[$child]=$(parameters_of "$module" "$child" "$instance" "${module_parameters[@]}") || exit 1
    pending+=("$child")
  done < <(children_of "$module")
  if ! (cd "$repo" && SYNTH_PROOF_RUN=1 SYNTH_LIKE=$choices SYNTH_THREADS=$threads "${command[@]}") > "$job_dir/synth/synth.log" 2>&1; then
    echo "equivalence check of $top: the synthesis of $module alone failed, see $job_dir/synth/synth.log"
    exit 1
  fi
  cp "$job_dir/synth/reference.v" "$job_dir/synth/reference.v.boxes" "$job_dir/in/"
  cp -r "$job_dir/synth/stages" "$job_dir/in/stages"
  rename_boxes "$module" "$job_dir/in/reference.v" "$job_dir/in/netlist.v" || exit 1

  # a variant's job is named by its module and parameters
  name=$base
  if [ "$module" != "$base" ]; then
    name+=" ${given[$module]//-G/}"
    name=${name% }
  fi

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
  run_job "$job_dir" "$name" <<EOF || failed=1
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

# a module of the netlist that no job took, or a kept module that the
# netlist lacks, would leave part of the unit unproved
for module in $(sed -n 's/^module \([^(]*\)(.*/\1/p' "$netlist"); do
  case $done_modules in *" $module "*) ;; *)
    echo "equivalence check of $top: module $module of the netlist has no job"; failed=1 ;;
  esac
done
for module in "${kept[@]}"; do
  found=no
  for done_module in $done_modules; do
    if [ "$(base_of "$done_module")" = "$module" ]; then
      found=yes
    fi
  done
  if [ $found = no ]; then
    echo "equivalence check of $top: kept module $module is not in the netlist"; failed=1
  fi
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
