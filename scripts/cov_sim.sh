#!/usr/bin/env bash
# Runs a testbench in Verilator with line, branch and user coverage. It takes
# the arguments that dv/run_case.py gives the simulator (-f LIST, --top NAME,
# -GNAME=VALUE and plusargs), so it can stand in for it through TMG_SIM.
# usage: cov_sim.sh WORK_DIR SIMULATOR_ARGUMENTS...
set -euo pipefail
work=$(realpath -m "$1")
shift
compile=()
plusargs=()
while (($#)); do
  case $1 in
    --top) compile+=(--top-module "$2"); shift 2 ;;
    +*) plusargs+=("$1"); shift ;;
    *) compile+=("$1"); shift ;;
  esac
done

# one model per argument set, shared by runs in parallel. The generated C++
# goes into 16 files, so that each compiler of the large top level stays
# under about a gigabyte and both builds' models can compile side by side.
# Everything is compiled at -O0: a seed then runs about as fast as in the
# simulator, and the build of the model is the long step. The build's own
# make leaves the caller's jobserver alone, whose slots are held by the runs
# that wait here for the model, so that it compiles four files at a time.
key=$(printf '%s\n' "${compile[@]}" | md5sum | cut -c1-12)
model=$work/model-$key
mkdir -p "$work"
(
  flock 9
  if [ ! -x "$model/Vtb" ]; then
    env -u MAKEFLAGS -u MFLAGS verilator --binary --timing --assert --coverage-line --coverage-user \
      -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
      -j 4 --output-groups 16 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
      -Mdir "$model" -o Vtb "${compile[@]}" > "$model.log" 2>&1 \
      || { tail -n 30 "$model.log"; exit 1; }
  fi
) 9> "$model.lock"

# a run past COV_TIMEOUT seconds is stopped and fails
run=$(printf '%s\n' "${compile[@]}" "${plusargs[@]}" | md5sum | cut -c1-12)
exec timeout "${COV_TIMEOUT:-3600}" "$model/Vtb" +verilator+rand+reset+2 "+verilator+seed+${SEED:-1}" \
  "+verilator+coverage+file+$work/$run.dat" "${plusargs[@]}"
