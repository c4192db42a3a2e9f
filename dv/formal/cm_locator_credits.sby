[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -DFORMAL cm_pkg.sv cm_locator_pkg.sv cm_credit_counter.sv cm_rr_arbiter.sv cm_locator_credits.sv cm_locator_credits_formal.sv --top cm_locator_credits_formal
prep -top cm_locator_credits_formal

[files]
../../rtl/cm_assert.svh
cm_formal.svh
../../rtl/cm_pkg.sv
../../rtl/cm_locator_pkg.sv
../../rtl/cm_credit_counter.sv
../../rtl/cm_rr_arbiter.sv
../../rtl/cm_locator_credits.sv
cm_locator_credits_formal.sv
