+incdir+rtl
+incdir+dv/formal
rtl/cm_pkg.sv
rtl/cm_mesh_pkg.sv
rtl/cm_core_port_pkg.sv
rtl/cm_ram_pkg.sv
rtl/cm_locator_pkg.sv
rtl/cm_ram_1r1w.sv
rtl/cm_fifo.sv
rtl/cm_credit_counter.sv
rtl/cm_rr_arbiter.sv
rtl/cm_mesh_vc_buffer.sv
rtl/cm_core_port_rob.sv
rtl/cm_locator_credits.sv
dv/formal/cm_fifo_formal.sv
dv/formal/cm_credit_counter_formal.sv
dv/formal/cm_rr_arbiter_formal.sv
dv/formal/cm_mesh_vc_buffer_formal.sv
dv/formal/cm_core_port_rob_formal.sv
dv/formal/cm_locator_credits_formal.sv
dv/formal/cm_formal_sim.sv
