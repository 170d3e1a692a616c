#!/usr/bin/env bash
# Runs each SymbiYosys proof of dv/formal in its own folder and checks every task for its expected status.
set -u
work=${1:-build/formal}
shift
proofs=("$@")
# Generous, because the proofs share the processors with the rest of continuous integration.
limit=1800

command -v sby > /dev/null || { echo "formal: sby is not installed"; exit 1; }
mkdir -p "$work"
work=$(cd "$work" && pwd)

# The .sby files name their sources relative to dv/formal, so sby starts there.
for proof in "${proofs[@]}"; do
  [ -f "dv/formal/$proof.sby" ] || { echo "formal: dv/formal/$proof.sby is missing"; exit 1; }
  rm -rf "${work:?}/${proof}_"*
  (cd dv/formal && timeout "$limit" sby -f -j 2 --prefix "$work/$proof" "$proof.sby" > "$work/$proof.log" 2>&1) &
done
wait

# Every task must end with its expected status: PASS, or FAIL for a reach task that shows a
# scenario is within the depth. Any other status, a time-out or a missing status fails.
status=0
for proof in "${proofs[@]}"; do
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "dv/formal/$proof.sby" | grep -v -E '^\[|^\s*(#|$)')
  [ -n "$tasks" ] || { echo "formal: $proof.sby names no tasks"; status=1; }
  for task in $tasks; do
    folder=$work/${proof}_$task
    expected=PASS
    grep -q -E "^$task: *expect fail" "dv/formal/$proof.sby" && expected=FAIL
    result=$(cat "$folder/status" 2>/dev/null | head -1)
    summary=$(grep -h -E 'summary: (engine|Elapsed)|DONE \(' "$folder/logfile.txt" 2>/dev/null | tail -1)
    depth=$(sed -n -E "s/^$task: *depth ([0-9]+)/\1/p" "dv/formal/$proof.sby")
    echo "$proof $task: ${result:-NO RESULT} (expected $expected) at depth ${depth:-unset}, ${summary#*] }"
    [ "${result%% *}" = "$expected" ] || status=1
  done
done
exit $status
