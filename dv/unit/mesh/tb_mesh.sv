module tb_mesh;

  localparam longint unsigned CYCLE_LIMIT = 100000;

  logic clk;
  logic done;
  int unsigned seed;
  longint unsigned cycles;

  tb_mesh_harness #(
      .NUM_CORES(8),
      .NUM_BANKSETS(4),
      .BANK_KB(256),
      .LABEL("8 cores, 4 banksets")
  ) u_harness (
      .clk_i (clk),
      .done_o(done)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("seed %0d", seed);
    clk = 1'b0;
    forever begin
      #5 clk = ~clk;
    end
  end

  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (done) begin
        $display("TEST PASSED");
        $finish;
      end
      if (cycles > CYCLE_LIMIT) begin
        $fatal(1, "watchdog: test did not finish in %0d cycles", CYCLE_LIMIT);
      end
    end
  end

endmodule
