module tb_infra;

  localparam int unsigned CYCLES = 6000;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned AGENTS = 15;

  typedef struct packed {
    logic [2:0]  tag;
    logic        last;
    logic [12:0] payload;
  } entry_t;

  logic                     clk;
  logic                     rst_n;
  logic                     raw_rst_n;
  logic                     rst_sync_n;
  logic        [AGENTS-1:0] done;
  int unsigned              seed;
  int unsigned              cycle;
  int unsigned              sync_edges;
  logic                     sync_checked;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // units under test
  tb_infra_fifo #(
      .T     (logic [15:0]),
      .DEPTH (4),
      .CYCLES(CYCLES)
  ) u_fifo_four (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[0])
  );

  tb_infra_fifo #(
      .T     (entry_t),
      .DEPTH (1),
      .CYCLES(CYCLES)
  ) u_fifo_one (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[1])
  );

  tb_infra_fifo #(
      .T     (logic [40:0]),
      .DEPTH (5),
      .CYCLES(CYCLES)
  ) u_fifo_five (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[2])
  );

  tb_infra_credit #(
      .CREDITS   (4),
      .MAX_RETURN(1),
      .CYCLES    (CYCLES)
  ) u_credit_four (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[3])
  );

  tb_infra_credit #(
      .CREDITS   (5),
      .MAX_RETURN(3),
      .CYCLES    (CYCLES)
  ) u_credit_five (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[4])
  );

  tb_infra_arbiter #(
      .N     (5),
      .CYCLES(CYCLES)
  ) u_arbiter_five (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[5])
  );

  tb_infra_arbiter #(
      .N     (2),
      .CYCLES(CYCLES)
  ) u_arbiter_two (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[6])
  );

  tb_infra_ram_1p #(
      .DEPTH (16),
      .WIDTH (24),
      .CYCLES(CYCLES)
  ) u_ram_1p_flop (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[7])
  );

  tb_infra_ram_1p #(
      .DEPTH (512),
      .WIDTH (72),
      .CYCLES(CYCLES)
  ) u_ram_1p_deep (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[8])
  );

  tb_infra_ram_1p #(
      .DEPTH (64),
      .WIDTH (300),
      .CYCLES(CYCLES)
  ) u_ram_1p_wide (
      .clk_i (clk),
      .rst_ni(rst_n),
      .done_o(done[9])
  );

  tb_infra_ram_1r1w #(
      .DEPTH (8),
      .WIDTH (16),
      .CYCLES(CYCLES)
  ) u_ram_1r1w_flop (
      .clk_i (clk),
      .done_o(done[10])
  );

  tb_infra_ram_1r1w #(
      .DEPTH (200),
      .WIDTH (50),
      .CYCLES(CYCLES)
  ) u_ram_1r1w_deep (
      .clk_i (clk),
      .done_o(done[11])
  );

  tb_infra_ram_1r1w #(
      .DEPTH (64),
      .WIDTH (100),
      .CYCLES(CYCLES)
  ) u_ram_1r1w_wide (
      .clk_i (clk),
      .done_o(done[12])
  );

  tb_infra_secded u_secded (.done_o(done[13]));

  cm_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(raw_rst_n),
      .rst_no(rst_sync_n)
  );

  // reset synchronizer: asserts at once, releases on the second rising edge
  always @(negedge raw_rst_n) begin
    #1;
    if (rst_sync_n !== 1'b0) $fatal(1, "reset sync did not assert with its input");
  end

  always @(posedge clk or negedge raw_rst_n) begin
    if (!raw_rst_n) begin
      sync_edges <= 0;
    end else begin
      sync_edges <= sync_edges + 1;
    end
  end

  always @(negedge clk) begin
    if (raw_rst_n && sync_edges < 2 && rst_sync_n !== 1'b0) begin
      $fatal(1, "reset sync released after %0d edges", sync_edges);
    end
    if (raw_rst_n && sync_edges >= 2 && rst_sync_n !== 1'b1) begin
      $fatal(1, "reset sync still asserted after %0d edges", sync_edges);
    end
    if (raw_rst_n && sync_edges == 2) sync_checked <= 1'b1;
  end

  assign done[14] = sync_checked;

  // resets fall and rise a quarter period after a rising edge
  task automatic pulse_reset(input int unsigned cycles);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    raw_rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #2;
    rst_n = 1'b1;
    raw_rst_n = 1'b1;
  endtask

  // the synchronizer alone sees a pulse between two rising edges, because the units under test
  // always run from a synchronized reset.
  task automatic short_reset();
    @(posedge clk);
    #2;
    raw_rst_n = 1'b0;
    #1;
    raw_rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_infra seed %0d", seed);
    rst_n = 1'b0;
    raw_rst_n = 1'b0;
    sync_checked = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    raw_rst_n = 1'b1;

    // resets in mid-traffic
    repeat (CYCLES / 3 + $urandom_range(100)) @(posedge clk);
    pulse_reset(1 + $urandom_range(4));
    repeat (CYCLES / 3 + $urandom_range(100)) @(posedge clk);
    short_reset();
    repeat (200) @(posedge clk);
    pulse_reset(1);

    wait (&done);
    $display("TEST PASSED");
    $finish;
  end

  // cycle watchdog
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: %0d cycles, done %b", cycle, done);
      end
    end
  end

endmodule
