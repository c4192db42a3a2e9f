`include "cm_assert.svh"

module cm_bank_fill_buffer
  import cm_pkg::*;
  import cm_bank_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         write_i,
    input  cm_fill_t                     write_fill_i,
    input  logic                         write_beat_i,
    input  cm_data_t                     write_data_i,
    input  logic                         write_poison_i,
    output logic      [FILL_BUFFERS-1:0] ready_o,
    output cm_beats_t                    present_o     [FILL_BUFFERS],
    input  logic                         read_i,
    input  cm_fill_t                     read_fill_i,
    output cm_line_t                     read_data_o,
    output cm_beats_t                    read_poison_o,
    input  logic                         release_i,
    input  cm_fill_t                     release_fill_i
);

  cm_beats_t present_q[FILL_BUFFERS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned fill = 0; fill < FILL_BUFFERS; fill++) begin
        present_q[fill] <= '0;
      end
    end else begin
      if (release_i) begin
        present_q[release_fill_i] <= '0;
      end
      if (write_i) begin
        present_q[write_fill_i][write_beat_i] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned fill = 0; fill < FILL_BUFFERS; fill++) begin
      ready_o[fill]   = (present_q[fill] == '1);
      present_o[fill] = present_q[fill];
    end
  end

  cm_bank_buffer #(
      .DEPTH(FILL_BUFFERS)
  ) u_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (write_i),
      .write_index_i (write_fill_i),
      .write_beat_i  (write_beat_i),
      .write_data_i  (write_data_i),
      .write_poison_i(write_poison_i),
      .read_i        (read_i),
      .read_index_i  (read_fill_i),
      .read_data_o   (read_data_o),
      .read_poison_o (read_poison_o)
  );

  // the locator holds the id until the install, so a beat never lands on a full buffer
  `CM_ASSERT_NEVER(fill_beat_overwrite, write_i && present_q[write_fill_i][write_beat_i])
  `CM_ASSERT_NEVER(fill_release_incomplete, release_i && !ready_o[release_fill_i])
  `CM_ASSERT_NEVER(fill_release_and_write, release_i && write_i && release_fill_i == write_fill_i)

endmodule
