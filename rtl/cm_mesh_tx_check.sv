`include "cm_assert.svh"

// checks of one transmit channel
module cm_mesh_tx_check
  import cm_pkg::*;
  import cm_mesh_pkg::*;
#(
    parameter cm_endpoint_mask_t PRESENT = '0
) (
    input logic      clk_i,
    input logic      rst_ni,
    input cm_class_e class_i,
    input cm_ep_t    source_i,
    input logic      valid_i,
    input logic      ready_i,
    input cm_flit_t  flit_i
);

  `CM_ASSERT_HANDSHAKE(tx_handshake, valid_i, ready_i, flit_i)
  `CM_ASSERT_NEVER(tx_class, valid_i && flit_i.hdr.cls != class_i)
  `CM_ASSERT_NEVER(tx_source, valid_i && flit_i.hdr.src != source_i)
  `CM_ASSERT_NEVER(tx_destination, valid_i && !PRESENT[flit_i.hdr.dst])

endmodule
