`include "cm_formal.svh"

module cm_fifo_formal #(
    parameter  int unsigned DEPTH      = 4,
    parameter  int unsigned PAYLOAD_W  = 2,
    localparam int unsigned SEQUENCE_W = $clog2(DEPTH) + 1,
    localparam int unsigned STIMULUS_W = 2 + PAYLOAD_W + SEQUENCE_W
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [STIMULUS_W-1:0] stimulus_i
);

  typedef logic [SEQUENCE_W-1:0] sequence_t;
  typedef logic [PAYLOAD_W-1:0] payload_t;

  typedef struct packed {
    sequence_t number;
    payload_t  payload;
  } item_t;

  logic                            in_valid;
  logic                            in_ready;
  item_t                           in_item;
  logic                            out_valid;
  logic                            out_ready;
  item_t                           out_item;
  logic      [$clog2(DEPTH+1)-1:0] count;
  payload_t                        in_payload;
  sequence_t                       watch;

  assign {in_valid, out_ready, in_payload, watch} = stimulus_i;

  cm_fifo #(
      .T    (item_t),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_item),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_item),
      .count_o    (count)
  );

  // scoreboard: every item carries its push number, one watched item carries its payload
  sequence_t in_count_q;
  sequence_t out_count_q;
  sequence_t watch_q;
  logic      armed_q;
  payload_t  watched_q;
  logic      push;
  logic      pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign in_item.number = in_count_q;
  assign in_item.payload = in_payload;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q  <= '0;
      out_count_q <= '0;
      armed_q     <= 1'b0;
      watched_q   <= '0;
    end else begin
      if (push) begin
        in_count_q <= in_count_q + sequence_t'(1);
      end
      if (pop) begin
        out_count_q <= out_count_q + sequence_t'(1);
      end
      if (push && !armed_q && in_count_q == watch_q) begin
        armed_q   <= 1'b1;
        watched_q <= in_payload;
      end else if (pop && armed_q && out_count_q == watch_q) begin
        armed_q <= 1'b0;
      end
    end
  end

  // pushed minus popped, in the modulus of the push numbers
  sequence_t held;

  assign held = in_count_q - out_count_q;

  // the watched push number is drawn in reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_q <= watch;
    end
  end

  fifo_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pop || out_item.number == out_count_q);
  fifo_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pop && armed_q && out_count_q == watch_q) || out_item.payload == watched_q);
  fifo_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(held) == 32'(count) && 32'(count) <= DEPTH);
  fifo_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid == (held != '0));
  fifo_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready == (32'(held) < DEPTH));

  `CM_FORMAL_START_IN_RESET

endmodule
