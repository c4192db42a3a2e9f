[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -DFORMAL cm_rr_arbiter.sv cm_rr_arbiter_formal.sv --top cm_rr_arbiter_formal
prep -top cm_rr_arbiter_formal

[files]
../../rtl/cm_assert.svh
cm_formal.svh
../../rtl/cm_rr_arbiter.sv
cm_rr_arbiter_formal.sv
