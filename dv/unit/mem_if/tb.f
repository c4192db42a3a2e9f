+incdir+rtl
rtl/cm_pkg.sv
rtl/cm_ram_pkg.sv
rtl/cm_fifo.sv
rtl/cm_rr_arbiter.sv
rtl/cm_ram_shape_1r1w.sv
rtl/cm_ram_macro_1r1w.sv
rtl/cm_ram_1r1w.sv
rtl/cm_mem_if_pkg.sv
rtl/cm_mem_if_tx.sv
rtl/cm_mem_if_read.sv
rtl/cm_mem_if_wb.sv
rtl/cm_mem_if.sv
dv/unit/mem_if/tb_mem_if_axi_bus.sv
dv/unit/mem_if/tb_mem_if_axi_pkg.sv
dv/unit/mem_if/tb_mem_if.sv
