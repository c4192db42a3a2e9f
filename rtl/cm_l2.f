+incdir+rtl
rtl/cm_pkg.sv
rtl/cm_secded_pkg.sv
rtl/cm_ram_pkg.sv
rtl/cm_fifo.sv
rtl/cm_credit_counter.sv
rtl/cm_rr_arbiter.sv
rtl/cm_reset_sync.sv
rtl/cm_ram_shape_1p.sv
rtl/cm_ram_shape_1r1w.sv
rtl/cm_ram_macro_1p.sv
rtl/cm_ram_macro_1r1w.sv
rtl/cm_ram_1p.sv
rtl/cm_ram_1r1w.sv
rtl/cm_secded_encode.sv
rtl/cm_secded_decode.sv
rtl/cm_secded_beat_encode.sv
rtl/cm_secded_beat_decode.sv
