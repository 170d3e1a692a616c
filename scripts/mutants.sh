#!/usr/bin/env bash
# One-line RTL faults: "draw" adds rows to the table, "check" shows that every row applies, "run" builds and kills them.
set -u
table=dv/mutants/mutants.tsv
units_in_ci=dv/mutants/units_in_ci.txt
regress=dv/tests/regress.txt
# Twice the plain limit, because the unit copies are compiled without optimisation.
run_limit=1800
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

# Prints the regression line (binary, test, seed, arguments) that a row test runs with. A row that
# the regression runs on the plain build is a top-level test like any other here.
regress_line() {
  grep -v -E '^\s*(#|$)' "$regress" | awk -v t="$1" '$2 == t { if ($1 == "plain") $1 = "tb"; print; exit }'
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
  # Numbers of rows that left the table are not reused.
  next=$(($(grep -v '^#' "$table" | cut -f1 | tr -d M | sed 's/^0*//' | sort -n | tail -1) + 1))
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

# SWITCH
# A shared build holds every row that runs on one testbench, each taken only when the run has the
# plusarg +MUTANT+ID+, so a run without it runs the original logic. The span where old and new
# differ is widened to the enclosing operand and replaced by a conditional on $test$plusargs. The
# call adds no variable, so a copy with one or two rows often keeps Verilator's headers and the
# compiler cache serves the objects the rows leave alone. The closing "+" keeps M1 from matching
# M10. A row whose span is not an operand (a declaration, a generate condition or a change across
# statements) is refused here or breaks the shared build, and then runs on a build of its own. A
# "<=" is taken for an assignment only after a plain target, so a span right of a "<=" comparison is
# refused rather than widened too little.
switch() {
  local target=$1 old=$2 new=$3 id=$4
  MUTANT_OLD=$old MUTANT_NEW=$new perl -e '
    my ($target, $id) = @ARGV;
    (my $old = $ENV{MUTANT_OLD}) =~ s/\\n/\n/g;
    (my $new = $ENV{MUTANT_NEW}) =~ s/\\n/\n/g;

    if ($old =~ /^\s*(localparam|parameter|typedef|genvar)\b/ || $old =~ /\bgenerate\b/) {
      print "fault in a constant declaration\n";
      exit 1;
    }

    # Common prefix and suffix
    my $prefix = 0;
    $prefix++ while $prefix < length($old) && $prefix < length($new)
      && substr($old, $prefix, 1) eq substr($new, $prefix, 1);
    my $suffix = 0;
    $suffix++ while $suffix < length($old) - $prefix && $suffix < length($new) - $prefix
      && substr($old, -1 - $suffix, 1) eq substr($new, -1 - $suffix, 1);

    # Widen to the enclosing operand
    my $boundary = sub {
      my ($text, $at) = @_;
      my ($char, $before, $after) = map { $_ >= 0 ? substr($text, $_, 1) : "" } ($at, $at - 1, $at + 1);
      return 1 if $char =~ /[,;?]/;
      return 1 if $char eq ":" && $before ne ":" && $after ne ":";
      return 1 if $char eq "=" && $after ne "=" && $before !~ /[=!>]/;
      return 0;
    };
    my ($left, $depth) = ($prefix, 0);
    while ($left > 0) {
      my $char = substr($old, $left - 1, 1);
      if ($char =~ /[)\]}]/) { $depth++ }
      elsif ($char =~ /[(\[{]/) { last if $depth == 0; $depth-- }
      elsif ($depth == 0 && $boundary->($old, $left - 1)) { last }
      $left--;
    }
    my $right = length($old) - $suffix;
    $depth = 0;
    while ($right < length($old)) {
      my $char = substr($old, $right, 1);
      if ($char =~ /[(\[{]/) { $depth++ }
      elsif ($char =~ /[)\]}]/) { last if $depth == 0; $depth-- }
      elsif ($depth == 0 && $boundary->($old, $right)) { last }
      $right++;
    }
    if ($left >= 2 && substr($old, $left - 2, 2) eq "<="
        && substr($old, 0, $left - 2) !~ /(^|[;)]|\bbegin|\belse)\s*[\w.]+(\s*\[[^\]]*\])*\s*\z/) {
      print "fault beside a <= comparison\n";
      exit 1;
    }
    my $span_old = substr($old, $left, $right - $left);
    my $span_new = substr($new, $left, $right - $left + length($new) - length($old));
    for my $span ($span_old, $span_new) {
      my $open = () = $span =~ /[(\[{]/g;
      my $close = () = $span =~ /[)\]}]/g;
      if ($open != $close || $span =~ /\b(begin|end|if|else|for|case|return|assign)\b/ || $span !~ /\S/) {
        print "no operand around the fault\n";
        exit 1;
      }
    }
    my ($lead) = $span_old =~ /^(\s*)/;
    my ($trail) = $span_old =~ /(\s*)$/;
    s/^\s+|\s+$//g for $span_old, $span_new;
    my $switched = substr($old, 0, $left) . $lead
      . "(\$test\$plusargs(\"MUTANT+$id+\") ? ($span_new) : ($span_old))" . $trail . substr($old, $right);

    # Replace the one occurrence
    open(my $in, "<", $target) or do { print "$target cannot be read\n"; exit 1 };
    local $/;
    my $text = "\n" . <$in>;
    close $in;
    my $count = () = $text =~ /\n\Q$old\E\n/g;
    if ($count != 1) {
      print "old text found $count times in the shared copy\n";
      exit 1;
    }
    $text =~ s/\n\Q$old\E\n/\n$switched\n/;
    open(my $out, ">", $target) or do { print "$target cannot be written\n"; exit 1 };
    print $out substr($text, 1);
    close $out;
  ' "$target" "$id"
}

