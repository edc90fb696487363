// tb_chain_pkg: classes of the chain unit testbench, one per file, included here.
// Expected values come from the reference model jice_model_pkg (jice_aes_ref,
// jice_keywrap_ref, jice_xts_ref) and the bench's own indexed unwrap (chain_kw_model), never from the
// design.
package tb_chain_pkg;
  import jice_pkg::*;
  import jice_model_pkg::*;

  `include "tb_report.sv"
  `include "chain_cfg.sv"
  `include "chain_kw_model.sv"
  `include "chain_job.sv"
  `include "chain_gen.sv"
  `include "chain_aes_model.sv"
  `include "chain_rdma_model.sv"
  `include "chain_seq_model.sv"
  `include "chain_env.sv"
  `include "chain_check.sv"
  `include "chain_test.sv"
  `include "chain_test_import.sv"
  `include "chain_test_fail.sv"
  `include "chain_test_err.sv"
  `include "chain_test_stall.sv"
  `include "chain_test_reset.sv"
  `include "chain_xts_job.sv"
  `include "chain_xts_env.sv"
  `include "chain_xts_test.sv"
  `include "chain_test_xts.sv"
  `include "chain_test_xts_rel.sv"
  `include "chain_test_xts_carry.sv"
  `include "chain_test_xts_cts.sv"
endpackage : tb_chain_pkg
