`include "cm_assert.svh"

module cm_bank_migration_tx
  import cm_pkg::*;
  import cm_bank_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input cm_bankset_t bankset_i,
    input cm_bank_t    bank_i,

    input  logic                                        push_i,
    input  cm_mig_msg_t                                 msg_i,
    output logic        [$clog2(MIG_QUEUE_DEPTH+1)-1:0] count_o,

    // one message at a time into the response arbiter of the bank
    output logic     valid_o,
    output cm_flit_t flit_o,
    output logic     last_o,
    input  logic     take_i
);

  logic        head_valid;
  logic        pop;
  cm_mig_msg_t head;
  logic        space;
  logic        beat_q;

  cm_fifo #(
      .T    (cm_mig_msg_t),
      .DEPTH(MIG_QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_i),
      .in_ready_o (space),
      .in_data_i  (msg_i),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (count_o)
  );

  always_comb begin
    flit_o = '0;
    flit_o.hdr.cls = CLASS_RSP;
    flit_o.hdr.dst = ep_migration(bankset_i);
    flit_o.hdr.src = ep_bank(bank_i, bankset_i, NUM_CORES);
    flit_o.hdr.op = head.hdr.op;
    flit_o.hdr.addr = head.hdr.addr;
    flit_o.hdr.way = head.hdr.way;
    flit_o.hdr.mshr = head.hdr.mshr;
    flit_o.hdr.bank = head.hdr.bank;
    flit_o.hdr.valid_line = head.hdr.valid_line;
    flit_o.hdr.state = head.hdr.state;
    flit_o.hdr.sharers = head.hdr.sharers;
    flit_o.hdr.dirty = head.hdr.dirty;
    flit_o.hdr.last = 1'b1;
    if (head.hdr.op == OP_LOCK_DATA) begin
      flit_o.hdr.beat = beat_q;
      flit_o.hdr.last = beat_q;
      flit_o.hdr.poison = head.poison[beat_q];
      flit_o.data = head.data[beat_q];
    end
  end

  assign valid_o = head_valid;
  assign last_o = flit_o.hdr.last;
  assign pop = take_i && last_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 1'b0;
    end else if (take_i) begin
      beat_q <= !last_o;
    end
  end

  logic known_op;

  assign known_op = head.hdr.op inside {OP_LOCK_DATA, OP_NACK, OP_CANDIDATE};

  `CM_ASSERT_NEVER(migration_tx_overflow, push_i && !space)
  `CM_ASSERT_NEVER(migration_tx_take_idle, take_i && !head_valid)
  `CM_ASSERT(migration_tx_op, head_valid |-> known_op)

endmodule
