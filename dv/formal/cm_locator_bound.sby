[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -DFORMAL -DCM_FORMAL_BOUND -G BANK_KB=2 -G NUM_MSHRS=2 -G MODEL_WAYS=2 -G FAIR=4 -G BOUND=128 cm_pkg.sv cm_ram_pkg.sv cm_locator_pkg.sv cm_migration_pkg.sv cm_ram_macro_1p.sv cm_ram_1p.sv cm_fifo.sv cm_credit_counter.sv cm_rr_arbiter.sv cm_locator_table.sv cm_locator_mshr.sv cm_locator_conflict.sv cm_locator_slots.sv cm_locator_parity.sv cm_locator_maint.sv cm_locator_credits.sv cm_locator_cmd.sv cm_locator_lookup.sv cm_locator_migration.sv cm_locator.sv cm_locator_formal.sv --top cm_locator_formal
prep -flatten -top cm_locator_formal
# Table entries of the banks and ways outside the model read as zero. The harness proves that no
# write reaches them, so the cut changes nothing up to a first failure.
select -set unused w:u_locator.u_table.g_bank?[123]?.g_way?*?.rdata w:u_locator.u_table.g_bank?[04]?.g_way?[23456789]?.rdata w:u_locator.u_table.g_bank?[04]?.g_way?1[012345]?.rdata
delete @unused %ci1:+[Y] @unused %d
setundef -undriven -zero
opt_clean
# the slot arrays map to flip-flops because the SMT export sees a false loop through them as memories
memory_map

[files]
../../rtl/cm_assert.svh
cm_formal.svh
../../rtl/cm_pkg.sv
../../rtl/cm_ram_pkg.sv
../../rtl/cm_locator_pkg.sv
../../rtl/cm_migration_pkg.sv
../../rtl/cm_ram_macro_1p.sv
../../rtl/cm_ram_1p.sv
../../rtl/cm_fifo.sv
../../rtl/cm_credit_counter.sv
../../rtl/cm_rr_arbiter.sv
../../rtl/cm_locator_table.sv
../../rtl/cm_locator_mshr.sv
../../rtl/cm_locator_conflict.sv
../../rtl/cm_locator_slots.sv
../../rtl/cm_locator_parity.sv
../../rtl/cm_locator_maint.sv
../../rtl/cm_locator_credits.sv
../../rtl/cm_locator_cmd.sv
../../rtl/cm_locator_lookup.sv
../../rtl/cm_locator_migration.sv
../../rtl/cm_locator.sv
cm_locator_formal.sv
