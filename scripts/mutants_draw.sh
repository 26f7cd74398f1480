#!/usr/bin/env bash
# =============================================================================
# mutants_draw.sh : draw mutant lines and faults into the mutant table
# =============================================================================
# Half of the lines come from control logic, half from the data path. Lines
# already in the table are never drawn again. The fill mode appends, for each
# file of both builds, the rows that file still lacks: four for a file of more
# than 100 lines, one for a smaller file with logic.
set -euo pipefail

usage='usage: mutants_draw.sh COUNT SEED [LIST [FILE]] >> dv/mutants/table.tsv
       mutants_draw.sh fill SEED
With MUTANT_SINCE=<commit> only the lines added or changed since that commit are drawn.'
count=${1:?$usage}
seed=${2:?$usage}
list=${3:-rtl/erc_trig.f}
only=${4:-}
table=dv/mutants/table.tsv
removed=dv/mutants/removed.tsv
export LC_ALL=C

random_source() { yes "erc-mutants-$seed-${1:-}" 2>/dev/null | head -c 65536; }

# -----------------------------------------------------------------------------
# Candidate lines
# -----------------------------------------------------------------------------
# Logic lines outside banners, declarations, generate blocks, parameter
# overrides, port lists and the assertion section at the end of each module. The keyword test ends on a
# non-word character rather than \b, which mawk reads as a backspace.
keyword='^[[:space:]]*(input|output|logic|localparam|parameter|typedef|import|module|endmodule|package|endpackage|function|endfunction|genvar|end|begin|else|default|endcase)([^A-Za-z0-9_$]|$)'
operators='(==|!=|&&|\|\||[^<]<[^=<]|>=|[^>]>[^=>]| \+ | - |1.b[01]|~|!| & | \| | \^ |'"'"'[01])'

sources() {
  grep -h -v -e '^//' -e '^[[:space:]]*$' "$@" | awk '!seen[$0]++'
}

# Line numbers added or changed in a file since MUTANT_SINCE, one per line
changed_lines() {
  git diff -U0 "$MUTANT_SINCE" -- "$1" | awk '
    /^@@/ { split($3, part, ","); start = substr(part[1], 2) + 0; n = (2 in part) ? part[2] + 0 : 1
            for (i = 0; i < n; i++) print start + i }'
}

candidates() {
  local file lines
  for file in $(sources $list); do
    [[ -n "$only" && "$file" != "$only" ]] && continue
    lines=""
    if [[ -n "${MUTANT_SINCE:-}" ]]; then
      lines=$(changed_lines "$file" | tr '\n' ' ')
      [[ -z "$lines" ]] && continue
    fi
    awk -v file="$file" -v keyword="$keyword" -v operators="$operators" -v lines="$lines" '
      BEGIN { n = split(lines, part, " "); for (i = 1; i <= n; i++) keep[part[i]] = 1 }
      /Assertions/ { stop = 1 }
      /^`ifdef/ || /^`ifndef/ { skip = 1 } /^`else/ { skip = 0 } /^`endif/ { skip = 0 }
      stop || skip { next }
      lines != "" && !(FNR in keep) { next }
      /^[[:space:]]*\/\// { next }
      $0 ~ keyword { next }
      /for[[:space:]]*\([[:space:]]*genvar/ || /begin[[:space:]]*:[[:space:]]*g_/ { next }
      /^[[:space:]]*\.[A-Z][A-Z0-9_]*[[:space:]]*\(/ { next }
      $0 ~ operators { printf "%s\t%d\t%s\n", file, NR, $0 }
    ' "$file"
  done
}

# A line is in the table when a row names its file and its line or its text
drawn() {
  awk -F'\t' -v f="$1" -v l="$2" -v t="$3" '
    $2 == f && ($3 == l || $4 == t) { found = 1 }
    END { exit !found }
  ' "$table"
}

is_control='((^|[^a-z_])(if|case)[ (]|state|valid|ready|req|gnt|grant|stall|full|empty|done|start|_en[^a-z_]|==|!=|&&|\|\|)'

# -----------------------------------------------------------------------------
# Fault operators
# -----------------------------------------------------------------------------
# Fixed list of operators (extended regular expression, replacement); a
# shuffled order picks the first that applies to the line.
FROM=('==' '!=' '&&' '\|\|' ' < ' ' > ' ' >= ' ' \+ ' ' - ' "1'b1" "1'b0" ' & ' ' \| ' ' \^ ' "'0" '~' '!([^=])')
TO=('!=' '==' '||' '\&\&' ' <= ' ' >= ' ' > ' ' - ' ' + ' "1'b0" "1'b1" ' | ' ' \& ' ' | ' "'1" '' '\1')

fault() {
  local text=$1 op
  for op in $(seq 0 $(( ${#FROM[@]} - 1 )) | shuf --random-source=<(random_source "$text")); do
    if printf '%s' "$text" | grep -q -E -- "${FROM[$op]}"; then
      printf '%s\n' "$(printf '%s' "$text" | sed -E "s/${FROM[$op]}/${TO[$op]}/")"
      return 0
    fi
  done
  return 1
}

test_of() {
  case $(basename "$1" .sv) in
    erc_region|erc_pool|erc_core|erc_entry) echo unit-region ;;
    erc_core_bus|erc_matrix)                echo unit-dcol ;;
    erc_eoc*)                               echo unit-eoc ;;
    erc_trig*|erc_ram_*)                    echo unit-trig ;;
    erc_evb*|erc_merge_node)                echo unit-evb ;;
    erc_enc*)                               echo unit-enc ;;
    erc_cmd*)                               echo unit-cmd ;;
    erc_cfg*)                               echo unit-cfg ;;
    erc_link*)                              echo unit-link ;;
    erc_guard_dec)                          echo stream-storm ;;
    erc_guard*)                             echo unit-guard ;;
    erc_sort*)                              echo unit-sort ;;
    erc_stream_top)                         echo stream-overload ;;
    erc_rst_stretch|erc_sync)               echo unit-rst_stretch ;;
    *)                                      echo top-nominal ;;
  esac
}

# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
# Emits up to N new rows, lines of the asked kind first. Lines of the other
# kind stand in only when a file has too few of the asked kind.
pick() {
  local kind=$1 n=$2 rank file line text new
  [[ $n -le 0 ]] && return 0
  candidates | awk -F'\t' -v kind="$kind" -v re="$is_control" -v mixed="$only" '
    { c = ($3 ~ re) ? "control" : "data" }
    c == kind { print "0\t" $0; next }
    mixed != "" { print "1\t" $0 }
  ' | while IFS=$'\t' read -r rank file line text; do
      drawn "$file" "$line" "$text" || printf '%s\t%s\t%s\t%s\n' "$rank" "$file" "$line" "$text"
    done \
    | shuf --random-source=<(random_source "$kind$only") | sort -s -t$'\t' -k1,1 \
    | while IFS=$'\t' read -r rank file line text; do
        [[ $n -le 0 ]] && break
        new=$(fault "$text") || continue
        [[ "$new" == "$text" ]] && continue
        printf '%s\t%s\t%s\t%s\t%s\n' "$file" "$line" "$text" "$new" "$(test_of "$file")"
        n=$(( n - 1 ))
      done
}

number() {
  local next_id row
  next_id=$(( $(awk -F'\t' '/^M[0-9]/ { id = substr($1, 2) + 0; if (id > max) max = id } END { print max + 0 }' "$table") + 1 ))
  while IFS= read -r row; do
    printf 'M%02d\t%s\n' "$next_id" "$row"
    next_id=$(( next_id + 1 ))
  done
}

live_rows() {
  awk -F'\t' -v f="$1" '$1 ~ /^M[0-9]/ && $2 == f' "$table" | grep -c . || true
}

# Fill mode appends file by file, so that each draw sees the rows before it
if [[ "$count" == fill ]]; then
  list="rtl/erc_trig.f rtl/erc_stream.f"
  for file in $(sources rtl/erc_trig.f rtl/erc_stream.f); do
    share=1
    [[ $(wc -l < "$file") -gt 100 ]] && share=4
    need=$(( share - $(live_rows "$file") ))
    [[ $need -le 0 ]] && continue
    only=$file
    got=0
    for kind in control data; do
      if [[ $kind == control ]]; then want=$(( (need + 1) / 2 )); else want=$(( need - got )); fi
      rows=$(pick "$kind" "$want")
      [[ -z "$rows" ]] && continue
      printf '%s\n' "$rows" | number >> "$table"
      got=$(( got + $(printf '%s\n' "$rows" | grep -c .) ))
    done
    [[ $got -lt $need ]] && echo "mutants_draw: $file gets $got of the $need rows it lacks" >&2
  done
  exit 0
fi

# The data draw must not take a line that the control draw just took
half=$(( count / 2 ))
first=$(pick control "$half")
held=$(mktemp)
trap 'rm -f "$held"' EXIT
{ cat "$table"; [[ -n "$first" ]] && printf '%s\n' "$first" | awk -F'\t' '{ print "M0\t" $0 }'; } > "$held"
table=$held
{ [[ -n "$first" ]] && printf '%s\n' "$first"; pick data "$(( count - half ))"; } | { table=dv/mutants/table.tsv; number; }
