`timescale 1ns / 10ps

module tb_gates_reset_mesh_endpoint;

  localparam int NUM_CLASSES = 3;
  localparam int FLIT_W = 361;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 32;

  // maintenance endpoint and its center router
  localparam logic [5:0] ENDPOINT = 6'd54;
  localparam logic [3:0] CENTER = 4'd6;

  logic clk;
  logic rst_n;
  logic [NUM_CLASSES-1:0] tx_valid;
  logic [NUM_CLASSES*FLIT_W-1:0] tx_flit;
  wire [NUM_CLASSES-1:0] tx_ready;
  wire rx_valid;
  wire [FLIT_W-1:0] rx_flit;
  logic [NUM_CLASSES-1:0] rx_ready;
  wire router_valid;
  wire [FLIT_W-1:0] router_flit;
  logic [NUM_CLASSES-1:0] router_credit_in;
  logic router_valid_in;
  logic [FLIT_W-1:0] router_flit_in;
  wire [NUM_CLASSES-1:0] router_credit_out;

  wire [2*NUM_CLASSES+1:0] controls = {tx_ready, rx_valid, router_valid, router_credit_out};
  int errors;

  cm_mesh_endpoint u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .endpoint_i(ENDPOINT),
      .center_i(CENTER),
      .tx_valid_i(tx_valid),
      .tx_flit_i(tx_flit),
      .tx_ready_o(tx_ready),
      .rx_valid_o(rx_valid),
      .rx_flit_o(rx_flit),
      .rx_ready_i(rx_ready),
      .router_valid_o(router_valid),
      .router_flit_o(router_flit),
      .router_credit_i(router_credit_in),
      .router_valid_i(router_valid_in),
      .router_flit_i(router_flit_in),
      .router_credit_o(router_credit_out)
  );

  always #5 clk = ~clk;

  task automatic check_controls(input string phase, input int cycle);
    if ($isunknown(controls)) begin
      $display(
          "error: %s cycle %0d: tx_ready_o %b rx_valid_o %b router_valid_o %b router_credit_o %b",
          phase, cycle, tx_ready, rx_valid, router_valid, router_credit_out);
      errors++;
    end else if (rx_valid || router_valid) begin
      $display("error: %s cycle %0d: rx_valid_o %b router_valid_o %b with no flit sent", phase,
               cycle, rx_valid, router_valid);
      errors++;
    end
  endtask

  // Every register and the flit inputs start unknown. Only the valid, ready and credit inputs and
  // the identity inputs are driven, as the top level does while no traffic flows.
  initial begin
    errors = 0;
    clk = 1'b0;
    rst_n = 1'bx;
    tx_valid = '0;
    tx_flit = 'x;
    rx_ready = '1;
    router_credit_in = '0;
    router_valid_in = 1'b0;
    router_flit_in = 'x;

    #2 rst_n = 1'b0;
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls("reset", cycle);
    end

    rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls("after reset", cycle);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
