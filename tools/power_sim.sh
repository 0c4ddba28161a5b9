#!/usr/bin/env bash
# tools/power_sim.sh FILE_LIST ACTIVITY WINDOW_START WINDOW_CYCLES
# runs the power testbench on a gate netlist and writes the activity of its
# window, in SAIF, for the whole testbench hierarchy
set -euo pipefail
file_list=$1
activity=$2
window_start=$3
window_cycles=$4
seed=${SEED:-1}

# the window opens at cycle boundary window_start of the 3.125 ns clock, in ps
window_from=$((window_start * 3125))

# sequential cell tables start from values drawn from the seed, since flops
# without a reset have no known value
poppy sim --seed "$seed" -initreg "random:$seed" -nospecify --top tb -f "$file_list" \
  +window_start="$window_start" +window_cycles="$window_cycles" \
  --activity "$activity" --activity-scope tb --activity-from "$window_from"
