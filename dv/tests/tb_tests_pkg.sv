package tb_tests_pkg;
  import cm_pkg::*;
  import cm_reg_pkg::*;
  import tb_pkg::*;

  `include "tb_test.svh"
  `include "tb_test_random.svh"
  `include "tb_test_states.svh"
  `include "tb_test_races.svh"
  `include "tb_test_reset.svh"
  `include "tb_test_alias.svh"
  `include "tb_test_targets.svh"
  `include "tb_test_errors.svh"
  `include "tb_test_regs.svh"
  `include "tb_test_maint.svh"
  `include "tb_test_flush_traffic.svh"
  `include "tb_test_conflicts.svh"
  `include "tb_test_review.svh"
  `include "tb_test_models.svh"
  `include "tb_test_hang.svh"
  `include "tb_test_migration.svh"
  `include "tb_test_migration_top.svh"
  `include "tb_test_maint_migration.svh"
  `include "tb_test_payoff.svh"
  `include "tb_test_models2.svh"
  `include "tb_test_parity_repair.svh"
  `include "tb_test_parity_empty.svh"
  `include "tb_test_parity_flood.svh"
  `include "tb_test_parity_report.svh"
  `include "tb_test_probe_fence.svh"
  `include "tb_test_axi_writes_full.svh"
  `include "tb_test_parity_overtake.svh"
  `include "tb_test_stale_writeback.svh"
  `include "tb_test_cover_full.svh"
  `include "tb_test_snoop_parity.svh"
  `include "tb_test_parity_writeback.svh"

  task automatic run_test(string name, tb_env env);
    tb_test test;
    case (name)
      "smoke": begin
        tb_test_smoke smoke = new(env);
        test = smoke;
      end
      "random": begin
        tb_test_random random = new(env);
        test = random;
      end
      "states": begin
        tb_test_states selected = new(env);
        test = selected;
      end
      "upgrade_race": begin
        tb_test_upgrade_race selected = new(env);
        test = selected;
      end
      "probe_race": begin
        tb_test_probe_race selected = new(env);
        test = selected;
      end
      "silent_victim": begin
        tb_test_silent_victim selected = new(env);
        test = selected;
      end
      "writeback_hit": begin
        tb_test_writeback_hit selected = new(env);
        test = selected;
      end
      "reset_traffic": begin
        tb_test_reset_traffic selected = new(env);
        test = selected;
      end
      "reset_first_cycle": begin
        tb_test_reset_first_cycle selected = new(env);
        test = selected;
      end
      "alias": begin
        tb_test_alias selected = new(env);
        test = selected;
      end
      "latency": begin
        tb_test_latency selected = new(env);
        test = selected;
      end
      "bandwidth": begin
        tb_test_bandwidth selected = new(env);
        test = selected;
      end
      "bandwidth_full": begin
        tb_test_bandwidth_full selected = new(env);
        test = selected;
      end
      "bounded_wait": begin
        tb_test_bounded_wait selected = new(env);
        test = selected;
      end
      "hub_throughput": begin
        tb_test_hub_throughput selected = new(env);
        test = selected;
      end
      "poison_axi": begin
        tb_test_poison_axi selected = new(env);
        test = selected;
      end
      "poison_inject": begin
        tb_test_poison_inject selected = new(env);
        test = selected;
      end
      "ecc_correct": begin
        tb_test_ecc_correct selected = new(env);
        test = selected;
      end
      "tag_parity": begin
        tb_test_tag_parity selected = new(env);
        test = selected;
      end
      "parity_repair": begin
        tb_test_parity_repair selected = new(env);
        test = selected;
      end
      "parity_flood": begin
        tb_test_parity_flood selected = new(env);
        test = selected;
      end
      "parity_one_report": begin
        tb_test_parity_one_report selected = new(env);
        test = selected;
      end
      "parity_overtake": begin
        tb_test_parity_overtake selected = new(env);
        test = selected;
      end
      "migration_locked_victim": begin
        tb_test_migration_locked_victim selected = new(env);
        test = selected;
      end
      "axi_errors": begin
        tb_test_axi_errors selected = new(env);
        test = selected;
      end
      "regs": begin
        tb_test_regs selected = new(env);
        test = selected;
      end
      "counters": begin
        tb_test_counters selected = new(env);
        test = selected;
      end
      "maintenance": begin
        tb_test_maintenance selected = new(env);
        test = selected;
      end
      "maint_ops": begin
        tb_test_maint_ops selected = new(env);
        test = selected;
      end
      "maint_flush": begin
        tb_test_maint_flush selected = new(env);
        test = selected;
      end
      "maint_errors": begin
        tb_test_maint_errors selected = new(env);
        test = selected;
      end
      "maint_reset": begin
        tb_test_maint_reset selected = new(env);
        test = selected;
      end
      "maint_queued": begin
        tb_test_maint_queued selected = new(env);
        test = selected;
      end
      "maint_flush_time": begin
        tb_test_maint_flush_time selected = new(env);
        test = selected;
      end
      "flush_traffic": begin
        tb_test_flush_traffic selected = new(env);
        test = selected;
      end
      "migration_config": begin
        tb_test_migration_config selected = new(env);
        test = selected;
      end
      "set_conflict": begin
        tb_test_set_conflict selected = new(env);
        test = selected;
      end
      "refill_conflict": begin
        tb_test_refill_conflict selected = new(env);
        test = selected;
      end
      "keep_race": begin
        tb_test_keep_race selected = new(env);
        test = selected;
      end
      "fill_id_reuse": begin
        tb_test_fill_id_reuse selected = new(env);
        test = selected;
      end
      "model_fill_id": begin
        tb_test_model_fill_id selected = new(env);
        test = selected;
      end
      "model_victim_fence": begin
        tb_test_model_victim_fence selected = new(env);
        test = selected;
      end
      "model_parity_fence": begin
        tb_test_model_parity_fence selected = new(env);
        test = selected;
      end
      "model_inv_ordered": begin
        tb_test_model_inv_ordered selected = new(env);
        test = selected;
      end
      "model_wb_credit": begin
        tb_test_model_wb_credit selected = new(env);
        test = selected;
      end
      "model_migration_fence": begin
        tb_test_model_migration_fence selected = new(env);
        test = selected;
      end
      "model_release": begin
        tb_test_model_release selected = new(env);
        test = selected;
      end
      "model_park": begin
        tb_test_model_park selected = new(env);
        test = selected;
      end
      "model_pulled_data": begin
        tb_test_model_pulled_data selected = new(env);
        test = selected;
      end
      "model_parity_wait": begin
        tb_test_model_parity_wait selected = new(env);
        test = selected;
      end
      "model_wb_reserve": begin
        tb_test_model_wb_reserve selected = new(env);
        test = selected;
      end
      "model_dir_bypass": begin
        tb_test_model_dir_bypass selected = new(env);
        test = selected;
      end
      "model_busy_ahead": begin
        tb_test_model_busy_ahead selected = new(env);
        test = selected;
      end
      "model_table_bypass": begin
        tb_test_model_table_bypass selected = new(env);
        test = selected;
      end
      "model_mshr_ahead": begin
        tb_test_model_mshr_ahead selected = new(env);
        test = selected;
      end
      "sharer_read_unique": begin
        tb_test_sharer_read_unique selected = new(env);
        test = selected;
      end
      "snoop_wait": begin
        tb_test_snoop_wait selected = new(env);
        test = selected;
      end
      "probe_fence": begin
        tb_test_probe_fence selected = new(env);
        test = selected;
      end
      "snoop_answer": begin
        tb_test_snoop_answer selected = new(env);
        test = selected;
      end
      "parity_fill": begin
        tb_test_parity_fill selected = new(env);
        test = selected;
      end
      "stale_writeback": begin
        tb_test_stale_writeback selected = new(env);
        test = selected;
      end
      "migration_swap": begin
        tb_test_migration_swap selected = new(env);
        test = selected;
      end
      "migration_hub": begin
        tb_test_migration_hub selected = new(env);
        test = selected;
      end
      "migration_move": begin
        tb_test_migration_move selected = new(env);
        test = selected;
      end
      "migration_cancel": begin
        tb_test_migration_cancel selected = new(env);
        test = selected;
      end
      "migration_steps": begin
        tb_test_migration_steps selected = new(env);
        test = selected;
      end
      "migration_hub_full": begin
        tb_test_migration_hub_full selected = new(env);
        test = selected;
      end
      "migration_probe_race": begin
        tb_test_migration_probe_race selected = new(env);
        test = selected;
      end
      "migration_writeback": begin
        tb_test_migration_writeback selected = new(env);
        test = selected;
      end
      "maint_migration": begin
        tb_test_maint_migration selected = new(env);
        test = selected;
      end
      "migration_cancel_cases": begin
        tb_test_migration_cancel_cases selected = new(env);
        test = selected;
      end
      "migration_move_queued": begin
        tb_test_migration_move_queued selected = new(env);
        test = selected;
      end
      "migration_victim_race": begin
        tb_test_migration_victim_race selected = new(env);
        test = selected;
      end
      "migration_source_nack": begin
        tb_test_migration_source_nack selected = new(env);
        test = selected;
      end
      "migration_ecc": begin
        tb_test_migration_ecc selected = new(env);
        test = selected;
      end
      "migration_delayed_probe": begin
        tb_test_migration_delayed_probe selected = new(env);
        test = selected;
      end
      "migration_random": begin
        tb_test_migration_random selected = new(env);
        test = selected;
      end
      "payoff": begin
        tb_test_payoff selected = new(env);
        test = selected;
      end
      "model_victim_nack": begin
        tb_test_model_victim_nack selected = new(env);
        test = selected;
      end
      "model_maint_race": begin
        tb_test_model_maint_race selected = new(env);
        test = selected;
      end
      "model_maint_wait": begin
        tb_test_model_maint_wait selected = new(env);
        test = selected;
      end
      "model_drop_behind": begin
        tb_test_model_drop_behind selected = new(env);
        test = selected;
      end
      "model_victim_event": begin
        tb_test_model_victim_event selected = new(env);
        test = selected;
      end
      "parity_empty_one": begin
        tb_test_parity_empty_one selected = new(env);
        test = selected;
      end
      "parity_empty_several": begin
        tb_test_parity_empty_several selected = new(env);
        test = selected;
      end
      "parity_empty_inflight": begin
        tb_test_parity_empty_inflight selected = new(env);
        test = selected;
      end
      "axi_writes_full": begin
        tb_test_axi_writes_full selected = new(env);
        test = selected;
      end
      "miss_registers_full": begin
        tb_test_miss_registers_full selected = new(env);
        test = selected;
      end
      "snoop_parity": begin
        tb_test_snoop_parity selected = new(env);
        test = selected;
      end
      "parity_clean_evict", "parity_dirty_evict", "parity_dirty_l1": begin
        tb_test_parity_writeback selected = new(env, name);
        test = selected;
      end
      "state_holders": begin
        tb_test_state_holders selected = new(env);
        test = selected;
      end
      default: tb_fail($sformatf("unknown test %s", name));
    endcase
    test.run();
  endtask
endpackage
