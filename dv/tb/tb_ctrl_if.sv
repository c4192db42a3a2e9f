interface tb_ctrl_if (
    input logic clk_i
);

  logic rst_n;
  logic init_done;
  logic irq;

  // migrations seen inside the block, summed over the banksets
  int unsigned migration_starts;
  int unsigned migration_commits;
  int unsigned migration_moves;
  int unsigned migration_cancels;

  // Nacks from the source and destination banks, and cancellations by a victim report of a fill
  // or of another migration's LockVictim
  int unsigned migration_source_nacks;
  int unsigned migration_destination_nacks;
  int unsigned migration_fill_victim_cancels;
  int unsigned migration_lock_victim_cancels;

  // operations by way sent to a migration way whose Install, Release or Unlock is not answered
  int unsigned migration_commands_behind;

  // first answers to the hub near probes of each core, counted at its credit return
  int unsigned hub_answers[cm_pkg::MAX_CORES];

  // cycles in which the snoop unit of each core port orders a snoop as the first answer to a
  // request of its line arrives (cover snoop_meets_answer)
  int unsigned snoop_meets[cm_pkg::MAX_CORES];

  // cycles in which the core port of each core takes the first answer and the first OP_INV_ORDERED
  // for the watched line, zero until then, and the source of that answer
  cm_pkg::cm_laddr_t watch_line;
  longint unsigned watch_answer[cm_pkg::MAX_CORES];
  longint unsigned watch_ordered[cm_pkg::MAX_CORES];
  cm_pkg::cm_ep_t watch_answer_source[cm_pkg::MAX_CORES];

endinterface
