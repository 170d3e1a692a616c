#!/usr/bin/env bash
# Runs every SymbiYosys task of the named proofs of dv/formal, JOBS at a time, and checks each for its expected status.
set -u
work=${1:-build/formal}
jobs=${2:-2}
shift 2
proofs=("$@")
# Generous, because the proofs share the processors with the rest of continuous integration.
export limit=1800

command -v sby > /dev/null || { echo "formal: sby is not installed"; exit 1; }
mkdir -p "$work"
work=$(cd "$work" && pwd)
export work

# A task line may add the names of task groups after the task, so only its first word counts.
tasks_of() {
  sed -n '/^\[tasks\]/,/^\[/p' "dv/formal/$1.sby" | grep -v -E '^\[|^\s*(#|$)' | awk '{ print $1 }'
}

status=0
list=()
for proof in "${proofs[@]}"; do
  [ -f "dv/formal/$proof.sby" ] || { echo "formal: dv/formal/$proof.sby is missing"; exit 1; }
  tasks=$(tasks_of "$proof")
  [ -n "$tasks" ] || { echo "formal: $proof.sby names no tasks"; status=1; }
  for task in $tasks; do
    rm -rf "${work:?}/${proof}_$task"
    list+=("$proof $task")
  done
done

# Each task runs alone, so that JOBS bounds the solvers at work. The .sby files name their sources
# relative to dv/formal, so sby starts there. Every task gets a work folder of its own rather than
# a shared prefix, because tasks of one .sby under one prefix share a status database, and two of
# them starting together can both try to create it.
printf '%s\n' "${list[@]}" | xargs -P "$jobs" -L 1 bash -c \
  'cd dv/formal && timeout "$limit" sby -f -d "$work/${0}_$1" "$0.sby" "$1" > "$work/${0}_$1.log" 2>&1'

# Every task must end with its expected status: PASS, or FAIL for a reach task that shows a
# scenario is within the depth. Any other status, a time-out or a missing status fails.
for entry in "${list[@]}"; do
  read -r proof task <<< "$entry"
  folder=$work/${proof}_$task
  expected=PASS
  grep -q -E "^$task: *expect fail" "dv/formal/$proof.sby" && expected=FAIL
  result=$(awk 'NR == 1 { print $1 }' "$folder/status" 2>/dev/null)
  depth=$(sed -n -E "s/^$task: *depth ([0-9]+)/\1/p" "dv/formal/$proof.sby")
  engine=$(sed -n -E 's/.*summary: engine_0 \((.*)\) returned.*/\1/p' "$folder/logfile.txt" 2>/dev/null | head -1)
  wall=$(sed -n -E 's/.*summary: Elapsed clock time.*\(([0-9]+)\)$/\1/p' "$folder/logfile.txt" 2>/dev/null)
  cpu=$(sed -n -E 's/.*summary: Elapsed process time.*\(([0-9]+)\)$/\1/p' "$folder/logfile.txt" 2>/dev/null)
  echo "$proof $task: ${result:-NO RESULT} (expected $expected) at depth ${depth:-unset}, ${engine:-no engine}," \
    "${wall:-?} s wall, ${cpu:-?} s process"
  [ "${result%% *}" = "$expected" ] || status=1
done
exit $status
