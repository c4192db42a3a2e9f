module tb_infra_arbiter #(
    parameter int unsigned N      = 4,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o
);

  logic [N-1:0] request;
  logic [N-1:0] grant;
  logic         advance;

  cm_rr_arbiter #(
      .N(N)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(request),
      .grant_o  (grant),
      .advance_i(advance)
  );

  // reference pointer, and grants to others while each requester waits
  int unsigned         pointer;
  int unsigned         waited       [N];
  int unsigned         cycles;
  int unsigned         phase_cycles;
  int unsigned         winner;
  int unsigned         grants       [N];
  logic                saturate;
  logic                hold;
  logic        [N-1:0] expected;
  logic        [N-1:0] served;

  // a reset pulse can start and end between two clock edges
  logic                reset_seen;

  always @(negedge rst_ni) reset_seen = 1'b1;

  initial begin
    done_o = 1'b0;
    reset_seen = 1'b0;
    request = '0;
    advance = 1'b0;
    pointer = 0;
    cycles = 0;
    phase_cycles = 0;
    saturate = 1'b1;
    hold = 1'b1;
    served = '0;
    foreach (waited[index]) waited[index] = 0;
    foreach (grants[index]) grants[index] = 0;
    forever begin
      @(negedge clk_i);
      if (reset_seen || !rst_ni) begin
        reset_seen = 1'b0;
        pointer = 0;
        request = '0;
        advance = 1'b0;
        served = '0;
        foreach (waited[index]) waited[index] = 0;
      end
      if (!rst_ni) begin
        continue;
      end

      // saturation, held random requests, or free random requests
      if (phase_cycles == 0) begin
        saturate = ($urandom_range(2) == 0);
        hold = ($urandom_range(1) == 0);
        phase_cycles = 50 + $urandom_range(150);
        foreach (waited[index]) waited[index] = 0;
      end
      phase_cycles--;
      for (int unsigned index = 0; index < N; index++) begin
        if (saturate) begin
          request[index] = 1'b1;
        end else if (!(hold && request[index] && !served[index])) begin
          request[index] = ($urandom_range(2) == 0);
        end
      end
      advance = saturate || ($urandom_range(3) != 0);
      #1;

      // first requester at or after the pointer
      expected = '0;
      winner   = N;
      for (int unsigned step = 0; step < N; step++) begin
        if (winner == N && request[(pointer+step)%N]) begin
          winner = (pointer + step) % N;
          expected[winner] = 1'b1;
        end
      end
      if (grant != expected) begin
        $fatal(1, "arbiter %0d: request %b pointer %0d grant %b, expected %b", N, request, pointer,
               grant, expected);
      end

      served = '0;
      if (advance && winner != N) begin
        served[winner] = 1'b1;
        grants[winner]++;
        pointer = (winner + 1) % N;
        for (int unsigned index = 0; index < N; index++) begin
          if (index == winner || !request[index]) begin
            waited[index] = 0;
          end else begin
            waited[index]++;
            if ((saturate || hold) && waited[index] >= N) begin
              $fatal(1, "arbiter %0d: requester %0d passed over %0d times", N, index,
                     waited[index]);
            end
          end
        end
      end

      cycles++;
      if (cycles >= CYCLES) begin
        done_o = 1'b1;
        foreach (grants[index]) if (grants[index] < CYCLES / (4 * N)) done_o = 1'b0;
      end
    end
  end

endmodule
