`include "cm_formal.svh"

// the bypass form is chosen by a define, because the simulation top sets no parameter
`ifdef CM_FORMAL_BYPASS
`define CM_FORMAL_VC_BYPASS 1'b1
`else
`define CM_FORMAL_VC_BYPASS 1'b0
`endif

module cm_mesh_vc_buffer_formal
  import cm_pkg::*;
#(
    parameter  bit          BYPASS     = `CM_FORMAL_VC_BYPASS,
    parameter  int unsigned PAYLOAD_W  = 1,
    localparam int unsigned CLASS_W    = $bits(cm_class_e),
    localparam int unsigned SEQUENCE_W = $clog2(VC_DEPTH) + 1,
    localparam int unsigned STIMULUS_W = 1 + 2 * CLASS_W + PAYLOAD_W + NUM_CLASSES + SEQUENCE_W
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [STIMULUS_W-1:0] stimulus_i
);

  localparam int unsigned CREDIT_W = $clog2(VC_DEPTH + 1);

  typedef logic [SEQUENCE_W-1:0] sequence_t;
  typedef logic [CREDIT_W-1:0] credit_t;

  logic                        send_wanted;
  logic      [    CLASS_W-1:0] send_class;
  logic      [  PAYLOAD_W-1:0] payload;
  logic      [NUM_CLASSES-1:0] pop_wanted;
  logic      [    CLASS_W-1:0] watch_class;
  sequence_t                   watch_number;

  assign {send_wanted, send_class, payload, pop_wanted, watch_class, watch_number} = stimulus_i;

  logic                       link_valid;
  cm_flit_t                   link_flit;
  logic     [NUM_CLASSES-1:0] link_credit;
  logic     [NUM_CLASSES-1:0] head_valid;
  cm_flit_t                   head_flit   [NUM_CLASSES];
  logic     [NUM_CLASSES-1:0] head_pop;

  cm_mesh_vc_buffer #(
      .BYPASS(BYPASS)
  ) u_buffer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_valid_i (link_valid),
      .link_flit_i  (link_flit),
      .link_credit_o(link_credit),
      .head_valid_o (head_valid),
      .head_flit_o  (head_flit),
      .head_pop_i   (head_pop)
  );

  // sender with one credit counter per channel, receiver popping any valid head
  credit_t   credits_q   [NUM_CLASSES];
  sequence_t in_count_q  [NUM_CLASSES];
  sequence_t out_count_q [NUM_CLASSES];
  sequence_t send_number;
  logic      class_valid;

  assign class_valid = 32'(send_class) < NUM_CLASSES;
  assign send_number = class_valid ? in_count_q[send_class] : '0;
  assign link_valid  = send_wanted && class_valid && (credits_q[send_class] != '0);
  assign head_pop    = pop_wanted & head_valid;

  // every flit carries its number in its channel, and a payload in fields that a snoop keeps
  always_comb begin
    link_flit = '0;
    link_flit.hdr.cls = cm_class_e'(send_class);
    link_flit.hdr.addr = cm_laddr_t'(send_number);
    link_flit.hdr.core = cm_core_t'(payload);
    if (cm_class_e'(send_class) != CLASS_SNP) begin
      link_flit.data = cm_data_t'(payload);
      link_flit.hdr.poison = payload[0];
    end
  end

  // the fields that the sender sets
  function automatic logic [CLASS_W+SEQUENCE_W+2*PAYLOAD_W:0] carried(input cm_flit_t flit);
    return {
      flit.hdr.cls,
      sequence_t'(flit.hdr.addr),
      PAYLOAD_W'(flit.hdr.core),
      PAYLOAD_W'(flit.data),
      flit.hdr.poison
    };
  endfunction

  // one watched flit, chosen in reset by channel and number
  logic      [    CLASS_W-1:0] watch_class_q;
  sequence_t                   watch_number_q;
  logic                        armed_q;
  cm_flit_t                    watched_q;
  logic                        watched_arrival;
  cm_flit_t                    watched;
  logic      [NUM_CLASSES-1:0] watched_pop;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_class_q  <= watch_class;
      watch_number_q <= watch_number;
    end
  end

  assign watched_arrival = link_valid && (send_class == watch_class_q) &&
                           (send_number == watch_number_q);

  // a bypassing flit leaves in the cycle in which it arrives
  assign watched = armed_q ? watched_q : link_flit;

  for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_vc
    logic      send;
    sequence_t held;
    logic      payload_kept;

    assign send = link_valid && (send_class == CLASS_W'(vc));
    assign held = in_count_q[vc] - out_count_q[vc];
    assign watched_pop[vc] = head_pop[vc] && (armed_q || watched_arrival) &&
                             (watch_class_q == CLASS_W'(vc)) && (out_count_q[vc] == watch_number_q);
    assign payload_kept = carried(head_flit[vc]) == carried(watched);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credits_q[vc]   <= credit_t'(VC_DEPTH);
        in_count_q[vc]  <= '0;
        out_count_q[vc] <= '0;
      end else begin
        credits_q[vc]   <= credits_q[vc] + credit_t'(link_credit[vc]) - credit_t'(send);
        in_count_q[vc]  <= in_count_q[vc] + sequence_t'(send);
        out_count_q[vc] <= out_count_q[vc] + sequence_t'(head_pop[vc]);
      end
    end

    vc_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !head_pop[vc] || (head_flit[vc].hdr.cls == cm_class_e'(vc) &&
        sequence_t'(head_flit[vc].hdr.addr) == out_count_q[vc]));
    vc_payload :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !watched_pop[vc] || payload_kept);
    vc_credits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(credits_q[vc]) + 32'(held) + 32'(link_credit[vc]) == VC_DEPTH);

    if (BYPASS) begin : g_bypass
      vc_valid :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          head_valid[vc] == (held != '0 || send));
    end else begin : g_registered
      vc_valid :
      assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid[vc] == (held != '0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q   <= 1'b0;
      watched_q <= '0;
    end else if (watched_pop != '0) begin
      armed_q <= 1'b0;
    end else if (watched_arrival) begin
      armed_q   <= 1'b1;
      watched_q <= link_flit;
    end
  end

  `CM_FORMAL_START_IN_RESET

endmodule
