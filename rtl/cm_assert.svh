`ifndef CM_ASSERT_SVH
`define CM_ASSERT_SVH

// Concurrent assertions are compiled for simulation only. Synthesis and the
// formal flow define SYNTHESIS or CM_FORMAL and see none of them.
`ifndef SYNTHESIS
`ifndef CM_FORMAL
`define CM_ASSERTIONS_ON
`endif
`endif

`ifdef CM_ASSERTIONS_ON

`define CM_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed in %m", `"name`");

`define CM_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni) \
  `CM_ASSERT(name, !(cond), clk, rst_n)

`define CM_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `CM_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define CM_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  `CM_ASSERT(name, $onehot0(sig), clk, rst_n)

// valid must hold, and the payload stay stable, until ready. The wait state and the payload are
// registered here because Verilator shares $past and |=> history between generate iterations.
`define CM_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  logic name``_wait_q; \
  logic [$bits(payload)-1:0] name``_payload_q; \
  always_ff @(posedge clk or negedge rst_n) begin \
    if (!(rst_n)) begin \
      name``_wait_q <= 1'b0; \
      name``_payload_q <= '0; \
    end else begin \
      name``_wait_q <= (valid) && !(ready); \
      name``_payload_q <= (payload); \
    end \
  end \
  name``_hold : assert property (@(posedge clk) disable iff (!(rst_n)) \
    name``_wait_q |-> (valid)) \
    else $error("assertion %s_hold failed in %m", `"name`"); \
  name``_stable : assert property (@(posedge clk) disable iff (!(rst_n)) \
    name``_wait_q |-> ((payload) == name``_payload_q)) \
    else $error("assertion %s_stable failed in %m", `"name`");

`define CM_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "parameter check %s failed in %m", `"name`"); \
  end

`define CM_COVER(name, cond, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (cond));

`else

`define CM_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define CM_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni)
`define CM_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define CM_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`define CM_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define CM_ASSERT_INIT(name, cond)
`define CM_COVER(name, cond, clk = clk_i, rst_n = rst_ni)

`endif

`endif
