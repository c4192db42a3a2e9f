`include "cm_assert.svh"

module cm_bank_event #(
    parameter int unsigned SOURCES = 4,
    parameter int unsigned WIDTH   = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i[SOURCES],
    input  logic [WIDTH-1:0] data_i [SOURCES],
    output logic             valid_o,
    output logic [WIDTH-1:0] data_o
);

  // each source can hold one event while another one goes out
  logic [SOURCES-1:0] held_q;
  logic [  WIDTH-1:0] held_data_q[SOURCES];
  logic [SOURCES-1:0] request;
  logic [SOURCES-1:0] grant;
  logic [  WIDTH-1:0] candidate  [SOURCES];
  logic               valid_q;
  logic [  WIDTH-1:0] data_q;

  always_comb begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      request[source]   = held_q[source] || valid_i[source];
      candidate[source] = held_q[source] ? held_data_q[source] : data_i[source];
    end
  end

  cm_rr_arbiter #(
      .N(SOURCES)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(request),
      .grant_o  (grant),
      .advance_i(1'b1)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      valid_q <= 1'b0;
    end else begin
      valid_q <= (request != '0);
      for (int unsigned source = 0; source < SOURCES; source++) begin
        if (grant[source]) begin
          held_q[source] <= held_q[source] && valid_i[source];
        end else if (valid_i[source]) begin
          held_q[source] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (grant[source]) begin
        data_q <= candidate[source];
      end
      if (valid_i[source] && (grant[source] ? held_q[source] : !held_q[source])) begin
        held_data_q[source] <= data_i[source];
      end
    end
  end

  assign valid_o = valid_q;
  assign data_o  = data_q;

  `CM_ASSERT_INIT(event_sources_valid, SOURCES > 0)

endmodule
