module tb_infra_ram_1p #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // A flop array holds the word read until the next read. The macro models scramble it on a
  // write, so only the cycle after a read is checked for them.
`ifdef SYNTHESIS
  localparam bit HOLDS = (DEPTH * WIDTH <= cm_ram_pkg::FLOP_LIMIT_BITS);
`else
  localparam bit HOLDS = 1'b1;
`endif

  typedef logic [WIDTH-1:0] word_t;

  logic               enable;
  logic               write;
  logic  [ADDR_W-1:0] addr;
  word_t              wdata;
  word_t              rdata;

  cm_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(enable),
      .write_i (write),
      .addr_i  (addr),
      .wdata_i (wdata),
      .rdata_o (rdata)
  );

  word_t       model      [int unsigned];
  word_t       expected;
  logic        check_next;
  word_t       held;
  logic        held_valid;
  int unsigned cycles;
  int unsigned checked;
  int unsigned address;

  function automatic word_t random_word();
    word_t value;
    for (int unsigned part = 0; part < WIDTH; part += 32) begin
      value = (value << 32) | word_t'($urandom);
    end
    return value;
  endfunction

  initial begin
    done_o = 1'b0;
    enable = 1'b0;
    write = 1'b0;
    addr = '0;
    wdata = '0;
    check_next = 1'b0;
    held_valid = 1'b0;
    cycles = 0;
    checked = 0;
    forever begin
      @(negedge clk_i);
      // the output is undefined after a reset until the next read
      if (!rst_ni) begin
        check_next = 1'b0;
        held_valid = 1'b0;
        enable = 1'b0;
        continue;
      end

      if (check_next) begin
        if (rdata != expected) begin
          $fatal(1, "ram_1p %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
        end
        checked++;
      end else if (HOLDS && held_valid && rdata != held) begin
        $fatal(1, "ram_1p %0dx%0d: held %h, expected %h", DEPTH, WIDTH, rdata, held);
      end
      check_next = 1'b0;

      // writes dominate early so that most reads hit written words
      address = (cycles % 3 == 0) ? $urandom_range(3) : $urandom_range(DEPTH - 1);
      enable = ($urandom_range(9) != 0);
      write = ($urandom_range(99) < ((cycles < 2 * DEPTH) ? 80 : 40));
      addr = ADDR_W'(address);
      wdata = random_word();
      if (enable && write) begin
        model[address] = wdata;
      end else if (enable && model.exists(address)) begin
        expected   = model[address];
        check_next = 1'b1;
        held       = expected;
        held_valid = 1'b1;
      end else if (enable) begin
        held_valid = 1'b0;
      end

      cycles++;
      if (cycles >= CYCLES && checked > CYCLES / 4) begin
        done_o = 1'b1;
      end
    end
  end

endmodule
