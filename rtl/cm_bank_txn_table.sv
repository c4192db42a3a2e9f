`include "cm_assert.svh"

module cm_bank_txn_table
  import cm_pkg::*;
  import cm_bank_pkg::*;
#(
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned BANK_KB = 256,
    parameter int unsigned SUBBANKS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // lookup for the pass in the decision stage
    input  cm_laddr_t                              query_addr_i,
    input  logic                                   query_self_valid_i,
    input  cm_entry_t                              query_self_i,
    output logic                                   line_match_o,
    output cm_entry_t                              line_tail_o,
    output logic                                   line_departs_o,
    output cm_ways_t                               locked_o,
    output cm_ways_t                               busy_o,
    output logic           [$clog2(ENTRIES+1)-1:0] free_count_o,
    output cm_entry_t                              free_index_o,
    output cm_bank_entry_t                         self_o,

    // update from the decision stage
    input logic           write_i,
    input cm_entry_t      write_index_i,
    input cm_bank_entry_t write_entry_i,
    input logic           release_i,
    input cm_entry_t      release_index_i,
    input logic           attach_i,
    input cm_entry_t      attach_index_i,

    // passes asked for by ready entries
    output logic          ready_valid_o,
    output cm_entry_t     ready_index_o,
    output cm_bank_step_e ready_step_o,
    output cm_bank_req_t  ready_req_o,
    input  logic          issue_i,
    input  cm_entry_t     issue_index_i,

    // events from response intake
    input  logic                           done_i,
    input  cm_entry_t                      done_index_i,
    input  cm_sharers_t                    done_keep_i,
    input  logic                           done_data_i,
    input  cm_laddr_t                      pull_addr_i,
    output logic                           pull_match_o,
    output cm_entry_t                      pull_index_o,
    input  logic                           pull_last_i,
    input  logic                           ack_i,
    input  cm_laddr_t                      ack_addr_i,
    input  logic        [FILL_BUFFERS-1:0] fill_ready_i,
    input  logic                           wake_i
);

  localparam int unsigned SET_SHIFT = (SUBBANKS > 1) ? SUBBANK_W : 0;
  localparam int unsigned FREE_W = $clog2(ENTRIES + 1);

  cm_bank_entry_t entry_q[ENTRIES];

  function automatic cm_set_t line_set(input cm_laddr_t addr);
    return addr_set(addr, NUM_BANKSETS, BANK_KB) >> SET_SHIFT;
  endfunction

  // lookups
  logic    [ENTRIES-1:0] line_hit;
  logic    [ENTRIES-1:0] set_hit;
  logic    [ENTRIES-1:0] free;
  logic    [ENTRIES-1:0] ack_hit;
  logic    [ENTRIES-1:0] pull_hit;
  cm_set_t               query_set;

  assign query_set = line_set(query_addr_i);

  always_comb begin
    line_tail_o = '0;
    free_index_o = '0;
    pull_index_o = '0;
    locked_o = '0;
    busy_o = '0;
    free_count_o = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      free[entry] = !entry_q[entry].valid;
      line_hit[entry] = entry_q[entry].valid && entry_q[entry].req.addr == query_addr_i &&
          !(query_self_valid_i && query_self_i == cm_entry_t'(entry));
      set_hit[entry] = entry_q[entry].valid && entry_q[entry].pinned &&
          line_set(entry_q[entry].req.addr) == query_set;
      ack_hit[entry] = entry_q[entry].valid && entry_q[entry].state == ENTRY_WBACK &&
          entry_q[entry].victim_addr == ack_addr_i;
      pull_hit[entry] = entry_q[entry].valid && entry_q[entry].state == ENTRY_PULL &&
          entry_q[entry].req.addr == pull_addr_i;
      if (line_hit[entry] && !entry_q[entry].has_successor) begin
        line_tail_o = cm_entry_t'(entry);
      end
      if (free[entry]) begin
        free_index_o = cm_entry_t'(entry);
        free_count_o = free_count_o + FREE_W'(1);
      end
      if (pull_hit[entry]) begin
        pull_index_o = cm_entry_t'(entry);
      end
      if (set_hit[entry]) begin
        busy_o[entry_q[entry].req.way] = 1'b1;
        // a victim and a line that maintenance invalidates answer no probe
        if (entry_q[entry].req.op == OP_ALLOCATE || (entry_q[entry].req.op == OP_MAINT_WAY &&
                                                      entry_q[entry].req.maint != MAINT_CLEAN)) begin
          locked_o[entry_q[entry].req.way] = 1'b1;
        end
      end
    end
  end

  assign line_match_o = (line_hit != '0);

  // a queued command that locks and fences the line makes a later near probe wait on the fence
  always_comb begin
    line_departs_o = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (line_hit[entry] && (entry_q[entry].req.op == OP_LOCK ||
                              entry_q[entry].req.op == OP_PARITY_EVICT ||
                              (entry_q[entry].req.op == OP_MAINT_WAY &&
                               entry_q[entry].req.maint != MAINT_CLEAN))) begin
        line_departs_o = 1'b1;
      end
    end
  end
  assign pull_match_o = (pull_hit != '0);
  assign self_o = entry_q[query_self_i];

  // ready entries take turns at the pipeline
  logic [ENTRIES-1:0] ready;
  logic [ENTRIES-1:0] ready_grant;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      ready[entry] = entry_q[entry].valid && entry_q[entry].state == ENTRY_READY;
    end
  end

  cm_rr_arbiter #(
      .N(ENTRIES)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(ready),
      .grant_o  (ready_grant),
      .advance_i(issue_i)
  );

  always_comb begin
    ready_index_o = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (ready_grant[entry]) begin
        ready_index_o = cm_entry_t'(entry);
      end
    end
  end

  assign ready_valid_o = (ready != '0);
  assign ready_step_o  = entry_q[ready_index_o].step;
  assign ready_req_o   = entry_q[ready_index_o].req;

  // entry updates; the decision stage is the only source of allocation and release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        entry_q[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (write_i && write_index_i == cm_entry_t'(entry)) begin
          entry_q[entry] <= write_entry_i;
        end else if (release_i && release_index_i == cm_entry_t'(entry)) begin
          entry_q[entry].valid <= 1'b0;
        end else begin
          if (attach_i && attach_index_i == cm_entry_t'(entry)) begin
            entry_q[entry].has_successor <= 1'b1;
          end

          case (entry_q[entry].state)
            ENTRY_WAIT: begin
              if (release_i && entry_q[entry].wait_on == release_index_i) begin
                entry_q[entry].state <= ENTRY_READY;
              end
            end
            ENTRY_READY: begin
              if (issue_i && issue_index_i == cm_entry_t'(entry)) begin
                entry_q[entry].state <= ENTRY_ISSUED;
              end
            end
            ENTRY_SNOOP: begin
              if (done_i && done_index_i == cm_entry_t'(entry)) begin
                entry_q[entry].state <= ENTRY_READY;
                entry_q[entry].keep <= done_keep_i;
                entry_q[entry].data_returned <= done_data_i;
              end
            end
            ENTRY_PULL: begin
              if (pull_last_i && pull_hit[entry]) begin
                entry_q[entry].state <= ENTRY_READY;
              end
            end
            ENTRY_WBACK: begin
              if (ack_i && ack_hit[entry]) begin
                entry_q[entry].state <= ENTRY_READY;
              end
            end
            ENTRY_FILL: begin
              if (fill_ready_i[entry_q[entry].req.fill]) begin
                entry_q[entry].state <= ENTRY_READY;
              end
            end
            ENTRY_PARK: begin
              // a victim choice that found no free way tries again once any way may have freed
              if (release_i || wake_i) begin
                entry_q[entry].state <= ENTRY_READY;
              end
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  // invariants
  logic [ENTRIES-1:0] snooping;
  logic [ENTRIES-1:0] orphan;
  logic [ENTRIES-1:0] shared_way;
  logic [ENTRIES-1:0] shared_fill;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      snooping[entry] = entry_q[entry].valid && entry_q[entry].state == ENTRY_SNOOP;
      orphan[entry] = entry_q[entry].valid && entry_q[entry].state == ENTRY_WAIT &&
          !entry_q[entry_q[entry].wait_on].valid;
      shared_way[entry] = 1'b0;
      shared_fill[entry] = 1'b0;
      for (int unsigned other = 0; other < ENTRIES; other++) begin
        if (other != entry && entry_q[entry].valid && entry_q[other].valid) begin
          if (entry_q[entry].pinned && entry_q[other].pinned &&
              entry_q[entry].req.way == entry_q[other].req.way &&
              line_set(
                  entry_q[entry].req.addr
              ) == line_set(
                  entry_q[other].req.addr
              )) begin
            shared_way[entry] = 1'b1;
          end
          if (entry_q[entry].req.op == OP_ALLOCATE && entry_q[other].req.op == OP_ALLOCATE &&
              entry_q[entry].req.fill == entry_q[other].req.fill) begin
            shared_fill[entry] = 1'b1;
          end
        end
      end
    end
  end

  `CM_ASSERT_NEVER(table_write_and_release_same,
                   write_i && release_i && write_index_i == release_index_i)
  `CM_ASSERT_NEVER(table_issue_not_ready, issue_i && !ready[issue_index_i])
  `CM_ASSERT_NEVER(table_done_unexpected, done_i && !snooping[done_index_i])
  `CM_ASSERT_NEVER(table_ack_unexpected, ack_i && !$onehot(ack_hit))
  `CM_ASSERT(table_pull_unique, $onehot0(pull_hit))
  `CM_ASSERT_NEVER(table_wait_on_free, orphan != '0)
  `CM_ASSERT_NEVER(table_way_pinned_twice, shared_way != '0)
  `CM_ASSERT_NEVER(table_fill_id_twice, shared_fill != '0)

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_park_checks
    `CM_ASSERT(table_parked_allocate,
               entry_q[entry].valid && entry_q[entry].state == ENTRY_PARK |->
               entry_q[entry].req.op == OP_ALLOCATE && !entry_q[entry].pinned)
  end

endmodule
