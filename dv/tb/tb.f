-f rtl/cm_l2.f
+incdir+dv/tb
+incdir+dv/tests
dv/tb/tb_pkg.sv
dv/tests/tb_tests_pkg.sv
dv/tb/tb_ctrl_if.sv
dv/tb/tb_core_if.sv
dv/tb/tb_axi_if.sv
dv/tb/tb_apb_if.sv
dv/tb/tb_lifetime_probe.sv
dv/tb/tb_lifetime_steps.sv
dv/tb/tb_link_load.sv
dv/tb/tb_copy_probe.sv
dv/tb/tb_locator_trace.sv
dv/tb/tb_top.sv
dv/tb/tb_exit.cpp
