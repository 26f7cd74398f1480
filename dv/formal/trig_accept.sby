# =============================================================================
# trig_accept.sby : proof task trig_accept
# =============================================================================
[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top trig_accept erc_pkg.sv erc_ram_1r1w.sv erc_ram_fakeregfile_128x64.sv erc_trig_evq.sv erc_trig_dec.sv erc_trig_sweep.sv erc_tmr_reg.sv erc_trig_bcid.sv erc_trig_slip.sv erc_trig.sv trig_accept.sv
prep -top trig_accept

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_ram_1r1w.sv
../../rtl/erc_ram_fakeregfile_128x64.sv
../../rtl/erc_trig_evq.sv
../../rtl/erc_trig_dec.sv
../../rtl/erc_trig_sweep.sv
../../rtl/erc_tmr_reg.sv
../../rtl/erc_trig_bcid.sv
../../rtl/erc_trig_slip.sv
../../rtl/erc_trig.sv
trig_accept.sv
