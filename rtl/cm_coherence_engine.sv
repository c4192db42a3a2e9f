`include "cm_assert.svh"

module cm_coherence_engine
  import cm_pkg::*;
  import cm_bank_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input cm_bankset_t bankset_i,
    input cm_bank_t    bank_i,

    input logic      start_i,
    input cm_entry_t start_job_i,
    input cm_job_t   start_data_i,

    input  logic      answer_valid_i,
    input  cm_flit_t  answer_flit_i,
    output cm_entry_t answer_job_o,

    output logic        done_o,
    output cm_entry_t   done_job_o,
    output cm_sharers_t done_keep_o,
    output logic        done_data_o,

    output logic     snp_valid_o,
    output cm_flit_t snp_flit_o,
    input  logic     snp_ready_i
);

  localparam int unsigned COUNT_W = $clog2(3 * MAX_CORES + 1);

  typedef logic [COUNT_W-1:0] count_t;

  function automatic count_t targets(input cm_sharers_t vector);
    return count_t'($countones(vector));
  endfunction

  cm_ep_t self_ep;

  assign self_ep = ep_bank(bank_i, bankset_i, NUM_CORES);

  logic        [ENTRIES-1:0] busy_q;
  cm_laddr_t                 addr_q        [ENTRIES];
  cm_sharers_t               snoop_q       [ENTRIES];
  cm_sharers_t               fence_q       [ENTRIES];
  logic                      downgrade_q   [ENTRIES];
  logic                      owner_q       [ENTRIES];
  count_t                    remaining_q   [ENTRIES];
  cm_sharers_t               keep_q        [ENTRIES];
  logic                      data_q        [ENTRIES];

  // answer matching by line address
  logic        [ENTRIES-1:0] match;
  cm_core_t                  answer_core;
  logic                      answer_counts;

  always_comb begin
    answer_job_o = '0;
    for (int unsigned job = 0; job < ENTRIES; job++) begin
      match[job] = busy_q[job] && addr_q[job] == answer_flit_i.hdr.addr;
      if (match[job]) begin
        answer_job_o = cm_entry_t'(job);
      end
    end
  end

  assign answer_core   = ep_owner_core(answer_flit_i.hdr.src);
  assign answer_counts = answer_valid_i && answer_flit_i.hdr.last;

  // snoop issue, one flit per cycle over all jobs
  logic        [ENTRIES-1:0] pending;
  logic        [ENTRIES-1:0] grant;
  cm_entry_t                 grant_job;
  logic                      load;
  logic                      send_fence;
  cm_core_t                  send_core;
  cm_sharers_t               send_vector;
  cm_flit_t                  flit_d;
  logic                      snp_valid_q;
  cm_flit_t                  snp_flit_q;

  always_comb begin
    for (int unsigned job = 0; job < ENTRIES; job++) begin
      pending[job] = busy_q[job] && (snoop_q[job] != '0 || fence_q[job] != '0);
    end
  end

  assign load = (pending != '0) && (!snp_valid_q || snp_ready_i);

  cm_rr_arbiter #(
      .N(ENTRIES)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(pending),
      .grant_o  (grant),
      .advance_i(load)
  );

  // fences of a job go out before its snoops
  always_comb begin
    grant_job = '0;
    for (int unsigned job = 0; job < ENTRIES; job++) begin
      if (grant[job]) begin
        grant_job = cm_entry_t'(job);
      end
    end
    send_fence  = (fence_q[grant_job] != '0);
    send_vector = send_fence ? fence_q[grant_job] : snoop_q[grant_job];
    send_core   = '0;
    for (int core = MAX_CORES - 1; core >= 0; core--) begin
      if (send_vector[core]) begin
        send_core = cm_core_t'(core);
      end
    end
  end

  always_comb begin
    flit_d = '0;
    flit_d.hdr.cls = CLASS_SNP;
    flit_d.hdr.dst = ep_core(send_core);
    flit_d.hdr.src = self_ep;
    flit_d.hdr.addr = addr_q[grant_job];
    flit_d.hdr.core = send_core;
    flit_d.hdr.last = 1'b1;
    if (send_fence) begin
      flit_d.hdr.op = OP_FENCE;
    end else if (downgrade_q[grant_job]) begin
      flit_d.hdr.op = OP_SNP_DOWNGRADE;
      flit_d.hdr.owner = 1'b1;
    end else begin
      flit_d.hdr.op = OP_SNP_INVALIDATE;
      flit_d.hdr.owner = owner_q[grant_job];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_valid_q <= 1'b0;
    end else if (!snp_valid_q || snp_ready_i) begin
      snp_valid_q <= (pending != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      snp_flit_q <= flit_d;
    end
  end

  assign snp_valid_o = snp_valid_q;
  assign snp_flit_o  = snp_flit_q;

  // job state
  logic        done_q;
  cm_entry_t   done_job_q;
  cm_sharers_t done_keep_q;
  logic        done_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      for (int unsigned job = 0; job < ENTRIES; job++) begin
        if (start_i && start_job_i == cm_entry_t'(job)) begin
          busy_q[job] <= 1'b1;
        end else if (answer_counts && match[job] && remaining_q[job] == count_t'(1)) begin
          busy_q[job] <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned job = 0; job < ENTRIES; job++) begin
      if (start_i && start_job_i == cm_entry_t'(job)) begin
        addr_q[job] <= start_data_i.addr;
        snoop_q[job] <= start_data_i.snoop;
        fence_q[job] <= start_data_i.fence;
        downgrade_q[job] <= start_data_i.downgrade;
        owner_q[job] <= start_data_i.owner;
        remaining_q[job] <= targets(
            start_data_i.snoop
        ) + targets(
            start_data_i.fence
        ) + targets(
            start_data_i.ordered
        );
        keep_q[job] <= '0;
        data_q[job] <= 1'b0;
      end else begin
        if (load && grant[job]) begin
          if (send_fence) begin
            fence_q[job][send_core] <= 1'b0;
          end else begin
            snoop_q[job][send_core] <= 1'b0;
          end
        end
        if (answer_valid_i && match[job] && answer_flit_i.hdr.op == OP_SNP_RSP) begin
          if (answer_flit_i.hdr.keep) begin
            keep_q[job][answer_core] <= 1'b1;
          end
          if (answer_flit_i.hdr.dirty) begin
            data_q[job] <= 1'b1;
          end
        end
        if (answer_counts && match[job]) begin
          remaining_q[job] <= remaining_q[job] - count_t'(1);
        end
      end
    end
  end

  // results of the job that completed in the previous cycle
  always_ff @(posedge clk_i) begin
    if (answer_counts) begin
      done_job_q  <= answer_job_o;
      done_keep_q <= keep_q[answer_job_o];
      done_data_q <= data_q[answer_job_o];
      if (answer_flit_i.hdr.op == OP_SNP_RSP && answer_flit_i.hdr.keep) begin
        done_keep_q[answer_core] <= 1'b1;
      end
      if (answer_flit_i.hdr.op == OP_SNP_RSP && answer_flit_i.hdr.dirty) begin
        done_data_q <= 1'b1;
      end
    end
  end

  assign done_o = done_q;
  assign done_job_o = done_job_q;
  assign done_keep_o = done_keep_q;
  assign done_data_o = done_data_q;

  logic [ENTRIES-1:0] start_same_line;

  always_comb begin
    for (int unsigned job = 0; job < ENTRIES; job++) begin
      start_same_line[job] = busy_q[job] && addr_q[job] == start_data_i.addr;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{answer_flit_i.data, answer_flit_i.hdr.route};

  logic start_empty;
  logic answer_known;
  logic dirty_answer;

  assign start_empty = (start_data_i.snoop | start_data_i.fence | start_data_i.ordered) == '0;
  assign answer_known = answer_flit_i.hdr.op == OP_SNP_RSP || answer_flit_i.hdr.op == OP_FENCE_ACK;
  assign dirty_answer = answer_valid_i && answer_flit_i.hdr.op == OP_SNP_RSP &&
      answer_flit_i.hdr.dirty && !answer_flit_i.hdr.beat;

  `CM_ASSERT_INIT(engine_cores_valid, NUM_CORES <= MAX_CORES)
  `CM_ASSERT_NEVER(engine_start_busy, start_i && busy_q[start_job_i])
  `CM_ASSERT_NEVER(engine_start_empty, start_i && start_empty)
  `CM_ASSERT_NEVER(engine_start_same_line, start_i && start_same_line != '0)
  `CM_ASSERT(engine_answer_matched, answer_valid_i |-> $onehot(match))
  `CM_ASSERT(engine_answer_op, answer_valid_i |-> answer_known)
  // WriteBack data is given out once, so one job takes at most one dirty answer
  `CM_ASSERT_NEVER(engine_second_dirty_answer, dirty_answer && data_q[answer_job_o])
  `CM_ASSERT_HANDSHAKE(engine_snoop, snp_valid_o, snp_ready_i, snp_flit_o)

endmodule
