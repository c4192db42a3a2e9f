[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DCM_FORMAL_SAFETY cm_pkg.sv cm_locator_pkg.sv cm_migration_pkg.sv cm_locator_migration.sv cm_locator_migration_formal.sv --top cm_locator_migration_formal
prep -flatten -top cm_locator_migration_formal
# the slot arrays map to flip-flops because the SMT export sees a false loop through them as memories
memory_map

[files]
../../rtl/cm_assert.svh
cm_formal.svh
../../rtl/cm_pkg.sv
../../rtl/cm_locator_pkg.sv
../../rtl/cm_migration_pkg.sv
../../rtl/cm_locator_migration.sv
cm_locator_migration_formal.sv
