#!/usr/bin/env bash
# =============================================================================
# mutants_netlist.sh : equivalence check of a mutant and its build
# =============================================================================
# Both copies are read by Yosys at the size of make elab and flattened. Each
# register keeps a name taken from its RTL variable and is turned into an
# input (its present value) and outputs (its next value, clock and reset),
# and every other internal wire is made anonymous. The Yosys equiv passes then
# match the two netlists on their ports, so every register and every output is
# a proof point, and a point that is unmatched or not proved fails the check.
set -euo pipefail

build=${1:?usage: mutants_netlist.sh BUILD_DIR ID}
id=${2:?usage: mutants_netlist.sh BUILD_DIR ID}
table=dv/mutants/table.tsv
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ -n "$row" ]] || { echo "FAIL $id: no row"; exit 1; }
IFS=$'\t' read -r _ file line old new test _ <<< "$row"

# A row whose case builds the chip with another fine-time width is checked at
# that width, because its line can be live only there
case $test in
  top-*)    case_file=dv/tests/cases/${test#top-}.yaml ;;
  stream-*) case_file=dv/tests/cases/stream/${test#stream-}.yaml ;;
  *)        case_file= ;;
esac
ft_bits=
if [[ -n "$case_file" ]]; then
  [[ -f "$case_file" ]] || { echo "FAIL $id: no case $case_file"; exit 1; }
  ft_bits=$(sed -n 's/^geometry:.*ft_bits: *\([0-9]*\).*/\1/p' "$case_file")
fi

# Same line rule as the run script: its own line, else its text found once
at=$(grep -n -x -F -- "$old" "$file" | cut -d: -f1 || true)
[[ "$(sed -n "${line}p" "$file")" == "$old" ]] && at=$line
[[ $(printf '%s\n' "$at" | grep -c .) -eq 1 ]] || { echo "FAIL $id: line not found once in $file"; exit 1; }

dir=$build/$id

# -----------------------------------------------------------------------------
# Register names
# -----------------------------------------------------------------------------
# Prints the old and new name of each register output. Most keep the name of
# their variable. Where Yosys gave the output its own name, the variable is
# taken from it: $driver$<variable> from read_slang, $memory\<memory>[<word>]$<n>
# and $\<memory>$rdreg[<port>]$q from memory_map. The number n is dropped,
# because it shifts whenever any line of the design changes.
register_names() {
  awk '{
    name = $0
    sub(/^[^\/]*\//, "", name)
    old = name
    if (sub(/^\$driver\$/, "", name)) { }
    else if (sub(/^\$memory\\/, "", name)) sub(/\$[0-9]+$/, "", name)
    else if (sub(/^\$\\/, "", name)) { }
    else if (name ~ /^\$/) { print "no register name for " old > "/dev/stderr"; bad = 1; next }
    print old "\t" name
  } END { exit bad }' "$1"
}

# -----------------------------------------------------------------------------
# Netlist of one side
# -----------------------------------------------------------------------------
flops='t:$*ff t:$*ffe %u t:$*ffce %u t:$dffsr %u t:$dffsre %u t:$*latch %u t:$*latchsr %u'

prepare() {
  local side=$1 top=$2 params=$3 list=$4 name=${5:-$2}
  [[ -s "$side/$name.il" ]] && return 0
  (cd "$side" && yosys -q -l "$name.read.log" -p "read_slang --ignore-assertions --top $top $params -f $list; \
    hierarchy -check -top $top; proc; flatten; hierarchy -top $top; memory -nomap; memory_map; opt_clean; \
    select -assert-none t:\$mem* t:\$memrd* t:\$memwr* t:\$meminit*; \
    select -write $name.flops.txt $flops %x:+[Q] w:* %i; \
    write_rtlil $name.raw.il") > /dev/null || { tail -20 "$side/$name.read.log"; return 1; }

  register_names "$side/$name.flops.txt" > "$side/$name.names.tsv" || return 1
  if [[ -n "$(cut -f2 "$side/$name.names.tsv" | sort | uniq -d)" ]]; then
    echo "two registers share a name in $side"; return 1
  fi
  awk -F'\t' '$1 != $2 { printf "rename %s %s\n", $1, $2 }' "$side/$name.names.tsv" > "$side/$name.rename.ys"
  cut -f2 "$side/$name.names.tsv" | LC_ALL=C sort > "$side/$name.registers"

  # The registers are cut bit by bit, because expose takes only a wire that
  # flops drive whole. A constant async load (the reset synchronizers) is
  # first made an async reset, which expose takes. Bits that no flop drives
  # are register bits that opt_clean removed because nothing reads them, and
  # they are left X.
  (cd "$side" && yosys -q -l "$name.prep.log" -p "read_rtlil $name.raw.il; \
    select -set registers $flops %x:+[Q] w:* %i; rename -hide w:* x:* %d @registers %d; \
    cd $top; script $name.rename.ys; cd; \
    opt_dff -nodffe -nosdff t:\$aldff; dffunmap; splitnets; \
    expose -evert-dff t:\$dff t:\$adff %u; setattr -unset keep t:\$dff t:\$adff %u; \
    rename -hide w:* x:* %d; setundef -undriven -undef; opt_clean; \
    select -assert-none $flops; select -write $name.ports x:*; write_rtlil $name.il") > /dev/null \
    || { tail -20 "$side/$name.prep.log"; return 1; }
}

