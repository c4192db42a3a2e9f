`include "cm_assert.svh"

module cm_bank_forward
  import cm_pkg::*;
  import cm_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // requester of a fill id, known once its Allocate is accepted
    input logic         register_i,
    input cm_bank_req_t register_req_i,
    input logic         release_i,
    input cm_fill_t     release_fill_i,

    // fill buffer beats and its read port, which the install has first
    input  cm_beats_t present_i    [FILL_BUFFERS],
    input  logic      read_busy_i,
    output logic      read_o,
    output cm_fill_t  read_fill_o,
    input  cm_line_t  read_data_i,
    input  cm_beats_t read_poison_i,

    output logic [FILL_BUFFERS-1:0] forwarded_o,

    output logic             valid_o,
    output cm_forward_beat_t beat_o,
    input  logic             take_i
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    cm_laddr_t addr;
    cm_req_e   req;
    cm_core_t  core;
    cm_txn_t   txn;
    cm_mesi_e  grant;
  } owner_t;

  // requester and forwarded beats by fill id
  logic      [FILL_BUFFERS-1:0] owner_valid_q;
  owner_t                       owner_q       [FILL_BUFFERS];
  cm_beats_t                    sent_q        [FILL_BUFFERS];

  // beats in order, from any fill id whose requester is known
  logic      [FILL_BUFFERS-1:0] want;
  logic      [FILL_BUFFERS-1:0] grant;
  logic      [FILL_BUFFERS-1:0] next_beat;
  cm_fill_t                     pick;
  logic                         pick_beat;
  logic      [     COUNT_W-1:0] count;
  logic                         room;
  logic                         read;
  logic                         read_q;
  cm_fill_t                     read_fill_q;
  logic                         read_beat_q;

  always_comb begin
    for (int unsigned fill = 0; fill < FILL_BUFFERS; fill++) begin
      next_beat[fill] = sent_q[fill][0];
      want[fill] = owner_valid_q[fill] && !sent_q[fill][next_beat[fill]] &&
          present_i[fill][next_beat[fill]];
      forwarded_o[fill] = (sent_q[fill] == '1);
    end
  end

  cm_rr_arbiter #(
      .N(FILL_BUFFERS)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(want),
      .grant_o  (grant),
      .advance_i(read)
  );

  always_comb begin
    pick = '0;
    for (int unsigned fill = 0; fill < FILL_BUFFERS; fill++) begin
      if (grant[fill]) begin
        pick = cm_fill_t'(fill);
      end
    end
  end

  assign pick_beat = next_beat[pick];

  // a read in flight has its place in the queue
  assign room = (32'(count) + 32'(read_q)) < QUEUE_DEPTH;
  assign read = (want != '0) && room && !read_busy_i;
  assign read_o = read;
  assign read_fill_o = pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= '0;
      read_q <= 1'b0;
      for (int unsigned fill = 0; fill < FILL_BUFFERS; fill++) begin
        sent_q[fill] <= '0;
      end
    end else begin
      read_q <= read;
      if (release_i) begin
        owner_valid_q[release_fill_i] <= 1'b0;
        sent_q[release_fill_i] <= '0;
      end
      if (register_i) begin
        owner_valid_q[register_req_i.fill] <= 1'b1;
      end
      if (read) begin
        sent_q[pick][pick_beat] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (register_i) begin
      owner_q[register_req_i.fill].addr  <= register_req_i.addr;
      owner_q[register_req_i.fill].req   <= register_req_i.req;
      owner_q[register_req_i.fill].core  <= register_req_i.core;
      owner_q[register_req_i.fill].txn   <= register_req_i.txn;
      owner_q[register_req_i.fill].grant <= register_req_i.grant;
    end
    if (read) begin
      read_fill_q <= pick;
      read_beat_q <= pick_beat;
    end
  end

  // outgoing beats
  cm_forward_beat_t push_beat;
  logic             push_ready;

  always_comb begin
    push_beat.addr = owner_q[read_fill_q].addr;
    push_beat.req = owner_q[read_fill_q].req;
    push_beat.core = owner_q[read_fill_q].core;
    push_beat.txn = owner_q[read_fill_q].txn;
    push_beat.grant = owner_q[read_fill_q].grant;
    push_beat.beat = read_beat_q;
    push_beat.data = read_data_i[read_beat_q];
    push_beat.poison = read_poison_i[read_beat_q];
  end

  cm_fifo #(
      .T    (cm_forward_beat_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_q),
      .in_ready_o (push_ready),
      .in_data_i  (push_beat),
      .out_valid_o(valid_o),
      .out_ready_i(take_i),
      .out_data_o (beat_o),
      .count_o    (count)
  );

  // the rest of the Allocate stays with its transaction
  logic unused_register;
  assign unused_register = ^{register_req_i.op, register_req_i.way, register_req_i.mshr,
                             register_req_i.maint, register_req_i.valid_line};

  `CM_ASSERT_KNOWN(forward_control_known, {register_i, release_i, read_busy_i, take_i})
  `CM_ASSERT_NEVER(forward_register_twice, register_i && owner_valid_q[register_req_i.fill])
  `CM_ASSERT_NEVER(forward_register_released,
                   register_i && release_i && release_fill_i == register_req_i.fill)
  `CM_ASSERT_NEVER(forward_release_early, release_i && !forwarded_o[release_fill_i])
  `CM_ASSERT_NEVER(forward_queue_overflow, read_q && !push_ready)
  `CM_ASSERT_NEVER(forward_read_unowned, read && !owner_valid_q[pick])
  `CM_ASSERT_NEVER(forward_take_empty, take_i && !valid_o)
  `CM_COVER(forward_before_register, register_i && present_i[register_req_i.fill] != '0)
  `CM_COVER(forward_waits_for_install_read, (want != '0) && room && read_busy_i)

endmodule
