[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -DFORMAL cm_credit_counter.sv cm_credit_counter_formal.sv --top cm_credit_counter_formal
prep -top cm_credit_counter_formal

[files]
../../rtl/cm_assert.svh
cm_formal.svh
../../rtl/cm_credit_counter.sv
cm_credit_counter_formal.sv