# SHARED BUILDS
# Prints the build target of a testbench binary of the regression list. Every copy is a plain build,
# which compiles faster than a coverage build. The compiler cache served a five-row copy of the grant
# bench only the Verilator runtime, 5 of its 40 objects, because its headers differ from those of the
# regression's build. Initial values are drawn per signal from its name and the seed, so a plain
# build runs a test as the regression's coverage build did.
target_of() {
  case $1 in
    tb) echo build/tb/Vtb_top ;;
    unit_grant_small) echo build/cov/unit_grant_small/Vtb ;;
    *) echo "build/$1/Vtb" ;;
  esac
}
export -f target_of

# Prints the optimisation setting of a copy's build. The unit copies are compiled at -O0, which halves
# their compile time, because a run that kills a row takes seconds. The top-level copy is compiled at
# -O1 rather than the regression's -O2, because its runs take up to 20 s.
opt_of() {
  if [ "$1" = tb ]; then echo TOP_OPT=-O1; else echo SIM_OPT=-O0; fi
}
export -f opt_of

# Builds the shared copy of one testbench with the rows listed in its rows.tsv. Rows that cannot be
# switched go to unswitched.txt, and a copy that does not build leaves no "built" mark, so that its
# rows fall back to builds of their own.
group() {
  local copy=$1/$2 binary=$2 target
  target=$(target_of "$binary")
  cp -r rtl dv syn Makefile scripts "$copy"/

  local switched=() id file old new problem
  while IFS=$'\t' read -r id _ file _ _ old new _; do
    if problem=$(switch "$copy/$file" "$old" "$new" "$id"); then
      switched+=("$id")
    else
      echo "$id" >> "$copy/unswitched.txt"
      echo "$binary: $id runs on a build of its own, $problem"
    fi
  done < "$copy/rows.tsv"

  local started=$SECONDS
  if [ ${#switched[@]} -gt 0 ] &&
    make -C "$copy" -s BUILD=build "$(opt_of "$binary")" "$target" > "$copy/build.log" 2>&1; then
    touch "$copy/built"
    echo "$binary: shared build of ${switched[*]} in $((SECONDS - started)) s"
  elif [ ${#switched[@]} -gt 0 ]; then
    echo "$binary: shared build failed (see $copy/build.log), its rows run on builds of their own"
  fi
}

# RUN
# A row runs its tests in the order listed and stops at the first kill, on the shared build of each
# test's testbench or else on a copy of its own. A build error or a wall-clock time-out is no kill.
# A test that fails without the fault kills nothing, so the plain log of each test is read first.
# With tests_beside set the regression runs at the same time, and the row waits for that log.
run_row() {
  local build=$1 root=$1/mutants id=$2 unit=$3 file=$4 old=$7 new=$8 tests=$9 waiver=${10:-}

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

  local copy=$root/$id where
  if ! where=$(apply "$file" "$old" "$new"); then
    echo "$id $unit: BROKEN, $where"
    return
  fi

  local build_time=0 run_time=0 test verdict="" builds=()
  for test in ${tests//,/ }; do
    local binary seed args target
    read -r binary _ seed args <<< "$(regress_line "$test")"
    if [ -z "$binary" ]; then
      verdict="BROKEN, test $test is not in $regress"
      break
    fi
    target=$(target_of "$binary")

    # Plain run
    local plain=$build/logs/$test.$seed.log
    while [ -n "${tests_beside:-}" ] && [ ! -f "$plain" ] && [ ! -f "$build/logs/finished" ]; do
      sleep 10
    done
    if [ ! -f "$plain" ]; then
      plain=$root/plain/$test.$seed.log
      mkdir -p "$root/plain"
      if [ ! -f "$plain" ]; then
        local original=$build/cov/$binary/Vtb
        [ "$binary" = tb ] && original=$build/cov/tb/Vtb_top
        # shellcheck disable=SC2086
        timeout "$run_limit" "$original" +TEST="$test" +SEED="$seed" +verilator+rand+reset+2 \
          +verilator+seed+"$seed" +verilator+coverage+file+/dev/null $args > "$plain.$id" 2>&1
        mv "$plain.$id" "$plain"
      fi
    fi
    if ! grep -q "^TEST PASSED: $test\b" "$plain"; then
      verdict="BROKEN, $test fails without the fault (see $plain)"
      break
    fi

    # Shared build, or one of its own
    local exe select=() log
    if [ -f "$root/$binary/built" ] && ! grep -q -x "$id" "$root/$binary/unswitched.txt" 2> /dev/null; then
      exe=$root/$binary/$target
      select=(+MUTANT+"$id"+)
      log=$root/$binary/$id.$test.log
      builds+=("shared $binary")
    else
      exe=$copy/$target
      log=$copy/$test.log
      if [ ! -d "$copy" ]; then
        mkdir -p "$copy"
        cp -r rtl dv syn Makefile scripts "$copy"/
        apply "$file" "$old" "$new" "$copy/$file" > /dev/null
      fi
      local built=$SECONDS
      if [ ! -x "$exe" ] &&
        ! make -C "$copy" -s BUILD=build JOBS=1 "$(opt_of "$binary")" "$target" >> "$copy/build.log" 2>&1; then
        verdict="BROKEN, does not build"
        break
      fi
      build_time=$((build_time + SECONDS - built))
      builds+=("own $binary")
    fi

    # Mutant run
    local started=$SECONDS status
    # shellcheck disable=SC2086
    timeout "$run_limit" "$exe" +TEST="$test" +SEED="$seed" +verilator+rand+reset+2 \
      +verilator+seed+"$seed" +verilator+coverage+file+/dev/null "${select[@]}" $args > "$log" 2>&1
    status=$?
    run_time=$((run_time + SECONDS - started))
    if [ $status -eq 124 ]; then
      verdict="SURVIVED, $test timed out after $run_limit s"
    elif [ $status -eq 0 ] && grep -q "^TEST PASSED: $test\b" "$log"; then
      verdict="SURVIVED $file:$where"
      [ -n "$waiver" ] && verdict="WAIVED, $waiver"
    else
      verdict="killed by $test"
      break
    fi
  done
  local IFS=,
  echo "$id $unit: $verdict (${builds[*]}, own build ${build_time} s, run ${run_time} s)"
  [[ "$verdict" == killed* ]] && [ -d "$copy" ] && rm -rf "$copy"
}
export -f run_row
export run_limit

run() {
  local build=$1 jobs=$2
  local root=$build/mutants
  rm -rf "$root"
  mkdir -p "$root"
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/$build/ccache}
  export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$PWD}

  # Rows of the units in CI, and the testbenches their tests run on
  local rows
  rows=$(grep -v '^#' "$table" | while IFS=$'\t' read -r id unit rest; do
    grep -q -x "$unit" "$units_in_ci" && printf '%s\t%s\t%s\n' "$id" "$unit" "$rest"
  done)
  local id unit file line kind old new tests waiver test binary
  while IFS=$'\t' read -r id unit file line kind old new tests waiver; do
    [[ -z "$id" || "$waiver" == equivalent* ]] && continue
    for test in ${tests//,/ }; do
      binary=$(regress_line "$test" | awk '{ print $1 }')
      [ -n "$binary" ] || continue
      mkdir -p "$root/$binary"
      grep -q "^$id"$'\t' "$root/$binary/rows.tsv" 2> /dev/null ||
        printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$kind" "$old" "$new" "$tests" \
          >> "$root/$binary/rows.tsv"
    done
  done <<< "$rows"

  # One make over the shared copies, so that their compilers share job slots of their own
  local binary builds
  builds=$(for binary in $(ls "$root"); do
    printf 'all: %s\n%s:\n\t+@scripts/mutants.sh group %s %s\n' "$binary" "$binary" "$root" "$binary"
  done | MAKEFLAGS= make -s -j"$jobs" -f - all 2>&1)

  # The rows on the top-level testbench take longest, so they start first.
  local results
  results=$(while IFS=$'\t' read -r id unit file line rest; do
    [ -z "$id" ] && continue
    local order=1
    [[ "$rest" == *$'\t'tb_* ]] && order=2
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$order" "$id" "$unit" "$file" "$line" "$rest"
  done <<< "$rows" | sort -s -k1,1 | cut -f2- | tr '\n' '\0' |
    xargs -0 -P "$jobs" -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r -a row <<< "$1"; run_row "$0" "${row[@]}"' "$build" {})
  echo "$builds"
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
  run)
    check > /dev/null || { check; exit 1; }
    export tests_beside=${4:-}
    run "${2:-build}" "${3:-2}"
    ;;
  group) group "$2" "$3" ;;
  equiv) equiv "${2:-build}" "${3:-2}" ;;
  *) echo "usage: $0 draw UNIT COUNT control|data TEST | check | run [BUILD] [JOBS] [beside] | equiv [BUILD] [JOBS]"; exit 2 ;;
esac
