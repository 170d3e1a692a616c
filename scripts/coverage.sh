#!/usr/bin/env bash
# Runs the regression on the coverage build, merges the data, checks every RTL file against the
# line and branch goal and lists the test plan's cover points with the tests that reach them.
set -u
cov=${1:-build/cov}
jobs=${2:-2}
goal=90
plan=doc/test_plan.rst
data=$cov/data
status=0

for tool in verilator_coverage lcov; do
  command -v "$tool" > /dev/null || { echo "coverage: $tool is not installed"; exit 1; }
done

# REGRESSION
rm -rf "$data"
mkdir -p "$data"
COVERAGE_DIR=$PWD/$data scripts/run_tests.sh "$cov" "$jobs" || status=1
ls "$data"/*.dat > /dev/null 2>&1 || { echo "coverage: no coverage data written"; exit 1; }

# MERGE
verilator_coverage --write "$cov/merged.dat" "$data"/*.dat || exit 1
verilator_coverage --write-info "$cov/merged.info" "$cov/merged.dat" || exit 1
lcov --quiet --rc branch_coverage=1 --extract "$cov/merged.info" 'rtl/*' --output-file "$cov/rtl.info" || exit 1
lcov --rc branch_coverage=1 --list "$cov/rtl.info" || exit 1

# LINE AND BRANCH GOAL
# Verilator's block points count as branches beside its if, else and case points.
echo
printf '%-32s %8s %8s\n' file lines branches
awk -F '[:,]' -v goal="$goal" '
  /^SF:/ { file = $2; lines = 0; lines_hit = 0; branches = 0; branches_hit = 0 }
  /^DA:/ { lines++; if ($3 > 0) lines_hit++ }
  /^BRDA:/ { branches++; if ($NF != "-" && $NF > 0) branches_hit++ }
  /^end_of_record/ {
    line_rate = lines ? 100 * lines_hit / lines : 100
    branch_rate = branches ? 100 * branches_hit / branches : 100
    verdict = (line_rate >= goal && branch_rate >= goal) ? "" : "  below " goal "%"
    if (verdict != "") short++
    printf "%-32s %7.1f%% %7.1f%%%s\n", file, line_rate, branch_rate, verdict
  }
  END { exit short > 0 }
' "$cov/rtl.info" || status=1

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
  tests=$(for file in "$data"/*.dat; do
    awk -F '\001' -v label="$label" '
      $0 ~ "\001o\002" label "\001" { split($NF, count, "\047 "); sum += count[2] }
      END { exit !(sum > 0) }' "$file" && basename "$file" .dat
  done | tr '\n' ' ')
  printf '%-34s %8s  %s\n' "$label" "$total" "$tests"
  if [ "$total" = missing ] || [ "$total" -eq 0 ]; then status=1; fi
done

exit $status
