interface tb_apb_if
  import cm_pkg::*;
(
    input logic clk_i
);

  logic [  APB_ADDR_W-1:0] paddr;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [             2:0] pprot;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;

endinterface
