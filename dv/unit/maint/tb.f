+incdir+rtl
rtl/cm_pkg.sv
rtl/cm_bank_pkg.sv
rtl/cm_reg_pkg.sv
rtl/cm_maint_errors.sv
rtl/cm_maint_counters.sv
rtl/cm_maint_ops.sv
rtl/cm_maint.sv
dv/unit/maint/tb_maint.sv
