#!/usr/bin/env bash
# =============================================================================
# mutants_draw.sh : draw mutant lines and faults into the mutant table
# =============================================================================
# Half of the lines come from control logic, half from the data path. Lines
# already in the table are never drawn again.
set -euo pipefail

count=${1:?usage: mutants_draw.sh COUNT SEED [LIST] >> dv/mutants/table.tsv}
seed=${2:?seed}
# Source list to draw from, rtl/erc_trig.f unless given
list=${3:-rtl/erc_trig.f}
table=dv/mutants/table.tsv
half=$(( count / 2 ))

random_source() { yes "erc-mutants-$seed-${1:-}" 2>/dev/null | head -c 65536; }

# Candidate lines: logic of the unit files, outside banners, declarations,
# port lists and the assertion section at the end of each module.
candidates() {
  for file in $(grep -v -e "^//" -e _pkg -e erc_top -e erc_stream_top -e erc_ram_1r1w -e erc_cg_reg -e erc_rst_sync "$list"); do
    awk -v file="$file" '
      /Assertions/ { stop = 1 }
      /^`ifdef/ { skip = 1 } /^`else/ { skip = 0 } /^`endif/ { skip = 0 }
      stop || skip { next }
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(input|output|logic|localparam|parameter|typedef|import|module|endmodule|function|endfunction|genvar|end|begin|else|default|endcase)\b/ { next }
      /(==|!=|&&|\|\||[^<]<[^=<]|>=|[^>]>[^=>]| \+ | - |1.b[01]|~|!| & | \| | \^ |\x27[01])/ { printf "%s\t%d\t%s\n", file, NR, $0 }
    ' "$file"
  done
}

is_control='((^|[^a-z_])(if|case)[ (]|state|valid|ready|req|gnt|grant|stall|full|empty|done|start|_en[^a-z_]|==|!=|&&|\|\|)'

pick() {
  local kind=$1 n=$2
  candidates | awk -F'\t' -v kind="$kind" -v re="$is_control" '
    { c = ($3 ~ re) ? "control" : "data" }
    c == kind { print }
  ' | while IFS=$'\t' read -r file line text; do
      awk -F'\t' -v f="$file" -v l="$line" '$2 == f && $3 == l { found = 1 } END { exit !found }' "$table" \
        || printf '%s\t%s\t%s\n' "$file" "$line" "$text"
    done | shuf --random-source=<(random_source "$kind") | while IFS=$'\t' read -r file line text; do
      [[ $n -le 0 ]] && break
      new=$(fault "$text") || continue
      [[ "$new" == "$text" ]] && continue
      printf '%s\t%s\t%s\t%s\t%s\n' "$file" "$line" "$text" "$new" "$(test_of "$file")"
      n=$(( n - 1 ))
    done
}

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
    erc_region|erc_pool|erc_core)          echo unit-region ;;
    erc_core_bus|erc_matrix|erc_dc_*)      echo unit-dcol ;;
    erc_eoc*)                              echo unit-eoc ;;
    erc_trig*)                             echo unit-trig ;;
    erc_evb*|erc_merge_node)               echo unit-evb ;;
    erc_enc*)                              echo unit-enc ;;
    erc_cmd*)                              echo unit-cmd ;;
    erc_cfg*)                              echo unit-cfg ;;
    erc_link*)                             echo unit-link ;;
    erc_guard*)                            echo unit-guard ;;
    erc_sort*)                             echo unit-sort ;;
    *)                                     echo top-nominal ;;
  esac
}

next_id=$(( $(awk -F'\t' '/^M[0-9]/ { id = substr($1, 2) + 0; if (id > max) max = id } END { print max + 0 }' "$table" 2>/dev/null) + 1 ))
{ pick control "$half"; pick data "$(( count - half ))"; } | while IFS= read -r row; do
  printf 'M%02d\t%s\n' "$next_id" "$row"
  next_id=$(( next_id + 1 ))
done
