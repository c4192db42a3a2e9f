module tb_infra_credit #(
    parameter int unsigned CREDITS    = 4,
    parameter int unsigned MAX_RETURN = 1,
    parameter int unsigned CYCLES     = 4000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o
);

  localparam int unsigned COUNT_W = $clog2(CREDITS + 1);
  localparam int unsigned RETURN_W = $clog2(MAX_RETURN + 1);

  logic                take;
  logic [RETURN_W-1:0] give_back;
  logic                available;
  logic [ COUNT_W-1:0] count;

  cm_credit_counter #(
      .CREDITS   (CREDITS),
      .MAX_RETURN(MAX_RETURN)
  ) u_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .take_i     (take),
      .return_i   (give_back),
      .available_o(available),
      .count_o    (count)
  );

  int unsigned model;
  int unsigned take_percent;
  int unsigned cycles;
  int unsigned empty_cycles;
  int unsigned full_cycles;
  int unsigned limit;
  int unsigned percent_choice[3] = '{20, 50, 80};

  // a reset pulse can start and end between two clock edges
  logic reset_seen;

  always @(negedge rst_ni) reset_seen = 1'b1;

  initial begin
    done_o = 1'b0;
    reset_seen = 1'b0;
    take = 1'b0;
    give_back = '0;
    take_percent = 50;
    cycles = 0;
    empty_cycles = 0;
    full_cycles = 0;
    model = CREDITS;
    forever begin
      @(negedge clk_i);
      if (reset_seen || !rst_ni) begin
        reset_seen = 1'b0;
        model = CREDITS;
        take = 1'b0;
        give_back = '0;
      end
      if (!rst_ni) begin
        continue;
      end

      if (count != COUNT_W'(model) || available != (model != 0)) begin
        $fatal(1, "credit %0d/%0d: count %0d available %0b, expected %0d", CREDITS, MAX_RETURN,
               count, available, model);
      end
      if (model == 0) empty_cycles++;
      if (model == CREDITS) full_cycles++;

      if (cycles % 100 == 0) begin
        take_percent = percent_choice[$urandom_range(2)];
      end
      take  = (model > 0) && ($urandom_range(99) < take_percent);
      limit = CREDITS - model + 32'(take);
      if (limit > MAX_RETURN) limit = MAX_RETURN;
      give_back = ($urandom_range(99) < 100 - take_percent) ? RETURN_W'($urandom_range(limit)) : '0;
      model = model - 32'(take) + 32'(give_back);

      cycles++;
      if (cycles >= CYCLES && empty_cycles > 10 && full_cycles > 10) begin
        done_o = 1'b1;
      end
    end
  end

endmodule
