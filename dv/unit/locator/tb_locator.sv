module tb_locator;

  logic              clk;
  logic        [2:0] done;
  int unsigned       seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // the small build, the default build and a three-bankset build run side by side
  tb_locator_env #(
      .NUM_CORES      (4),
      .NUM_BANKSETS   (2),
      .BANK_KB        (32),
      .NUM_MSHRS      (4),
      .BANKSET        (1),
      .NAME           ("small"),
      .RANDOM_CYCLES  (20000),
      .WATCHDOG_CYCLES(400000)
  ) u_small (
      .clk_i (clk),
      .done_o(done[0])
  );

  tb_locator_env #(
      .NUM_CORES      (8),
      .NUM_BANKSETS   (4),
      .BANK_KB        (256),
      .NUM_MSHRS      (16),
      .BANKSET        (2),
      .NAME           ("default"),
      .RANDOM_CYCLES  (20000),
      .WATCHDOG_CYCLES(400000)
  ) u_default (
      .clk_i (clk),
      .done_o(done[1])
  );

  tb_locator_env #(
      .NUM_CORES      (4),
      .NUM_BANKSETS   (3),
      .BANK_KB        (64),
      .NUM_MSHRS      (8),
      .BANKSET        (2),
      .NAME           ("three"),
      .RANDOM_CYCLES  (10000),
      .WATCHDOG_CYCLES(400000)
  ) u_three (
      .clk_i (clk),
      .done_o(done[2])
  );

  always @(posedge clk) begin
    if (&done) begin
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
