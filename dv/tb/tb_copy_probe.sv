// mirrors every write into the tag RAM wrappers of the banks and the locator tables into tb_copy,
// with the directory writes and parity faults of every tag path, the error events of every bank
// and the migration slots of every locator
module tb_copy_probe
  import cm_pkg::*;
  import cm_bank_pkg::*;
  import cm_migration_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4
) (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned SUBBANKS = 4;

  for (genvar bankset = 0; bankset < NUM_BANKSETS; bankset++) begin : g_bankset
    for (genvar way = 0; way < WAYS; way++) begin : g_way
      for (genvar core = 0; core < NUM_CORES; core++) begin : g_yard
        always @(posedge clk_i) begin
          if (tb_copy::enabled &&
              tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.g_subbank[0].u_subbank.u_tag_path.g_way[way].u_tag.enable_i &&
              tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.g_subbank[0].u_subbank.u_tag_path.g_way[way].u_tag.write_i) begin
            tb_copy::bank_write(
                bankset, core, way,
                int'(tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.g_subbank[0].u_subbank.u_tag_path.g_way[way].u_tag.addr_i),
                64'(tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.g_subbank[0].u_subbank.u_tag_path.g_way[way].u_tag.wdata_i));
          end
        end
      end

      for (genvar subbank = 0; subbank < SUBBANKS; subbank++) begin : g_hub
        always @(posedge clk_i) begin
          if (tb_copy::enabled &&
              tb_top.dut.g_bankset[bankset].g_present.u_hub.g_subbank[subbank].u_subbank.u_tag_path.g_way[way].u_tag.enable_i &&
              tb_top.dut.g_bankset[bankset].g_present.u_hub.g_subbank[subbank].u_subbank.u_tag_path.g_way[way].u_tag.write_i) begin
            tb_copy::bank_write(
                bankset, NUM_CORES, way,
                SUBBANKS * int'(tb_top.dut.g_bankset[bankset].g_present.u_hub.g_subbank[subbank].u_subbank.u_tag_path.g_way[way].u_tag.addr_i) + subbank,
                64'(tb_top.dut.g_bankset[bankset].g_present.u_hub.g_subbank[subbank].u_subbank.u_tag_path.g_way[way].u_tag.wdata_i));
          end
        end
      end

      for (genvar bank = 0; bank <= NUM_CORES; bank++) begin : g_locator
        always @(posedge clk_i) begin
          if (tb_copy::enabled &&
              tb_top.dut.g_bankset[bankset].g_present.u_locator.u_table.g_bank[bank].g_way[way].u_ram.enable_i &&
              tb_top.dut.g_bankset[bankset].g_present.u_locator.u_table.g_bank[bank].g_way[way].u_ram.write_i) begin
            tb_copy::locator_write(
                bankset, bank, way,
                int'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_table.g_bank[bank].g_way[way].u_ram.addr_i),
                64'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_table.g_bank[bank].g_way[way].u_ram.wdata_i));
          end
        end
      end
    end
  end

  // directory rows and parity faults at the tag path ports
  for (genvar bankset = 0; bankset < NUM_BANKSETS; bankset++) begin : g_path
    for (genvar core = 0; core < NUM_CORES; core++) begin : g_yard
      always @(posedge clk_i) begin
        cm_dir_row_t row;
        if (tb_copy::enabled && tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.g_subbank[0].u_subbank.u_tag_path.dir_write_i) begin
          row = tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.g_subbank[0].u_subbank.u_tag_path.dir_row_i;
          for (int way = 0; way < WAYS; way++) begin
            tb_copy::sharers_write(
                bankset, core, way,
                int'(tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.g_subbank[0].u_subbank.u_tag_path.dir_set_i),
                row[way].sharers);
          end
        end
        if (tb_copy::enabled &&
            tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.g_subbank[0].u_subbank.u_tag_path.tag_write_i &&
            tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.g_subbank[0].u_subbank.u_tag_path.tag_flip_i) begin
          tb_copy::tag_flip(
              bankset, core,
              int'(tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.g_subbank[0].u_subbank.u_tag_path.tag_set_i),
              tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.g_subbank[0].u_subbank.u_tag_path.tag_valid_i,
              64'(tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.g_subbank[0].u_subbank.u_tag_path.tag_i));
        end
      end
    end

    for (genvar subbank = 0; subbank < SUBBANKS; subbank++) begin : g_hub
      always @(posedge clk_i) begin
        cm_dir_row_t row;
        if (tb_copy::enabled && tb_top.dut.g_bankset[bankset].g_present.u_hub.g_subbank[subbank].u_subbank.u_tag_path.dir_write_i) begin
          row = tb_top.dut.g_bankset[bankset].g_present.u_hub.g_subbank[subbank].u_subbank.u_tag_path.dir_row_i;
          for (int way = 0; way < WAYS; way++) begin
            tb_copy::sharers_write(
                bankset, NUM_CORES, way,
                SUBBANKS * int'(tb_top.dut.g_bankset[bankset].g_present.u_hub.g_subbank[subbank].u_subbank.u_tag_path.dir_set_i) + subbank,
                row[way].sharers);
          end
        end
        if (tb_copy::enabled &&
            tb_top.dut.g_bankset[bankset].g_present.u_hub.g_subbank[subbank].u_subbank.u_tag_path.tag_write_i &&
            tb_top.dut.g_bankset[bankset].g_present.u_hub.g_subbank[subbank].u_subbank.u_tag_path.tag_flip_i) begin
          tb_copy::tag_flip(
              bankset, NUM_CORES,
              SUBBANKS * int'(tb_top.dut.g_bankset[bankset].g_present.u_hub.g_subbank[subbank].u_subbank.u_tag_path.tag_set_i) + subbank,
              tb_top.dut.g_bankset[bankset].g_present.u_hub.g_subbank[subbank].u_subbank.u_tag_path.tag_valid_i,
              64'(tb_top.dut.g_bankset[bankset].g_present.u_hub.g_subbank[subbank].u_subbank.u_tag_path.tag_i));
        end
      end
    end

    // error events of every bank, as the error log receives them
    for (genvar core = 0; core < NUM_CORES; core++) begin : g_yard_error
      always @(posedge clk_i) begin
        if (rst_ni && tb_copy::enabled) begin
          if (tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.ecc_valid_o) begin
            tb_copy::ecc_event(
                bankset, core,
                tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.ecc_uncorrectable_o,
                tb_addr_t'(tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.ecc_addr_o));
          end
          if (tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.parity_valid_o) begin
            tb_copy::parity_event(
                bankset, core,
                tb_addr_t'(tb_top.dut.g_yard_core[core].g_yard[bankset].g_present.u_bank.parity_addr_o));
          end
        end
      end
    end

    always @(posedge clk_i) begin
      if (rst_ni && tb_copy::enabled) begin
        if (tb_top.dut.g_bankset[bankset].g_present.u_hub.ecc_valid_o) begin
          tb_copy::ecc_event(bankset, NUM_CORES,
                             tb_top.dut.g_bankset[bankset].g_present.u_hub.ecc_uncorrectable_o,
                             tb_addr_t'(tb_top.dut.g_bankset[bankset].g_present.u_hub.ecc_addr_o));
        end
        if (tb_top.dut.g_bankset[bankset].g_present.u_hub.parity_valid_o) begin
          tb_copy::parity_event(bankset, NUM_CORES,
                                tb_addr_t'(tb_top.dut.g_bankset[bankset].g_present.u_hub.parity_addr_o));
        end
      end
    end

    // Migration slots at the locator's engine ports. The commit is taken from the port of the
    // locator's migration unit that rewrites the table, because the engine ports carry no ways
    // of the commit.
    always @(posedge clk_i) begin
      cm_mig_start_t start;
      if (!rst_ni) begin
        if (bankset == 0) tb_copy::migration_reset();
      end else if (tb_copy::enabled) begin
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_start_valid_i &&
            tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_start_ready_o) begin
          start = tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_start_i;
          tb_copy::migration_start(bankset, int'(start.slot), tb_addr_t'(start.line),
                                   int'(start.source), int'(start.way), int'(start.destination));
        end
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_answer_valid_o) begin
          tb_copy::migration_answer(
              bankset, int'(tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_answer_slot_o),
              tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_answer_taken_o);
        end
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_o) begin
          tb_copy::migration_commit(
              bankset,
              int'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_set_o),
              int'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_moving_bank_o),
              int'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_moving_way_o),
              64'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_moving_tag_o),
              int'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_victim_bank_o),
              int'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_victim_way_o),
              tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_victim_valid_o,
              64'(tb_top.dut.g_bankset[bankset].g_present.u_locator.u_migration.commit_victim_tag_o));
        end
        for (int slot = 0; slot < MIGRATION_SLOTS; slot++) begin
          if (tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_cancel_o[slot]) begin
            tb_copy::migration_cancel(bankset, slot);
          end
        end
        if (tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_done_valid_o) begin
          tb_copy::migration_done(
              bankset, int'(tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_done_slot_o),
              tb_top.dut.g_bankset[bankset].g_present.u_locator.mig_done_committed_o);
        end
      end
    end
  end

  // Allocates as they leave each locator, with the requester and the fill bank
  for (genvar bankset = 0; bankset < NUM_BANKSETS; bankset++) begin : g_allocate
    always @(posedge clk_i) begin
      cm_flit_t flit;
      flit = tb_top.dut.u_mesh.u_hub_switch.locator_tx_flit_i[bankset][CLASS_REQ];
      if (rst_ni && tb_top.dut.u_mesh.u_hub_switch.locator_tx_valid_i[bankset][CLASS_REQ] &&
          tb_top.dut.u_mesh.u_hub_switch.locator_tx_ready_o[bankset][CLASS_REQ] &&
          flit.hdr.op == OP_ALLOCATE) begin
        tb_copy::allocate(tb_addr_t'(flit.hdr.addr), int'(flit.hdr.core),
                          ep_is_yard(flit.hdr.dst) ? int'(ep_owner_core(flit.hdr.dst)) : NUM_CORES);
      end
    end
  end

  always @(negedge clk_i) tb_copy::end_cycle();

endmodule
