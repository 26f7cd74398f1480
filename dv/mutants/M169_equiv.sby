# =============================================================================
# M169_equiv.sby : STREAM overflow count equivalence with mutant M169
# =============================================================================
[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
!awk -F '\t' -v id=M169 -v module=erc_stream_top -f mutate.awk table.tsv erc_stream_top.sv > erc_stream_top_m169.sv
!sed -n '/^  logic        eoc_ovf_any_r;$/,/^  end$/p' erc_stream_top.sv > M169_count_design.svh
!sed -n '/^  logic        eoc_ovf_any_r;$/,/^  end$/p' erc_stream_top_m169.sv > M169_count_mutant.svh
!! cmp -s M169_count_design.svh M169_count_mutant.svh
read_slang -D SYNTHESIS --top M169_equiv erc_pkg.sv erc_ram_1r1w.sv erc_eoc_buf.sv erc_eoc_fifo.sv foot_credit.sv M169_count.sv M169_equiv.sv
prep -top M169_equiv
memory_map

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_ram_1r1w.sv
../../rtl/erc_eoc_buf.sv
../../rtl/erc_eoc_fifo.sv
../formal/foot_credit.sv
../../rtl/erc_stream_top.sv
table.tsv
mutate.awk
M169_count.sv
M169_equiv.sv
