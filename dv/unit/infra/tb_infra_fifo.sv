module tb_infra_fifo #(
    parameter type         T      = logic [7:0],
    parameter int unsigned DEPTH  = 2,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               in_valid;
  logic               in_ready;
  T                   in_data;
  logic               out_valid;
  logic               out_ready;
  T                   out_data;
  logic [COUNT_W-1:0] count;

  cm_fifo #(
      .T    (T),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  T            model         [$];
  int unsigned push_percent;
  int unsigned pop_percent;
  int unsigned cycles;
  int unsigned full_cycles;
  int unsigned empty_cycles;
  int unsigned pops;
  int unsigned percent_choice[3] = '{10, 50, 90};

  function automatic T random_data();
    return T'({$urandom, $urandom});
  endfunction

  // a reset pulse can start and end between two clock edges
  logic reset_seen;

  always @(negedge rst_ni) reset_seen = 1'b1;

  initial begin
    done_o = 1'b0;
    reset_seen = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    push_percent = 50;
    pop_percent = 50;
    cycles = 0;
    full_cycles = 0;
    empty_cycles = 0;
    pops = 0;
    forever begin
      @(negedge clk_i);
      if (reset_seen || !rst_ni) begin
        reset_seen = 1'b0;
        model.delete();
        in_valid  = 1'b0;
        out_ready = 1'b0;
      end
      if (!rst_ni) begin
        continue;
      end

      // registered outputs against the model
      if (count != COUNT_W'(model.size())) begin
        $fatal(1, "fifo depth %0d: count %0d, expected %0d", DEPTH, count, model.size());
      end
      if (in_ready != (model.size() < DEPTH)) begin
        $fatal(1, "fifo depth %0d: in_ready %0b with %0d entries", DEPTH, in_ready, model.size());
      end
      if (out_valid != (model.size() > 0)) begin
        $fatal(1, "fifo depth %0d: out_valid %0b with %0d entries", DEPTH, out_valid, model.size());
      end
      if (out_valid && out_data != model[0]) begin
        $fatal(1, "fifo depth %0d: head %h, expected %h", DEPTH, out_data, model[0]);
      end
      if (model.size() == DEPTH) full_cycles++;
      if (model.size() == 0) empty_cycles++;

      // bursty traffic so that the queue fills and drains
      if (cycles % 200 == 0) begin
        push_percent = percent_choice[$urandom_range(2)];
        pop_percent  = percent_choice[$urandom_range(2)];
      end
      in_valid  = ($urandom_range(99) < push_percent);
      in_data   = random_data();
      out_ready = ($urandom_range(99) < pop_percent);

      if (out_valid && out_ready) begin
        void'(model.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end

      cycles++;
      if (cycles >= CYCLES && full_cycles > 10 && empty_cycles > 10 && pops > CYCLES / 8) begin
        done_o = 1'b1;
      end
    end
  end

endmodule
