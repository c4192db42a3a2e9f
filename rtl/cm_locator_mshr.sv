`include "cm_assert.svh"

module cm_locator_mshr
  import cm_pkg::*;
  import cm_locator_pkg::*;
#(
    parameter  int unsigned NUM_CORES    = 8,
    parameter  int unsigned NUM_BANKSETS = 4,
    parameter  int unsigned BANK_KB      = 256,
    parameter  int unsigned NUM_MSHRS    = 16,
    localparam int unsigned TARGETS      = loc_targets(NUM_CORES),
    localparam int unsigned COUNT_W      = $clog2(NUM_MSHRS + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic placement_static_i,

    // allocation from the lookup pipeline
    output logic                     free_any_o,
    output cm_mshr_t                 free_index_o,
    output logic       [COUNT_W-1:0] free_count_o,
    input  logic                     alloc_i,
    input  cm_loc_op_t               alloc_op_i,

    // state seen by the lookup compare and the conflict queue
    output logic      [NUM_MSHRS-1:0] valid_o,
    output cm_laddr_t                 line_o          [NUM_MSHRS],
    output logic      [NUM_MSHRS-1:0] victim_active_o,
    output cm_laddr_t                 victim_o        [NUM_MSHRS],
    output cm_bank_t                  bank_o          [NUM_MSHRS],
    output logic      [NUM_MSHRS-1:0] choice_pending_o,
    input  logic      [NUM_MSHRS-1:0] blocked_i,

    // memory read with its fill buffer credit
    input  logic           [TARGETS-1:0] fill_available_i,
    input  cm_fill_t                     fill_take_id_i,
    input  logic                         read_open_i,
    output logic                         read_valid_o,
    output cm_mshr_t                     read_index_o,
    output cm_laddr_t                    read_addr_o,
    output cm_bank_t                     read_bank_o,
    output cm_loc_target_t               read_target_o,

    // Allocate issue
    input  logic           [TARGETS-1:0] cmd_available_i,
    input  logic                         wb_available_i,
    output logic                         issue_valid_o,
    output cm_mshr_t                     issue_index_o,
    output cm_laddr_t                    issue_addr_o,
    output cm_req_e                      issue_req_o,
    output cm_core_t                     issue_core_o,
    output cm_txn_t                      issue_txn_o,
    output cm_bank_t                     issue_bank_o,
    output cm_loc_target_t               issue_target_o,
    output cm_fill_t                     issue_fill_o,
    input  logic                         issue_ready_i,

    // events from banks and the memory interface
    input  logic      victim_i,
    input  cm_mshr_t  victim_mshr_i,
    input  logic      victim_valid_line_i,
    input  logic      victim_clean_i,
    input  cm_laddr_t victim_addr_i,
    input  cm_bank_t  victim_bank_i,
    input  logic      victim_done_i,
    input  cm_mshr_t  victim_done_mshr_i,
    input  logic      victim_done_dirty_i,
    output logic      victim_done_clean_o,
    input  logic      fill_sent_i,
    input  cm_mshr_t  fill_sent_mshr_i,

    // transient ends
    output logic [NUM_MSHRS-1:0] free_event_o,
    output logic [NUM_MSHRS-1:0] victim_end_event_o
);

  localparam int unsigned INDEX_W = $clog2(NUM_MSHRS);
  localparam int unsigned TARGET_INDEX_W = $clog2(TARGETS);

  typedef logic [NUM_MSHRS-1:0] mask_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [TARGET_INDEX_W-1:0] target_index_t;

  // entry state
  mask_t          valid_q;
  mask_t          valid_d;
  mask_t          read_q;
  mask_t          read_d;
  mask_t          issued_q;
  mask_t          issued_d;
  mask_t          reported_q;
  mask_t          reported_d;
  mask_t          victim_active_q;
  mask_t          victim_active_d;
  mask_t          victim_done_q;
  mask_t          victim_done_d;
  mask_t          victim_clean_q;
  mask_t          victim_clean_d;
  mask_t          fill_sent_q;
  mask_t          fill_sent_d;
  cm_loc_op_t     op_q             [NUM_MSHRS];
  cm_laddr_t      victim_q         [NUM_MSHRS];
  cm_bank_t       bank_q           [NUM_MSHRS];
  cm_loc_target_t target_q         [NUM_MSHRS];
  cm_fill_t       fill_q           [NUM_MSHRS];

  index_t         issue_slot;
  index_t         victim_slot;
  index_t         victim_done_slot;
  index_t         fill_sent_slot;
  mask_t          set_pending;
  mask_t          read_ready;
  mask_t          read_grant;
  index_t         read_slot;
  logic           read_queued;
  logic           read_direct;
  mask_t          read_onehot;
  mask_t          ready;
  mask_t          grant;
  mask_t          alloc_onehot;
  mask_t          free_event;
  cm_bank_t       alloc_bank;
  cm_loc_target_t alloc_target;

  // free entry, lowest first
  always_comb begin
    free_any_o   = 1'b0;
    free_index_o = '0;
    for (int unsigned index = NUM_MSHRS; index > 0; index--) begin
      if (!valid_q[index-1]) begin
        free_any_o   = 1'b1;
        free_index_o = cm_mshr_t'(index - 1);
      end
    end
  end

  assign free_count_o = COUNT_W'($countones(~valid_q));

  // fill bank, the requester's own yard bank unless the static policy is selected
  assign alloc_onehot = alloc_i ? (mask_t'(1) << free_index_o) : '0;
  assign alloc_bank = placement_static_i ? static_bank(
      alloc_op_i.addr, NUM_CORES, NUM_BANKSETS, BANK_KB
  ) : cm_bank_t'(alloc_op_i.core);
  assign alloc_target = loc_target(alloc_bank, alloc_op_i.addr, NUM_CORES, NUM_BANKSETS, BANK_KB);

  // The read of a new miss goes in its cycle of allocation when its fill bank has a free buffer
  // and no earlier read waits. Fill data may then reach the bank before the Allocate, which the
  // bank's fill buffers take. Reads leave at most every other cycle, the rate that the memory
  // interface takes from each locator.
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      read_ready[entry] = valid_q[entry] && !read_q[entry] &&
                          fill_available_i[target_index_t'(target_q[entry])];
    end
  end

  cm_rr_arbiter #(
      .N(NUM_MSHRS)
  ) u_read_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(read_ready),
      .grant_o  (read_grant),
      .advance_i(read_queued)
  );

  always_comb begin
    read_slot = '0;
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      if (read_grant[entry]) begin
        read_slot = index_t'(entry);
      end
    end
  end

  assign read_queued = read_open_i && (read_ready != '0);
  assign read_direct = read_open_i && (read_ready == '0) && alloc_i &&
      fill_available_i[target_index_t'(alloc_target)];
  assign read_valid_o = read_queued || read_direct;
  assign read_onehot = read_queued ? read_grant : (read_direct ? alloc_onehot : '0);

  always_comb begin
    read_index_o  = cm_mshr_t'(read_slot);
    read_addr_o   = op_q[read_slot].addr;
    read_bank_o   = bank_q[read_slot];
    read_target_o = target_q[read_slot];
    if (!read_queued) begin
      read_index_o  = free_index_o;
      read_addr_o   = alloc_op_i.addr;
      read_bank_o   = alloc_bank;
      read_target_o = alloc_target;
    end
  end

  // one victim choice pending per bank and set
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      set_pending[entry] = 1'b0;
      for (int unsigned other = 0; other < NUM_MSHRS; other++) begin
        if (valid_q[other] && issued_q[other] && !reported_q[other] &&
            bank_q[other] == bank_q[entry] &&
            addr_set(
                op_q[other].addr, NUM_BANKSETS, BANK_KB
            ) == addr_set(
                op_q[entry].addr, NUM_BANKSETS, BANK_KB
            )) begin
          set_pending[entry] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      ready[entry] = valid_q[entry] && read_q[entry] && !issued_q[entry] && !set_pending[entry] &&
                     !blocked_i[entry] && cmd_available_i[target_index_t'(target_q[entry])] &&
                     wb_available_i;
    end
  end

  // Allocates sent and not yet answered with a victim
  assign choice_pending_o = valid_q & issued_q & ~reported_q;

  cm_rr_arbiter #(
      .N(NUM_MSHRS)
  ) u_issue_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(ready),
      .grant_o  (grant),
      .advance_i(issue_ready_i)
  );

  always_comb begin
    issue_slot = '0;
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      if (grant[entry]) begin
        issue_slot = index_t'(entry);
      end
    end
  end

  assign issue_index_o = cm_mshr_t'(issue_slot);
  assign victim_slot = index_t'(victim_mshr_i);
  assign victim_done_slot = index_t'(victim_done_mshr_i);
  assign fill_sent_slot = index_t'(fill_sent_mshr_i);

  assign issue_valid_o = |ready;
  assign issue_addr_o = op_q[issue_slot].addr;
  assign issue_req_o = op_q[issue_slot].req;
  assign issue_core_o = op_q[issue_slot].core;
  assign issue_txn_o = op_q[issue_slot].txn;
  assign issue_bank_o = bank_q[issue_slot];
  assign issue_target_o = target_q[issue_slot];
  assign issue_fill_o = fill_q[issue_slot];

  // events and release
  always_comb begin
    valid_d = valid_q | alloc_onehot;
    read_d = read_q | read_onehot;
    issued_d = issued_q;
    reported_d = reported_q;
    victim_active_d = victim_active_q;
    victim_done_d = victim_done_q;
    victim_clean_d = victim_clean_q;
    fill_sent_d = fill_sent_q;
    victim_end_event_o = '0;

    if (issue_ready_i) begin
      issued_d[issue_slot] = 1'b1;
    end

    if (victim_i) begin
      reported_d[victim_slot] = 1'b1;
      if (victim_valid_line_i) begin
        victim_active_d[victim_slot] = 1'b1;
        victim_clean_d[victim_slot]  = victim_clean_i;
      end else begin
        victim_done_d[victim_slot] = 1'b1;
      end
    end

    if (victim_done_i) begin
      victim_active_d[victim_done_slot] = 1'b0;
      victim_done_d[victim_done_slot] = 1'b1;
      victim_end_event_o[victim_done_slot] = 1'b1;
    end

    if (fill_sent_i) begin
      fill_sent_d[fill_sent_slot] = 1'b1;
    end

    free_event = valid_q & victim_done_d & fill_sent_d;
    valid_d = valid_d & ~free_event;
    read_d = read_d & ~free_event;
    issued_d = issued_d & ~free_event;
    reported_d = reported_d & ~free_event;
    victim_active_d = victim_active_d & ~free_event;
    victim_done_d = victim_done_d & ~free_event;
    victim_clean_d = victim_clean_d & ~free_event;
    fill_sent_d = fill_sent_d & ~free_event;
  end

  assign free_event_o = free_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      read_q <= '0;
      issued_q <= '0;
      reported_q <= '0;
      victim_active_q <= '0;
      victim_done_q <= '0;
      victim_clean_q <= '0;
      fill_sent_q <= '0;
    end else begin
      valid_q <= valid_d;
      read_q <= read_d;
      issued_q <= issued_d;
      reported_q <= reported_d;
      victim_active_q <= victim_active_d;
      victim_done_q <= victim_done_d;
      victim_clean_q <= victim_clean_d;
      fill_sent_q <= fill_sent_d;
    end
  end

  // payload
  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      if (alloc_onehot[entry]) begin
        op_q[entry] <= alloc_op_i;
        bank_q[entry] <= alloc_bank;
        target_q[entry] <= alloc_target;
      end
      if (read_onehot[entry]) begin
        fill_q[entry] <= fill_take_id_i;
      end
      if (victim_i && victim_valid_line_i && victim_slot == index_t'(entry)) begin
        victim_q[entry] <= victim_addr_i;
      end
    end
  end

  // the write-back credit of a clean victim went back with its report
  assign victim_done_clean_o = victim_clean_q[victim_done_slot];

  assign valid_o = valid_q;
  assign victim_active_o = victim_active_q;
  assign victim_o = victim_q;
  assign bank_o = bank_q;

  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_line
    assign line_o[entry] = op_q[entry].addr;
  end

  `CM_ASSERT_INIT(mshr_count_valid, NUM_MSHRS >= 4 && NUM_MSHRS <= MAX_MSHRS)
  `CM_ASSERT_KNOWN(mshr_control_known, {alloc_i, read_open_i, issue_ready_i, victim_i,
                                        victim_done_i, fill_sent_i, placement_static_i})
  `CM_ASSERT_NEVER(mshr_alloc_without_free, alloc_i && !free_any_o)
  `CM_ASSERT(mshr_victim_index_range, victim_i |-> (32'(victim_mshr_i) < NUM_MSHRS))
  `CM_ASSERT(mshr_victim_done_index_range, victim_done_i |-> (32'(victim_done_mshr_i) < NUM_MSHRS))
  `CM_ASSERT(mshr_fill_sent_index_range, fill_sent_i |-> (32'(fill_sent_mshr_i) < NUM_MSHRS))
  `CM_ASSERT_NEVER(mshr_issue_without_grant, issue_ready_i && !issue_valid_o)
  `CM_ASSERT(mshr_alloc_bank_range, alloc_i |-> (32'(alloc_bank) <= NUM_CORES))
  `CM_ASSERT(mshr_alloc_local_yard,
             (alloc_i && !placement_static_i) |-> (alloc_bank == cm_bank_t'(alloc_op_i.core)))
  `CM_ASSERT(mshr_read_has_fill_buffer,
             read_valid_o |-> (read_open_i && fill_available_i[target_index_t'(read_target_o)]))
  `CM_ASSERT_ONEHOT0(mshr_read_one_entry, read_onehot)
  `CM_ASSERT_NEVER(mshr_read_twice, (read_onehot & read_q) != '0)
  `CM_ASSERT_NEVER(mshr_issue_before_read, issue_ready_i && !read_q[issue_slot])
  `CM_COVER(mshr_read_at_allocation, read_direct)
  `CM_COVER(mshr_read_after_allocation, read_queued)
  `CM_COVER(mshr_read_behind_read, alloc_i && !read_open_i)
  `CM_COVER(mshr_read_without_fill_buffer,
            alloc_i && !fill_available_i[target_index_t'(alloc_target)])

  // event checks
  `CM_ASSERT(
      mshr_victim_matches,
      victim_i |-> (valid_q[victim_slot] && issued_q[victim_slot] && !reported_q[victim_slot] && bank_q[victim_slot] == victim_bank_i))
  `CM_ASSERT(mshr_victim_same_set, (victim_i && victim_valid_line_i) |-> (addr_set(
                                   victim_addr_i, NUM_BANKSETS, BANK_KB) == addr_set(
                                   op_q[victim_slot].addr, NUM_BANKSETS, BANK_KB)))
  `CM_ASSERT(mshr_victim_done_matches,
             victim_done_i |-> (valid_q[victim_done_slot] && victim_active_q[victim_done_slot]))
  `CM_ASSERT_NEVER(mshr_clean_victim_written_back,
                   victim_done_i && victim_done_dirty_i && victim_clean_q[victim_done_slot])
  `CM_COVER(mshr_clean_victim_done, victim_done_i && victim_clean_q[victim_done_slot])
  `CM_ASSERT(
      mshr_fill_sent_matches,
      fill_sent_i |-> (valid_q[fill_sent_slot] && read_q[fill_sent_slot] && !fill_sent_q[fill_sent_slot]))

  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_entry_checks
    `CM_ASSERT(mshr_free_after_both_events,
               (valid_q[entry] && !valid_d[entry]) |->
               ((victim_done_q[entry] || (victim_done_i && victim_done_slot == index_t'(entry)) ||
                 (victim_i && !victim_valid_line_i && victim_slot == index_t'(entry))) &&
                (fill_sent_q[entry] || (fill_sent_i && fill_sent_slot == index_t'(entry)))))
    `CM_ASSERT(mshr_flags_only_when_valid,
               !valid_q[entry] |-> !(read_q[entry] || issued_q[entry] || reported_q[entry] ||
                                     victim_active_q[entry] || victim_done_q[entry] ||
                                     victim_clean_q[entry] || fill_sent_q[entry]))
    `CM_ASSERT_NEVER(mshr_victim_is_live_line,
                     victim_i && victim_valid_line_i && valid_q[entry] &&
                     (op_q[entry].addr == victim_addr_i ||
                      (victim_active_q[entry] && victim_q[entry] == victim_addr_i)))
  end

  // pairs of entries
  function automatic logic line_shared();
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      for (int unsigned other = entry + 1; other < NUM_MSHRS; other++) begin
        if (valid_q[entry] && valid_q[other] && op_q[entry].addr == op_q[other].addr) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic logic two_choices_in_set();
    for (int unsigned entry = 0; entry < NUM_MSHRS; entry++) begin
      for (int unsigned other = entry + 1; other < NUM_MSHRS; other++) begin
        if (valid_q[entry] && valid_q[other] && issued_q[entry] && issued_q[other] &&
            !reported_q[entry] && !reported_q[other] && bank_q[entry] == bank_q[other] &&
            addr_set(
                op_q[entry].addr, NUM_BANKSETS, BANK_KB
            ) == addr_set(
                op_q[other].addr, NUM_BANKSETS, BANK_KB
            )) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  `CM_ASSERT_NEVER(mshr_line_unique, line_shared())
  `CM_ASSERT_NEVER(mshr_one_victim_choice_per_set, two_choices_in_set())

endmodule
