+incdir+rtl
rtl/cm_pkg.sv
rtl/cm_secded_pkg.sv
rtl/cm_ram_pkg.sv
rtl/cm_fifo.sv
rtl/cm_rr_arbiter.sv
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
rtl/cm_bank_pkg.sv
rtl/cm_reg_pkg.sv
rtl/cm_bank_queue.sv
rtl/cm_bank_issue.sv
rtl/cm_bank_plru.sv
rtl/cm_bank_tag_path.sv
rtl/cm_bank_data.sv
rtl/cm_bank_buffer.sv
rtl/cm_bank_fill_buffer.sv
rtl/cm_bank_forward.sv
rtl/cm_bank_txn_table.sv
rtl/cm_bank_policy.sv
rtl/cm_bank_migration.sv
rtl/cm_bank_migration_tx.sv
rtl/cm_bank_decide.sv
rtl/cm_bank_tx.sv
rtl/cm_bank_event.sv
rtl/cm_coherence_engine.sv
rtl/cm_bank_subbank.sv
rtl/cm_bank.sv
dv/unit/bank/tb_bank.sv
