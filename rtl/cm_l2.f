+incdir+rtl
rtl/cm_pkg.sv
rtl/cm_secded_pkg.sv
rtl/cm_ram_pkg.sv
rtl/cm_mesh_pkg.sv
rtl/cm_bank_pkg.sv
rtl/cm_locator_pkg.sv
rtl/cm_migration_pkg.sv
rtl/cm_mem_if_pkg.sv
rtl/cm_core_port_pkg.sv
rtl/cm_reg_pkg.sv
rtl/cm_fifo.sv
rtl/cm_credit_counter.sv
rtl/cm_rr_arbiter.sv
rtl/cm_flit_select.sv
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
rtl/cm_mesh_tx_check.sv
rtl/cm_mesh_vc_buffer.sv
rtl/cm_router.sv
rtl/cm_mesh_endpoint.sv
rtl/cm_edge_node.sv
rtl/cm_hub_switch.sv
rtl/cm_mesh.sv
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
rtl/cm_locator_table.sv
rtl/cm_locator_mshr.sv
rtl/cm_locator_conflict.sv
rtl/cm_locator_slots.sv
rtl/cm_locator_parity.sv
rtl/cm_locator_maint.sv
rtl/cm_locator_credits.sv
rtl/cm_locator_cmd.sv
rtl/cm_locator_lookup.sv
rtl/cm_locator_migration.sv
rtl/cm_locator.sv
rtl/cm_migration_engine.sv
rtl/cm_mem_if_tx.sv
rtl/cm_mem_if_read.sv
rtl/cm_mem_if_wb.sv
rtl/cm_mem_if.sv
rtl/cm_core_port_rob.sv
rtl/cm_core_port_wb.sv
rtl/cm_core_port_snoop.sv
rtl/cm_core_port.sv
rtl/cm_maint_errors.sv
rtl/cm_maint_counters.sv
rtl/cm_maint_ops.sv
rtl/cm_maint.sv
rtl/cm_l2_top.sv
