#!/usr/bin/env bash
# =============================================================================
# mutants_netlist.sh : netlist identity of a mutant and its build
# =============================================================================
# A mutant whose line only drives logic that its build never reads leaves the
# optimized netlist unchanged. Both copies are read by Yosys at the size of
# make elab, flattened and optimized, and the written netlists must hold the
# same module items.
set -euo pipefail

build=${1:?usage: mutants_netlist.sh BUILD_DIR ID}
id=${2:?usage: mutants_netlist.sh BUILD_DIR ID}
table=dv/mutants/table.tsv

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ -n "$row" ]] || { echo "FAIL $id: no row"; exit 1; }
IFS=$'\t' read -r _ file line old new _ <<< "$row"

# Same line rule as the run script: its own line, else its text found once
at=$(grep -n -x -F -- "$old" "$file" | cut -d: -f1 || true)
[[ "$(sed -n "${line}p" "$file")" == "$old" ]] && at=$line
[[ $(printf '%s\n' "$at" | grep -c .) -eq 1 ]] || { echo "FAIL $id: line not found once in $file"; exit 1; }

# The unmutated netlists are kept per state of rtl/ and shared by all rows
gold=$build/gold_$(cat rtl/*.sv rtl/*.f | md5sum | cut -c1-12)
dir=$build/$id
rm -rf "$dir"
mkdir -p "$dir/gate" "$gold"
cp -r rtl "$dir/gate/"
[[ -d "$gold/rtl" ]] || cp -r rtl "$gold/"
awk -v n="$at" -v text="$new" 'NR == n { print text; next } { print }' "$file" > "$dir/gate/$file"

# Module items of a flattened netlist in sorted order. Yosys may write the
# same cells in another order when any line of the design changes, and the
# order of module items carries no meaning, so the items are compared as a set.
items() {
  awk '/^[^ ]|^  [^ ]/ { if (block != "") print block; block = $0; next } { block = block "\x01" $0 } END { print block }' "$1" |
    LC_ALL=C sort
}

# Every build that holds the file is checked, because a line can be live in
# one build only
checked=0
for list in rtl/erc_trig.f rtl/erc_stream.f; do
  grep -qx -F -- "$file" "$list" || continue
  if [[ $list == rtl/erc_trig.f ]]; then
    top=erc_top params="-G N_CCOL=1 -G N_CROW=2 -G TAG_BITS=6"
  else
    top=erc_stream_top params="-G N_CCOL=1 -G N_CROW=2"
  fi
  for side in "$gold" "$dir/gate"; do
    [[ -s "$side/$top.v" ]] && continue
    (cd "$side" && yosys -q -l "$top.log" -p "read_slang --ignore-assertions --top $top $params -f $list; \
      hierarchy -check -top $top; proc; flatten; memory_map; opt -purge; write_verilog -noattr $top.v") \
      > /dev/null || { tail -20 "$side/$top.log"; echo "FAIL $id: $top does not elaborate in $side"; exit 1; }
  done
  for side in "$gold" "$dir/gate"; do
    [[ $(grep -c '^module ' "$side/$top.v") -eq 1 ]] || { echo "FAIL $id: $side/$top.v is not one flat module"; exit 1; }
    items "$side/$top.v" > "$side/$top.items"
  done
  if ! cmp -s "$gold/$top.items" "$dir/gate/$top.items"; then
    echo "FAIL $id: netlist of $top changed"
    exit 1
  fi
  checked=$((checked + 1))
done

[[ $checked -gt 0 ]] || { echo "FAIL $id: $file is in no build"; exit 1; }
echo "PASS $id: netlists of the $checked builds that hold $file unchanged"
