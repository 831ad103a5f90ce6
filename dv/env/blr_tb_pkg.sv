// =============================================================================
// blr_tb_pkg.sv : testbench classes of the four-slice environment
// =============================================================================

package blr_tb_pkg;

  import blr_pkg::*;
  import blr_regs_tb_pkg::*;

  `include "blr_tb_cfg.svh"
  `include "blr_scoreboard.svh"
  `include "blr_mesh.svh"
  `include "blr_agents.svh"
  `include "blr_axi_mem.svh"
  `include "blr_ctrl_agents.svh"
  `include "blr_pmu_agent.svh"
  `include "blr_scrub_hooks.svh"
  `include "blr_port_log.svh"
  `include "blr_env.svh"
  `include "blr_quota_sb.svh"
  `include "blr_stash_sb.svh"

endpackage
