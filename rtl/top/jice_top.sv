// jice_top: Jerez-ICE AES-GCM/GMAC engine, top level.
// Function: APB4 register file (pclk domain, one handshake CDC), queue scheduler, read and
//           write DMA on one AXI4 master, job formatter and token arbiter, AES pipeline,
//           route stage, GHASH, tag unit, output sequencers, context store with key-load
//           port and H-power unit, inline stream unit (AXI4-Stream MACsec port). All
//           configuration is by the parameters below, checked at elaboration; the shipped
//           sets are cfg/zonal-gateway.cfg and cfg/body-controller.cfg.
// Latency:  see the specification, sections "Architecture" and "Integration".
// Handshakes: APB4 (PREADY waits for the core-domain answer); AXI4 master, RREADY and
//           BREADY constant 1 out of reset; AXI4-Stream ingress/egress; key-load port
//           request and response valid/ready; irq_o a level in the core clock domain.
module jice_top
  import jice_pkg::*;
#(
    parameter int unsigned AXI_DATA_W         = 128,  // 64 or 128
    parameter int unsigned AXI_ADDR_W         = 40,   // 32..64
    parameter int unsigned AXI_ID_W           = 4,
    parameter int unsigned STRM_DATA_W        = 128,  // 64 or 128
    parameter int unsigned AES_UNROLLED       = 1,    // 1 unrolled, 0 iterative round unit
    parameter int unsigned AES_KS_MASK        = 7,    // bit 0 AES-128, 1 AES-192, 2 AES-256
    parameter int unsigned AES_INV_EN         = 1,    // 1: the AES inverse cipher is built
    parameter int unsigned KWRAP_EN           = 1,    // 1: key import by AES key wrap built
    parameter int unsigned CMAC_EN            = 1,    // 1: AES-CMAC built
    parameter int unsigned XTS_EN             = 0,    // 1: AES-XTS built
    parameter int unsigned CHAINS             = 16,   // chains of the chain unit, 2..16
    parameter int unsigned GHASH_LANES        = 4,    // q
    parameter int unsigned GF_MUL_STAGES      = 2,
    parameter int unsigned NUM_CTX            = 256,
    parameter int unsigned NUM_QUEUES         = 8,
    parameter int unsigned RD_MAX_OUTSTANDING = 16,
    parameter int unsigned JOB_SLOTS          = 16,
    parameter int unsigned INLINE_FRAMES      = 8
) (
    // core clock domain
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     test_en_i,
    // APB4 slave (pclk_i domain)
    input  logic                     pclk_i,
    input  logic                     presetn_i,
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic [             11:0] paddr_i,
    input  logic [             31:0] pwdata_i,
    input  logic [              3:0] pstrb_i,
    input  logic [              2:0] pprot_i,
    output logic [             31:0] prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,
    // AXI4 master: write address
    output logic [     AXI_ID_W-1:0] m_axi_awid_o,
    output logic [   AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [              7:0] m_axi_awlen_o,
    output logic [              2:0] m_axi_awsize_o,
    output logic [              1:0] m_axi_awburst_o,
    output logic                     m_axi_awlock_o,
    output logic [              3:0] m_axi_awcache_o,
    output logic [              2:0] m_axi_awprot_o,
    output logic                     m_axi_awvalid_o,
    input  logic                     m_axi_awready_i,
    // AXI4 master: write data
    output logic [   AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [ AXI_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                     m_axi_wlast_o,
    output logic                     m_axi_wvalid_o,
    input  logic                     m_axi_wready_i,
    // AXI4 master: write response
    input  logic [     AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [              1:0] m_axi_bresp_i,
    input  logic                     m_axi_bvalid_i,
    output logic                     m_axi_bready_o,
    // AXI4 master: read address
    output logic [     AXI_ID_W-1:0] m_axi_arid_o,
    output logic [   AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [              7:0] m_axi_arlen_o,
    output logic [              2:0] m_axi_arsize_o,
    output logic [              1:0] m_axi_arburst_o,
    output logic                     m_axi_arlock_o,
    output logic [              3:0] m_axi_arcache_o,
    output logic [              2:0] m_axi_arprot_o,
    output logic                     m_axi_arvalid_o,
    input  logic                     m_axi_arready_i,
    // AXI4 master: read data
    input  logic [     AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [   AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [              1:0] m_axi_rresp_i,
    input  logic                     m_axi_rlast_i,
    input  logic                     m_axi_rvalid_i,
    output logic                     m_axi_rready_o,
    // AXI4-Stream ingress (slave): frames, sideband on tuser of the first beat
    input  logic                     s_axis_tvalid_i,
    output logic                     s_axis_tready_o,
    input  logic [  STRM_DATA_W-1:0] s_axis_tdata_i,
    input  logic [STRM_DATA_W/8-1:0] s_axis_tkeep_i,
    input  logic                     s_axis_tlast_i,
    input  logic [      TUSER_W-1:0] s_axis_tuser_i,
    // AXI4-Stream egress (master): status on tuser of the last beat
    output logic                     m_axis_tvalid_o,
    input  logic                     m_axis_tready_i,
    output logic [  STRM_DATA_W-1:0] m_axis_tdata_o,
    output logic [STRM_DATA_W/8-1:0] m_axis_tkeep_o,
    output logic                     m_axis_tlast_o,
    output logic [      TUSER_W-1:0] m_axis_tuser_o,
    // key-load port (from the HSM)
    input  logic                     key_req_valid_i,
    output logic                     key_req_ready_o,
    input  logic [              1:0] key_req_cmd_i,     // kcmd_e
    input  logic [        CTX_W-1:0] key_req_ctx_i,
    input  logic [              1:0] key_req_size_i,    // key_size_e
    input  logic [        KEY_W-1:0] key_req_key_i,
    input  logic [             15:0] key_req_policy_i,  // policy_t
    input  logic                     key_req_xpn_i,     // install with extended PNs
    input  logic [       SSCI_W-1:0] key_req_ssci_i,    // XPN install: SSCI
    input  logic [       SALT_W-1:0] key_req_salt_i,    // XPN install: salt
    input  logic [              1:0] key_req_usage_i,   // install: usage_e (0 GCM)
    input  logic [        KEY_W-1:0] key_req_key2_i,    // XTS install: Key2
    output logic                     key_rsp_valid_o,
    input  logic                     key_rsp_ready_i,
    output logic [              2:0] key_rsp_status_o,  // krsp_e
    output logic [        CTX_W-1:0] key_rsp_ctx_o,
    // interrupt (core clock domain level)
    output logic                     irq_o
);

  `include "jice_assert.svh"

  // ---------------------------------------------------------------------------------------
  // Configuration checks
  // ---------------------------------------------------------------------------------------
  localparam int unsigned NUM_SLOTS = JOB_SLOTS + INLINE_FRAMES;
  localparam bit UNROLLED = (AES_UNROLLED != 0);
  localparam logic [2:0] KS_MASK = AES_KS_MASK[2:0];
  localparam bit AES_INV_BUILT = (AES_INV_EN != 0);
  localparam int unsigned LA_OBUF_DEPTH = UNROLLED ? 64 : 16;
  localparam int unsigned IL_OBUF_DEPTH = UNROLLED ? 64 : 16;
  // Key sizes of XTS (AES_KS_MASK bits): XTS-AES-128 and XTS-AES-256.
  localparam logic [2:0] KS_XTS = 3'b101;
  localparam bit CHAIN_ALGS = (KWRAP_EN != 0) || (CMAC_EN != 0) || (XTS_EN != 0);

  `JICE_STATIC_ASSERT(g_chk_axi_w, (AXI_DATA_W == 64) || (AXI_DATA_W == 128),
                      "AXI_DATA_W must be 64 or 128")
  `JICE_STATIC_ASSERT(g_chk_strm_w, (STRM_DATA_W == 64) || (STRM_DATA_W == 128),
                      "STRM_DATA_W must be 64 or 128")
  // The read and write DMA increment the address bits above a 16-beat span in one cycle,
  // at most 32 bits wide: AXI_ADDR_W up to 40 with a 128-bit bus, 39 with a 64-bit bus.
  localparam int unsigned AXI_ADDR_MAX = 32 + $clog2(AXI_DATA_W / 8) + 4;
  // One reorder-buffer region of 16 beats per outstanding read, a power of two.
  localparam bit RD_OUT_OK = (RD_MAX_OUTSTANDING >= 2) && (RD_MAX_OUTSTANDING <= 16) &&
                             ((RD_MAX_OUTSTANDING & (RD_MAX_OUTSTANDING - 1)) == 0);

  `JICE_STATIC_ASSERT(g_chk_addr_w, (AXI_ADDR_W >= 32) && (AXI_ADDR_W <= AXI_ADDR_MAX),
                      "AXI_ADDR_W must be 32..40 (32..39 with a 64-bit AXI bus)")
  `JICE_STATIC_ASSERT(g_chk_id_w, (AXI_ID_W >= 2) && (AXI_ID_W <= 4), "AXI_ID_W must be 2..4")
  `JICE_STATIC_ASSERT(g_chk_id_rd, (1 << AXI_ID_W) >= RD_MAX_OUTSTANDING,
                      "AXI_ID_W must give one ARID per outstanding burst")
  `JICE_STATIC_ASSERT(g_chk_rd_out, RD_OUT_OK, "RD_MAX_OUTSTANDING must be 2, 4, 8 or 16")
  `JICE_STATIC_ASSERT(g_chk_lanes, (GHASH_LANES >= 2) && (GHASH_LANES <= MAX_LANES),
                      "GHASH_LANES must be 2..4")
  `JICE_STATIC_ASSERT(g_chk_mul, (GF_MUL_STAGES >= 1) && (GF_MUL_STAGES <= GHASH_LANES),
                      "GF_MUL_STAGES must be 1..GHASH_LANES (multiplier latency within q)")
  `JICE_STATIC_ASSERT(g_chk_ctx, (NUM_CTX >= 2) && (NUM_CTX <= MAX_CTX), "NUM_CTX must be 2..256")
  `JICE_STATIC_ASSERT(g_chk_queues, (NUM_QUEUES >= 2) && (NUM_QUEUES <= MAX_QUEUES),
                      "NUM_QUEUES must be 2..8")
  `JICE_STATIC_ASSERT(g_chk_slots, (JOB_SLOTS >= 2) && (NUM_SLOTS <= MAX_SLOTS),
                      "JOB_SLOTS + INLINE_FRAMES must be at most 32, JOB_SLOTS at least 2")
  `JICE_STATIC_ASSERT(g_chk_ks, (AES_KS_MASK != 0) && (AES_KS_MASK < 8),
                      "AES_KS_MASK must enable at least one key size of three")
  `JICE_STATIC_ASSERT(g_chk_unrolled, AES_UNROLLED < 2, "AES_UNROLLED must be 0 or 1")
  `JICE_STATIC_ASSERT(g_chk_inv_en, AES_INV_EN < 2, "AES_INV_EN must be 0 or 1")
  `JICE_STATIC_ASSERT(g_chk_kwrap_en, KWRAP_EN < 2, "KWRAP_EN must be 0 or 1")
  `JICE_STATIC_ASSERT(g_chk_kwrap_inv, (KWRAP_EN == 0) || (AES_INV_EN == 1),
                      "KWRAP_EN needs the AES inverse cipher (AES_INV_EN = 1)")
  `JICE_STATIC_ASSERT(g_chk_cmac_en, CMAC_EN < 2, "CMAC_EN must be 0 or 1")
  `JICE_STATIC_ASSERT(g_chk_xts_en, XTS_EN < 2, "XTS_EN must be 0 or 1")
  // XTS keeps Key2 in the context's H-power word (256 bits: two lanes), decrypts with the
  // inverse cipher and has the key sizes 128 and 256 only.
  `JICE_STATIC_ASSERT(g_chk_xts_lanes, (XTS_EN == 0) || (GHASH_LANES >= 2),
                      "XTS_EN needs GHASH_LANES >= 2 (Key2 in the H-power word)")
  `JICE_STATIC_ASSERT(g_chk_xts_inv, (XTS_EN == 0) || (AES_INV_EN == 1),
                      "XTS_EN needs the AES inverse cipher (AES_INV_EN = 1)")
  `JICE_STATIC_ASSERT(g_chk_xts_ks, (XTS_EN == 0) || ((KS_MASK & KS_XTS) != '0),
                      "XTS_EN needs AES_KS_MASK with AES-128 or AES-256")
  // The chain unit serves key import, AES-CMAC and AES-XTS: CHAINS is checked when any of
  // them is built.
  `JICE_STATIC_ASSERT(g_chk_chains, !CHAIN_ALGS || ((CHAINS >= 2) && (CHAINS <= MAX_CHAINS)),
                      "CHAINS must be 2..16 with KWRAP_EN, CMAC_EN or XTS_EN")

  // Configuration readback (CFG0..CFG2)
  localparam logic [31:0] CFG0_VALUE = {
    AXI_ADDR_W[7:0],
    KS_MASK,
    UNROLLED,
    NUM_QUEUES[3:0],
    GF_MUL_STAGES[3:0],
    GHASH_LANES[3:0],
    AXI_DATA_W[10:3]
  };
  localparam logic [31:0] CFG1_VALUE = {RD_MAX_OUTSTANDING[7:0], JOB_SLOTS[7:0], NUM_CTX[15:0]};
  // CFG2: the three chain-unit algorithms; CHAINS reads 0 when none of them is built.
  localparam logic CFG2_CMAC_EN = (CMAC_EN != 0);
  localparam logic CFG2_XTS_EN = (XTS_EN != 0);
  localparam logic CFG2_KWRAP_EN = (KWRAP_EN != 0);
  localparam logic [jice_reg_pkg::CFG2_CHAINS_W-1:0] CFG2_CHAINS =
      (CFG2_KWRAP_EN || CFG2_CMAC_EN || CFG2_XTS_EN) ? jice_reg_pkg::CFG2_CHAINS_W'(CHAINS) : '0;
  localparam logic [31:0] CFG2_VALUE = {
    3'd0,
    CFG2_CHAINS,
    5'd0,
    CFG2_KWRAP_EN,
    CFG2_XTS_EN,
    CFG2_CMAC_EN,
    STRM_DATA_W[10:3],
    INLINE_FRAMES[7:0]
  };
  localparam logic CFG2_KW_OK = (CFG2_VALUE[jice_reg_pkg::CFG2_KWRAP_EN_BIT] == CFG2_KWRAP_EN) &&
                               (CFG2_VALUE[jice_reg_pkg::CFG2_CMAC_EN_BIT] == CFG2_CMAC_EN) &&
                               (CFG2_VALUE[jice_reg_pkg::CFG2_XTS_EN_BIT] == CFG2_XTS_EN);
  localparam logic CFG2_CH_OK =
      (CFG2_VALUE[jice_reg_pkg::CFG2_CHAINS_LSB+:jice_reg_pkg::CFG2_CHAINS_W] == CFG2_CHAINS);
  `JICE_STATIC_ASSERT(g_chk_cfg2, CFG2_KW_OK && CFG2_CH_OK,
                      "CFG2_VALUE does not follow the CFG2 field positions")

  // ---------------------------------------------------------------------------------------
  // Core reset: asserted asynchronously, released synchronously
  // ---------------------------------------------------------------------------------------
  logic rst_core_n;

  jice_rst_sync u_rst_sync (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .rst_no   (rst_core_n)
  );

  // ---------------------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------------------
  // register file <-> scheduler
  logic                           eng_enable;
  logic                           il_enable;
  q_cfg_t                         q_cfg              [NUM_QUEUES];
  logic          [NUM_QUEUES-1:0] q_flush;
  q_stat_t                        q_stat             [NUM_QUEUES];
  logic          [NUM_QUEUES-1:0] q_cpl_evt;
  logic          [NUM_QUEUES-1:0] q_flush_done;
  logic                           engine_idle;

  // register file <-> context store, key status
  logic                           key_busy;
  logic                           key_done_evt;
  logic                           attr_valid;
  logic                           attr_ready;
  logic                           attr_write;
  logic          [     CTX_W-1:0] attr_idx;
  logic          [           5:0] attr_wmask;
  ctx_state_t                     attr_wdata;
  logic                           attr_rsp_valid;
  ctx_state_t                     attr_rsp;
  logic                           attr_rsp_ctx_valid;
  logic                           attr_rsp_pending;
  logic                           raise_valid;
  logic                           raise_ready;
  logic          [     CTX_W-1:0] raise_ctx;
  logic          [      PN_W-1:0] raise_pn;
  logic                           raise_done;
  logic          [      PN_W-1:0] raise_next;

  // descriptor prefetch
  logic                           drd_req_valid;
  logic                           drd_req_ready;
  logic          [   QUEUE_W-1:0] drd_req_qid;
  logic          [     PTR_W-1:0] drd_req_addr;
  logic          [           2:0] drd_req_cnt;
  logic          [           2:0] drd_req_axprot;
  logic          [           3:0] drd_req_axcache;
  logic                           drd_valid;
  logic                           drd_ready;
  desc_t                          drd_desc;
  status_e                        drd_err;
  logic          [   QUEUE_W-1:0] drd_qid;

  // context interlock
  logic          [   NUM_CTX-1:0] ctx_valid;
  logic          [   NUM_CTX-1:0] ctx_hold;
  logic          [     CTX_W-1:0] drain_ctx;
  logic                           drain_busy;
  logic                           sched_drain_busy;


  // dispatch
  logic                           rd_job_valid;
  logic                           rd_job_ready;
  job_t                           rd_job;
  logic                           fmt_job_valid;
  logic                           fmt_job_ready;
  job_t                           fmt_job;
  logic                           wr_job_valid;
  logic                           wr_job_ready;
  job_t                           wr_job;
  logic          [ MAX_SLOTS-1:0] abort_slot;

  // job done and completions
  logic                           done_valid;
  logic                           done_ready;
  logic          [    SLOT_W-1:0] done_slot;
  status_e                        done_status;
  phase_e                         done_phase;
  logic          [          31:0] done_bytes;
  logic                           cpl_valid;
  logic                           cpl_ready;
  logic          [     PTR_W-1:0] cpl_addr;
  cpl_t                           cpl_rec;
  logic          [   QUEUE_W-1:0] cpl_qid;
  logic          [           2:0] cpl_axprot;
  logic          [           3:0] cpl_axcache;
  logic                           cpl_rsp_valid;
  logic          [   QUEUE_W-1:0] cpl_rsp_qid;
  status_e                        cpl_rsp_err;


  // read DMA -> formatter, write DMA
  logic                           fld_valid;
  logic                           fld_ready;
  fld_item_t                      fld_item;
  logic                           dst_valid;
  logic                           dst_ready;
  dst_seg_t                       dst_seg;

  // formatter <-> context store
  logic                           ctx_rd_valid;
  logic                           ctx_rd_ready;
  logic          [     CTX_W-1:0] ctx_rd_idx;
  logic                           ctx_rsp_valid;
  ctx_rsp_t                       ctx_rsp;

  // formatter and inline unit -> GHASH (H powers at the context answer), IV hash
  logic                           fmt_hp_we;
  logic          [    SLOT_W-1:0] fmt_hp_slot;
  logic          [    HPOW_W-1:0] fmt_hp_data;
  logic                           il_hp_we;
  logic          [    SLOT_W-1:0] il_hp_slot;
  logic                           hp_we;
  logic          [    SLOT_W-1:0] hp_slot;
  logic          [    HPOW_W-1:0] hp_data;
  logic                           ivh_valid;
  logic                           ivh_ready;
  logic          [    SLOT_W-1:0] ivh_slot;
  logic          [     BLK_W-1:0] ivh_data;
  logic                           ivh_last;
  logic                           ivh_done;
  logic          [     BLK_W-1:0] ivh_j0;

  // H-power unit
  logic                           hkey_valid;
  logic                           hkey_ready;
  logic          [     KEY_W-1:0] hkey_key;
  key_size_e                      hkey_key_size;
  logic                           hkey_flush;
  logic                           h_valid;
  logic          [     BLK_W-1:0] h_value;
  logic                           mul_valid;
  logic                           mul_ready;
  logic          [     BLK_W-1:0] mul_a;
  logic          [     BLK_W-1:0] mul_b;
  logic                           mul_rsp_valid;
  logic          [     BLK_W-1:0] mul_rsp;
  // zeroize: GHASH scrub request and its end
  logic                           gh_scrub;
  logic                           gh_scrub_done;

  // inline unit <-> context store, register file; inline channel tokens
  logic                           il_rd_valid;
  logic                           il_rd_ready;
  logic          [     CTX_W-1:0] il_rd_idx;
  logic                           il_rsp_valid;
  logic                           il_upd_valid;
  logic                           il_upd_ready;
  logic          [     CTX_W-1:0] il_upd_idx;
  logic                           il_upd_rx;
  logic          [      PN_W-1:0] il_upd_pn;
  logic                           il_upd_exh;
  logic                           il_upd_done;
  logic                           il_drain_busy;
  logic                           il_idle;
  logic                           pn_evt_valid;
  logic          [     CTX_W-1:0] pn_evt_ctx;
  logic          [           6:0] il_stat_inc;
  logic                           il_tok_valid;
  logic                           il_tok_ready;
  tok_t                           il_tok;

  // token stream
  logic                           tok_valid;
  logic                           tok_ready;
  tok_t                           tok;
  logic                           tok_cipher;
  logic                           aes_valid;
  logic          [     BLK_W-1:0] aes_block;
  logic          [    COMP_W-1:0] aes_comp_bits;
  comp_t                          aes_comp;

  // route stage outputs
  logic                           gh_valid;
  gh_in_t                         gh_in;
  logic                           ekj0_valid;
  tag_ekj0_t                      ekj0;
  logic                           exp_valid;
  tag_exp_t                       exp_tag;
  logic          [           1:0] obuf_we;
  obuf_t                          obuf_wr;

  // GHASH -> tag -> sequencers
  logic                           sum_valid;
  gh_sum_t                        gh_sum;
  logic          [           1:0] res_valid;
  logic          [           1:0] res_ready;
  tag_res_t                       res                [         2];
  logic                           la_credit;
  logic                           il_credit;
  logic                           la_out_valid;
  logic                           la_out_ready;
  out_item_t                      la_out;
  logic                           il_out_valid;
  logic                           il_out_ready;
  out_item_t                      il_out;

  // chain unit of the formatter: return path, reads tagged by chain, import install, zeroize
  // kill, results of chain jobs
  logic                           ret_valid;
  chain_ret_t                     ret;
  logic                           crd_req_valid;
  logic                           crd_req_ready;
  crd_req_t                       crd_req;
  logic                           crd_valid;
  crd_item_t                      crd_item;
  logic                           imp_res_valid;
  logic                           imp_res_ready;
  imp_res_t                       imp_res;
  logic                           imp_done;
  logic                           imp_refused;
  logic                           kill_valid;
  logic                           kill_all;
  logic          [     CTX_W-1:0] kill_ctx;
  logic          [ MAX_SLOTS-1:0] det_seen;
  logic                           cres_valid;
  logic                           cres_ready;
  chain_res_t                     cres;
  // AES-CMAC: the chain unit's set of each job (direction, tag length, expected MAC), the
  // route stage's MAC output, the tag unit's results to the write DMA
  logic                           cmac_set_valid;
  tag_cmac_t                      cmac_set;
  logic                           cmac_mac_valid;
  tag_cmac_mac_t                  cmac_mac;
  logic                           mres_valid;
  logic                           mres_ready;
  chain_res_t                     mres;
  // key import: reservation of the key-load sequencer
  logic                           imp_req;
  logic                           imp_gnt;
  logic                           imp_take;

  // ---------------------------------------------------------------------------------------
  // Register file (APB4, CDC, registers, interrupts)
  // ---------------------------------------------------------------------------------------
  jice_regs #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_CTX   (NUM_CTX),
      .CFG0_VALUE(CFG0_VALUE),
      .CFG1_VALUE(CFG1_VALUE),
      .CFG2_VALUE(CFG2_VALUE)
  ) u_regs (
      .test_en_i           (test_en_i),
      .pclk_i              (pclk_i),
      .presetn_i           (presetn_i),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .clk_i               (clk_i),
      .rst_ni              (rst_core_n),
      .eng_enable_o        (eng_enable),
      .il_enable_o         (il_enable),
      .q_cfg_o             (q_cfg),
      .q_flush_o           (q_flush),
      .q_stat_i            (q_stat),
      .q_cpl_evt_i         (q_cpl_evt),
      .q_flush_done_i      (q_flush_done),
      .idle_i              (engine_idle),
      .key_busy_i          (key_busy),
      .key_done_evt_i      (key_done_evt),
      .attr_valid_o        (attr_valid),
      .attr_ready_i        (attr_ready),
      .attr_write_o        (attr_write),
      .attr_idx_o          (attr_idx),
      .attr_wmask_o        (attr_wmask),
      .attr_wdata_o        (attr_wdata),
      .attr_rsp_valid_i    (attr_rsp_valid),
      .attr_rsp_i          (attr_rsp),
      .attr_rsp_ctx_valid_i(attr_rsp_ctx_valid),
      .attr_rsp_pending_i  (attr_rsp_pending),
      .raise_valid_o       (raise_valid),
      .raise_ready_i       (raise_ready),
      .raise_ctx_o         (raise_ctx),
      .raise_pn_o          (raise_pn),
      .raise_done_i        (raise_done),
      .raise_next_i        (raise_next),
      .pn_evt_valid_i      (pn_evt_valid),
      .pn_evt_ctx_i        (pn_evt_ctx),
      .il_stat_inc_i       (il_stat_inc),
      .irq_o               (irq_o)
  );

  // The engine is idle when no queue has work in flight, no inline frame is in flight or
  // due and no key command runs.
  always_comb begin
    engine_idle = !key_busy && il_idle;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      engine_idle = engine_idle && q_stat[q].idle;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Queue scheduler and job table
  // ---------------------------------------------------------------------------------------

  // Without XTS_EN, ALG_XTS descriptors end DESC_MALFORMED at dispatch; without CMAC_EN so
  // do ALG_CMAC descriptors.
  jice_sched #(
      .NUM_QUEUES(NUM_QUEUES),
      .JOB_SLOTS (JOB_SLOTS),
      .NUM_CTX   (NUM_CTX),
      .AXI_ADDR_W(AXI_ADDR_W),
      .KS_MASK   (KS_MASK),
      .KWRAP_EN  (KWRAP_EN != 0),
      .CMAC_EN   (CMAC_EN != 0),
      .XTS_EN    (XTS_EN != 0)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_core_n),
      .eng_enable_i     (eng_enable),
      .q_cfg_i          (q_cfg),
      .q_flush_i        (q_flush),
      .q_stat_o         (q_stat),
      .q_cpl_evt_o      (q_cpl_evt),
      .q_flush_done_o   (q_flush_done),
      .drd_req_valid_o  (drd_req_valid),
      .drd_req_ready_i  (drd_req_ready),
      .drd_req_qid_o    (drd_req_qid),
      .drd_req_addr_o   (drd_req_addr),
      .drd_req_cnt_o    (drd_req_cnt),
      .drd_req_axprot_o (drd_req_axprot),
      .drd_req_axcache_o(drd_req_axcache),
      .drd_valid_i      (drd_valid),
      .drd_ready_o      (drd_ready),
      .drd_desc_i       (drd_desc),
      .drd_err_i        (drd_err),
      .drd_qid_i        (drd_qid),
      .ctx_valid_i      (ctx_valid),
      .ctx_hold_i       (ctx_hold),
      .drain_ctx_i      (drain_ctx),
      .drain_busy_o     (sched_drain_busy),
      .imp_req_o        (imp_req),
      .imp_gnt_i        (imp_gnt),
      .imp_take_o       (imp_take),
      .rd_job_valid_o   (rd_job_valid),
      .rd_job_ready_i   (rd_job_ready),
      .rd_job_o         (rd_job),
      .fmt_job_valid_o  (fmt_job_valid),
      .fmt_job_ready_i  (fmt_job_ready),
      .fmt_job_o        (fmt_job),
      .wr_job_valid_o   (wr_job_valid),
      .wr_job_ready_i   (wr_job_ready),
      .wr_job_o         (wr_job),
      .abort_slot_o     (abort_slot),
      .done_valid_i     (done_valid),
      .done_ready_o     (done_ready),
      .done_slot_i      (done_slot),
      .done_status_i    (done_status),
      .done_phase_i     (done_phase),
      .done_bytes_i     (done_bytes),
      .cpl_valid_o      (cpl_valid),
      .cpl_ready_i      (cpl_ready),
      .cpl_addr_o       (cpl_addr),
      .cpl_o            (cpl_rec),
      .cpl_qid_o        (cpl_qid),
      .cpl_axprot_o     (cpl_axprot),
      .cpl_axcache_o    (cpl_axcache),
      .cpl_rsp_valid_i  (cpl_rsp_valid),
      .cpl_rsp_qid_i    (cpl_rsp_qid),
      .cpl_rsp_err_i    (cpl_rsp_err)
  );

  // ---------------------------------------------------------------------------------------
  // Read DMA
  // ---------------------------------------------------------------------------------------

  jice_rdma #(
      .AXI_DATA_W        (AXI_DATA_W),
      .AXI_ADDR_W        (AXI_ADDR_W),
      .AXI_ID_W          (AXI_ID_W),
      .RD_MAX_OUTSTANDING(RD_MAX_OUTSTANDING),
      .JOB_SLOTS         (JOB_SLOTS),
      .CHAINS            (CHAINS)
  ) u_rdma (
      .clk_i            (clk_i),
      .rst_ni           (rst_core_n),
      .m_axi_arid_o     (m_axi_arid_o),
      .m_axi_araddr_o   (m_axi_araddr_o),
      .m_axi_arlen_o    (m_axi_arlen_o),
      .m_axi_arsize_o   (m_axi_arsize_o),
      .m_axi_arburst_o  (m_axi_arburst_o),
      .m_axi_arlock_o   (m_axi_arlock_o),
      .m_axi_arcache_o  (m_axi_arcache_o),
      .m_axi_arprot_o   (m_axi_arprot_o),
      .m_axi_arvalid_o  (m_axi_arvalid_o),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    (m_axi_rdata_i),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (m_axi_rready_o),
      .drd_req_valid_i  (drd_req_valid),
      .drd_req_ready_o  (drd_req_ready),
      .drd_req_qid_i    (drd_req_qid),
      .drd_req_addr_i   (drd_req_addr),
      .drd_req_cnt_i    (drd_req_cnt),
      .drd_req_axprot_i (drd_req_axprot),
      .drd_req_axcache_i(drd_req_axcache),
      .drd_valid_o      (drd_valid),
      .drd_ready_i      (drd_ready),
      .drd_desc_o       (drd_desc),
      .drd_err_o        (drd_err),
      .drd_qid_o        (drd_qid),
      .job_valid_i      (rd_job_valid),
      .job_ready_o      (rd_job_ready),
      .job_i            (rd_job),
      .abort_slot_i     (abort_slot),
      .fld_valid_o      (fld_valid),
      .fld_ready_i      (fld_ready),
      .fld_o            (fld_item),
      .dst_valid_o      (dst_valid),
      .dst_ready_i      (dst_ready),
      .dst_o            (dst_seg),
      .crd_req_valid_i  (crd_req_valid),
      .crd_req_ready_o  (crd_req_ready),
      .crd_req_i        (crd_req),
      .crd_valid_o      (crd_valid),
      .crd_o            (crd_item)
  );

  // ---------------------------------------------------------------------------------------
  // Write DMA
  // ---------------------------------------------------------------------------------------
  jice_wdma #(
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .AXI_ID_W  (AXI_ID_W),
      .JOB_SLOTS (JOB_SLOTS),
      .CMAC_EN   (CMAC_EN != 0)
  ) u_wdma (
      .clk_i          (clk_i),
      .rst_ni         (rst_core_n),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o (m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .job_valid_i    (wr_job_valid),
      .job_ready_o    (wr_job_ready),
      .job_i          (wr_job),
      .dst_valid_i    (dst_valid),
      .dst_ready_o    (dst_ready),
      .dst_i          (dst_seg),
      .out_valid_i    (la_out_valid),
      .out_ready_o    (la_out_ready),
      .out_i          (la_out),
      .done_valid_o   (done_valid),
      .done_ready_i   (done_ready),
      .done_slot_o    (done_slot),
      .done_status_o  (done_status),
      .done_phase_o   (done_phase),
      .done_bytes_o   (done_bytes),
      .mres_valid_i   (mres_valid),
      .mres_ready_o   (mres_ready),
      .mres_i         (mres),
      .cres_valid_i   (cres_valid),
      .cres_ready_o   (cres_ready),
      .cres_i         (cres),
      .det_seen_o     (det_seen),
      .cpl_valid_i    (cpl_valid),
      .cpl_ready_o    (cpl_ready),
      .cpl_addr_i     (cpl_addr),
      .cpl_i          (cpl_rec),
      .cpl_qid_i      (cpl_qid),
      .cpl_axprot_i   (cpl_axprot),
      .cpl_axcache_i  (cpl_axcache),
      .cpl_rsp_valid_o(cpl_rsp_valid),
      .cpl_rsp_qid_o  (cpl_rsp_qid),
      .cpl_rsp_err_o  (cpl_rsp_err)
  );

  // ---------------------------------------------------------------------------------------
  // Context store, key-load port, H-power unit
  // ---------------------------------------------------------------------------------------
  kreq_t             kreq;
  krsp_t             krsp;

  // Inverse-cipher key of an install: AES unit -> route stage -> H-power unit
  logic  [KEY_W-1:0] aes_ikey;
  logic  [KEY_W-1:0] h_ikey;


  always_comb begin
    kreq.cmd      = kcmd_e'(key_req_cmd_i);
    kreq.ctx      = key_req_ctx_i;
    kreq.key_size = key_size_e'(key_req_size_i);
    kreq.key      = key_req_key_i;
    kreq.policy   = policy_t'(key_req_policy_i);
    kreq.xpn      = key_req_xpn_i;
    kreq.salt     = '{ssci: key_req_ssci_i, salt: key_req_salt_i};
    kreq.usage    = usage_e'(key_req_usage_i);
    kreq.key2     = key_req_key2_i;
  end

  assign key_rsp_status_o = krsp.status;
  assign key_rsp_ctx_o    = krsp.ctx;

  jice_ctx #(
      .NUM_CTX (NUM_CTX),
      .LANES   (GHASH_LANES),
      .KS_MASK (KS_MASK),
      .KWRAP_EN(KWRAP_EN),
      .CMAC_EN (CMAC_EN),
      .XTS_EN  (XTS_EN)
  ) u_ctx (
      .clk_i               (clk_i),
      .rst_ni              (rst_core_n),
      .kreq_valid_i        (key_req_valid_i),
      .kreq_ready_o        (key_req_ready_o),
      .kreq_i              (kreq),
      .krsp_valid_o        (key_rsp_valid_o),
      .krsp_ready_i        (key_rsp_ready_i),
      .krsp_o              (krsp),
      .rd_valid_i          (ctx_rd_valid),
      .rd_ready_o          (ctx_rd_ready),
      .rd_idx_i            (ctx_rd_idx),
      .rd_rsp_valid_o      (ctx_rsp_valid),
      .rd_rsp_o            (ctx_rsp),
      .il_rd_valid_i       (il_rd_valid),
      .il_rd_ready_o       (il_rd_ready),
      .il_rd_idx_i         (il_rd_idx),
      .il_rsp_valid_o      (il_rsp_valid),
      .il_upd_valid_i      (il_upd_valid),
      .il_upd_ready_o      (il_upd_ready),
      .il_upd_idx_i        (il_upd_idx),
      .il_upd_rx_i         (il_upd_rx),
      .il_upd_pn_i         (il_upd_pn),
      .il_upd_exh_i        (il_upd_exh),
      .il_upd_done_o       (il_upd_done),
      .attr_valid_i        (attr_valid),
      .attr_ready_o        (attr_ready),
      .attr_write_i        (attr_write),
      .attr_idx_i          (attr_idx),
      .attr_wmask_i        (attr_wmask),
      .attr_wdata_i        (attr_wdata),
      .attr_rsp_valid_o    (attr_rsp_valid),
      .attr_rsp_o          (attr_rsp),
      .attr_rsp_ctx_valid_o(attr_rsp_ctx_valid),
      .attr_rsp_pending_o  (attr_rsp_pending),
      .ctx_valid_o         (ctx_valid),
      .ctx_hold_o          (ctx_hold),
      .drain_ctx_o         (drain_ctx),
      .drain_busy_i        (drain_busy),
      .hkey_valid_o        (hkey_valid),
      .hkey_ready_i        (hkey_ready),
      .hkey_key_o          (hkey_key),
      .hkey_key_size_o     (hkey_key_size),
      .hkey_flush_o        (hkey_flush),
      .h_valid_i           (h_valid),
      .h_i                 (h_value),
      .h_ikey_i            (h_ikey),
      .mul_valid_o         (mul_valid),
      .mul_ready_i         (mul_ready),
      .mul_a_o             (mul_a),
      .mul_b_o             (mul_b),
      .mul_rsp_valid_i     (mul_rsp_valid),
      .mul_rsp_i           (mul_rsp),
      .gh_scrub_o          (gh_scrub),
      .gh_scrub_done_i     (gh_scrub_done),
      .imp_req_i           (imp_req),
      .imp_gnt_o           (imp_gnt),
      .imp_take_i          (imp_take),
      .imp_res_valid_i     (imp_res_valid),
      .imp_res_ready_o     (imp_res_ready),
      .imp_res_i           (imp_res),
      .imp_done_o          (imp_done),
      .imp_refused_o       (imp_refused),
      .kill_valid_o        (kill_valid),
      .kill_all_o          (kill_all),
      .kill_ctx_o          (kill_ctx),
      .key_busy_o          (key_busy),
      .key_done_evt_o      (key_done_evt)
  );

  // ---------------------------------------------------------------------------------------
  // Job formatter and token arbiter
  // ---------------------------------------------------------------------------------------
  jice_fmt #(
      .NUM_CTX      (NUM_CTX),
      .NUM_QUEUES   (NUM_QUEUES),
      .LANES        (GHASH_LANES),
      .JOB_SLOTS    (JOB_SLOTS),
      .KS_MASK      (KS_MASK),
      .LA_OBUF_DEPTH(LA_OBUF_DEPTH),
      .IL_OBUF_DEPTH(IL_OBUF_DEPTH),
      .CHAINS       (CHAINS),
      .KWRAP_EN     (KWRAP_EN != 0),
      .CMAC_EN      (CMAC_EN != 0),
      .XTS_EN       (XTS_EN != 0)
  ) u_fmt (
      .clk_i           (clk_i),
      .rst_ni          (rst_core_n),
      .job_valid_i     (fmt_job_valid),
      .job_ready_o     (fmt_job_ready),
      .job_i           (fmt_job),
      .fld_valid_i     (fld_valid),
      .fld_ready_o     (fld_ready),
      .fld_i           (fld_item),
      .abort_slot_i    (abort_slot),
      .ctx_req_valid_o (ctx_rd_valid),
      .ctx_req_ready_i (ctx_rd_ready),
      .ctx_req_idx_o   (ctx_rd_idx),
      .ctx_rsp_valid_i (ctx_rsp_valid),
      .ctx_rsp_i       (ctx_rsp),
      .hp_we_o         (fmt_hp_we),
      .hp_slot_o       (fmt_hp_slot),
      .hp_data_o       (fmt_hp_data),
      .ivh_valid_o     (ivh_valid),
      .ivh_ready_i     (ivh_ready),
      .ivh_slot_o      (ivh_slot),
      .ivh_data_o      (ivh_data),
      .ivh_last_o      (ivh_last),
      .ivh_done_i      (ivh_done),
      .ivh_j0_i        (ivh_j0),
      .hkey_valid_i    (hkey_valid),
      .hkey_ready_o    (hkey_ready),
      .hkey_key_i      (hkey_key),
      .hkey_key_size_i (hkey_key_size),
      .hkey_flush_i    (hkey_flush),
      .il_tok_valid_i  (il_tok_valid),
      .il_tok_ready_o  (il_tok_ready),
      .il_tok_i        (il_tok),
      .la_credit_i     (la_credit),
      .il_credit_i     (il_credit),
      .tok_valid_o     (tok_valid),
      .tok_ready_i     (tok_ready),
      .tok_o           (tok),
      .ret_valid_i     (ret_valid),
      .ret_i           (ret),
      .crd_req_valid_o (crd_req_valid),
      .crd_req_ready_i (crd_req_ready),
      .crd_req_o       (crd_req),
      .crd_valid_i     (crd_valid),
      .crd_i           (crd_item),
      .imp_res_valid_o (imp_res_valid),
      .imp_res_ready_i (imp_res_ready),
      .imp_res_o       (imp_res),
      .imp_done_i      (imp_done),
      .imp_refused_i   (imp_refused),
      .kill_valid_i    (kill_valid),
      .kill_all_i      (kill_all),
      .kill_ctx_i      (kill_ctx),
      .det_seen_i      (det_seen),
      .cres_valid_o    (cres_valid),
      .cres_ready_i    (cres_ready),
      .cres_o          (cres),
      .cmac_set_valid_o(cmac_set_valid),
      .cmac_set_o      (cmac_set)
  );


  // ---------------------------------------------------------------------------------------
  // AES pipeline; J0, TEXT and HKEY run the cipher, the other kinds bypass it
  // ---------------------------------------------------------------------------------------
  assign tok_cipher = (tok.comp.kind == TOK_J0) || (tok.comp.kind == TOK_TEXT) ||
                      (tok.comp.kind == TOK_HKEY);

  // The inverse-cipher key of a forward token goes to the route stage, which keeps that of
  // an install's HKEY token for the H-power unit (stored with H in the context).
  jice_aes #(
      .UNROLLED(UNROLLED),
      .KS_MASK (KS_MASK),
      .INV_EN  (AES_INV_BUILT),
      .COMP_W  (COMP_W)
  ) u_aes (
      .clk_i        (clk_i),
      .rst_ni       (rst_core_n),
      .in_valid_i   (tok_valid),
      .in_ready_o   (tok_ready),
      .in_cipher_i  (tok_cipher),
      .in_inv_i     (tok.aes_dir == AES_INV),
      .in_block_i   (tok.block),
      .in_key_i     (tok.key),
      .in_key_size_i(tok.key_size),
      .in_comp_i    (tok.comp),
      .out_valid_o  (aes_valid),
      .out_block_o  (aes_block),
      .out_ikey_o   (aes_ikey),
      .out_comp_o   (aes_comp_bits)
  );

  assign aes_comp = comp_t'(aes_comp_bits);

  // ---------------------------------------------------------------------------------------
  // Route stage
  // ---------------------------------------------------------------------------------------
  jice_route u_route (
      .clk_i           (clk_i),
      .rst_ni          (rst_core_n),
      .aes_valid_i     (aes_valid),
      .aes_block_i     (aes_block),
      .aes_comp_i      (aes_comp),
      .aes_ikey_i      (aes_ikey),
      .gh_valid_o      (gh_valid),
      .gh_o            (gh_in),
      .ekj0_valid_o    (ekj0_valid),
      .ekj0_o          (ekj0),
      .exp_valid_o     (exp_valid),
      .exp_o           (exp_tag),
      .h_valid_o       (h_valid),
      .h_o             (h_value),
      .h_ikey_o        (h_ikey),
      .ret_valid_o     (ret_valid),
      .ret_o           (ret),
      .cmac_mac_valid_o(cmac_mac_valid),
      .cmac_mac_o      (cmac_mac),
      .obuf_we_o       (obuf_we),
      .obuf_o          (obuf_wr)
  );

  // ---------------------------------------------------------------------------------------
  // GHASH and tag unit
  // ---------------------------------------------------------------------------------------
  jice_ghash #(
      .LANES     (GHASH_LANES),
      .MUL_STAGES(GF_MUL_STAGES),
      .NUM_SLOTS (NUM_SLOTS)
  ) u_ghash (
      .clk_i          (clk_i),
      .rst_ni         (rst_core_n),
      .in_valid_i     (gh_valid),
      .in_i           (gh_in),
      .hp_we_i        (hp_we),
      .hp_slot_i      (hp_slot),
      .hp_data_i      (hp_data),
      .ivh_valid_i    (ivh_valid),
      .ivh_ready_o    (ivh_ready),
      .ivh_slot_i     (ivh_slot),
      .ivh_data_i     (ivh_data),
      .ivh_last_i     (ivh_last),
      .ivh_done_o     (ivh_done),
      .ivh_j0_o       (ivh_j0),
      .mul_valid_i    (mul_valid),
      .mul_ready_o    (mul_ready),
      .mul_a_i        (mul_a),
      .mul_b_i        (mul_b),
      .mul_rsp_valid_o(mul_rsp_valid),
      .mul_rsp_o      (mul_rsp),
      .sum_valid_o    (sum_valid),
      .sum_o          (gh_sum),
      .scrub_req_i    (gh_scrub),
      .scrub_done_o   (gh_scrub_done)
  );

  jice_tag #(
      .NUM_SLOTS(NUM_SLOTS),
      .LA_DEPTH (JOB_SLOTS),
      .IL_DEPTH (INLINE_FRAMES),
      .CMAC_EN  (CMAC_EN != 0)
  ) u_tag (
      .clk_i           (clk_i),
      .rst_ni          (rst_core_n),
      .ekj0_valid_i    (ekj0_valid),
      .ekj0_i          (ekj0),
      .exp_valid_i     (exp_valid),
      .exp_i           (exp_tag),
      .sum_valid_i     (sum_valid),
      .sum_i           (gh_sum),
      .res_valid_o     (res_valid),
      .res_ready_i     (res_ready),
      .res_o           (res),
      .cmac_set_valid_i(cmac_set_valid),
      .cmac_set_i      (cmac_set),
      .cmac_mac_valid_i(cmac_mac_valid),
      .cmac_mac_i      (cmac_mac),
      .mres_valid_o    (mres_valid),
      .mres_ready_i    (mres_ready),
      .mres_o          (mres)
  );

  // ---------------------------------------------------------------------------------------
  // Output sequencers: look-aside to the write DMA, inline to the stream egress
  // ---------------------------------------------------------------------------------------
  jice_outseq #(
      .DEPTH(LA_OBUF_DEPTH),
      .CHAN (CH_LA)
  ) u_outseq_la (
      .clk_i      (clk_i),
      .rst_ni     (rst_core_n),
      .wr_valid_i (obuf_we[CH_LA]),
      .wr_i       (obuf_wr),
      .credit_o   (la_credit),
      .res_valid_i(res_valid[CH_LA]),
      .res_ready_o(res_ready[CH_LA]),
      .res_i      (res[CH_LA]),
      .out_valid_o(la_out_valid),
      .out_ready_i(la_out_ready),
      .out_o      (la_out)
  );

  jice_outseq #(
      .DEPTH(IL_OBUF_DEPTH),
      .CHAN (CH_IL)
  ) u_outseq_il (
      .clk_i      (clk_i),
      .rst_ni     (rst_core_n),
      .wr_valid_i (obuf_we[CH_IL]),
      .wr_i       (obuf_wr),
      .credit_o   (il_credit),
      .res_valid_i(res_valid[CH_IL]),
      .res_ready_o(res_ready[CH_IL]),
      .res_i      (res[CH_IL]),
      .out_valid_o(il_out_valid),
      .out_ready_i(il_out_ready),
      .out_o      (il_out)
  );

  // ---------------------------------------------------------------------------------------
  // Inline stream unit: AXI4-Stream MACsec port
  // ---------------------------------------------------------------------------------------
  jice_stream #(
      .STRM_DATA_W  (STRM_DATA_W),
      .NUM_CTX      (NUM_CTX),
      .JOB_SLOTS    (JOB_SLOTS),
      .INLINE_FRAMES(INLINE_FRAMES),
      .KS_MASK      (KS_MASK)
  ) u_stream (
      .clk_i          (clk_i),
      .rst_ni         (rst_core_n),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .il_enable_i    (il_enable),
      .pn_evt_valid_o (pn_evt_valid),
      .pn_evt_ctx_o   (pn_evt_ctx),
      .il_stat_inc_o  (il_stat_inc),
      .idle_o         (il_idle),
      .raise_valid_i  (raise_valid),
      .raise_ready_o  (raise_ready),
      .raise_ctx_i    (raise_ctx),
      .raise_pn_i     (raise_pn),
      .raise_done_o   (raise_done),
      .raise_next_o   (raise_next),
      .ctx_valid_i    (ctx_valid),
      .ctx_hold_i     (ctx_hold),
      .drain_ctx_i    (drain_ctx),
      .drain_busy_o   (il_drain_busy),
      .ctx_rd_valid_o (il_rd_valid),
      .ctx_rd_ready_i (il_rd_ready),
      .ctx_rd_idx_o   (il_rd_idx),
      .ctx_rsp_valid_i(il_rsp_valid),
      .ctx_rsp_i      (ctx_rsp),
      .upd_valid_o    (il_upd_valid),
      .upd_ready_i    (il_upd_ready),
      .upd_idx_o      (il_upd_idx),
      .upd_rx_o       (il_upd_rx),
      .upd_pn_o       (il_upd_pn),
      .upd_exh_o      (il_upd_exh),
      .upd_done_i     (il_upd_done),
      .hp_we_o        (il_hp_we),
      .hp_slot_o      (il_hp_slot),
      .il_tok_valid_o (il_tok_valid),
      .il_tok_ready_i (il_tok_ready),
      .il_tok_o       (il_tok),
      .il_out_valid_i (il_out_valid),
      .il_out_ready_o (il_out_ready),
      .il_out_i       (il_out)
  );

  // Drain answer of the context store: a look-aside job or an inline frame (or a pending PN
  // write) of the draining context. Both answers are registered, one cycle behind.
  assign drain_busy = sched_drain_busy || il_drain_busy;

  // GHASH job-slot H-power write: the formatter's and the inline unit's context answers share
  // the context store's answer register (ctx_rsp), so at most one of them writes per cycle
  // and the data is that register's H powers, which the formatter passes through.
  assign hp_we = fmt_hp_we || il_hp_we;
  assign hp_slot = il_hp_we ? il_hp_slot : fmt_hp_slot;
  assign hp_data = fmt_hp_data;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT(a_rready_high, m_axi_rready_o, clk_i, rst_core_n)
  // One context answer per cycle: the two H-power writers never coincide, and the data of an
  // inline write is the answer register's H powers.
  `JICE_ASSERT(a_hp_one_writer, !(fmt_hp_we && il_hp_we), clk_i, rst_core_n)
  `JICE_ASSERT(a_hp_il_data, il_hp_we |-> (hp_data == ctx_rsp.hpow), clk_i, rst_core_n)
  `JICE_ASSERT(a_bready_high, m_axi_bready_o, clk_i, rst_core_n)
  `JICE_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_core_n)
  `JICE_ASSERT_HS(a_key_req_hs, key_req_valid_i, key_req_ready_o, {key_req_cmd_i, key_req_ctx_i,
                                                                   key_req_size_i, key_req_policy_i
                  }, clk_i, rst_core_n)
  `JICE_ASSERT_HS(a_key_rsp_hs, key_rsp_valid_o, key_rsp_ready_i, {key_rsp_status_o, key_rsp_ctx_o
                  }, clk_i, rst_core_n)

endmodule : jice_top
