package tb_pkg;
  import cm_pkg::*;

  `include "tb_util.svh"
  `include "tb_config.svh"
  `include "tb_memory.svh"
  `include "tb_ref_model.svh"
  `include "tb_request.svh"
  `include "tb_coverage.svh"
  `include "tb_scoreboard.svh"
  `include "tb_l1_agent.svh"
  `include "tb_axi_memory.svh"
  `include "tb_apb_driver.svh"
  `include "tb_port_monitor.svh"
  `include "tb_env.svh"
  `include "tb_lifetime.svh"
  `include "tb_load.svh"
  `include "tb_copy.svh"
endpackage