# -----------------------------------------------------------------------------
# Copies
# -----------------------------------------------------------------------------
# The unmutated netlists are kept per state of rtl/ and of the netlist steps,
# and shared by all rows
gold=$build/gold_$( (cat rtl/*.sv rtl/*.f; declare -f register_names prepare) | md5sum | cut -c1-12)
rm -rf "$dir"
mkdir -p "$dir/gate" "$gold"
cp -r rtl "$dir/gate/"
[[ -d "$gold/rtl" ]] || cp -r rtl "$gold/"
awk -v n="$at" -v text="$new" 'NR == n { print text; next } { print }' "$file" > "$dir/gate/$file"

# -----------------------------------------------------------------------------
# Equivalence of one build
# -----------------------------------------------------------------------------
# opt_merge joins the cells that both sides hold alike, which proves every
# point that the mutant leaves unchanged without a SAT call. equiv_simple
# -undef then lets an X of the design match any value, and fails a point
# where the mutant gives an X and the design a value. The points left after
# opt_merge are tried one at a time, and the check stops at the first one
# that is not proved, because a killed row can leave thousands of them.
equiv_tcl() {
  cat <<'TCL'
yosys -import
lassign $argv gold gate top
read_rtlil $gold
renames $top gold
read_rtlil $gate
renames $top gate
equiv_make gold gate equiv
hierarchy -top equiv
opt_merge
opt_clean

set status [tee -q -s result.string equiv_status]
if {![regexp {Found (\d+) \$equiv cells} $status -> total]} {
  puts "RESULT no equiv_status count"
  exit 2
}
set open {}
foreach line [split $status "\n"] {
  if {[regexp {^\s*Unproven \$equiv (\S+): (\S+) } $line -> cell wire]} {
    lappend open [list $cell $wire]
  }
}
puts "RESULT $total points, [llength $open] left after opt_merge"

foreach item $open {
  lassign $item cell wire
  equiv_simple -undef "equiv/$cell"
  set one [tee -q -s result.string equiv_status "equiv/$cell"]
  if {![regexp {Of those cells 1 are proven and 0 are unproven} $one]} {
    puts "RESULT unproved $wire"
    exit 3
  }
}
equiv_status -assert
puts "RESULT proved $total points"
TCL
}

# $1 build list; writes $dir/<top>.result and returns non-zero on a failure
check_build() {
  local list=$1 top params side name
  if [[ $list == rtl/erc_trig.f ]]; then
    top=erc_top params="-G N_CCOL=1 -G N_CROW=2 -G TAG_BITS=6"
  else
    top=erc_stream_top params="-G N_CCOL=1 -G N_CROW=2"
  fi
  name=$top
  if [[ -n "$ft_bits" ]]; then
    params+=" -G FT_BITS=$ft_bits" name=${top}_ft$ft_bits
  fi
  for side in "$gold" "$dir/gate"; do
    prepare "$side" "$top" "$params" "$list" "$name" || { echo "FAIL $id: $top does not elaborate in $side"; return 1; }
  done

  # Unmatched registers and ports
  if ! cmp -s "$gold/$name.registers" "$dir/gate/$name.registers"; then
    diff "$gold/$name.registers" "$dir/gate/$name.registers" | head -20
    echo "FAIL $id: registers of $top differ"
    return 1
  fi
  if ! cmp -s <(sort "$gold/$name.ports") <(sort "$dir/gate/$name.ports"); then
    diff <(sort "$gold/$name.ports") <(sort "$dir/gate/$name.ports") | head -20
    echo "FAIL $id: register bits of $top differ"
    return 1
  fi

  if ! yosys -q -l "$dir/$name.equiv.log" -c "$dir/equiv.tcl" -- "$gold/$name.il" "$dir/gate/$name.il" "$top" \
      > "$dir/$name.result" 2>&1; then
    grep -h '^RESULT\|ERROR' "$dir/$name.result" | sed "s/^/$top: /"
    echo "FAIL $id: $top not proved equivalent"
    return 1
  fi
  grep -q '^RESULT proved' "$dir/$name.result" || { echo "FAIL $id: $top gave no verdict"; return 1; }
  sed -n "s/^RESULT /$top: /p" "$dir/$name.result"
}

# -----------------------------------------------------------------------------
# Every build that holds the file
# -----------------------------------------------------------------------------
# A line can be live in one build only, so both are checked where both hold
# it. The two builds run side by side, each in its own Yosys process.
equiv_tcl > "$dir/equiv.tcl"
started=$(date +%s)
pids=() tops=()
for list in rtl/erc_trig.f rtl/erc_stream.f; do
  grep -qx -F -- "$file" "$list" || continue
  check_build "$list" > "$dir/$(basename "$list" .f).log" 2>&1 &
  pids+=($!) tops+=("$(basename "$list" .f)")
done
[[ ${#pids[@]} -gt 0 ]] || { echo "FAIL $id: $file is in no build"; exit 1; }

failed=0
for i in "${!pids[@]}"; do
  wait "${pids[$i]}" || failed=1
  cat "$dir/${tops[$i]}.log"
done
[[ $failed -eq 0 ]] || exit 1

# The netlists of a proved copy are large and no longer needed
rm -f "$dir"/gate/*.il
echo "PASS $id: equivalent in the ${#pids[@]} builds that hold $file, $(( $(date +%s) - started )) s"
