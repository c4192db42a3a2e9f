+incdir+rtl
+incdir+dv/formal
rtl/cm_pkg.sv
rtl/cm_ram_pkg.sv
rtl/cm_locator_pkg.sv
rtl/cm_migration_pkg.sv
rtl/cm_ram_macro_1p.sv
rtl/cm_ram_1p.sv
rtl/cm_fifo.sv
rtl/cm_credit_counter.sv
rtl/cm_rr_arbiter.sv
rtl/cm_locator_table.sv
rtl/cm_locator_mshr.sv
rtl/cm_locator_conflict.sv
rtl/cm_locator_slots.sv
rtl/cm_locator_parity.sv
rtl/cm_locator_maint.sv
rtl/cm_locator_credits.sv
rtl/cm_locator_cmd.sv
rtl/cm_locator_lookup.sv
rtl/cm_locator_migration.sv
rtl/cm_locator.sv
dv/formal/cm_locator_formal.sv
dv/formal/cm_formal_sim.sv
