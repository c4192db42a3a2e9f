module tb_slots;

  import cm_pkg::*;

  localparam int unsigned SLOTS = 8;
  localparam int unsigned NUM_BANKSETS = 4;
  localparam int unsigned BANK_KB = 256;
  localparam int unsigned INDEX_W = $clog2(SLOTS);
  localparam int unsigned SET_W = set_w(BANK_KB);
  localparam int unsigned CYCLES = 20000;

  logic                    clk;
  logic                    rst_n;
  logic                    free;
  logic      [INDEX_W-1:0] free_index;
  logic                    start;
  cm_laddr_t               start_line;
  cm_bank_t                start_bank;
  cm_way_t                 start_way;
  logic                    start_clear;
  logic      [  SLOTS-1:0] valid;
  cm_laddr_t               line        [SLOTS];
  logic                    done;
  cm_laddr_t               done_addr;
  cm_way_t                 done_way;
  logic      [  SLOTS-1:0] end_event;
  logic                    clear;
  cm_bank_t                clear_bank;
  logic      [  SET_W-1:0] clear_set;
  cm_way_t                 clear_way;

  cm_locator_slots #(
      .SLOTS       (SLOTS),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .free_o       (free),
      .free_index_o (free_index),
      .start_i      (start),
      .start_line_i (start_line),
      .start_bank_i (start_bank),
      .start_way_i  (start_way),
      .start_clear_i(start_clear),
      .valid_o      (valid),
      .line_o       (line),
      .done_i       (done),
      .done_addr_i  (done_addr),
      .done_way_i   (done_way),
      .end_event_o  (end_event),
      .clear_o      (clear),
      .clear_bank_o (clear_bank),
      .clear_set_o  (clear_set),
      .clear_way_o  (clear_way)
  );

  // reference copy of the slots
  bit          model_valid [SLOTS];
  cm_laddr_t   model_line  [SLOTS];
  cm_bank_t    model_bank  [SLOTS];
  cm_way_t     model_way   [SLOTS];
  bit          model_clear [SLOTS];
  int unsigned errors;
  int unsigned full_cycles;
  int unsigned next_line;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int unsigned busy_count();
    int unsigned count = 0;
    foreach (model_valid[slot]) count += model_valid[slot];
    return count;
  endfunction

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      $display("ERROR cycle %0t: %s", $time / 10, message);
      if (errors > 10) $fatal(1, "too many errors");
    end
  endtask

  initial begin
    int unsigned done_slot;
    start = 1'b0;
    done = 1'b0;
    start_line = '0;
    start_bank = '0;
    start_way = '0;
    start_clear = 1'b0;
    done_addr = '0;
    done_way = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // the free port must offer a slot whenever one is idle, and only an idle one
      check(free == (busy_count() < SLOTS), $sformatf(
            "free %0d with %0d of %0d slots busy", free, busy_count(), SLOTS));
      if (free) check(!model_valid[free_index], $sformatf("free index %0d is busy", free_index));
      foreach (model_valid[slot]) begin
        check(valid[slot] == model_valid[slot], $sformatf("slot %0d valid %0d", slot, valid[slot]));
        if (model_valid[slot])
          check(line[slot] == model_line[slot], $sformatf("slot %0d line", slot));
      end
      if (busy_count() == SLOTS) full_cycles++;

      // fill phases alternate with drain phases so that every count of busy slots is reached
      start = free && ($urandom_range(99) < (((cycle / 200) % 2) ? 30 : 80));
      start_line = cm_laddr_t'(next_line);
      start_bank = cm_bank_t'($urandom_range(8));
      start_way = cm_way_t'($urandom);
      start_clear = $urandom_range(1);
      done = 1'b0;
      done_slot = SLOTS;
      if (busy_count() != 0 && $urandom_range(99) < (((cycle / 200) % 2) ? 70 : 20)) begin
        do done_slot = $urandom_range(SLOTS - 1); while (!model_valid[done_slot]);
        done = 1'b1;
        done_addr = model_line[done_slot];
        done_way = model_way[done_slot];
      end

      #1;
      if (done) begin
        check(end_event == SLOTS'(1) << done_slot, $sformatf(
              "end event %b for slot %0d", end_event, done_slot));
        check(clear == model_clear[done_slot], $sformatf("clear %0d for slot %0d", clear, done_slot
              ));
        if (model_clear[done_slot]) begin
          check(clear_bank == model_bank[done_slot] && clear_way == model_way[done_slot], $sformatf(
                "clear names bank %0d way %0d", clear_bank, clear_way));
          check(clear_set == SET_W'(addr_set(model_line[done_slot], NUM_BANKSETS, BANK_KB)),
                "clear names the wrong set");
        end
      end else begin
        check(end_event == '0, "end event without a completion");
      end

      @(posedge clk);
      if (done) model_valid[done_slot] = 1'b0;
      if (start) begin
        model_valid[free_index] = 1'b1;
        model_line[free_index]  = start_line;
        model_bank[free_index]  = start_bank;
        model_way[free_index]   = start_way;
        model_clear[free_index] = start_clear;
        next_line++;
      end
    end

    check(full_cycles != 0, "every slot was never busy at once");
    $display("slots: %0d cycles, every slot busy in %0d", CYCLES, full_cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end
    $fatal(1, "%0d errors", errors);
  end

endmodule
