# =============================================================================
# core_split_reach.sby : cover task core_split_reach
# =============================================================================
[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top core_split erc_pkg.sv erc_cg_reg.sv erc_entry.sv erc_region.sv erc_pool.sv erc_core.sv erc_core_bus.sv region_rules.sv bcast_rules.sv core_harness.sv hit_pkg.sv hit_tracker.sv core_split.sv
prep -top core_split
# Outputs of the 16 regions inside erc_core become free inputs
cutpoint w:u_dut.u_core.region_req w:u_dut.u_core.region_word w:u_dut.u_core.lead w:u_dut.u_core.lead_ft w:u_dut.u_core.full
cutpoint w:u_dut.u_core.pool_tot_wr w:u_dut.u_core.pool_tot_idx w:u_dut.u_core.pool_tot w:u_dut.u_core.region_alias
cutpoint w:u_dut.u_core.cnt_accepted w:u_dut.u_core.cnt_full w:u_dut.u_core.cnt_alias w:u_dut.u_core.cnt_purge w:u_dut.u_core.cnt_flush
cutpoint w:u_dut.u_core.cfg w:u_dut.u_core.automask w:u_dut.u_core.o_hot w:u_dut.u_core.o_stuck w:u_dut.u_core.o_inj
opt_clean
stat

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_cg_reg.sv
../../rtl/erc_entry.sv
../../rtl/erc_region.sv
../../rtl/erc_pool.sv
../../rtl/erc_core.sv
../../rtl/erc_core_bus.sv
region_rules.sv
bcast_rules.sv
core_harness.sv
hit_pkg.sv
hit_tracker.sv
core_split.sv
