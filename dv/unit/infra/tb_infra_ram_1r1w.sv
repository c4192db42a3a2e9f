module tb_infra_ram_1r1w #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  typedef logic [WIDTH-1:0] word_t;

  logic               read;
  logic  [ADDR_W-1:0] raddr;
  word_t              rdata;
  logic               write;
  logic  [ADDR_W-1:0] waddr;
  word_t              wdata;

  cm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .read_i (read),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .write_i(write),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  word_t       model         [int unsigned];
  word_t       expected;
  logic        check_next;
  int unsigned cycles;
  int unsigned checked;
  int unsigned collisions;
  int unsigned read_address;
  int unsigned write_address;

  function automatic word_t random_word();
    word_t value;
    for (int unsigned part = 0; part < WIDTH; part += 32) begin
      value = (value << 32) | word_t'($urandom);
    end
    return value;
  endfunction

  initial begin
    done_o = 1'b0;
    read = 1'b0;
    write = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    check_next = 1'b0;
    cycles = 0;
    checked = 0;
    collisions = 0;
    forever begin
      @(negedge clk_i);
      if (check_next) begin
        if (rdata != expected) begin
          $fatal(1, "ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
        end
        checked++;
      end
      check_next = 1'b0;

      write_address = $urandom_range(DEPTH - 1);
      read_address = ($urandom_range(3) == 0) ? write_address : $urandom_range(DEPTH - 1);
      write = ($urandom_range(99) < ((cycles < 2 * DEPTH) ? 90 : 50));
      read = ($urandom_range(99) < 70);
      waddr = ADDR_W'(write_address);
      raddr = ADDR_W'(read_address);
      wdata = random_word();

      // the read sees the word before this cycle's write
      if (read && model.exists(read_address)) begin
        expected   = model[read_address];
        check_next = 1'b1;
        if (write && write_address == read_address && wdata != expected) collisions++;
      end
      if (write) begin
        model[write_address] = wdata;
      end

      cycles++;
      if (cycles >= CYCLES && checked > CYCLES / 4 && collisions > 20) begin
        done_o = 1'b1;
      end
    end
  end

endmodule
