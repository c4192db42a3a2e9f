`include "cm_assert.svh"

module cm_bank_policy
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8
) (
    input cm_bank_t          bank_i,
    input cm_core_t          core_i,
    input cm_req_e           req_i,
    input logic              sticky_i,
    input logic        [1:0] count_i,
    input cm_sharers_t       others_i,
    input logic              enable_i,
    input logic        [1:0] yard_threshold_i,
    input logic        [1:0] hub_threshold_i,

    output logic           sticky_o,
    output logic     [1:0] count_o,
    output logic           candidate_o,
    output cm_bank_t       destination_o
);

  localparam cm_bank_t HUB_BANK = cm_bank_t'(NUM_CORES);

  logic       access;
  logic       hub;
  logic       shared;
  logic       home;
  logic [1:0] threshold;
  logic [2:0] next;
  logic       reached;

  // An Evict or WriteBack gives the line up, so it neither counts nor marks the line shared.
  assign access = req_i inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE};

  // shared once a core touches a line that another core holds
  assign hub = (bank_i == HUB_BANK);
  assign shared = sticky_i || others_i != '0;
  assign home = hub ? shared : (!shared && bank_i == cm_bank_t'(core_i));
  assign destination_o = shared ? HUB_BANK : cm_bank_t'(core_i);

  // a threshold of 0 counts as 1
  assign threshold = hub ? hub_threshold_i : yard_threshold_i;
  assign next = 3'(count_i) + 3'd1;
  assign reached = (next >= ((threshold == 2'd0) ? 3'd1 : 3'(threshold)));

  assign sticky_o = access ? shared : sticky_i;
  assign candidate_o = access && !home && reached && enable_i;
  assign count_o = !access ? count_i : (home || reached) ? 2'd0 : next[1:0];

endmodule
