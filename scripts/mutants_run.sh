#!/usr/bin/env bash
# =============================================================================
# mutants_run.sh : run each mutant on a copy
# =============================================================================
# A mutant counts as killed only when its test builds and then fails. A build
# error, a missing line or a missing test is reported and fails the run.
set -uo pipefail

build=${1:?usage: mutants_run.sh BUILD_DIR [ID ...]}; shift
table=dv/mutants/table.tsv
waivers=dv/mutants/waivers.tsv
open_list=dv/mutants/open.tsv
equivalent=dv/mutants/equivalent.tsv
mkdir -p "$build"
summary="$build/summary.tsv"
: > "$summary"
started=$(date +%s)

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir="$build/$id"
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r rtl dv Makefile syn "$dir"/
  local current matches
  current=$(sed -n "${line}p" "$dir/$file")
  if [[ "$current" != "$old" ]]; then
    # A line moved by later edits is found again by its exact text, if unique
    matches=$(grep -n -x -F -- "$old" "$file" | cut -d: -f1)
    if [[ $(printf '%s\n' "$matches" | grep -c .) -ne 1 ]]; then
      printf '%s\tLINE-GONE\t%s\n' "$id" "$test" >> "$summary"; return
    fi
    line=$matches
  fi
  awk -v n="$line" -v text="$new" 'NR == n { print text; next } { print }' "$file" > "$dir/$file"
  # Files of the TRIG build are checked in it, STREAM-only files in STREAM.
  local top=erc_top list=rtl/erc_trig.f
  if ! grep -qx -F -- "$file" rtl/erc_trig.f && grep -qx -F -- "$file" rtl/erc_stream.f; then
    top=erc_stream_top list=rtl/erc_stream.f
  fi
  if ! (cd "$dir" && slang -q --top "$top" -f "$list") > "$dir/slang.log" 2>&1; then
    printf '%s\tBUILD-ERROR\t%s\n' "$id" "$test" >> "$summary"; return
  fi
  local target=${test#unit-}
  if [[ "$test" == unit-* ]]; then
    if [[ ! -d "$dir/dv/unit/$target" ]]; then
      printf '%s\tNO-TEST\t%s\n' "$id" "$test" >> "$summary"; return
    fi
    if ! make -s -C "$dir" BUILD=build JOBS=1 "build/unit/$target/sim" > "$dir/build.log" 2>&1; then
      printf '%s\tBUILD-ERROR\t%s\n' "$id" "$test" >> "$summary"; return
    fi
  fi
  if make -s -C "$dir" BUILD=build JOBS=1 "$test" > "$dir/run.log" 2>&1; then
    printf '%s\tSURVIVED\t%s\n' "$id" "$test" >> "$summary"
  else
    printf '%s\tKILLED\t%s\n' "$id" "$test" >> "$summary"
  fi
}

# Each copy builds on one core, so MUTANT_JOBS sets the load.
export -f run_one
export build summary

grep -v '^#' "$table" | while IFS=$'\t' read -r id file line old new test; do
  if [[ $# -gt 0 ]] && ! printf '%s\n' "$@" | grep -qx "$id"; then continue; fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "${MUTANT_JOBS:-4}" bash -c 'run_one "$@"' _

sort -o "$summary" "$summary"
cat "$summary"
# A survivor is proved equivalent (make mutant-equiv), waived (equivalent,
# with a reason, at most two) or open (a known issue still owed a test or a
# proof); any other survivor fails.
killed=$(grep -c $'\tKILLED\t' "$summary" || true)
waived=0; open=0; proved=0; failed=0
while IFS=$'\t' read -r id status test; do
  case $status in
    KILLED) ;;
    SURVIVED)
      if grep -q "^$id"$'\t' "$equivalent" 2>/dev/null; then
        proved=$((proved + 1)); echo "EQUIVALENT $id, proved by $(grep "^$id"$'\t' "$equivalent" | cut -f2)"
      elif grep -q "^$id"$'\t' "$waivers" 2>/dev/null; then
        waived=$((waived + 1))
      elif grep -q "^$id"$'\t' "$open_list" 2>/dev/null; then
        open=$((open + 1)); echo "OPEN $id survives, listed in the known issues"
      else
        failed=$((failed + 1))
      fi ;;
    *) failed=$((failed + 1)) ;;
  esac
done < "$summary"
echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $open open, $failed failing, $(( $(date +%s) - started )) s"
[[ $waived -le 2 && $failed -eq 0 ]]
