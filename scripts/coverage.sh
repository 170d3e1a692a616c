#!/usr/bin/env bash
# Merges the coverage data that the regression left, checks every RTL file against the line and
# branch goal and lists the test plan's cover points with the tests that reach them.
set -u
cov=${1:-build/cov}
list=${REGRESS:-dv/tests/regress.txt}
known=dv/tests/known_failures.txt
exclusions=dv/coverage/exclusions.vlt
plan=doc/test_plan.rst
goal=90
data=$cov/data
status=0

command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage is not installed"; exit 1; }

# EXCLUSIONS
# Every exclusion sits in a group of lines under a comment that gives its reason.
unexplained=$(awk '
  /^\/\// { reason = 1 }
  /^[[:space:]]*$/ { reason = 0 }
  /^coverage_off/ && !reason { print FILENAME ":" FNR }' "$exclusions")
if [ -n "$unexplained" ]; then
  echo "coverage: exclusions without a reason: $unexplained"
  status=1
fi

# Unreachable default arms are excluded in the RTL. Each region must hold exactly one line, a
# default arm, and its opening comment must give the reason.
misplaced=$(awk '
  FNR == 1 && open { print last ":" open }
  FNR == 1 { open = 0; last = FILENAME }
  /verilator coverage_off/ {
    if (open || $0 !~ /\/\/ *[a-z]/) print FILENAME ":" FNR
    open = FNR
    next
  }
  /verilator coverage_on/ {
    if (!open || FNR != open + 2) print FILENAME ":" FNR
    open = 0
    next
  }
  open && FNR == open + 1 && $0 !~ /^[[:space:]]*default[[:space:]]*:/ { print FILENAME ":" FNR }
  END { if (open) print last ":" open }' rtl/*.sv)
if [ -n "$misplaced" ]; then
  echo "coverage: an RTL exclusion that is not one default arm with its reason: $misplaced"
  status=1
fi

# DATA
# Each run of the list writes its data when it ends, so a run that stopped on an error has none.
# That fails the stage unless the test is a known failure.
declare -A group_files
while read -r binary test seed _; do
  [ "$binary" = plain ] && continue
  file=$data/$test.$seed.dat
  if [ -s "$file" ]; then
    group_files[$binary]+=" $file"
  elif grep -q -E "^$test\s" "$known" 2> /dev/null; then
    echo "coverage: no data from $test $seed, a known failure"
  else
    echo "coverage: no data from $test $seed"
    status=1
  fi
done < <(grep -v -E '^\s*(#|$)' "$list")
[ ${#group_files[@]} -gt 0 ] || { echo "coverage: no coverage data in $data"; exit 1; }

# MERGE
# The top-level testbench and each unit testbench are merged apart, because points are counted per
# instance and a unit's instance is not the top-level one.
for binary in "${!group_files[@]}"; do
  # shellcheck disable=SC2086
  verilator_coverage --write "$cov/$binary.dat" ${group_files[$binary]} || exit 1
  verilator_coverage --write-info "$cov/$binary.info" "$cov/$binary.dat" || exit 1
done
# shellcheck disable=SC2086
verilator_coverage --write "$cov/merged.dat" ${group_files[*]} || exit 1

# LINE AND BRANCH GOAL
# A file passes on the higher of its top-level and unit figures, each taken separately for lines
# and branches. Verilator's block points count as branches beside its if, else and case points.
# A file with procedural code must have points. One made only of instances and assignments has none.
procedural=$(grep -l -E '^\s*(always|initial)' $(grep -E '^rtl/.*\.sv$' rtl/sgn.f) | tr '\n' ' ')
# A file listed with its reason in the known shortfalls is reported below the goal without failing
# the stage, as a known failure is in the regression.
listed=$(grep -v -E '^\s*(#|$)' dv/coverage/known_shortfalls.txt | awk 'NF < 2 { exit 1 } { print $1 }') || {
  echo "coverage: a known shortfall without its reason"
  status=1
}

echo
printf '%-28s %9s %9s %9s %9s %9s %9s\n' file "top line" "top br" "unit line" "unit br" lines branches
for binary in "${!group_files[@]}"; do
  awk -F '[:,]' -v group="$binary" '
    /^(TN|FN|FNDA|FNF|FNH|LF|LH|BRF|BRH):/ { next }
    /^SF:/ { file = $2; keep = (file ~ /^rtl\//); lines = 0; lines_hit = 0; branches = 0; branches_hit = 0; next }
    /^DA:/ { lines++; if ($3 > 0) lines_hit++; next }
    /^BRDA:/ { branches++; if ($NF != "-" && $NF > 0) branches_hit++; next }
    /^end_of_record/ { if (keep) print group, file, lines, lines_hit, branches, branches_hit; next }
    { print "unparsed", FILENAME ":" FNR ": " $0; bad = 1 }
    END { exit bad }
  ' "$cov/$binary.info" || status=1
done | awk -v goal="$goal" -v procedural="$procedural" -v listed="$listed" '
  $1 == "unparsed" { print "coverage: " $0; bad = 1; next }
  {
    group = ($1 == "tb") ? "top" : "unit"
    file = $2
    line_rate = $3 ? 100 * $4 / $3 : 100
    branch_rate = $5 ? 100 * $6 / $5 : 100
    seen[file] = 1
    key = file SUBSEP group
    if (!((key, "line") in best) || line_rate > best[key, "line"]) best[key, "line"] = line_rate
    if (!((key, "branch") in best) || branch_rate > best[key, "branch"]) best[key, "branch"] = branch_rate
  }
  function show(value) { return value == "" ? "-" : sprintf("%.1f%%", value) }
  BEGIN { shortfalls = "dv/coverage/known_shortfalls.txt" }
  END {
    count = split(procedural, procedural_files, " ")
    for (i = 1; i <= count; i++)
      if (!(procedural_files[i] in seen)) { printf "%-28s no coverage data\n", procedural_files[i] | "sort"; short++ }
    for (file in seen) {
      top_line = ((file, "top", "line") in best) ? best[file, "top", "line"] : ""
      top_branch = ((file, "top", "branch") in best) ? best[file, "top", "branch"] : ""
      unit_line = ((file, "unit", "line") in best) ? best[file, "unit", "line"] : ""
      unit_branch = ((file, "unit", "branch") in best) ? best[file, "unit", "branch"] : ""
      line_rate = (top_line != "" && (unit_line == "" || top_line >= unit_line)) ? top_line : unit_line
      branch_rate = (top_branch != "" && (unit_branch == "" || top_branch >= unit_branch)) ? top_branch : unit_branch
      verdict = (line_rate >= goal && branch_rate >= goal) ? "" : "  below " goal "%"
      if (verdict != "" && index(" " listed " ", " " file " ")) verdict = verdict ", listed in " shortfalls
      else if (verdict != "") short++
      printf "%-28s %9s %9s %9s %9s %9s %9s%s\n", file, show(top_line), show(top_branch), show(unit_line),
        show(unit_branch), show(line_rate), show(branch_rate), verdict | "sort"
    }
    close("sort")
    exit (short > 0 || bad)
  }
' || status=1

# COVER POINTS
# Every label of the plan's cover table must appear in the data, and a point that no test reaches
# fails the goal.
echo
printf '%-34s %8s  %s\n' "cover point" hits tests
labels=$(grep -o -E '``plan_[a-z_]+``' "$plan" | tr -d '`' | sort -u)
[ -n "$labels" ] || { echo "coverage: no cover points found in $plan"; exit 1; }
for label in $labels; do
  total=$(awk -F '\001' -v label="$label" '
    $0 ~ "\001o\002" label "\001" { split($NF, count, "\047 "); sum += count[2]; found = 1 }
    END { if (found) print sum; else print "missing" }' "$cov/merged.dat")
  tests=$(for file in ${group_files[*]}; do
    awk -F '\001' -v label="$label" '
      $0 ~ "\001o\002" label "\001" { split($NF, count, "\047 "); sum += count[2] }
      END { exit !(sum > 0) }' "$file" && basename "$file" .dat
  done | tr '\n' ' ')
  printf '%-34s %8s  %s\n' "$label" "$total" "$tests"
  if [ "$total" = missing ] || [ "$total" -eq 0 ]; then status=1; fi
done

echo
if [ $status -eq 0 ]; then echo "coverage: goal met"; else echo "coverage: goal missed"; fi
exit $status
