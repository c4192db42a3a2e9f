+incdir+rtl
rtl/cm_pkg.sv
rtl/cm_reg_pkg.sv
rtl/cm_migration_pkg.sv
rtl/cm_fifo.sv
rtl/cm_migration_engine.sv
dv/unit/migration/tb_migration.sv
