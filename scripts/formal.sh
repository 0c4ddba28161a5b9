#!/usr/bin/env bash
# Runs one proof and prints its result line. A proof is dv/formal/DIR/NAME.sby,
# named DIR/NAME, or DIR/NAME@TASK for one task of it. Only a pass exits 0.
# usage: formal.sh PROOF WORK_DIR TIMEOUT_SECONDS
set -uo pipefail
proof=$1
work=$(realpath -m "$2")
limit=$3
file=dv/formal/${proof%@*}.sby
task=
[[ $proof == *@* ]] && task=${proof#*@}

cd "$(dirname "$file")" || exit 1
config=$(sby --dumpcfg "$(basename "$file")" $task 2> /dev/null)
mode=$(awk '$1 == "mode" { print $2 }' <<< "$config")
depth=$(awk '$1 == "depth" { print $2 }' <<< "$config")
engine=$(awk '/^\[/ { inside = ($0 == "[engines]"); next } inside && NF { print $1, $2; exit }' <<< "$config")
timeout "$limit" sby -f -d "$work" "$(basename "$file")" $task > "$work.log" 2>&1
status=$?
result=$(cut -d' ' -f1 "$work/status" 2> /dev/null)

case $mode in
  prove) kind="unbounded proof, $engine"
    [[ $engine == smtbmc* ]] && kind="unbounded proof, k-induction at depth ${depth:-20}, $engine" ;;
  bmc) kind="bounded proof, depth ${depth:-20}, $engine" ;;
  *) kind="${mode:-unknown mode}, depth ${depth:-20}, $engine" ;;
esac
if [ $status -eq 124 ]; then
  echo "FAIL $proof: $kind, undecided after the time-out of $limit s"
  exit 1
elif [ "$result" = PASS ] && [ $status -eq 0 ]; then
  echo "PASS $proof: $kind"
else
  echo "FAIL $proof: $kind, ${result:-ERROR} (exit $status), see $work.log"
  exit 1
fi
