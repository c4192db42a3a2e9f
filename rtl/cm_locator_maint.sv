`include "cm_assert.svh"

module cm_locator_maint
  import cm_pkg::*;
  import cm_locator_pkg::*;
#(
    parameter  int unsigned NUM_CORES    = 8,
    parameter  int unsigned NUM_BANKSETS = 4,
    parameter  int unsigned BANK_KB      = 256,
    localparam int unsigned SET_W        = set_w(BANK_KB)
) (
    input logic        clk_i,
    input logic        rst_ni,
    input cm_bankset_t bankset_i,

    // requests from the maintenance unit
    input logic      request_i,
    input cm_laddr_t request_addr_i,
    input cm_bank_t  request_bank_i,
    input cm_way_t   request_way_i,
    input cm_maint_e request_maint_i,
    input logic      request_by_way_i,
    input logic      request_walk_i,

    // A full flush refuses migration starts and begins its walk once every migration has
    // committed or been cancelled, so that no line can move behind the walk.
    input  logic walk_hold_i,
    output logic walk_active_o,

    // operations into the lookup pipeline
    output logic       op_valid_o,
    output cm_loc_op_t op_o,
    input  logic       op_take_i,
    input  logic       none_i,

    // operation slots
    output logic                                 slot_free_o,
    output cm_loc_maint_slot_t                   slot_index_o,
    input  logic                                 start_i,
    input  cm_laddr_t                            start_line_i,
    input  cm_bank_t                             start_bank_i,
    input  cm_way_t                              start_way_i,
    input  cm_maint_e                            start_maint_i,
    output logic               [MAINT_SLOTS-1:0] slot_valid_o,
    output cm_laddr_t                            slot_line_o  [MAINT_SLOTS],

    // operation done at the bank
    input  logic                        done_i,
    input  cm_laddr_t                   done_addr_i,
    input  cm_way_t                     done_way_i,
    output logic                        done_match_o,
    output logic      [MAINT_SLOTS-1:0] end_event_o,
    output logic                        clear_o,
    output cm_bank_t                    clear_bank_o,
    output logic      [      SET_W-1:0] clear_set_o,
    output cm_way_t                     clear_way_o,

    // credit and completion to the maintenance unit
    output logic    msg_valid_o,
    output cm_hdr_t msg_hdr_o,
    input  logic    msg_ready_i
);

  localparam int unsigned BANKS = NUM_CORES + 1;
  localparam int unsigned COUNT_W = $clog2(CONFLICT_DEPTH + MAINT_SLOTS + 4);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [COUNT_W-1:0] count_t;

  // request register
  logic       active_q;
  logic       generating_q;
  logic       walk_q;
  cm_loc_op_t single_q;
  cm_maint_e  maint_q;
  cm_laddr_t  request_addr_q;
  logic       credit_owed_q;
  logic       done_owed_q;
  count_t     outstanding_q;
  count_t     outstanding_d;

  // walk position
  set_t       walk_set_q;
  cm_bank_t   walk_bank_q;
  cm_way_t    walk_way_q;
  logic       walk_last;
  cm_loc_op_t walk_op;

  logic       finished;

  // the operation a request names
  cm_loc_op_t request_op;

  always_comb begin
    request_op = '0;
    request_op.kind = LOC_OP_MAINT;
    request_op.addr = request_addr_i;
    request_op.bank = request_bank_i;
    request_op.way = request_way_i;
    request_op.maint = request_maint_i;
    request_op.by_way = request_by_way_i;
  end

  // every way of every bank of a set, then the next set
  assign walk_last = (walk_way_q == cm_way_t'(WAYS - 1)) &&
                     (walk_bank_q == cm_bank_t'(BANKS - 1)) && (walk_set_q == '1);

  always_comb begin
    walk_op = '0;
    walk_op.kind = LOC_OP_MAINT;
    walk_op.addr = addr_join('0, MAX_SET_W'(walk_set_q), bankset_i, NUM_BANKSETS, BANK_KB);
    walk_op.bank = walk_bank_q;
    walk_op.way = walk_way_q;
    walk_op.maint = maint_q;
    walk_op.by_way = 1'b1;
    walk_op.walk = 1'b1;
  end

  assign op_valid_o = generating_q && !(walk_q && walk_hold_i);
  assign walk_active_o = active_q && walk_q;
  assign op_o = walk_q ? walk_op : single_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      generating_q <= 1'b0;
      walk_q <= 1'b0;
      walk_set_q <= '0;
      walk_bank_q <= '0;
      walk_way_q <= '0;
      maint_q <= MAINT_CLEAN;
      single_q <= '0;
      request_addr_q <= '0;
    end else begin
      if (request_i) begin
        active_q <= 1'b1;
        generating_q <= 1'b1;
        walk_q <= request_walk_i;
        walk_set_q <= '0;
        walk_bank_q <= '0;
        walk_way_q <= '0;
        maint_q <= request_maint_i;
        single_q <= request_op;
        request_addr_q <= request_addr_i;
      end else if (op_take_i) begin
        if (!walk_q || walk_last) begin
          generating_q <= 1'b0;
        end
        if (walk_way_q != cm_way_t'(WAYS - 1)) begin
          walk_way_q <= walk_way_q + cm_way_t'(1);
        end else begin
          walk_way_q <= '0;
          if (walk_bank_q != cm_bank_t'(BANKS - 1)) begin
            walk_bank_q <= walk_bank_q + cm_bank_t'(1);
          end else begin
            walk_bank_q <= '0;
            walk_set_q  <= walk_set_q + set_t'(1);
          end
        end
      end else if (finished) begin
        active_q <= 1'b0;
      end
    end
  end

  // operations taken and not yet ended
  always_comb begin
    outstanding_d = outstanding_q + count_t'(op_take_i);
    outstanding_d = outstanding_d - count_t'(none_i) - count_t'(done_match_o);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
    end
  end

  assign finished = active_q && !generating_q && outstanding_q == '0;

  // lookups of a single-line operation
  logic single_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_taken_q <= 1'b0;
    end else if (request_i) begin
      single_taken_q <= 1'b0;
    end else if (op_take_i && !walk_q) begin
      single_taken_q <= 1'b1;
    end
  end

  // slots
  cm_locator_slots #(
      .SLOTS       (MAINT_SLOTS),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB)
  ) u_slots (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .free_o       (slot_free_o),
      .free_index_o (slot_index_o),
      .start_i      (start_i),
      .start_line_i (start_line_i),
      .start_bank_i (start_bank_i),
      .start_way_i  (start_way_i),
      .start_clear_i(start_maint_i != MAINT_CLEAN),
      .valid_o      (slot_valid_o),
      .line_o       (slot_line_o),
      .done_i       (done_i),
      .done_addr_i  (done_addr_i),
      .done_way_i   (done_way_i),
      .end_event_o  (end_event_o),
      .clear_o      (clear_o),
      .clear_bank_o (clear_bank_o),
      .clear_set_o  (clear_set_o),
      .clear_way_o  (clear_way_o)
  );

  assign done_match_o = |end_event_o;

  // The credit returns as soon as the request is held here, because the maintenance unit sends
  // the next request only after this one is done.
  cm_hdr_t credit_hdr;
  cm_hdr_t done_hdr;

  always_comb begin
    credit_hdr = '0;
    credit_hdr.cls = CLASS_RSP;
    credit_hdr.dst = EP_MAINT;
    credit_hdr.src = ep_locator(bankset_i);
    credit_hdr.op = OP_CREDIT;
    credit_hdr.credit = CREDIT_MAINT;
    credit_hdr.last = 1'b1;
    done_hdr = credit_hdr;
    done_hdr.op = OP_MAINT_DONE;
    done_hdr.credit = cm_credit_e'('0);
    done_hdr.addr = request_addr_q;
  end

  assign msg_valid_o = credit_owed_q || done_owed_q;
  assign msg_hdr_o   = credit_owed_q ? credit_hdr : done_hdr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_owed_q <= 1'b0;
      done_owed_q   <= 1'b0;
    end else begin
      if (request_i) begin
        credit_owed_q <= 1'b1;
      end else if (msg_ready_i && credit_owed_q) begin
        credit_owed_q <= 1'b0;
      end
      if (finished) begin
        done_owed_q <= 1'b1;
      end else if (msg_ready_i && !credit_owed_q) begin
        done_owed_q <= 1'b0;
      end
    end
  end

  `CM_ASSERT_KNOWN(maint_control_known, {request_i, op_take_i, none_i, start_i, done_i})
  `CM_ASSERT_NEVER(maint_request_while_active, request_i && active_q)
  `CM_ASSERT_NEVER(maint_message_overrun, request_i && (credit_owed_q || done_owed_q))
  `CM_ASSERT_NEVER(maint_take_idle, op_take_i && !generating_q)
  `CM_ASSERT_NEVER(maint_single_lookup_once, op_take_i && !walk_q && single_taken_q)
  `CM_ASSERT_NEVER(maint_walk_bank_outside,
                   generating_q && walk_q && walk_bank_q >= cm_bank_t'(BANKS))
  `CM_ASSERT_NEVER(maint_count_underflow,
                   outstanding_q == '0 && (none_i || done_match_o) && !op_take_i)
  `CM_ASSERT_HANDSHAKE(maint_message, msg_valid_o, msg_ready_i, msg_hdr_o)
  `CM_COVER(maint_all_slots_busy, slot_valid_o == '1)
  `CM_COVER(maint_walk_done, finished && walk_q)

endmodule
