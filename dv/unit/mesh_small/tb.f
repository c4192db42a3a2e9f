-fno-expand
--output-split-cfuncs 500
+incdir+rtl
rtl/cm_pkg.sv
rtl/cm_mesh_pkg.sv
rtl/cm_credit_counter.sv
rtl/cm_rr_arbiter.sv
rtl/cm_flit_select.sv
rtl/cm_mesh_tx_check.sv
rtl/cm_mesh_vc_buffer.sv
rtl/cm_router.sv
rtl/cm_mesh_endpoint.sv
rtl/cm_edge_node.sv
rtl/cm_hub_switch.sv
rtl/cm_mesh.sv
dv/unit/mesh/tb_mesh_harness.sv
dv/unit/mesh_small/tb_mesh_small.sv
