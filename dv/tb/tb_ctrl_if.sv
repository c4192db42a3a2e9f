interface tb_ctrl_if (
    input logic clk_i
);

  logic rst_n;
  logic init_done;
  logic irq;

endinterface
