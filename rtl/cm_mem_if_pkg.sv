package cm_mem_if_pkg;

  import cm_pkg::*;

  localparam int unsigned READ_ID_W = $clog2(AXI_READS);
  localparam int unsigned WB_ENTRY_W = $clog2(WB_BUFFER_DEPTH);
  localparam int unsigned EP_PORTS = 2;

  typedef logic [READ_ID_W-1:0] cm_read_id_t;
  typedef logic [WB_ENTRY_W-1:0] cm_wb_entry_t;
  typedef logic [WB_BUFFER_DEPTH-1:0] cm_wb_mask_t;

  // read request as kept by the read tracker
  typedef struct packed {
    cm_laddr_t addr;
    cm_mshr_t  mshr;
    cm_fill_t  fill;
    cm_bank_t  bank;
    cm_ep_t    dst;
  } cm_mem_read_t;

  // one write-back flit as kept by the intake queue
  typedef struct packed {
    cm_laddr_t addr;
    cm_ep_t    src;
    logic      beat;
    logic      poison;
    cm_data_t  data;
  } cm_mem_write_t;

  // one stored beat
  typedef struct packed {
    logic     poison;
    cm_data_t data;
  } cm_mem_beat_t;

  // lowest set bit
  function automatic cm_read_id_t read_first(input logic [AXI_READS-1:0] mask);
    cm_read_id_t index;
    index = '0;
    for (int bit_index = AXI_READS - 1; bit_index >= 0; bit_index--) begin
      if (mask[bit_index]) begin
        index = cm_read_id_t'(bit_index);
      end
    end
    return index;
  endfunction

  function automatic cm_wb_entry_t wb_first(input cm_wb_mask_t mask);
    cm_wb_entry_t index;
    index = '0;
    for (int bit_index = WB_BUFFER_DEPTH - 1; bit_index >= 0; bit_index--) begin
      if (mask[bit_index]) begin
        index = cm_wb_entry_t'(bit_index);
      end
    end
    return index;
  endfunction

  // endpoint port that carries every message to a destination, from bits [2:1] of its number
  function automatic logic mem_tx_port(input logic [1:0] dst_bits);
    return ^dst_bits;
  endfunction

  // banksets served by memory port PORT
  function automatic int unsigned port_banksets(input int unsigned num_banksets,
                                                input int unsigned port);
    int unsigned count;
    count = 0;
    for (int unsigned bankset = 0; bankset < num_banksets; bankset++) begin
      if (32'(bankset_mem_port(cm_bankset_t'(bankset))) == port) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic cm_flit_t fill_flit(input cm_mem_read_t read, input logic beat,
                                         input logic poison, input cm_data_t data,
                                         input cm_ep_t src);
    cm_flit_t flit;
    flit = '0;
    flit.hdr.cls = CLASS_RSP;
    flit.hdr.dst = read.dst;
    flit.hdr.src = src;
    flit.hdr.op = OP_FILL;
    flit.hdr.addr = read.addr;
    flit.hdr.mshr = read.mshr;
    flit.hdr.fill = read.fill;
    flit.hdr.bank = read.bank;
    flit.hdr.beat = beat;
    flit.hdr.last = beat;
    flit.hdr.poison = poison;
    flit.data = data;
    return flit;
  endfunction

endpackage
