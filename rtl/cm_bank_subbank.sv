`include "cm_assert.svh"

module cm_bank_subbank
  import cm_pkg::*;
  import cm_bank_pkg::*;
#(
    parameter int unsigned NUM_CORES = 8,
    parameter int unsigned NUM_BANKSETS = 4,
    parameter int unsigned BANK_KB = 256,
    parameter bit HUB = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input cm_bankset_t bankset_i,
    input cm_bank_t    bank_i,
    input cm_subbank_t subbank_i,

    input logic       migration_enable_i,
    input logic [1:0] yard_threshold_i,
    input logic [1:0] hub_threshold_i,

    output logic     [NUM_CLASSES-1:0] tx_valid_o,
    output cm_flit_t                   tx_flit_o [NUM_CLASSES],
    input  logic     [NUM_CLASSES-1:0] tx_ready_i,
    input  logic                       rx_valid_i,
    input  cm_flit_t                   rx_flit_i,
    output logic     [NUM_CLASSES-1:0] rx_ready_o,

    output logic init_done_o,

    output logic      ecc_valid_o,
    output logic      ecc_uncorrectable_o,
    output cm_laddr_t ecc_addr_o,
    output logic      parity_valid_o,
    output cm_laddr_t parity_addr_o,

    output logic                    tag_write_o,
    output logic                    tag_remove_o,
    output logic                    data_write_o,
    input  logic                    tag_flip_i,
    input  logic                    data_flip_i,
    input  logic                    data_flip_double_i,
    input  logic [INJECT_BIT_W-1:0] flip_bit_i
);

  localparam int unsigned SUBBANKS = HUB ? HUB_SUBBANKS : 1;
  localparam int unsigned SET_SHIFT = (SUBBANKS > 1) ? SUBBANK_W : 0;
  localparam int unsigned SETS = BANK_KB >> SET_SHIFT;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_W = tag_w(NUM_BANKSETS, BANK_KB);
  localparam int unsigned NEAR_DEPTH = HUB ? HUB_REQ_CREDITS * NUM_CORES : YARD_REQ_CREDITS;

  typedef logic [SET_W-1:0] set_t;

  function automatic set_t local_set(input cm_laddr_t addr);
    return set_t'(addr_set(addr, NUM_BANKSETS, BANK_KB) >> SET_SHIFT);
  endfunction

  logic init_done;

  // intake
  cm_bank_req_t rx_fields;
  logic    rx_request;
  logic    rx_response;
  logic    near_push;
  logic    cmd_push;
  logic    answer_valid;
  logic    pull_valid;
  logic    fill_valid;
  logic    ack_valid;
  logic    install_write;

  always_comb begin
    rx_fields.op = rx_flit_i.hdr.op;
    rx_fields.req = rx_flit_i.hdr.req;
    rx_fields.addr = rx_flit_i.hdr.addr;
    rx_fields.core = rx_flit_i.hdr.core;
    rx_fields.txn = rx_flit_i.hdr.txn;
    rx_fields.way = rx_flit_i.hdr.way;
    rx_fields.mshr = rx_flit_i.hdr.mshr;
    rx_fields.fill = rx_flit_i.hdr.fill;
    rx_fields.maint = rx_flit_i.hdr.maint;
    rx_fields.valid_line = rx_flit_i.hdr.valid_line;
    rx_fields.grant = rx_flit_i.hdr.state;
  end

  assign rx_request = rx_valid_i && rx_flit_i.hdr.cls == CLASS_REQ;
  assign rx_response = rx_valid_i && rx_flit_i.hdr.cls == CLASS_RSP;
  assign near_push = rx_request && rx_flit_i.hdr.op == OP_REQ_NEAR;
  assign install_write = rx_request && rx_flit_i.hdr.op == OP_INSTALL;
  assign cmd_push = rx_request && rx_flit_i.hdr.op != OP_REQ_NEAR &&
      !(install_write && !rx_flit_i.hdr.last);
  assign answer_valid = rx_response && (rx_flit_i.hdr.op == OP_SNP_RSP || rx_flit_i.hdr.op == OP_FENCE_ACK);
  assign pull_valid = rx_response && rx_flit_i.hdr.op == OP_WB_DATA;
  assign fill_valid = rx_response && rx_flit_i.hdr.op == OP_FILL;
  assign ack_valid = rx_response && rx_flit_i.hdr.op == OP_WB_ACK;

  // responses always land in reserved storage
  always_comb begin
    rx_ready_o = '0;
    rx_ready_o[CLASS_REQ] = init_done;
    rx_ready_o[CLASS_SNP] = init_done;
    rx_ready_o[CLASS_RSP] = 1'b1;
  end

  // pipeline registers
  cm_bank_action_t                                  action_s2;
  cm_bank_action_t                                  action_s3_q;
  cm_bank_send_t                                    send_s3;
  cm_bank_send_t                                    send_s4_q;
  cm_line_t                                         buffer_data_s4_q;
  cm_beats_t                                        buffer_poison_s4_q;

  // decision stage signals
  logic                                             accept;
  logic                                             reject;
  logic                                             table_write;
  cm_entry_t                                        table_write_index;
  cm_bank_entry_t                                   table_write_entry;
  logic                                             table_release;
  logic                                             table_attach;
  logic                                             job_start;
  cm_entry_t                                        job_index;
  cm_job_t                                          job;
  logic                                             touch;
  cm_way_t                                          touch_way;
  logic                                             parity_detect;
  cm_way_t                                          parity_way;
  logic                                             parity_clear;
  cm_way_t                                          parity_clear_way;
  logic                                             fill_release;

  // issue
  logic                                             read;
  cm_laddr_t                                        read_addr;
  cm_bank_pass_t                                    pass_s2_q;
  logic                                             cmd_commit;
  logic                                             table_ready;
  cm_entry_t                                        table_ready_index;
  cm_bank_step_e                                    table_ready_step;
  cm_bank_req_t                                     table_ready_req;
  logic                                             take_table;
  logic            [$clog2(CORE_QUEUE_DEPTH+1)-1:0] core_count;
  logic            [ $clog2(LOC_QUEUE_DEPTH+1)-1:0] loc_count;
  logic            [ $clog2(MEM_QUEUE_DEPTH+1)-1:0] mem_count;
  logic                                             core_pop;
  logic                                             loc_pop;
  logic            [ $clog2(MIG_QUEUE_DEPTH+1)-1:0] mig_count;

  cm_bank_issue #(
      .NEAR_DEPTH(NEAR_DEPTH)
  ) u_issue (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .init_done_i           (init_done),
      .near_push_i           (near_push),
      .cmd_push_i            (cmd_push),
      .push_data_i           (rx_fields),
      .table_ready_i         (table_ready),
      .table_ready_index_i   (table_ready_index),
      .table_ready_step_i    (table_ready_step),
      .table_ready_req_i     (table_ready_req),
      .table_issue_o         (take_table),
      .core_count_i          (core_count),
      .loc_count_i           (loc_count),
      .mem_count_i           (mem_count),
      .core_pop_i            (core_pop),
      .loc_pop_i             (loc_pop),
      .mig_count_i           (mig_count),
      .data_stage_valid_i    (action_s3_q.valid),
      .data_stage_tag_write_i(action_s3_q.tag_write),
      .send_stage_valid_i    (send_s4_q.valid),
      .accept_i              (accept),
      .reject_i              (reject),
      .release_i             (table_release),
      .read_o                (read),
      .read_addr_o           (read_addr),
      .pass_s2_o             (pass_s2_q),
      .cmd_commit_o          (cmd_commit)
  );

  // tag and directory
  cm_ways_t    way_valid;
  cm_tag_t     way_tag          [WAYS];
  cm_ways_t    way_parity_error;
  cm_dir_row_t dir_row;
  logic        tag_write;
  logic        dir_write;

  assign tag_write = action_s3_q.valid && action_s3_q.tag_write;
  assign dir_write = action_s3_q.valid && action_s3_q.dir_write;

  cm_bank_tag_path #(
      .SETS (SETS),
      .TAG_W(TAG_W)
  ) u_tag_path (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (init_done),
      .read_i            (read),
      .read_set_i        (local_set(read_addr)),
      .way_valid_o       (way_valid),
      .way_tag_o         (way_tag),
      .way_parity_error_o(way_parity_error),
      .dir_row_o         (dir_row),
      .tag_write_i       (tag_write),
      .tag_set_i         (set_t'(action_s3_q.set)),
      .tag_way_i         (action_s3_q.way),
      .tag_valid_i       (action_s3_q.tag_valid),
      .tag_i             (action_s3_q.tag[TAG_W-1:0]),
      .tag_flip_i        (tag_flip_i),
      .dir_write_i       (dir_write),
      .dir_set_i         (set_t'(action_s3_q.set)),
      .dir_row_i         (action_s3_q.dir_row)
  );

  assign init_done_o = init_done;

  // migration locks and Install data
  logic                                   lock;
  logic                                   unlock;
  cm_way_t                                lock_way;
  logic                                   install_take;
  cm_line_dir_t                           install_fields;
  cm_line_dir_t                           install_arrival;
  cm_line_t                               install_data;
  cm_beats_t                              install_poison;

  // transaction table
  logic                                   line_match;
  cm_entry_t                              line_tail;
  logic                                   line_departs;
  cm_ways_t                               locked;
  cm_ways_t                               table_locked;
  cm_ways_t                               migration_locked;
  cm_ways_t                               busy;
  logic           [$clog2(ENTRIES+1)-1:0] free_count;
  cm_entry_t                              free_index;
  cm_bank_entry_t                         self_entry;
  logic                                   done;
  cm_entry_t                              done_job;
  cm_sharers_t                            done_keep;
  logic                                   done_data;
  logic                                   pull_match;
  cm_entry_t                              pull_index;
  logic           [     FILL_BUFFERS-1:0] fill_ready;
  logic           [     FILL_BUFFERS-1:0] fill_forwarded;
  logic           [     FILL_BUFFERS-1:0] fill_done;

  cm_bank_txn_table #(
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB),
      .SUBBANKS    (SUBBANKS)
  ) u_txn_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .query_addr_i      (pass_s2_q.req.addr),
      .query_self_valid_i(pass_s2_q.source == SOURCE_TABLE),
      .query_self_i      (pass_s2_q.entry),
      .line_match_o      (line_match),
      .line_tail_o       (line_tail),
      .line_departs_o    (line_departs),
      .locked_o          (table_locked),
      .busy_o            (busy),
      .free_count_o      (free_count),
      .free_index_o      (free_index),
      .self_o            (self_entry),
      .write_i           (table_write),
      .write_index_i     (table_write_index),
      .write_entry_i     (table_write_entry),
      .release_i         (table_release),
      .release_index_i   (pass_s2_q.entry),
      .attach_i          (table_attach),
      .attach_index_i    (line_tail),
      .ready_valid_o     (table_ready),
      .ready_index_o     (table_ready_index),
      .ready_step_o      (table_ready_step),
      .ready_req_o       (table_ready_req),
      .issue_i           (take_table),
      .issue_index_i     (table_ready_index),
      .done_i            (done),
      .done_index_i      (done_job),
      .done_keep_i       (done_keep),
      .done_data_i       (done_data),
      .pull_addr_i       (rx_flit_i.hdr.addr),
      .pull_match_o      (pull_match),
      .pull_index_o      (pull_index),
      .pull_last_i       (pull_valid && rx_flit_i.hdr.last),
      .ack_i             (ack_valid),
      .ack_addr_i        (rx_flit_i.hdr.addr),
      .fill_ready_i      (fill_done),
      .wake_i            (unlock || parity_clear)
  );

  assign locked = table_locked | migration_locked;

  assign install_arrival.state = rx_flit_i.hdr.state;
  assign install_arrival.sharers = rx_flit_i.hdr.sharers;
  assign install_arrival.dirty = rx_flit_i.hdr.dirty;

  cm_bank_migration u_migration (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .query_set_i(cm_set_t'(local_set(pass_s2_q.req.addr))),
      .locked_o(migration_locked),
      .lock_i(lock),
      .lock_set_i(cm_set_t'(local_set(pass_s2_q.req.addr))),
      .lock_way_i(lock_way),
      .unlock_i(unlock),
      .unlock_set_i(cm_set_t'(local_set(pass_s2_q.req.addr))),
      .unlock_way_i(pass_s2_q.req.way),
      .install_write_i(install_write),
      .install_beat_i(rx_flit_i.hdr.beat),
      .install_last_i(rx_flit_i.hdr.last),
      .install_data_i(rx_flit_i.data),
      .install_poison_i(rx_flit_i.hdr.poison),
      .install_fields_i(install_arrival),
      .install_read_i  (pass_s2_q.valid && pass_s2_q.source == SOURCE_CMD &&
                        pass_s2_q.req.op == OP_INSTALL),
      .install_take_i(install_take),
      .install_fields_o(install_fields),
      .install_data_o(install_data),
      .install_poison_o(install_poison)
  );

  // pseudo-LRU
  cm_ways_t plru_candidates;
  cm_way_t  plru_victim;

  cm_bank_plru #(
      .SETS(SETS)
  ) u_plru (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .set_i       (local_set(pass_s2_q.req.addr)),
      .candidates_i(plru_candidates),
      .victim_o    (plru_victim),
      .touch_i     (touch),
      .touch_set_i (local_set(pass_s2_q.req.addr)),
      .touch_way_i (touch_way)
  );

  // decision
  cm_bank_decide #(
      .NUM_CORES   (NUM_CORES),
      .NUM_BANKSETS(NUM_BANKSETS),
      .BANK_KB     (BANK_KB),
      .SUBBANKS    (SUBBANKS)
  ) u_decide (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .bankset_i         (bankset_i),
      .bank_i            (bank_i),
      .subbank_i         (subbank_i),
      .pass_i            (pass_s2_q),
      .set_i             (cm_set_t'(local_set(pass_s2_q.req.addr))),
      .way_valid_i       (way_valid),
      .way_tag_i         (way_tag),
      .way_parity_error_i(way_parity_error),
      .dir_row_i         (dir_row),
      .line_match_i      (line_match),
      .line_tail_i       (line_tail),
      .line_departs_i    (line_departs),
      .locked_i          (locked),
      .busy_i            (busy),
      .free_count_i      (free_count),
      .free_index_i      (free_index),
      .self_i            (self_entry),
      .migration_enable_i(migration_enable_i),
      .yard_threshold_i  (yard_threshold_i),
      .hub_threshold_i   (hub_threshold_i),
      .install_i         (install_fields),
      .plru_candidates_o (plru_candidates),
      .plru_victim_i     (plru_victim),
      .action_o          (action_s2),
      .accept_o          (accept),
      .reject_o          (reject),
      .write_o           (table_write),
      .write_index_o     (table_write_index),
      .write_entry_o     (table_write_entry),
      .release_o         (table_release),
      .attach_o          (table_attach),
      .job_start_o       (job_start),
      .job_index_o       (job_index),
      .job_o             (job),
      .touch_o           (touch),
      .touch_way_o       (touch_way),
      .parity_detect_o   (parity_detect),
      .parity_way_o      (parity_way),
      .parity_clear_o    (parity_clear),
      .parity_clear_way_o(parity_clear_way),
      .fill_release_o    (fill_release),
      .lock_o            (lock),
      .unlock_o          (unlock),
      .lock_way_o        (lock_way),
      .install_take_o    (install_take)
  );

  // line buffers for snoop and Pull data, one per entry, and the fill buffers
  cm_entry_t answer_job;
  logic      line_write;
  cm_entry_t line_write_index;
  cm_line_t  line_data;
  cm_beats_t line_poison;
  cm_line_t  fill_data;
  cm_beats_t fill_poison;
  cm_beats_t fill_present     [FILL_BUFFERS];
  logic      install_read;
  logic      forward_read;
  cm_fill_t  forward_fill;

  assign line_write = pull_valid || (answer_valid && rx_flit_i.hdr.op == OP_SNP_RSP && rx_flit_i.hdr.dirty);
  assign line_write_index = pull_valid ? pull_index : answer_job;

  cm_bank_buffer #(
      .DEPTH(ENTRIES)
  ) u_line_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (line_write),
      .write_index_i (line_write_index),
      .write_beat_i  (rx_flit_i.hdr.beat),
      .write_data_i  (rx_flit_i.data),
      .write_poison_i(rx_flit_i.hdr.poison),
      .read_i        (pass_s2_q.valid && pass_s2_q.source == SOURCE_TABLE),
      .read_index_i  (pass_s2_q.entry),
      .read_data_o   (line_data),
      .read_poison_o (line_poison)
  );

  assign install_read = pass_s2_q.valid && pass_s2_q.step == STEP_INSTALL;

  cm_bank_fill_buffer u_fill_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (fill_valid),
      .write_fill_i  (rx_flit_i.hdr.fill),
      .write_beat_i  (rx_flit_i.hdr.beat),
      .write_data_i  (rx_flit_i.data),
      .write_poison_i(rx_flit_i.hdr.poison),
      .ready_o       (fill_ready),
      .present_o     (fill_present),
      .read_i        (install_read || forward_read),
      .read_fill_i   (install_read ? pass_s2_q.req.fill : forward_fill),
      .read_data_o   (fill_data),
      .read_poison_o (fill_poison),
      .release_i     (fill_release),
      .release_fill_i(pass_s2_q.req.fill)
  );

  // fill beats go on to the requester as they arrive, and the install waits until both have left
  logic             forward_register;
  logic             forward_valid;
  cm_forward_beat_t forward_beat;
  logic             forward_take;

  assign forward_register = accept && pass_s2_q.source == SOURCE_CMD &&
      pass_s2_q.req.op == OP_ALLOCATE;
  assign fill_done = fill_ready & fill_forwarded;

  cm_bank_forward u_forward (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .register_i    (forward_register),
      .register_req_i(pass_s2_q.req),
      .release_i     (fill_release),
      .release_fill_i(pass_s2_q.req.fill),
      .present_i     (fill_present),
      .read_busy_i   (install_read),
      .read_o        (forward_read),
      .read_fill_o   (forward_fill),
      .read_data_i   (fill_data),
      .read_poison_i (fill_poison),
      .forwarded_o   (fill_forwarded),
      .valid_o       (forward_valid),
      .beat_o        (forward_beat),
      .take_i        (forward_take)
  );

  // coherence engine
  cm_coherence_engine #(
      .NUM_CORES(NUM_CORES)
  ) u_engine (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bankset_i     (bankset_i),
      .bank_i        (bank_i),
      .start_i       (job_start),
      .start_job_i   (job_index),
      .start_data_i  (job),
      .answer_valid_i(answer_valid),
      .answer_flit_i (rx_flit_i),
      .answer_job_o  (answer_job),
      .done_o        (done),
      .done_job_o    (done_job),
      .done_keep_o   (done_keep),
      .done_data_o   (done_data),
      .snp_valid_o   (tx_valid_o[CLASS_SNP]),
      .snp_flit_o    (tx_flit_o[CLASS_SNP]),
      .snp_ready_i   (tx_ready_i[CLASS_SNP])
  );

  // data stage
  cm_line_t  buffer_data_s3;
  cm_beats_t buffer_poison_s3;
  cm_line_t  ram_data;
  cm_beats_t ram_poison;
  logic      correctable;
  logic      uncorrectable;
  logic      data_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      action_s3_q <= '0;
      send_s4_q   <= '0;
    end else begin
      action_s3_q <= action_s2;
      send_s4_q   <= send_s3;
    end
  end

  always_comb begin
    send_s3.valid = action_s3_q.valid;
    send_s3.data_op = action_s3_q.data_op;
    send_s3.payload = action_s3_q.payload;
    send_s3.core_push = action_s3_q.core_push;
    send_s3.core_hdr = action_s3_q.core_hdr;
    send_s3.loc_push = action_s3_q.loc_push;
    send_s3.loc_msg = action_s3_q.loc_msg;
    send_s3.mem_push = action_s3_q.mem_push;
    send_s3.mem_addr = action_s3_q.mem_addr;
    send_s3.mig_push = action_s3_q.mig_push;
    send_s3.mig_hdr = action_s3_q.mig_hdr;
  end

  always_comb begin
    case (action_s3_q.payload)
      PAYLOAD_FILL: begin
        buffer_data_s3   = fill_data;
        buffer_poison_s3 = fill_poison;
      end
      PAYLOAD_INSTALL: begin
        buffer_data_s3   = install_data;
        buffer_poison_s3 = install_poison;
      end
      default: begin
        buffer_data_s3   = line_data;
        buffer_poison_s3 = line_poison;
      end
    endcase
  end
  assign data_write = action_s3_q.valid && action_s3_q.data_op == DATA_WRITE;

  cm_bank_data #(
      .SETS(SETS)
  ) u_data (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .op_i           (action_s3_q.valid ? action_s3_q.data_op : DATA_NONE),
      .set_i          (set_t'(action_s3_q.set)),
      .way_i          (action_s3_q.way),
      .wdata_i        (buffer_data_s3),
      .wpoison_i      (buffer_poison_s3),
      .flip_i         (data_flip_i),
      .flip_double_i  (data_flip_double_i),
      .flip_bit_i     (flip_bit_i),
      .rdata_o        (ram_data),
      .rpoison_o      (ram_poison),
      .correctable_o  (correctable),
      .uncorrectable_o(uncorrectable)
  );

  assign tag_write_o  = tag_write && action_s3_q.tag_valid;
  assign tag_remove_o = tag_write && !action_s3_q.tag_valid && !action_s3_q.tag_repair;
  assign data_write_o = data_write;

  always_ff @(posedge clk_i) begin
    buffer_data_s4_q   <= buffer_data_s3;
    buffer_poison_s4_q <= buffer_poison_s3;
  end

  // messages leave from the last stage in pipeline order
  cm_line_t     payload_data;
  cm_beats_t    payload_poison;
  logic         ram_read_s4;
  cm_core_msg_t core_msg;
  cm_mem_msg_t  mem_msg;
  cm_mig_msg_t  mig_msg;

  assign ram_read_s4 = send_s4_q.valid && send_s4_q.data_op == DATA_READ;

  always_comb begin
    case (send_s4_q.payload)
      PAYLOAD_RAM: begin
        payload_data   = ram_data;
        payload_poison = ram_poison;
      end
      default: begin
        payload_data   = buffer_data_s4_q;
        payload_poison = buffer_poison_s4_q;
      end
    endcase
  end

  always_comb begin
    core_msg.hdr = send_s4_q.core_hdr;
    core_msg.data = payload_data;
    core_msg.poison = payload_poison;
    mem_msg.addr = send_s4_q.mem_addr;
    mem_msg.data = payload_data;
    mem_msg.poison = payload_poison;
    mig_msg.hdr = send_s4_q.mig_hdr;
    mig_msg.data = send_s4_q.mig_hdr.valid_line ? payload_data : '0;
    mig_msg.poison = send_s4_q.mig_hdr.valid_line ? payload_poison : '0;
  end

  assign ecc_valid_o = ram_read_s4 && (correctable || uncorrectable);
  assign ecc_uncorrectable_o = uncorrectable;

  always_comb begin
    ecc_addr_o = send_s4_q.core_hdr.addr;
    if (send_s4_q.mem_push) begin
      ecc_addr_o = send_s4_q.mem_addr;
    end else if (send_s4_q.mig_push) begin
      ecc_addr_o = send_s4_q.mig_hdr.addr;
    end
  end

  // messages to the migration engine
  logic     mig_valid;
  cm_flit_t mig_flit;
  logic     mig_last;
  logic     mig_take;

  cm_bank_migration_tx #(
      .NUM_CORES(NUM_CORES)
  ) u_migration_tx (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .bankset_i(bankset_i),
      .bank_i   (bank_i),
      .push_i   (send_s4_q.valid && send_s4_q.mig_push),
      .msg_i    (mig_msg),
      .count_o  (mig_count),
      .valid_o  (mig_valid),
      .flit_o   (mig_flit),
      .last_o   (mig_last),
      .take_i   (mig_take)
  );

  // An Allocate or LockVictim that chooses a way returns its command credit in the victim report.
  // Every other command, a parked Allocate included, returns it at once.
  logic report_credit;
  logic plain_credit;

  assign report_credit = action_s2.valid && action_s2.loc_push &&
      action_s2.loc_msg.op == OP_VICTIM && action_s2.loc_msg.credit == CREDIT_BANK_CMD;
  assign plain_credit = cmd_commit && !report_credit;

  // output queues
  cm_bank_tx #(
      .NUM_CORES(NUM_CORES)
  ) u_tx (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .bankset_i          (bankset_i),
      .bank_i             (bank_i),
      .core_push_i        (send_s4_q.valid && send_s4_q.core_push),
      .core_msg_i         (core_msg),
      .loc_push_i         (send_s4_q.valid && send_s4_q.loc_push),
      .loc_push_next_i    (action_s3_q.valid && action_s3_q.loc_push),
      .loc_msg_i          (send_s4_q.loc_msg),
      .mem_push_i         (send_s4_q.valid && send_s4_q.mem_push),
      .mem_msg_i          (mem_msg),
      .core_count_o       (core_count),
      .loc_count_o        (loc_count),
      .mem_count_o        (mem_count),
      .core_pop_o         (core_pop),
      .loc_pop_o          (loc_pop),
      .credit_i           (plain_credit),
      .credit_addr_i      (pass_s2_q.req.addr),
      .forward_valid_i    (forward_valid),
      .forward_beat_i     (forward_beat),
      .forward_take_o     (forward_take),
      .mig_valid_i        (mig_valid),
      .mig_flit_i         (mig_flit),
      .mig_last_i         (mig_last),
      .mig_take_o         (mig_take),
      .parity_detect_i    (parity_detect),
      .parity_addr_i      (pass_s2_q.req.addr),
      .parity_set_i       (cm_set_t'(local_set(pass_s2_q.req.addr))),
      .parity_way_i       (parity_way),
      .parity_clear_i     (parity_clear),
      .parity_clear_set_i (cm_set_t'(local_set(pass_s2_q.req.addr))),
      .parity_clear_way_i (parity_clear_way),
      .parity_event_o     (parity_valid_o),
      .parity_event_addr_o(parity_addr_o),
      .req_valid_o        (tx_valid_o[CLASS_REQ]),
      .req_flit_o         (tx_flit_o[CLASS_REQ]),
      .req_ready_i        (tx_ready_i[CLASS_REQ]),
      .rsp_valid_o        (tx_valid_o[CLASS_RSP]),
      .rsp_flit_o         (tx_flit_o[CLASS_RSP]),
      .rsp_ready_i        (tx_ready_i[CLASS_RSP])
  );

  // checks
  logic rx_subbank_ok;
  logic request_known;

  assign request_known = rx_flit_i.hdr.op inside {OP_REQ_NEAR, OP_REQ_FWD, OP_ALLOCATE,
                                                  OP_PARITY_EVICT, OP_MAINT_WAY, OP_LOCK,
                                                  OP_LOCK_VICTIM, OP_INSTALL, OP_RELEASE,
                                                  OP_UNLOCK};

  assign rx_subbank_ok = (SUBBANKS == 1) || (addr_subbank(
      rx_flit_i.hdr.addr, NUM_BANKSETS, BANK_KB
  ) == subbank_i);

  `CM_ASSERT_INIT(subbank_sets_valid, SETS >= 2)
  `CM_ASSERT(subbank_response_ready, rx_ready_o[CLASS_RSP])
  `CM_ASSERT(subbank_rx_class_ready, rx_valid_i |-> rx_ready_o[rx_flit_i.hdr.cls])
  `CM_ASSERT_NEVER(subbank_rx_snoop_class, rx_valid_i && rx_flit_i.hdr.cls == CLASS_SNP)
  `CM_ASSERT(subbank_rx_address, rx_valid_i |-> rx_subbank_ok)
  `CM_ASSERT(subbank_rx_response_known,
             rx_response |-> (answer_valid || pull_valid || fill_valid || ack_valid))
  `CM_ASSERT(subbank_pull_matched, pull_valid |-> pull_match)
  `CM_ASSERT_NEVER(
      subbank_install_without_lock,
      pass_s2_q.valid && pass_s2_q.source == SOURCE_CMD && pass_s2_q.req.op == OP_INSTALL && !migration_locked[pass_s2_q.req.way])
  `CM_ASSERT(subbank_request_op, rx_request |-> request_known)
  `CM_ASSERT_NEVER(subbank_reject_and_release, reject && table_release)

  // command credits: one per command accepted from the queue, plain or in its victim report
  logic choosing_command;

  assign choosing_command = cmd_commit &&
      (pass_s2_q.req.op == OP_ALLOCATE || pass_s2_q.req.op == OP_LOCK_VICTIM);

  `CM_ASSERT(subbank_report_credit_of_command, report_credit |-> choosing_command)
  `CM_ASSERT(
      subbank_victim_report_carries_credit,
      (choosing_command && action_s2.loc_push && action_s2.loc_msg.op == OP_VICTIM) |-> report_credit)
  `CM_COVER(subbank_allocate_parked_credit,
            plain_credit && pass_s2_q.req.op == OP_ALLOCATE && !action_s2.loc_push)
`ifdef CM_ASSERTIONS_ON
  // credits held here, from the command's arrival until its credit leaves on the response link
  localparam int unsigned HELD_W = $clog2(BANK_CMD_CREDITS + 1) + 1;

  logic [HELD_W-1:0] held_q;
  logic              credit_sent;

  assign credit_sent = tx_valid_o[CLASS_RSP] && tx_ready_i[CLASS_RSP] &&
      tx_flit_o[CLASS_RSP].hdr.credit == CREDIT_BANK_CMD &&
      (tx_flit_o[CLASS_RSP].hdr.op == OP_CREDIT || tx_flit_o[CLASS_RSP].hdr.op == OP_VICTIM);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HELD_W'(cmd_push) - HELD_W'(credit_sent);
    end
  end

  `CM_ASSERT(subbank_credits_held_range, 32'(held_q) <= BANK_CMD_CREDITS)
  `CM_ASSERT_NEVER(subbank_credit_without_command, credit_sent && held_q == '0 && !cmd_push)
`endif

endmodule
