// jice_ctx: context store of Jerez-ICE: key, inverse-cipher key, H-power, state and salt
//           arrays in single-port SRAM, per-context valid and install-pending flops, the
//           key-load port of the HSM (install, zeroize, zeroize-all), the install of key
//           imports, the H-power unit and the attribute window. With XTS_EN an XTS context
//           holds Key1 in the key word, its inverse-cipher key in ikey and Key2 in the
//           H-power word [255:0].
// Latency:  context read (formatter or inline unit): answer two cycles after the accepting
//           cycle, one read per cycle back to back; inline PN update: il_upd_done_o five
//           cycles after the take without conflicts (jice_ctx_store). Key commands: see
//           jice_ctx_keyport; after reset every context is written with zeros first.
// Handshakes: every valid/ready pair follows the AXI rule; rd_rsp_valid_o, il_rsp_valid_o,
//           il_upd_done_o, attr_rsp_valid_o, h_valid_i, mul_rsp_valid_i, imp_take_i,
//           imp_done_o and kill_valid_o have no backpressure. Inline reads have strict
//           priority over the formatter's.
// Security: no key, inverse-cipher key, H, SSCI or salt bit reaches attr_rsp_o. Command
//           registers are zeroed with every response and import end, the H-power unit's
//           registers at the end of every install; a zeroize zeroes the context's words,
//           scrubs the RAM output and response registers, flushes the AES and has the GHASH
//           unit scrub before the response ("Key material outside the context store").
`include "jice_assert.svh"

module jice_ctx #(
    parameter int unsigned NUM_CTX = 256,
    parameter int unsigned LANES = 4,
    parameter logic [2:0] KS_MASK = 3'b111,
    parameter int unsigned KWRAP_EN = 1,  // 1: key import built (usage KEK installable)
    parameter int unsigned CMAC_EN = 0,  // 1: AES-CMAC built (usage CMAC installable)
    parameter int unsigned XTS_EN = 0  // 1: AES-XTS built (usage XTS installable)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // key-load port (top level)
    input  logic                                       kreq_valid_i,
    output logic                                       kreq_ready_o,
    input  jice_pkg::kreq_t                            kreq_i,
    output logic                                       krsp_valid_o,
    input  logic                                       krsp_ready_i,
    output jice_pkg::krsp_t                            krsp_o,
    // formatter context reads
    input  logic                                       rd_valid_i,
    output logic                                       rd_ready_o,
    input  logic                 [jice_pkg::CTX_W-1:0] rd_idx_i,
    output logic                                       rd_rsp_valid_o,
    output jice_pkg::ctx_rsp_t                         rd_rsp_o,
    // inline unit context reads: strict priority over the formatter's reads
    input  logic                                       il_rd_valid_i,
    output logic                                       il_rd_ready_o,
    input  logic                 [jice_pkg::CTX_W-1:0] il_rd_idx_i,
    output logic                                       il_rsp_valid_o,        // data on rd_rsp_o
    // inline unit PN updates: read-modify-write of one state field
    input  logic                                       il_upd_valid_i,
    output logic                                       il_upd_ready_o,
    input  logic                 [jice_pkg::CTX_W-1:0] il_upd_idx_i,
    input  logic                                       il_upd_rx_i,           // 0 tx_pn, 1 rx
    input  logic                 [ jice_pkg::PN_W-1:0] il_upd_pn_i,
    input  logic                                       il_upd_exh_i,          // set rx_exh
    output logic                                       il_upd_done_o,         // write's cycle
    // APB context attribute window (regs)
    input  logic                                       attr_valid_i,
    output logic                                       attr_ready_o,
    input  logic                                       attr_write_i,
    input  logic                 [jice_pkg::CTX_W-1:0] attr_idx_i,
    input  logic                 [                5:0] attr_wmask_i,
    input  jice_pkg::ctx_state_t                       attr_wdata_i,
    output logic                                       attr_rsp_valid_o,
    output jice_pkg::ctx_state_t                       attr_rsp_o,
    output logic                                       attr_rsp_ctx_valid_o,
    output logic                                       attr_rsp_pending_o,
    // interlock
    output logic                 [        NUM_CTX-1:0] ctx_valid_o,
    output logic                 [        NUM_CTX-1:0] ctx_hold_o,
    output logic                 [jice_pkg::CTX_W-1:0] drain_ctx_o,
    input  logic                                       drain_busy_i,
    // H-power unit: HKEY tokens through the formatter, H back from the route stage
    output logic                                       hkey_valid_o,
    input  logic                                       hkey_ready_i,
    output logic                 [              255:0] hkey_key_o,
    output jice_pkg::key_size_e                        hkey_key_size_o,
    output logic                                       hkey_flush_o,
    input  logic                                       h_valid_i,
    input  logic                 [              127:0] h_i,
    input  logic                 [jice_pkg::KEY_W-1:0] h_ikey_i,              // with h_i
    // GHASH multiplier side port (master)
    output logic                                       mul_valid_o,
    input  logic                                       mul_ready_i,
    output logic                 [              127:0] mul_a_o,
    output logic                 [              127:0] mul_b_o,
    input  logic                                       mul_rsp_valid_i,
    input  logic                 [              127:0] mul_rsp_i,
    // GHASH zeroize scrub (request pulse, done pulse)
    output logic                                       gh_scrub_o,
    input  logic                                       gh_scrub_done_i,
    // key import: reservation (scheduler), unwrap result and end (chain unit)
    input  logic                                       imp_req_i,
    output logic                                       imp_gnt_o,
    input  logic                                       imp_take_i,
    input  logic                                       imp_res_valid_i,
    output logic                                       imp_res_ready_o,
    input  jice_pkg::imp_res_t                         imp_res_i,
    output logic                                       imp_done_o,
    output logic                                       imp_refused_o,         // with imp_done_o
    // zeroize kill to the chain unit: pulse in the first cycle the context is invalid
    output logic                                       kill_valid_o,
    output logic                                       kill_all_o,
    output logic                 [jice_pkg::CTX_W-1:0] kill_ctx_o,
    // status and events
    output logic                                       key_busy_o,
    output logic                                       key_done_evt_o
);

  import jice_pkg::*;

  `JICE_STATIC_ASSERT(g_ctx_chk, (NUM_CTX >= 2) && (NUM_CTX <= MAX_CTX),
                      "jice_ctx: NUM_CTX must be 2..256")
  `JICE_STATIC_ASSERT(g_lanes_chk, (LANES >= 1) && (LANES <= MAX_LANES),
                      "jice_ctx: LANES must be 1..4")
  `JICE_STATIC_ASSERT(g_ks_chk, (KS_MASK != 3'b000), "jice_ctx: KS_MASK is empty")
  `JICE_STATIC_ASSERT(g_kwrap_chk, KWRAP_EN < 2, "jice_ctx: KWRAP_EN must be 0 or 1")
  `JICE_STATIC_ASSERT(g_cmac_chk, CMAC_EN < 2, "jice_ctx: CMAC_EN must be 0 or 1")
  `JICE_STATIC_ASSERT(g_xts_chk, XTS_EN < 2, "jice_ctx: XTS_EN must be 0 or 1")
  // The H-power word of an XTS context holds Key2 (256 bits).
  `JICE_STATIC_ASSERT(g_xts_lanes_chk, (XTS_EN == 0) || (LANES >= 2),
                      "jice_ctx: XTS_EN needs LANES >= 2")

  // Key operations between the sequencer and the store
  logic                      kop_ins;
  logic                      kop_hpw;
  logic                      kop_zero;
  logic                      kop_scrub;
  logic                      kop_ready;
  logic                      kop_done;
  logic      [    CTX_W-1:0] kop_idx;
  logic      [    KEY_W-1:0] kop_key;
  key_size_e                 kop_key_size;
  policy_t                   kop_policy;
  logic                      kop_xpn;
  ctx_salt_t                 kop_salt;
  usage_e                    kop_usage;
  logic      [    KEY_W-1:0] kop_ikey;
  logic      [    KEY_W-1:0] kop_key2;
  logic                      hp_xts;  // the install in progress has usage XTS
  // H-power unit commands
  logic                      hp_install;
  logic                      hp_flush;
  logic                      hp_ready;
  logic                      hp_done;
  logic                      hp_clear;
  logic      [LANES*128-1:0] hpow;
  // Context under install or zeroize, after its drain
  logic                      lock_valid;
  logic      [    CTX_W-1:0] lock_idx;

  jice_ctx_keyport #(
      .NUM_CTX (NUM_CTX),
      .KS_MASK (KS_MASK),
      .KWRAP_EN(KWRAP_EN),
      .CMAC_EN (CMAC_EN),
      .XTS_EN  (XTS_EN)
  ) u_keyport (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .kreq_valid_i   (kreq_valid_i),
      .kreq_ready_o   (kreq_ready_o),
      .kreq_i         (kreq_i),
      .krsp_valid_o   (krsp_valid_o),
      .krsp_ready_i   (krsp_ready_i),
      .krsp_o         (krsp_o),
      .ctx_valid_o    (ctx_valid_o),
      .ctx_hold_o     (ctx_hold_o),
      .drain_ctx_o    (drain_ctx_o),
      .drain_busy_i   (drain_busy_i),
      .kop_ins_o      (kop_ins),
      .kop_hpw_o      (kop_hpw),
      .kop_zero_o     (kop_zero),
      .kop_scrub_o    (kop_scrub),
      .kop_ready_i    (kop_ready),
      .kop_done_i     (kop_done),
      .kop_idx_o      (kop_idx),
      .kop_key_o      (kop_key),
      .kop_key_size_o (kop_key_size),
      .kop_policy_o   (kop_policy),
      .kop_xpn_o      (kop_xpn),
      .kop_salt_o     (kop_salt),
      .kop_usage_o    (kop_usage),
      .kop_key2_o     (kop_key2),
      .hp_install_o   (hp_install),
      .hp_flush_o     (hp_flush),
      .hp_ready_i     (hp_ready),
      .hp_done_i      (hp_done),
      .hp_clear_o     (hp_clear),
      .gh_scrub_o     (gh_scrub_o),
      .gh_scrubbed_i  (gh_scrub_done_i),
      .imp_req_i      (imp_req_i),
      .imp_gnt_o      (imp_gnt_o),
      .imp_take_i     (imp_take_i),
      .imp_res_valid_i(imp_res_valid_i),
      .imp_res_ready_o(imp_res_ready_o),
      .imp_res_i      (imp_res_i),
      .imp_done_o     (imp_done_o),
      .imp_refused_o  (imp_refused_o),
      .kill_valid_o   (kill_valid_o),
      .kill_all_o     (kill_all_o),
      .kill_ctx_o     (kill_ctx_o),
      .key_busy_o     (key_busy_o),
      .key_done_evt_o (key_done_evt_o),
      .lock_valid_o   (lock_valid),
      .lock_idx_o     (lock_idx)
  );

  jice_ctx_store #(
      .NUM_CTX(NUM_CTX),
      .LANES  (LANES)
  ) u_store (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .rd_valid_i          (rd_valid_i),
      .rd_ready_o          (rd_ready_o),
      .rd_idx_i            (rd_idx_i),
      .rd_rsp_valid_o      (rd_rsp_valid_o),
      .rd_rsp_o            (rd_rsp_o),
      .il_rd_valid_i       (il_rd_valid_i),
      .il_rd_ready_o       (il_rd_ready_o),
      .il_rd_idx_i         (il_rd_idx_i),
      .il_rsp_valid_o      (il_rsp_valid_o),
      .il_upd_valid_i      (il_upd_valid_i),
      .il_upd_ready_o      (il_upd_ready_o),
      .il_upd_idx_i        (il_upd_idx_i),
      .il_upd_rx_i         (il_upd_rx_i),
      .il_upd_pn_i         (il_upd_pn_i),
      .il_upd_exh_i        (il_upd_exh_i),
      .il_upd_done_o       (il_upd_done_o),
      .attr_valid_i        (attr_valid_i),
      .attr_ready_o        (attr_ready_o),
      .attr_write_i        (attr_write_i),
      .attr_idx_i          (attr_idx_i),
      .attr_wmask_i        (attr_wmask_i),
      .attr_wdata_i        (attr_wdata_i),
      .attr_rsp_valid_o    (attr_rsp_valid_o),
      .attr_rsp_o          (attr_rsp_o),
      .attr_rsp_ctx_valid_o(attr_rsp_ctx_valid_o),
      .attr_rsp_pending_o  (attr_rsp_pending_o),
      .ctx_valid_i         (ctx_valid_o),
      .ctx_hold_i          (ctx_hold_o),
      .kop_ins_i           (kop_ins),
      .kop_hpw_i           (kop_hpw),
      .kop_zero_i          (kop_zero),
      .kop_scrub_i         (kop_scrub),
      .kop_ready_o         (kop_ready),
      .kop_done_o          (kop_done),
      .kop_idx_i           (kop_idx),
      .kop_key_i           (kop_key),
      .kop_key_size_i      (kop_key_size),
      .kop_policy_i        (kop_policy),
      .kop_xpn_i           (kop_xpn),
      .kop_salt_i          (kop_salt),
      .kop_usage_i         (kop_usage),
      .kop_hpow_i          (hpow),
      .kop_ikey_i          (kop_ikey)
  );

  assign hp_xts = (kop_usage == USE_XTS);

  jice_ctx_hpow #(
      .LANES  (LANES),
      .KS_MASK(KS_MASK),
      .XTS_EN (XTS_EN)
  ) u_hpow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .install_i      (hp_install),
      .flush_i        (hp_flush),
      .ready_o        (hp_ready),
      .done_o         (hp_done),
      .clear_i        (hp_clear),
      .key_i          (kop_key),
      .key_size_i     (kop_key_size),
      .xts_i          (hp_xts),
      .key2_i         (kop_key2),
      .hpow_o         (hpow),
      .ikey_o         (kop_ikey),
      .hkey_valid_o   (hkey_valid_o),
      .hkey_ready_i   (hkey_ready_i),
      .hkey_key_o     (hkey_key_o),
      .hkey_key_size_o(hkey_key_size_o),
      .hkey_flush_o   (hkey_flush_o),
      .h_valid_i      (h_valid_i),
      .h_i            (h_i),
      .h_ikey_i       (h_ikey_i),
      .mul_valid_o    (mul_valid_o),
      .mul_ready_i    (mul_ready_i),
      .mul_a_o        (mul_a_o),
      .mul_b_o        (mul_b_o),
      .mul_rsp_valid_i(mul_rsp_valid_i),
      .mul_rsp_i      (mul_rsp_i)
  );

  // The lock is observed only by the assertion below.
  logic unused_lock;
  assign unused_lock = ^{lock_valid, lock_idx};

  // No job or frame of a context reads it between the end of its drain and the end of its
  // install or zeroize (the scheduler and the inline admission hold it; jobs and frames in
  // flight have finished), and no PN write of it is pending (the drain covers them).
  `JICE_ASSERT(no_read_locked_a, rd_valid_i && rd_ready_o && lock_valid |-> (rd_idx_i != lock_idx))
  `JICE_ASSERT(no_il_read_locked_a,
               il_rd_valid_i && il_rd_ready_o && lock_valid |-> (il_rd_idx_i != lock_idx))
  `JICE_ASSERT(no_il_upd_locked_a, il_upd_valid_i && lock_valid |-> (il_upd_idx_i != lock_idx))
  `JICE_ASSERT(key_busy_ready_a, kreq_ready_o |-> !key_busy_o)

endmodule : jice_ctx
