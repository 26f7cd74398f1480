#!/usr/bin/env bash
# =============================================================================
# mutants_run.sh : run each mutant on a copy
# =============================================================================
# A mutant counts as killed only when its test builds and then fails. A build
# error, a wall-clock time-out, a missing line or a missing test is reported
# and fails the run.
set -uo pipefail

build=${1:?usage: mutants_run.sh BUILD_DIR [ID ...]}; shift
table=dv/mutants/table.tsv
waivers=dv/mutants/waivers.tsv
open_list=dv/mutants/open.tsv
equivalent=dv/mutants/equivalent.tsv
# Wall-clock limit of one test run, in seconds. Reaching it is no kill.
limit=${MUTANT_TIMEOUT:-3600}
mkdir -p "$build"
summary="$build/summary.tsv"
: > "$summary"
started=$(date +%s)

# id, status, test, where and the seconds the row took
report() {
  printf '%s\t%s\t%s\t%s %ss\n' "$@" $(( $(date +%s) - row_start )) >> "$summary"
}

# -----------------------------------------------------------------------------
# Locate the line of a row
# -----------------------------------------------------------------------------
# Prints "file<TAB>line" for the row's text: on its own line if unchanged,
# else wherever the exact text occurs once in its file, else once in all RTL.
locate() {
  local file=$1 line=$2 old=$3 hits
  if [[ -f "$file" && "$(sed -n "${line}p" "$file")" == "$old" ]]; then
    printf '%s\t%s\n' "$file" "$line"; return 0
  fi
  if [[ -f "$file" ]]; then
    hits=$(grep -n -x -F -- "$old" "$file" | cut -d: -f1)
    if [[ $(printf '%s\n' "$hits" | grep -c .) -eq 1 ]]; then
      printf '%s\t%s\n' "$file" "$hits"; return 0
    fi
    [[ -n "$hits" ]] && { echo "text found $(printf '%s\n' "$hits" | grep -c .) times in $file"; return 1; }
  fi
  hits=$(grep -n -x -F -- "$old" rtl/*.sv | cut -d: -f1,2)
  case $(printf '%s\n' "$hits" | grep -c .) in
    1) printf '%s\t%s\n' "${hits%%:*}" "${hits##*:}"; return 0 ;;
    0) [[ -f "$file" ]] && echo "text not found in $file or any rtl file" || echo "$file is gone and the text is in no rtl file" ;;
    *) echo "text found in several rtl files" ;;
  esac
  return 1
}

# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir="$build/$id" where at top list sim case_file
  row_start=$(date +%s)
  rm -rf "$dir"; mkdir -p "$dir"

  if ! where=$(locate "$file" "$line" "$old"); then
    report "$id" LINE-GONE "$test" "$file:$line $where"; return
  fi
  at="${where/$'\t'/:}"
  if [[ "$at" != "$file:$line" ]]; then
    printf '%s\t%s:%s\t%s\n' "$id" "$file" "$line" "$at" >> "$build/moves.tsv"
  fi
  file=${where%%$'\t'*}
  line=${where##*$'\t'}

  cp -r rtl dv Makefile syn "$dir"/
  awk -v n="$line" -v text="$new" 'NR == n { print text; next } { print }' "$file" > "$dir/$file"

  # Files of the TRIG build are checked in it, STREAM-only files in STREAM
  top=erc_top list=rtl/erc_trig.f
  if ! grep -qx -F -- "$file" rtl/erc_trig.f && grep -qx -F -- "$file" rtl/erc_stream.f; then
    top=erc_stream_top list=rtl/erc_stream.f
  fi
  if ! (cd "$dir" && slang -q --top "$top" -f "$list") > "$dir/slang.log" 2>&1; then
    report "$id" BUILD-ERROR "$test" "$at slang"; return
  fi

  # The simulator is built first, so that a build error is never taken for a kill
  case $test in
    unit-*)   sim=build/unit/${test#unit-}/sim; case_file=dv/unit/${test#unit-}/seeds ;;
    top-*)    sim=build/top/sim; case_file=dv/tests/cases/${test#top-}.yaml ;;
    stream-*) case_file=dv/tests/cases/stream/${test#stream-}.yaml
              sim=build/stream/sim_$(sed -n 's/^geometry: *{n_ccol: *\([0-9]*\), *n_crow: *\([0-9]*\).*/\1x\2/p' "$case_file" 2>/dev/null) ;;
    *)        case_file= ;;
  esac
  if [[ -z "$case_file" || ! -f "$case_file" ]]; then
    report "$id" NO-TEST "$test" "$at"; return
  fi
  timeout "$limit" make -s -C "$dir" BUILD=build JOBS=1 "$sim" > "$dir/build.log" 2>&1
  case $? in
    0)   ;;
    124) report "$id" TIMEOUT "$test" "$at build"; return ;;
    *)   report "$id" BUILD-ERROR "$test" "$at verilator"; return ;;
  esac
  timeout "$limit" make -s -C "$dir" BUILD=build JOBS=1 "$test" > "$dir/run.log" 2>&1
  case $? in
    0)   report "$id" SURVIVED "$test" "$at" ;;
    124) report "$id" TIMEOUT "$test" "$at" ;;
    *)   report "$id" KILLED "$test" "$at" ;;
  esac
  find "$dir/build" -type f ! -name '*.log' -delete 2>/dev/null
}

