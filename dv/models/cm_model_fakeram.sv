// read data is scrambled in every cycle that is not a read, so a design that relies on the macro
// holding its output fails in the synthesis-mode simulation.
module cm_model_fakeram #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory[DEPTH];

  function automatic logic [WIDTH-1:0] scramble();
    logic [WIDTH-1:0] value;
    for (int unsigned word = 0; word < WIDTH; word += 32) begin
      value = (value << 32) | WIDTH'($urandom);
    end
    return value;
  endfunction

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
      rd_out <= scramble();
    end else if (ce_in) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= scramble();
    end
  end

endmodule
