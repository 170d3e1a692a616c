#!/usr/bin/env bash
# One-line RTL faults: "draw" adds rows to the table, "run" applies each row to a copy and runs its test.
set -u
table=dv/mutants/mutants.tsv
units_in_ci=dv/mutants/units_in_ci.txt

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
    grep -q -P "\t$file\t$line\t" "$table" && continue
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

# Writes SOURCE with line LINE replaced by TEXT to TARGET.
mutate() {
  local source=$1 line=$2 text=$3 target=$4
  MUTANT_NEW=$text awk -v n="$line" 'NR == n { print ENVIRON["MUTANT_NEW"]; next } { print }' "$source" > "$target"
}
export -f mutate

run_row() {
  local root=$1 id=$2 unit=$3 file=$4 line=$5 old=$7 new=$8 test=$9 waiver=${10:-}
  local copy=$root/$id

  # A row waived as equivalent is settled by its eqy proof, which runs beside these rows.
  if [[ "$waiver" == equivalent* ]]; then
    if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
      echo "$id $unit: BROKEN, line $file:$line no longer holds the drawn text"
    else
      echo "$id $unit: WAIVED, $waiver"
    fi
    return
  fi

  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv syn Makefile scripts "$copy"/
  if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    echo "$id $unit: BROKEN, line $file:$line no longer holds the drawn text"
    return
  fi
  mutate "$copy/$file" "$line" "$new" "$copy/$file.new"
  mv "$copy/$file.new" "$copy/$file"
  local target
  case "$test" in
    tb_*) target=build/unit_${test#tb_}/Vtb ;;
    *) target=build/tb/Vtb_top ;;
  esac
  if ! make -C "$copy" -s BUILD=build "$target" > "$copy/build.log" 2>&1; then
    echo "$id $unit: BROKEN, does not build"
    return
  fi
  timeout 900 "$copy/$target" +TEST="$test" +SEED=1 +verilator+rand+reset+2 +verilator+seed+1 > "$copy/run.log" 2>&1
  local status=$?
  if [ $status -eq 124 ]; then
    # A wall-clock time-out is no kill, only the testbench's own cycle watchdog is.
    echo "$id $unit: SURVIVED, timed out"
  elif [ $status -eq 0 ] && grep -q "^TEST PASSED: $test\b" "$copy/run.log"; then
    if [ -n "$waiver" ]; then
      echo "$id $unit: WAIVED, $waiver"
    else
      echo "$id $unit: SURVIVED $file:$line"
    fi
  else
    echo "$id $unit: killed by $test"
    rm -rf "$copy"
  fi
}
export -f run_row

run() {
  local build=$1 jobs=$2
  local root=$build/mutants
  mkdir -p "$root"
  local results
  results=$(grep -v '^#' "$table" | while IFS=$'\t' read -r id unit rest; do
    grep -q -x "$unit" "$units_in_ci" && printf '%s\t%s\t%s\n' "$id" "$unit" "$rest"
  done | tr '\n' '\0' | xargs -0 -P "$jobs" -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r -a row <<< "$1"; run_row "$0" "${row[@]}"' "$root" {})
  echo "$results" | sort
  local killed survived waived broken
  killed=$(grep -c ': killed' <<< "$results")
  survived=$(grep -c ': SURVIVED' <<< "$results")
  waived=$(grep -c ': WAIVED' <<< "$results")
  broken=$(grep -c ': BROKEN' <<< "$results")
  echo "mutants: $killed killed, $survived survived, $waived waived, $broken broken"
  [ "$survived" -eq 0 ] && [ "$broken" -eq 0 ] && [ "$waived" -le 2 ]
}

# Rows waived as equivalent are proved so with eqy on the module that holds the line. The module
# goes into one partition, which proves far faster than one partition per net.
equiv() {
  local build=$1 jobs=$2
  local root=$build/mutants_equiv
  mkdir -p "$root"
  local proved=0 failed=0
  while IFS=$'\t' read -r id unit file line kind old new test waiver; do
    [[ "$id" == \#* || -z "$id" ]] && continue
    [[ "${waiver:-}" == equivalent* ]] || continue
    local dir=$root/$id module
    module=$(basename "$file" .sv)
    rm -rf "$dir"
    mkdir -p "$dir"
    mutate "$file" "$line" "$new" "$dir/$module.sv"
    local gold gate
    gold=$(sed "s|^|$PWD/|" rtl/sgn.f | tr '\n' ' ')
    gate=$(sed "s|^|$PWD/|; s|^$PWD/$file\$|$PWD/$dir/$module.sv|" rtl/sgn.f | tr '\n' ' ')
    cat > "$dir/proof.eqy" <<END
[gold]
read_verilog -lib $PWD/syn/asap7_bb.v
read_slang --allow-toplevel-iface-ports --top $module $gold
prep -top $module
memory_map
opt_clean

[gate]
read_verilog -lib $PWD/syn/asap7_bb.v
read_slang --allow-toplevel-iface-ports --top $module $gate
prep -top $module
memory_map
opt_clean

[collect *]
group *

[strategy sat]
use sat
END
    if (cd "$dir" && timeout 1800 eqy -j "$jobs" -f proof.eqy > eqy.log 2>&1) && grep -q "Successfully proved designs equivalent" "$dir/proof/logfile.txt" 2>/dev/null; then
      echo "$id $unit: equivalent, proved by eqy"
      proved=$((proved + 1))
    else
      echo "$id $unit: NOT PROVED equivalent (see $dir/eqy.log)"
      failed=$((failed + 1))
    fi
  done < "$table"
  echo "equivalence: $proved proved, $failed not proved"
  [ "$failed" -eq 0 ]
}

case "${1:-}" in
  draw) draw "$2" "$3" "$4" "$5" ;;
  run) run "${2:-build}" "${3:-2}" ;;
  equiv) equiv "${2:-build}" "${3:-2}" ;;
  *) echo "usage: $0 draw UNIT COUNT control|data TEST | run [BUILD] [JOBS] | equiv [BUILD] [JOBS]"; exit 2 ;;
esac
