+incdir+rtl
+incdir+dv/formal
rtl/cm_pkg.sv
rtl/cm_locator_pkg.sv
rtl/cm_migration_pkg.sv
rtl/cm_locator_migration.sv
dv/formal/cm_locator_migration_formal.sv
dv/formal/cm_formal_sim.sv
