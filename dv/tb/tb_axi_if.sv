interface tb_axi_if
  import cm_pkg::*;
(
    input logic clk_i
);

  logic                    awvalid;
  logic                    awready;
  logic [    AXI_ID_W-1:0] awid;
  logic [  AXI_ADDR_W-1:0] awaddr;
  logic [             7:0] awlen;
  logic [             2:0] awsize;
  logic [             1:0] awburst;
  logic                    awuser;
  logic                    wvalid;
  logic                    wready;
  logic [  AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic                    wlast;
  logic                    wuser;
  logic                    bvalid;
  logic                    bready;
  logic [    AXI_ID_W-1:0] bid;
  logic [             1:0] bresp;
  logic                    arvalid;
  logic                    arready;
  logic [    AXI_ID_W-1:0] arid;
  logic [  AXI_ADDR_W-1:0] araddr;
  logic [             7:0] arlen;
  logic [             2:0] arsize;
  logic [             1:0] arburst;
  logic                    rvalid;
  logic                    rready;
  logic [    AXI_ID_W-1:0] rid;
  logic [  AXI_DATA_W-1:0] rdata;
  logic [             1:0] rresp;
  logic                    rlast;
  logic                    ruser;

endinterface
