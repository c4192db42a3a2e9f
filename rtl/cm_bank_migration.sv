`include "cm_assert.svh"

module cm_bank_migration
  import cm_pkg::*;
  import cm_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ways of the decision stage's set that a migration holds
    input  cm_set_t  query_set_i,
    output cm_ways_t locked_o,

    input logic    lock_i,
    input cm_set_t lock_set_i,
    input cm_way_t lock_way_i,
    input logic    unlock_i,
    input cm_set_t unlock_set_i,
    input cm_way_t unlock_way_i,

    // Install beats as they arrive
    input logic         install_write_i,
    input logic         install_beat_i,
    input logic         install_last_i,
    input cm_data_t     install_data_i,
    input logic         install_poison_i,
    input cm_line_dir_t install_fields_i,

    // the oldest Install not yet taken, fields now and data in the next cycle
    input  logic         install_read_i,
    input  logic         install_take_i,
    output cm_line_dir_t install_fields_o,
    output cm_line_t     install_data_o,
    output cm_beats_t    install_poison_o
);

  localparam int unsigned LOCKS = MIGRATION_SLOTS;
  localparam int unsigned INSTALLS = BANK_CMD_CREDITS;
  localparam int unsigned INDEX_W = $clog2(INSTALLS);
  localparam int unsigned POINTER_W = INDEX_W + 1;

  typedef logic [POINTER_W-1:0] pointer_t;

  // lock table, one entry per migration slot that can hold a way here
  logic    [LOCKS-1:0] lock_valid_q;
  cm_set_t             lock_set_q   [LOCKS];
  cm_way_t             lock_way_q   [LOCKS];
  logic    [LOCKS-1:0] lock_free;
  logic    [LOCKS-1:0] lock_take;
  logic    [LOCKS-1:0] unlock_hit;
  logic    [LOCKS-1:0] lock_same;

  always_comb begin
    logic taken;
    taken = 1'b0;
    locked_o = '0;
    for (int unsigned index = 0; index < LOCKS; index++) begin
      lock_free[index] = !lock_valid_q[index];
      lock_take[index] = lock_i && lock_free[index] && !taken;
      taken = taken || lock_take[index];
      unlock_hit[index] = lock_valid_q[index] && lock_set_q[index] == unlock_set_i &&
          lock_way_q[index] == unlock_way_i;
      lock_same[index] = lock_valid_q[index] && lock_set_q[index] == lock_set_i &&
          lock_way_q[index] == lock_way_i;
      if (lock_valid_q[index] && lock_set_q[index] == query_set_i) begin
        locked_o[lock_way_q[index]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_valid_q <= '0;
    end else begin
      for (int unsigned index = 0; index < LOCKS; index++) begin
        if (lock_take[index]) begin
          lock_valid_q[index] <= 1'b1;
        end else if (unlock_i && unlock_hit[index]) begin
          lock_valid_q[index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < LOCKS; index++) begin
      if (lock_take[index]) begin
        lock_set_q[index] <= lock_set_i;
        lock_way_q[index] <= lock_way_i;
      end
    end
  end

  // Install buffer, filled in arrival order and taken in command order
  pointer_t                   write_q;
  pointer_t                   read_q;
  cm_line_dir_t               fields_q    [INSTALLS];
  logic         [INDEX_W-1:0] write_index;
  logic         [INDEX_W-1:0] read_index;

  assign write_index = write_q[INDEX_W-1:0];
  assign read_index  = read_q[INDEX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
    end else begin
      if (install_write_i && install_last_i) begin
        write_q <= write_q + pointer_t'(1);
      end
      if (install_take_i) begin
        read_q <= read_q + pointer_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (install_write_i) begin
      fields_q[write_index] <= install_fields_i;
    end
  end

  assign install_fields_o = fields_q[read_index];

  cm_bank_buffer #(
      .DEPTH(INSTALLS)
  ) u_install_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (install_write_i),
      .write_index_i (write_index),
      .write_beat_i  (install_beat_i),
      .write_data_i  (install_data_i),
      .write_poison_i(install_poison_i),
      .read_i        (install_read_i),
      .read_index_i  (read_index),
      .read_data_o   (install_data_o),
      .read_poison_o (install_poison_o)
  );

  // beat order of one Install
  logic beat_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_open_q <= 1'b0;
    end else if (install_write_i) begin
      beat_open_q <= !install_last_i;
    end
  end

  `CM_ASSERT_INIT(migration_installs_power_of_two, (1 << INDEX_W) == INSTALLS)
  `CM_ASSERT_NEVER(migration_lock_overflow, lock_i && lock_free == '0)
  `CM_ASSERT_NEVER(migration_lock_twice, lock_i && lock_same != '0)
  `CM_ASSERT(migration_unlock_held, unlock_i |-> $onehot(unlock_hit))
  `CM_ASSERT_NEVER(migration_lock_and_unlock, lock_i && unlock_i)
  `CM_ASSERT(
      migration_install_beat_order,
      install_write_i |-> (install_beat_i == beat_open_q && install_last_i == install_beat_i))
  `CM_ASSERT_NEVER(migration_install_overflow,
                   install_write_i && !beat_open_q && (write_q - read_q) == pointer_t'(INSTALLS))
  `CM_ASSERT_NEVER(migration_install_take_empty, install_take_i && write_q == read_q)
  `CM_ASSERT(migration_install_read_ready, install_read_i |-> write_q != read_q)

endmodule
