`ifndef CM_FORMAL_SVH
`define CM_FORMAL_SVH

// A proof starts in reset. Simulation drives the reset from its own top.
`ifdef FORMAL
`define CM_FORMAL_START_IN_RESET \
  logic formal_started_q = 1'b0; \
  always_ff @(posedge clk_i) begin \
    formal_started_q <= 1'b1; \
  end \
  always_comb begin \
    if (!formal_started_q) begin \
      assume (!rst_ni); \
    end \
  end
`else
`define CM_FORMAL_START_IN_RESET
`endif

`endif
