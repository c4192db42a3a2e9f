[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -DFORMAL cm_fifo.sv cm_fifo_formal.sv --top cm_fifo_formal
prep -top cm_fifo_formal

[files]
../../rtl/cm_assert.svh
cm_formal.svh
../../rtl/cm_fifo.sv
cm_fifo_formal.sv
