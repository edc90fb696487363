// jice_tb_pkg: classes of the top-level bench: agents (dv/agents) and environment (dv/env).
// Function: one class per included file; the tests are in jice_test_pkg. Needs jice_pkg,
//           jice_reg_pkg, jice_model_pkg and the bench interfaces compiled before it.
package jice_tb_pkg;
  import jice_pkg::*;
  import jice_reg_pkg::*;
  import jice_model_pkg::*;

  `include "jice_tb_log.sv"
  `include "jice_tb_cfg.sv"
  // records the agents give
  `include "jice_il_egress.sv"
  // agents
  `include "jice_axi_burst.sv"
  `include "jice_axi_err_rule.sv"
  `include "jice_axi_write_obs.sv"
  `include "jice_axi_mem_agent.sv"
  `include "jice_apb_master.sv"
  `include "jice_key_driver.sv"
  `include "jice_axis_master.sv"
  `include "jice_axis_slave.sv"
  // environment
  `include "jice_addr_alloc.sv"
  `include "jice_ctx_table.sv"
  `include "jice_vec_lines.sv"
  `include "jice_gcm_vectors.sv"
  `include "jice_kw_vectors.sv"
  `include "jice_xts_vectors.sv"
  `include "jice_cmac_vectors.sv"
  `include "jice_job_spec.sv"
  `include "jice_job.sv"
  `include "jice_job_gen.sv"
  `include "jice_coverage.sv"
  `include "jice_scoreboard.sv"
  `include "jice_reg_seq.sv"
  `include "jice_queue_seq.sv"
  `include "jice_drv_host.sv"
  `include "jice_irq_seq.sv"
  // inline path
  `include "jice_il_frame.sv"
  `include "jice_il_gen.sv"
  `include "jice_il_scoreboard.sv"
  `include "jice_il_seq.sv"
  `include "jice_il_vector.sv"
  `include "jice_il_vectors.sv"
  `include "jice_key_scan.sv"
  `include "jice_probe.sv"
  `include "jice_rdma_obs.sv"
  `include "jice_deposit.sv"
  `include "jice_env.sv"
endpackage : jice_tb_pkg
