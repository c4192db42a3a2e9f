// mirrors every write into the tag RAM wrappers of the banks and the locator tables into tb_copy
module tb_copy_probe
  import cm_pkg::*;
  import cm_reg_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4
) (
    input logic clk_i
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

  // a tag fault armed through the register port
  localparam int unsigned PARITY_WATCH_WRITES = 4;
  localparam int unsigned KIND_TAG_PARITY = 2;

  always @(posedge clk_i) begin
    if (tb_copy::enabled && tb_top.apb_if.psel && tb_top.apb_if.penable && tb_top.apb_if.pwrite &&
        tb_top.apb_if.pready && tb_top.apb_if.paddr == REG_INJECT &&
        tb_top.apb_if.pwdata[INJECT_ARM] &&
        int'(tb_top.apb_if.pwdata[INJECT_KIND_LSB+:2]) == KIND_TAG_PARITY) begin
      tb_copy::watch_parity(int'(tb_top.apb_if.pwdata[INJECT_BANKSET_LSB+:2]),
                            int'(tb_top.apb_if.pwdata[INJECT_BANK_LSB+:4]), PARITY_WATCH_WRITES);
    end
  end

  always @(negedge clk_i) tb_copy::end_cycle();

endmodule
