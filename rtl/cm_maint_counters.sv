`include "cm_assert.svh"

module cm_maint_counters
  import cm_pkg::*;
  import cm_reg_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input cm_event_t event_i[NUM_CORES],
    input logic      clear_i,

    // read port
    input  cm_core_t    read_core_i,
    input  cm_counter_e read_counter_i,
    output cm_counter_t read_value_o
);

  // events are registered before the adders
  cm_event_t   event_q  [NUM_CORES];
  cm_counter_t counter_q[NUM_CORES] [COUNTERS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        event_q[core] <= '0;
      end
    end else begin
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        event_q[core] <= event_i[core];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
          counter_q[core][counter] <= '0;
        end
      end
    end else if (clear_i) begin
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
          counter_q[core][counter] <= '0;
        end
      end
    end else begin
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        if (event_q[core].valid) begin
          case (event_q[core].served)
            SERVED_YARD:
            counter_q[core][COUNTER_YARD_HITS] <= counter_q[core][COUNTER_YARD_HITS] + 1'b1;
            SERVED_HUB:
            counter_q[core][COUNTER_HUB_HITS] <= counter_q[core][COUNTER_HUB_HITS] + 1'b1;
            SERVED_FAR:
            counter_q[core][COUNTER_FAR_HITS] <= counter_q[core][COUNTER_FAR_HITS] + 1'b1;
            default: counter_q[core][COUNTER_MISSES] <= counter_q[core][COUNTER_MISSES] + 1'b1;
          endcase
          counter_q[core][COUNTER_REQUESTS] <= counter_q[core][COUNTER_REQUESTS] + 1'b1;
          if ((event_q[core].op == REQ_READ_SHARED) || (event_q[core].op == REQ_READ_UNIQUE)) begin
            counter_q[core][COUNTER_READS] <= counter_q[core][COUNTER_READS] + 1'b1;
            counter_q[core][COUNTER_READ_LATENCY] <=
                counter_q[core][COUNTER_READ_LATENCY] + cm_counter_t'(event_q[core].latency);
          end
        end
      end
    end
  end

  always_comb begin
    read_value_o = '0;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      for (int unsigned counter = 0; counter < COUNTERS; counter++) begin
        if ((32'(read_core_i) == core) && (32'(read_counter_i) == counter)) begin
          read_value_o = counter_q[core][counter];
        end
      end
    end
  end

  `CM_ASSERT_INIT(counters_cores_valid, NUM_CORES > 0 && NUM_CORES <= MAX_CORES)

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_check
    `CM_ASSERT_KNOWN(counters_event_known, event_q[core].valid)
    `CM_ASSERT(counters_reads_bounded,
               counter_q[core][COUNTER_READS] <= counter_q[core][COUNTER_REQUESTS])
  end

endmodule