# Each copy builds on one core, so MUTANT_JOBS sets the load. The copies
# differ in one line, so most of the C++ of a test, the Verilator runtime
# above all, is compiled once and taken from ccache after that.
if command -v ccache > /dev/null 2>&1; then
  export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$(cd "$build" && pwd)/ccache}
fi
export -f run_one locate report
export build summary limit

# Rows run longest test first, so that no top-level build is left alone at
# the end, or in the order of the ids given
cost() {
  case $1 in
    top-* | stream-*)                echo 3 ;;
    unit-region | unit-dcol*)        echo 2 ;;
    *)                               echo 1 ;;
  esac
}

rows() {
  if [[ $# -eq 0 ]]; then
    grep '^M' "$table" | while IFS=$'\t' read -r id file line old new test rest; do
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$(cost "$test")" "$id" "$file" "$line" "$old" "$new" "$test" "$rest"
    done | sort -s -t $'\t' -k1,1nr | cut -f2-
  else
    printf '%s\n' "$@" | awk -F'\t' 'FNR == NR { row[$1] = $0; next } $1 in row { print row[$1]; next } { print "unknown id " $1 > "/dev/stderr"; bad = 1 } END { exit bad }' "$table" -
  fi
}

rows "$@" | while IFS=$'\t' read -r id file line old new test _; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "${MUTANT_JOBS:-4}" bash -c 'run_one "$@"' _

# -----------------------------------------------------------------------------
# Tally
# -----------------------------------------------------------------------------
sort -V -o "$summary" "$summary"
cat "$summary"
if [[ -s "$build/moves.tsv" ]]; then
  sort -V -o "$build/moves.tsv" "$build/moves.tsv"
  echo "Moved lines (id, table, found):"; cat "$build/moves.tsv"
fi
grep $'\tLINE-GONE\t' "$summary" | while IFS=$'\t' read -r id status test note; do
  echo "LINE-GONE $id: $note"
done

# A survivor is proved equivalent (make mutant-equiv), waived (equivalent,
# with a reason, at most two) or open (a known issue still owed a test or a
# proof). Any other survivor or status fails.
killed=$(grep -c $'\tKILLED\t' "$summary" || true)
waived=0; open=0; proved=0; failed=0
while IFS=$'\t' read -r id status test note; do
  case $status in
    KILLED) ;;
    SURVIVED)
      if grep -q "^$id"$'\t' "$equivalent" 2>/dev/null; then
        proved=$((proved + 1)); echo "EQUIVALENT $id, proved by $(grep "^$id"$'\t' "$equivalent" | cut -f2)"
      elif grep -q "^$id"$'\t' "$waivers" 2>/dev/null; then
        waived=$((waived + 1)); echo "WAIVED $id"
      elif grep -q "^$id"$'\t' "$open_list" 2>/dev/null; then
        open=$((open + 1)); echo "OPEN $id survives, listed in the known issues"
      else
        failed=$((failed + 1)); echo "FAIL $id survives $test"
      fi ;;
    *) failed=$((failed + 1)); echo "FAIL $id $status $test $note" ;;
  esac
done < "$summary"
# MUTANT_RECORD=1 writes each status into the result column of the table,
# under a lock on its folder, so that single-row runs side by side keep each
# other's results
if [[ ${MUTANT_RECORD:-0} == 1 ]]; then
  (
    flock 9 || exit 1
    awk -F'\t' -v OFS='\t' 'FNR == NR { status[$1] = $2; next }
      /^M[0-9]/ && ($1 in status) { print $1, $2, $3, $4, $5, $6, status[$1]; next } { print }' "$summary" "$table" > "$build/table.tsv" &&
      mv "$build/table.tsv" "$table"
  ) 9< "${table%/*}" || { echo "FAIL the result column was not written"; exit 1; }
fi

echo "mutants: $(grep -c . "$summary") run, $killed killed, $proved proved equivalent, $waived waived, $open open, $failed failing, $(( $(date +%s) - started )) s"
[[ $waived -le 2 && $failed -eq 0 ]]
