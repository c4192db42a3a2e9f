module cm_formal_sim;

  localparam int unsigned STIMULUS_W = 1024;
  localparam int unsigned CYCLES = 200000;

  logic                         clk;
  logic                         rst_n;
  logic        [STIMULUS_W-1:0] stimulus;
  int unsigned                  seed;
  int unsigned                  resets;

  /* verilator lint_off WIDTHTRUNC */
  `CM_FORMAL_HARNESS u_harness (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .stimulus_i(stimulus)
  );
  /* verilator lint_on WIDTHTRUNC */

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // fresh stimulus after every rising edge, and a rare reset under traffic
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    rst_n = 1'b0;
    stimulus = '0;
    resets = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      for (int unsigned word = 0; word < STIMULUS_W / 32; word++) begin
        stimulus[word*32+:32] = $urandom;
      end
      if (rst_n && $urandom_range(4095) == 0) begin
        rst_n = 1'b0;
        resets++;
      end else begin
        rst_n = 1'b1;
      end
    end
    $display("%0d resets under traffic", resets);
    $display("simulated %0d cycles", CYCLES);
    $display("TEST PASSED");
    $finish;
  end

endmodule
