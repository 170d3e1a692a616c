#!/usr/bin/env bash
# One-line RTL faults: "draw" adds rows to the table, "check" shows that every row applies, "run" builds and kills them.
set -u
table=dv/mutants/mutants.tsv
units_in_ci=dv/mutants/units_in_ci.txt
regress=dv/tests/regress.txt
run_limit=900
proof_limit=900

# Fixed operator list, tried in a shuffled order on each drawn line.
operators=(
  ' == @@ != '
  ' != @@ == '
  ' && @@ || '
  ' || @@ && '
  ' + @@ - '
  ' - @@ + '
  ' < @@ <= '
  ' > @@ >= '
  "1'b1@@1'b0"
  "1'b0@@1'b1"
  '(!@@('
  ' & @@ | '
  ' | @@ & '
  '~@@'
)

is_control() {
  grep -q -E 'if \(|case|valid|ready|state|start|done|busy|full|empty' <<< "$1"
}

# APPLY
# The old text is one or more whole lines, joined by a literal \n, and must occur exactly once in the
# file. It is never looked for by line number, because the RTL moves under the table. With TARGET
# empty the file is only searched. Prints the line the text starts on, or the reason it cannot apply.
apply() {
  local source=$1 old=$2 new=$3 target=${4:-}
  MUTANT_OLD=$old MUTANT_NEW=$new perl -e '
    my ($source, $target) = @ARGV;
    (my $old = $ENV{MUTANT_OLD}) =~ s/\\n/\n/g;
    (my $new = $ENV{MUTANT_NEW}) =~ s/\\n/\n/g;
    open(my $in, "<", $source) or do { print "$source cannot be read\n"; exit 1 };
    local $/;
    my $text = "\n" . <$in>;
    close $in;
    $text .= "\n" unless $text =~ /\n\z/;
    my $needle = "\n$old\n";
    my ($count, $at, $pos) = (0, -1, 0);
    while (($pos = index($text, $needle, $pos)) >= 0) {
      $count++;
      $at = $pos;
      $pos++;
    }
    if ($count != 1) {
      print "old text found $count times in $source\n";
      exit 1;
    }
    if ($old eq $new) {
      print "old and new text are the same\n";
      exit 1;
    }
    my $line = (substr($text, 0, $at + 1) =~ tr/\n//);
    if ($target ne "") {
      substr($text, $at, length $needle) = "\n$new\n";
      open(my $out, ">", $target) or do { print "$target cannot be written\n"; exit 1 };
      print $out substr($text, 1);
      close $out;
    }
    print "$line\n";
  ' "$source" "$target"
}
export -f apply

# Prints the regression line (binary, test, seed, arguments) that a row test runs with.
regress_line() {
  grep -v -E '^\s*(#|$)' "$regress" | awk -v t="$1" '$2 == t { print; exit }'
}
export -f regress_line
export regress

draw() {
  local unit=$1 count=$2 kind=$3 test=$4
  local files
  files=$(ls rtl/sgn_"$unit".sv rtl/sgn_"$unit"_*.sv 2>/dev/null)
  [ -n "$files" ] || { echo "draw: no files for $unit"; exit 1; }
  touch "$table"
  local next
  next=$(($(grep -c -v '^#' "$table") + 1))
  local added=0
  while read -r file line; do
    [ "$added" -ge "$count" ] && break
    local text
    text=$(sed -n "${line}p" "$file")
    grep -q -E '^\s*(//|$)' <<< "$text" && continue
    grep -q -E '^\s*(localparam|parameter|import|module|input|output|logic|typedef|\.[a-z_]+ *\()' <<< "$text" && continue
    if [ "$kind" = control ]; then is_control "$text" || continue; else is_control "$text" && continue; fi
    [ "$(grep -c -x -F -- "$text" "$file")" -eq 1 ] || continue
    grep -q -F -- "$(printf '\t%s\t' "$text")" "$table" && continue
    local code=${text%%//*}
    local op
    for op in $(printf '%s\n' "${!operators[@]}" | shuf); do
      local from=${operators[$op]%%@@*} to=${operators[$op]#*@@}
      if [[ "$code" == *"$from"* ]]; then
        local new=${text/"$from"/"$to"}
        printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "M$(printf %02d "$next")" "$unit" "$file" "$line" "$kind" \
          "$text" "$new" "$test" >> "$table"
        next=$((next + 1))
        added=$((added + 1))
        break
      fi
    done
  done < <(for f in $files; do awk -v f="$f" '{print f, NR}' "$f"; done | shuf)
  [ "$added" -eq "$count" ] || { echo "draw: only $added of $count lines found for $unit"; exit 1; }
}

# CHECK
# Every row of the table, in CI or not, must apply and name tests of the regression list.
check() {
  local rows=0 bad=0
  while IFS=$'\t' read -r id unit file line kind old new tests waiver; do
    [[ "$id" == \#* || -z "$id" ]] && continue
    rows=$((rows + 1))
    local problem="" where test
    if [ -z "$new" ] || [ -z "$tests" ]; then
      problem="row has too few columns"
    elif ! where=$(apply "$file" "$old" "$new"); then
      problem=$where
    else
      for test in ${tests//,/ }; do
        [ -n "$(regress_line "$test")" ] || problem="test $test is not in $regress"
      done
    fi
    if [ -n "$problem" ]; then
      echo "$id $unit: DOES NOT APPLY, $problem"
      bad=$((bad + 1))
    elif [ "$where" != "$line" ]; then
      echo "$id $unit: applies at $file:$where (drawn at line $line)"
    fi
  done < "$table"
  echo "check: $((rows - bad)) of $rows rows apply"
  [ "$bad" -eq 0 ] && [ "$rows" -gt 0 ]
}

# RUN
# A row is built in a copy of the tree, with the flags of the plain build so that the compiler cache
# hands it every object the fault leaves alone. A fault that changes the root header, which every
# object includes, still compiles the whole testbench. The row's tests run in the order listed and
# stop at the first kill. A build error or a wall-clock time-out is no kill.
run_row() {
  local build=$1 root=$1/mutants id=$2 unit=$3 file=$4 old=$7 new=$8 tests=$9 waiver=${10:-}
  local copy=$root/$id

  # A row waived as equivalent is settled by its equivalence proof.
  if [[ "$waiver" == equivalent* ]]; then
    local where
    if where=$(apply "$file" "$old" "$new"); then
      echo "$id $unit: WAIVED, $waiver"
    else
      echo "$id $unit: BROKEN, $where"
    fi
    return
  fi

  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv syn Makefile scripts "$copy"/
  local where
  if ! where=$(apply "$file" "$old" "$new" "$copy/$file"); then
    echo "$id $unit: BROKEN, $where"
    return
  fi

  local build_time=0 run_time=0 test verdict=""
  for test in ${tests//,/ }; do
    local binary seed args target
    read -r binary _ seed args <<< "$(regress_line "$test")"
    if [ -z "$binary" ]; then
      verdict="BROKEN, test $test is not in $regress"
      break
    fi
    if [ "$binary" = tb ]; then target=build/tb/Vtb_top; else target=build/$binary/Vtb; fi

    # A test that fails without the fault kills nothing.
    local plain=$build/logs/$test.$seed.log
    if [ ! -f "$plain" ]; then
      mkdir -p "$build/logs"
      # shellcheck disable=SC2086
      timeout "$run_limit" "$build/${target#build/}" +TEST="$test" +SEED="$seed" +verilator+rand+reset+2 \
        +verilator+seed+"$seed" $args > "$plain" 2>&1
    fi
    if ! grep -q "^TEST PASSED: $test\b" "$plain"; then
      verdict="BROKEN, $test fails without the fault (see $plain)"
      break
    fi

    local built=$SECONDS
    if [ ! -x "$copy/$target" ] &&
      ! make -C "$copy" -s BUILD=build JOBS=1 "$target" >> "$copy/build.log" 2>&1; then
      verdict="BROKEN, does not build"
      break
    fi
    build_time=$((build_time + SECONDS - built))

    local started=$SECONDS status
    # shellcheck disable=SC2086
    timeout "$run_limit" "$copy/$target" +TEST="$test" +SEED="$seed" +verilator+rand+reset+2 \
      +verilator+seed+"$seed" $args > "$copy/$test.log" 2>&1
    status=$?
    run_time=$((run_time + SECONDS - started))
    if [ $status -eq 124 ]; then
      verdict="SURVIVED, $test timed out after $run_limit s"
    elif [ $status -eq 0 ] && grep -q "^TEST PASSED: $test\b" "$copy/$test.log"; then
      verdict="SURVIVED $file:$where"
      [ -n "$waiver" ] && verdict="WAIVED, $waiver"
    else
      verdict="killed by $test"
      break
    fi
  done
  echo "$id $unit: $verdict (build ${build_time} s, run ${run_time} s)"
  [[ "$verdict" == killed* ]] && rm -rf "$copy"
}
export -f run_row
export run_limit

run() {
  local build=$1 jobs=$2
  local root=$build/mutants
  mkdir -p "$root"
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/$build/ccache}
  export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$PWD}

  # The rows on the top-level testbench take longest, so they start first.
  local results
  results=$(grep -v '^#' "$table" | while IFS=$'\t' read -r id unit file line rest; do
    grep -q -x "$unit" "$units_in_ci" || continue
    local order=1
    [[ "$rest" == *$'\t'tb_* ]] && order=2
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$order" "$id" "$unit" "$file" "$line" "$rest"
  done | sort -s -k1,1 | cut -f2- | tr '\n' '\0' |
    xargs -0 -P "$jobs" -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r -a row <<< "$1"; run_row "$0" "${row[@]}"' "$build" {})
  echo "$results" | sort
  local killed survived waived broken
  killed=$(grep -c ': killed' <<< "$results")
  survived=$(grep -c ': SURVIVED' <<< "$results")
  waived=$(grep -c ': WAIVED' <<< "$results")
  broken=$(grep -c ': BROKEN' <<< "$results")
  echo "mutants: $killed killed, $survived survived, $waived waived, $broken broken"
  [ "$killed" -gt 0 ] && [ "$survived" -eq 0 ] && [ "$broken" -eq 0 ] && [ "$waived" -le 2 ]
}

# EQUIVALENCE
# A row waived as equivalent is proved so by Yosys on the flattened module that holds it. Nets are
# paired by name, matching logic is merged, and each remaining pair is proved on its own cone or by
# induction over all pairs. This takes under a minute where eqy's miter of the whole module took up
# to half an hour. Undefined bits are not modelled, so an x on either side leaves its pair unproven
# rather than proved. A RAM macro has no model, so a pair that needs one fails the proof.
prove_row() {
  local root=$1 id=$2 unit=$3 file=$4 old=$7 new=$8
  local dir=$root/$id module where
  module=$(basename "$file" .sv)
  rm -rf "$dir"
  mkdir -p "$dir"
  if ! where=$(apply "$file" "$old" "$new" "$dir/$module.sv"); then
    echo "$id $unit: NOT PROVED equivalent, $where"
    return
  fi
  local gold gate side
  gold=$(sed "s|^|$PWD/|" rtl/sgn.f | tr '\n' ' ')
  gate=$(sed "s|^|$PWD/|; s|^$PWD/$file\$|$PWD/$dir/$module.sv|" rtl/sgn.f | tr '\n' ' ')
  {
    for side in gold gate; do
      local sources=$gold
      [ "$side" = gate ] && sources=$gate
      echo "design -reset"
      echo "read_verilog -lib $PWD/syn/asap7_bb.v"
      echo "read_slang --allow-toplevel-iface-ports --top $module $sources"
      echo "prep -flatten -top $module"
      echo "memory_map"
      echo "opt_clean"
      echo "rename $module $side"
      echo "design -stash $side"
    done
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "equiv_make gold gate equiv"
    echo "hierarchy -top equiv"
    echo "equiv_struct"
    echo "equiv_simple"
    echo "equiv_induct"
    echo "equiv_status -assert"
  } > "$dir/proof.ys"
  local started=$SECONDS status
  (cd "$dir" && timeout "$proof_limit" yosys -q -l proof.log proof.ys > /dev/null 2>&1)
  status=$?
  if [ $status -eq 0 ] && grep -q "Equivalence successfully proven" "$dir/proof.log"; then
    echo "$id $unit: equivalent, proved in $((SECONDS - started)) s"
  elif [ $status -eq 124 ]; then
    echo "$id $unit: NOT PROVED equivalent, time-out after $proof_limit s"
  else
    echo "$id $unit: NOT PROVED equivalent (see $dir/proof.log)"
  fi
}
export -f prove_row
export proof_limit

equiv() {
  local build=$1 jobs=$2
  local root=$build/mutants_equiv
  mkdir -p "$root"
  local results
  results=$(grep -v '^#' "$table" | awk -F '\t' '$9 ~ /^equivalent/' | tr '\n' '\0' |
    xargs -0 -r -P "$jobs" -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r -a row <<< "$1"; prove_row "$0" "${row[@]}"' "$root" {})
  [ -n "$results" ] && echo "$results" | sort
  local proved failed
  proved=$(grep -c ': equivalent' <<< "$results")
  failed=$(grep -c ': NOT PROVED' <<< "$results")
  echo "equivalence: $proved proved, $failed not proved"
  [ "$failed" -eq 0 ]
}

case "${1:-}" in
  draw) draw "$2" "$3" "$4" "$5" ;;
  check) check ;;
  run) check > /dev/null || { check; exit 1; }; run "${2:-build}" "${3:-2}" ;;
  equiv) equiv "${2:-build}" "${3:-2}" ;;
  *) echo "usage: $0 draw UNIT COUNT control|data TEST | check | run [BUILD] [JOBS] | equiv [BUILD] [JOBS]"; exit 2 ;;
esac
