[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -DFORMAL cm_pkg.sv cm_mesh_pkg.sv cm_mesh_vc_buffer.sv cm_mesh_vc_buffer_formal.sv -DCM_FORMAL_BYPASS --top cm_mesh_vc_buffer_formal
prep -top cm_mesh_vc_buffer_formal

[files]
../../rtl/cm_assert.svh
cm_formal.svh
../../rtl/cm_pkg.sv
../../rtl/cm_mesh_pkg.sv
../../rtl/cm_mesh_vc_buffer.sv
cm_mesh_vc_buffer_formal.sv
