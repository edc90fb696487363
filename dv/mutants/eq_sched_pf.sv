// eq_sched_pf: wrapper of jice_sched_pf for the equivalence proof of mutant M14 (eqy,
// dv/mutants/M14.eqy), in the body-controller configuration.
// Function: every port of jice_sched_pf, except that the descriptor read address is cut to
// its low AXI_ADDR_W bits: its only user, jice_rdma_desc, registers
// req_addr_i[AXI_ADDR_W-1:0] and leaves the higher bits unused, so the wrapper observes what
// the design observes. Read with SYNTHESIS defined (no assertion).
module eq_sched_pf
  import jice_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES = 2,
    parameter  int unsigned AXI_ADDR_W = 32,
    localparam int unsigned QIDX_W     = $clog2(NUM_QUEUES)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      eng_enable_i,
    input  logic    [NUM_QUEUES-1:0]                  enable_i,
    input  logic    [NUM_QUEUES-1:0][      PTR_W-1:0] dr_base_i,
    input  logic    [NUM_QUEUES-1:0][RING_LOG2_W-1:0] dr_log2_i,
    input  logic    [NUM_QUEUES-1:0][ RING_IDX_W-1:0] dr_prod_i,
    input  logic    [NUM_QUEUES-1:0][            2:0] axprot_i,
    input  logic    [NUM_QUEUES-1:0][            3:0] axcache_i,
    input  logic    [NUM_QUEUES-1:0]                  halted_i,
    input  logic    [NUM_QUEUES-1:0]                  flush_i,
    output logic                                      drd_req_valid_o,
    input  logic                                      drd_req_ready_i,
    output logic    [   QUEUE_W-1:0]                  drd_req_qid_o,
    output logic    [AXI_ADDR_W-1:0]                  drd_req_addr_o,
    output logic    [           2:0]                  drd_req_cnt_o,
    output logic    [           2:0]                  drd_req_axprot_o,
    output logic    [           3:0]                  drd_req_axcache_o,
    input  logic                                      drd_valid_i,
    output logic                                      drd_ready_o,
    input  desc_t                                     drd_desc_i,
    input  status_e                                   drd_err_i,
    input  logic    [   QUEUE_W-1:0]                  drd_qid_i,
    input  logic                                      take_i,
    input  logic    [    QIDX_W-1:0]                  take_qid_i,
    output desc_t                                     desc_o,
    output logic    [NUM_QUEUES-1:0]                  has_desc_o,
    output logic    [NUM_QUEUES-1:0][      CTX_W-1:0] head_ctx_o,
    output logic    [NUM_QUEUES-1:0]                  head_chg_o,
    output logic    [NUM_QUEUES-1:0][ RING_IDX_W-1:0] dr_cons_o,
    output logic    [NUM_QUEUES-1:0]                  pf_busy_o,
    output logic                                      derr_valid_o,
    output logic    [    QIDX_W-1:0]                  derr_qid_o,
    output status_e                                   derr_status_o
);

  logic [PTR_W-1:0] addr;

  jice_sched_pf #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_pf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .eng_enable_i     (eng_enable_i),
      .enable_i         (enable_i),
      .dr_base_i        (dr_base_i),
      .dr_log2_i        (dr_log2_i),
      .dr_prod_i        (dr_prod_i),
      .axprot_i         (axprot_i),
      .axcache_i        (axcache_i),
      .halted_i         (halted_i),
      .flush_i          (flush_i),
      .drd_req_valid_o  (drd_req_valid_o),
      .drd_req_ready_i  (drd_req_ready_i),
      .drd_req_qid_o    (drd_req_qid_o),
      .drd_req_addr_o   (addr),
      .drd_req_cnt_o    (drd_req_cnt_o),
      .drd_req_axprot_o (drd_req_axprot_o),
      .drd_req_axcache_o(drd_req_axcache_o),
      .drd_valid_i      (drd_valid_i),
      .drd_ready_o      (drd_ready_o),
      .drd_desc_i       (drd_desc_i),
      .drd_err_i        (drd_err_i),
      .drd_qid_i        (drd_qid_i),
      .take_i           (take_i),
      .take_qid_i       (take_qid_i),
      .desc_o           (desc_o),
      .has_desc_o       (has_desc_o),
      .head_ctx_o       (head_ctx_o),
      .head_chg_o       (head_chg_o),
      .dr_cons_o        (dr_cons_o),
      .pf_busy_o        (pf_busy_o),
      .derr_valid_o     (derr_valid_o),
      .derr_qid_o       (derr_qid_o),
      .derr_status_o    (derr_status_o)
  );

  assign drd_req_addr_o = addr[AXI_ADDR_W-1:0];

endmodule : eq_sched_pf
