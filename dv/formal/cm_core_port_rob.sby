[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -DFORMAL cm_pkg.sv cm_core_port_pkg.sv cm_ram_pkg.sv cm_ram_1r1w.sv cm_fifo.sv cm_rr_arbiter.sv cm_core_port_rob.sv cm_core_port_rob_formal.sv -G DEPTH=2 --top cm_core_port_rob_formal
prep -top cm_core_port_rob_formal
# Flops without reset become one multi-bit anyinit cell each, which opt_clean keeps whole. Mapping
# them to single bits first removes the response data that no property reads.
memory_map
opt_clean
simplemap
opt_clean

[files]
../../rtl/cm_assert.svh
cm_formal.svh
../../rtl/cm_pkg.sv
../../rtl/cm_core_port_pkg.sv
../../rtl/cm_ram_pkg.sv
../../rtl/cm_ram_1r1w.sv
../../rtl/cm_fifo.sv
../../rtl/cm_rr_arbiter.sv
../../rtl/cm_core_port_rob.sv
cm_core_port_rob_formal.sv
