+incdir+rtl
rtl/cm_pkg.sv
rtl/cm_ram_pkg.sv
rtl/cm_core_port_pkg.sv
rtl/cm_fifo.sv
rtl/cm_credit_counter.sv
rtl/cm_rr_arbiter.sv
rtl/cm_ram_shape_1r1w.sv
rtl/cm_ram_macro_1r1w.sv
rtl/cm_ram_1r1w.sv
rtl/cm_core_port_rob.sv
rtl/cm_core_port_snoop.sv
rtl/cm_core_port_wb.sv
rtl/cm_core_port.sv
dv/tb/tb_core_if.sv
dv/unit/core_port/tb_core_port.sv
