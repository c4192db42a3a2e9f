`include "cm_assert.svh"

module cm_mesh_vc_buffer
  import cm_pkg::*;
  import cm_mesh_pkg::*;
#(
    parameter bit BYPASS = 1'b0,
    parameter bit ARRIVAL_HEAD = 1'b1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       link_valid_i,
    input  cm_flit_t                   link_flit_i,
    output logic     [NUM_CLASSES-1:0] link_credit_o,
    output logic     [NUM_CLASSES-1:0] head_valid_o,
    output cm_flit_t                   head_flit_o  [NUM_CLASSES],
    input  logic     [NUM_CLASSES-1:0] head_pop_i
);

  localparam int unsigned POINTER_W = $clog2(VC_DEPTH);
  localparam int unsigned COUNT_W = $clog2(VC_DEPTH + 1);

  typedef logic [POINTER_W-1:0] pointer_t;
  typedef logic [COUNT_W-1:0] count_t;

  // one circular queue per virtual channel, at most one write per cycle
  pointer_t write_q[NUM_CLASSES];
  pointer_t read_q[NUM_CLASSES];
  count_t count_q[NUM_CLASSES];
  count_t count_arrived[NUM_CLASSES];
  count_t count_d[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] arrive;
  logic [NUM_CLASSES-1:0] push;
  logic [NUM_CLASSES-1:0] pop;
  logic [NUM_CLASSES-1:0] stored_valid;
  logic [NUM_CLASSES-1:0] credit_q;
  cm_flit_t stored_flit[NUM_CLASSES];

  for (genvar vc = 0; vc < NUM_CLASSES; vc++) begin : g_vc
    assign arrive[vc] = link_valid_i && (link_flit_i.hdr.cls == cm_class_e'(vc));
    assign stored_valid[vc] = count_q[vc] != '0;
    assign pop[vc] = head_pop_i[vc] && stored_valid[vc];

    // An arriving flit skips the queue when the queue is empty and the flit leaves at once.
    // Without ARRIVAL_HEAD the head shows stored flits only, and the owner takes an arriving flit
    // from the link itself by popping its empty channel, which keeps the late link off the head.
    if (BYPASS && ARRIVAL_HEAD) begin : g_bypass
      assign push[vc] = arrive[vc] && !(head_pop_i[vc] && !stored_valid[vc]);
      assign head_valid_o[vc] = stored_valid[vc] || arrive[vc];
      assign head_flit_o[vc] = stored_valid[vc] ? stored_flit[vc] : link_flit_i;
    end else if (BYPASS) begin : g_bypass_stored
      assign push[vc] = arrive[vc] && !(head_pop_i[vc] && !stored_valid[vc]);
      assign head_valid_o[vc] = stored_valid[vc];
      assign head_flit_o[vc] = stored_flit[vc];
    end else begin : g_registered
      assign push[vc] = arrive[vc];
      assign head_valid_o[vc] = stored_valid[vc];
      assign head_flit_o[vc] = stored_flit[vc];
    end

    // A pop that takes a bypassing flit cancels its arrival, so the count adds the arrival and
    // subtracts every pop. The late pop then only selects between two counts.
    assign count_arrived[vc] = count_q[vc] + count_t'(arrive[vc]);
    assign count_d[vc] = head_pop_i[vc] ? count_arrived[vc] - count_t'(1) : count_arrived[vc];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_q[vc] <= '0;
        read_q[vc]  <= '0;
        count_q[vc] <= '0;
      end else begin
        if (push[vc]) begin
          write_q[vc] <= write_q[vc] + pointer_t'(1);
        end
        if (pop[vc]) begin
          read_q[vc] <= read_q[vc] + pointer_t'(1);
        end
        count_q[vc] <= count_d[vc];
      end
    end

    // Every arrival is written at the tail slot, which the credits keep free. A bypassing flit
    // leaves the pointers alone, so the late pop decision never reaches the entry enables. Snoop
    // entries hold the header fields of a snoop only.
    if (vc == int'(CLASS_SNP)) begin : g_snoop
      cm_snoop_entry_t entry_q[VC_DEPTH];
      logic fields_kept;

      always_ff @(posedge clk_i) begin
        if (arrive[vc]) begin
          entry_q[write_q[vc]] <= snoop_pack(link_flit_i);
        end
      end

      assign stored_flit[vc] = snoop_unpack(entry_q[read_q[vc]]);

      assign fields_kept = snoop_unpack(snoop_pack(link_flit_i)) == link_flit_i;

      `CM_ASSERT(vc_buffer_snoop_fields, arrive[vc] |-> fields_kept)
    end else begin : g_full
      cm_flit_t entry_q[VC_DEPTH];

      always_ff @(posedge clk_i) begin
        if (arrive[vc]) begin
          entry_q[write_q[vc]] <= link_flit_i;
        end
      end

      assign stored_flit[vc] = entry_q[read_q[vc]];
    end

    `CM_ASSERT(vc_buffer_count_range, 32'(count_q[vc]) <= VC_DEPTH)
    `CM_ASSERT(vc_buffer_count_step,
               count_d[vc] == count_q[vc] + count_t'(push[vc]) - count_t'(pop[vc]))
    `CM_ASSERT_NEVER(vc_buffer_overflow, push[vc] && 32'(count_q[vc]) == VC_DEPTH)
    `CM_ASSERT_NEVER(vc_buffer_pop_empty,
                     head_pop_i[vc] && !stored_valid[vc] && !(BYPASS && arrive[vc]))
    `CM_ASSERT(vc_buffer_head_known, stored_valid[vc] |-> !$isunknown(stored_flit[vc].hdr))
  end

  // credits go back one cycle after the flit leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= head_pop_i;
    end
  end

  assign link_credit_o = credit_q;

  `CM_ASSERT_INIT(vc_buffer_depth_power_of_two, VC_DEPTH == (1 << POINTER_W))
  `CM_ASSERT_KNOWN(vc_buffer_link_known, link_valid_i)
  `CM_ASSERT_NEVER(vc_buffer_class_valid, link_valid_i && link_flit_i.hdr.cls > CLASS_RSP)

endmodule
