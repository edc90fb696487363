// tb_ghash_pkg: classes of the GHASH unit testbench, one per file, included here.
// Expected values come from the reference model jice_model_pkg only.
package tb_ghash_pkg;
  import jice_pkg::*;
  import jice_model_pkg::*;

  `include "tb_report.sv"
  `include "gh_cfg.sv"
  `include "gh_job.sv"
  `include "gh_scoreboard.sv"
  `include "gh_ivh_agent.sv"
  `include "gh_mul_agent.sv"
  `include "gh_stream.sv"
  `include "gh_test.sv"
  `include "gh_test_basic.sv"
  `include "gh_test_b2b.sv"
  `include "gh_test_ivh_side.sv"
  `include "gh_test_reset.sv"
endpackage : tb_ghash_pkg
