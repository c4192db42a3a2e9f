// enables and mask bits are taken as active high. A read of the word being written returns the
// old word, and read data is scrambled in every cycle that is not a read.
module cm_model_fakeregfile #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out,
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory[DEPTH];

  function automatic logic [WIDTH-1:0] scramble();
    logic [WIDTH-1:0] value;
    for (int unsigned word = 0; word < WIDTH; word += 32) begin
      value = (value << 32) | WIDTH'($urandom);
    end
    return value;
  endfunction

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= scramble();
    end
  end

endmodule
