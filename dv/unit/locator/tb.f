-f rtl/cm_l2.f
+incdir+dv/unit/locator
dv/unit/locator/tb_locator_pkg.sv
dv/unit/locator/tb_locator_env.sv
dv/unit/locator/tb_locator.sv
