// tb_chain_if: the ports of jice_fmt_chain (key import and XTS), driven and sampled by the
// chain unit testbench. The bench drives every input with nonblocking assignments after a
// rising edge and samples every signal at the next rising edge (values of the cycle that
// edge ends).
interface tb_chain_if (
    input logic clk
);
  logic                                               rst_n;
  // chain open from the look-aside token generator
  logic                                               copen_ready;
  logic                     [  jice_pkg::CHAIN_W-1:0] copen_chain;
  logic                                               copen_valid;
  jice_fmt_pkg::fmt_copen_t                           copen;
  logic                                               imp_nochain;
  logic                     [jice_pkg::MAX_SLOTS-1:0] abort_slot;
  // candidate to the token arbiter
  logic                                               cand_valid;
  logic                                               cand_ready;
  jice_pkg::tok_t                                     cand;
  // return path
  logic                                               ret_valid;
  jice_pkg::chain_ret_t                               ret;
  // reads tagged by chain
  logic                                               crd_req_valid;
  logic                                               crd_req_ready;
  jice_pkg::crd_req_t                                 crd_req;
  logic                                               crd_valid;
  jice_pkg::crd_item_t                                crd;
  // import install
  logic                                               imp_res_valid;
  logic                                               imp_res_ready;
  jice_pkg::imp_res_t                                 imp_res;
  logic                                               imp_done;
  logic                                               imp_refused;
  // zeroize kill
  logic                                               kill_valid;
  logic                                               kill_all;
  logic                     [    jice_pkg::CTX_W-1:0] kill_ctx;
  // results to the write DMA
  logic                     [jice_pkg::MAX_SLOTS-1:0] det_seen;
  logic                                               cres_valid;
  logic                                               cres_ready;
  jice_pkg::chain_res_t                               cres;
  // XTS: chain open from the J0 stage
  logic                                               xopen_ready;
  logic                     [  jice_pkg::CHAIN_W-1:0] xopen_chain;
  logic                                               xopen_buf;
  logic                                               xopen_valid;
  jice_fmt_pkg::xopen_t                               xopen;
  // XTS: tweak buffers to the token generator, release of a job's chain
  logic                     [ jice_pkg::XTW_BUFS-1:0] xtw_valid;
  logic                     [                  127:0] xtw            [jice_pkg::XTW_BUFS];
  logic                     [ jice_pkg::XTW_BUFS-1:0] xtw_pop;
  logic                                               xrel_valid;
  logic                                               xrel_buf;
  // +cand_ready_gated=1 (diagnostic runs only): the unit sees cand_ready_i only with its own
  // cand_valid_o
  logic                                               cand_gate;
  logic                                               cand_ready_eff;
  assign cand_ready_eff = cand_ready && (!cand_gate || cand_valid);
endinterface : tb_chain_if
