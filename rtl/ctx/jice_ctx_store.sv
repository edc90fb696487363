// jice_ctx_store: context arrays (key, inverse-cipher key, H powers, state, salt) in five
//           jice_ram_1p sharing one index, their registered port arbiter, the read pipeline of
//           the formatter and the inline unit, the internal operation sequencer (install
//           write, H-power and inverse-cipher key write, zero, scrub, inline PN
//           read-modify-write, attribute read and read-modify-write), the attribute front end.
// Latency:  context read (formatter or inline): accepted in t, RAM read in t, answer in t+2
//           on rd_rsp_o (a pulse of rd_rsp_valid_o or il_rsp_valid_o), one per cycle back to
//           back. Attribute read 6, write 8 cycles to the response; inline PN update: taken
//           in t, il_upd_done_o in t+5 without port conflicts (the write's cycle).
// Handshakes: rd_*, il_rd_*, il_upd_* and attr_* are valid/ready; il_rd_ready_o is the
//           inverse of the registered internal grant, rd_ready_o also waits for an inline
//           read. Key operations: one request line per operation (at most one high), taken
//           when kop_ready_o is high, kop_done_o pulses when the last RAM access is done.
//           Responses and il_upd_done_o have no backpressure.
// Ordering: only the sequencer writes the RAMs, one operation at a time, so nothing writes a
//           state word between the read and the write of a merge; the merged word is written
//           in one access, so a context read sees the whole old word or the whole new one.
`include "jice_assert.svh"

module jice_ctx_store #(
    parameter int unsigned NUM_CTX = 256,
    parameter int unsigned LANES   = 4
) (
    input logic clk_i,
    input logic rst_ni,
    // Formatter context reads
    input logic rd_valid_i,
    output logic rd_ready_o,
    input logic [jice_pkg::CTX_W-1:0] rd_idx_i,
    output logic rd_rsp_valid_o,
    output jice_pkg::ctx_rsp_t rd_rsp_o,
    // Inline unit context reads (strict priority over the formatter's), answer on rd_rsp_o
    input logic il_rd_valid_i,
    output logic il_rd_ready_o,
    input logic [jice_pkg::CTX_W-1:0] il_rd_idx_i,
    output logic il_rsp_valid_o,
    // Inline unit PN updates: read-modify-write of tx_pn or rx_next_pn
    input logic il_upd_valid_i,
    output logic il_upd_ready_o,
    input logic [jice_pkg::CTX_W-1:0] il_upd_idx_i,
    input logic il_upd_rx_i,  // 0 tx_pn, 1 rx_next_pn
    input logic [jice_pkg::PN_W-1:0] il_upd_pn_i,
    input logic il_upd_exh_i,  // rx_next_pn: set rx_exh (receive PN exhausted)
    output logic il_upd_done_o,  // pulse in the write's cycle
    // APB context attribute window
    input logic attr_valid_i,
    output logic attr_ready_o,
    input logic attr_write_i,
    input logic [jice_pkg::CTX_W-1:0] attr_idx_i,
    input logic [5:0] attr_wmask_i,
    input jice_pkg::ctx_state_t attr_wdata_i,
    output logic attr_rsp_valid_o,
    output jice_pkg::ctx_state_t attr_rsp_o,
    output logic attr_rsp_ctx_valid_o,
    output logic attr_rsp_pending_o,
    // Per-context flops (from the key-load sequencer), sampled for attribute responses
    input logic [NUM_CTX-1:0] ctx_valid_i,
    input logic [NUM_CTX-1:0] ctx_hold_i,
    // Key operations (from the key-load sequencer)
    input logic kop_ins_i,  // read state, write key, state and salt
    input logic kop_hpw_i,  // write H powers and the inverse-cipher key
    input logic kop_zero_i,  // write zeros to all five arrays
    input logic kop_scrub_i,  // read all five into the rsp register
    output logic kop_ready_o,
    output logic kop_done_o,
    input logic [jice_pkg::CTX_W-1:0] kop_idx_i,
    input logic [jice_pkg::KEY_W-1:0] kop_key_i,
    input jice_pkg::key_size_e kop_key_size_i,
    input jice_pkg::policy_t kop_policy_i,
    input logic kop_xpn_i,  // install: extended packet numbers
    input jice_pkg::ctx_salt_t kop_salt_i,  // install: SSCI and salt (zero without XPN)
    input jice_pkg::usage_e kop_usage_i,  // install: usage of the context
    input logic [LANES*128-1:0] kop_hpow_i,
    input logic [jice_pkg::KEY_W-1:0] kop_ikey_i  // H-power write: inverse-cipher key
);

  import jice_pkg::*;

  localparam int unsigned AW = $clog2(NUM_CTX);
  localparam int unsigned HW = LANES * BLK_W;
  localparam int unsigned ST_W = $bits(ctx_state_t);
  // The reserved bits at the top of the state word are not stored and read as zero; the
  // stored bits are usage, rx_exh, xpn, replay_en, has_key, key size, policy, window, three
  // PNs and SCI.
  localparam int unsigned ST_USED_W = $bits(
      usage_e
  ) + 4 + $bits(
      key_size_e
  ) + $bits(
      policy_t
  ) + WINDOW_W + 3 * PN_W + SCI_W;
  localparam int unsigned SALT_WORD_W = $bits(ctx_salt_t);

  `JICE_STATIC_ASSERT(g_ctx_chk, (NUM_CTX >= 2) && (NUM_CTX <= MAX_CTX),
                      "jice_ctx_store: NUM_CTX must be 2..256")
  `JICE_STATIC_ASSERT(g_lanes_chk, (LANES >= 1) && (LANES <= MAX_LANES),
                      "jice_ctx_store: LANES must be 1..4")
  `JICE_STATIC_ASSERT(g_st_chk, ST_USED_W < ST_W, "jice_ctx_store: state word layout")

  // Sequencer states and operation owner.
  typedef enum logic [2:0] {
    MS_IDLE = 3'd0,  // take the next operation
    MS_RD   = 3'd1,  // asking for the port for the read
    MS_RDW  = 3'd2,  // read data at the RAM outputs
    MS_WR   = 3'd3,  // asking for the port for the write
    MS_DONE = 3'd4   // operation finished: done pulse or attribute response
  } mo_state_e;

  typedef enum logic [1:0] {
    OWN_KEY  = 2'd0,  // key-load sequencer
    OWN_ATTR = 2'd1,  // APB attribute window
    OWN_IL   = 2'd2   // inline PN update
  } mo_owner_e;

  typedef enum logic [1:0] {
    AT_IDLE = 2'd0,  // ready for a command
    AT_PEND = 2'd1,  // registered, waiting for the sequencer
    AT_RUN  = 2'd2   // taken by the sequencer
  } at_state_e;

  // ---------------------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------------------
  mo_state_e                  mo_state_q;
  mo_state_e                  mo_state_d;
  mo_owner_e                  mo_own_q;
  logic       [    CTX_W-1:0] mo_idx_q;
  logic                       op_rd_all_q;  // the read covers all five arrays (scrub)
  logic                       op_wr_key_q;  // key and salt words (install, zero)
  logic                       op_wr_hpow_q;
  logic                       op_wr_st_q;
  logic                       op_zero_q;  // write data is zero
  logic                       op_oor_q;  // attribute index out of range: no RAM access
  logic                       take_key;
  logic                       take_il;
  logic                       take_attr;
  logic                       il_rx_q;  // IL_PN field: 0 tx_pn, 1 rx_next_pn
  logic                       il_exh_q;  // IL_PN of rx_next_pn: set rx_exh
  logic                       at_skip_q;
  logic       [     PN_W-1:0] il_pn_q;

  at_state_e                  at_state_q;
  logic                       at_write_q;
  logic       [    CTX_W-1:0] at_idx_q;
  logic       [          5:0] at_wmask_q;
  ctx_state_t                 at_wdata_q;
  logic                       at_oor;

  logic                       int_req;
  logic                       int_prio;
  logic                       int_gnt_d;
  logic                       int_gnt_q;
  logic                       int_wait_q;
  logic                       fmt_use;
  logic                       il_use;
  logic                       rd_use;
  logic                       int_rd;
  logic                       int_wr;

  logic       [       AW-1:0] ram_addr;
  logic                       key_req;
  logic                       key_we;
  logic       [    KEY_W-1:0] key_wdata;
  logic       [    KEY_W-1:0] key_rdata;
  logic                       hp_req;
  logic                       hp_we;
  logic       [       HW-1:0] hp_wdata;
  logic       [       HW-1:0] hp_rdata;
  logic                       st_req;
  logic                       st_we;
  logic       [ST_USED_W-1:0] st_wdata;
  logic       [ST_USED_W-1:0] st_rdata;
  ctx_state_t                 st_rword;
  logic                       salt_req;
  logic                       salt_we;
  ctx_salt_t                  salt_wdata;
  ctx_salt_t                  salt_rdata;
  logic                       ik_req;
  logic                       ik_we;
  logic       [    KEY_W-1:0] ik_wdata;
  logic       [    KEY_W-1:0] ik_rdata;

  ctx_state_t                 st_q;  // state word read by the sequencer
  ctx_state_t                 mg_mask;
  ctx_state_t                 mg_new;
  ctx_state_t                 mg_word;

  logic                       rd_pend_q;
  logic                       rd_pend_il_q;  // the pending read is the inline unit's
  logic       [    CTX_W-1:0] rd_pidx_q;
  logic                       rsp_load;
  logic                       rsp_valid_q;
  logic                       il_rsp_valid_q;
  logic       [    CTX_W-1:0] rsp_ctx_q;
  logic       [    KEY_W-1:0] rsp_key_q;
  logic       [    KEY_W-1:0] rsp_ikey_q;
  logic       [       HW-1:0] rsp_hpow_q;
  ctx_state_t                 rsp_st_q;
  ctx_salt_t                  rsp_salt_q;

  logic                       arsp_valid_q;
  ctx_state_t                 arsp_word_q;
  logic                       arsp_cv_q;
  logic                       arsp_pd_q;
  logic                       arsp_load;

  // Every field below the reserved bits is stored (usage is the top stored field).
  localparam int unsigned ST_RSVD_W = $bits(st_q.rsvd);
  `JICE_STATIC_ASSERT(g_st_rsvd_chk, ST_USED_W + ST_RSVD_W == ST_W,
                      "jice_ctx_store: stored state bits and reserved bits")

  // ---------------------------------------------------------------------------------------
  // Attribute front end: one command registered at a time
  // ---------------------------------------------------------------------------------------
  assign attr_ready_o = (at_state_q == AT_IDLE);

  if (NUM_CTX < MAX_CTX) begin : g_oor
    assign at_oor = ({1'b0, at_idx_q} >= (CTX_W + 1)'(NUM_CTX));
  end else begin : g_no_oor
    assign at_oor = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_state_q <= AT_IDLE;
    end else begin
      case (at_state_q)
        AT_IDLE: if (attr_valid_i) at_state_q <= AT_PEND;
        AT_PEND: if (take_attr) at_state_q <= AT_RUN;
        AT_RUN:  if (arsp_load) at_state_q <= AT_IDLE;
        default: at_state_q <= AT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (attr_valid_i && attr_ready_o) begin
      at_write_q <= attr_write_i;
      at_idx_q   <= attr_idx_i;
      at_wmask_q <= attr_wmask_i;
      at_wdata_q <= attr_wdata_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Operation sequencer: key operations first, then the inline PN update, then the
  // attribute command; an attribute command passed over by one IL_PN goes before the next
  // one, so inline traffic cannot hold it off. An IL_PN may run while the key-load
  // sequencer waits for a drain (it issues no operation then), which a zeroize needs: it
  // waits for the pending PN writes of its context.
  // ---------------------------------------------------------------------------------------
  assign kop_ready_o = (mo_state_q == MS_IDLE);
  assign take_key = kop_ready_o && (kop_ins_i || kop_hpw_i || kop_zero_i || kop_scrub_i);
  assign il_upd_ready_o = kop_ready_o && !(kop_ins_i || kop_hpw_i || kop_zero_i || kop_scrub_i) &&
                          !((at_state_q == AT_PEND) && at_skip_q);
  assign take_il = il_upd_valid_i && il_upd_ready_o;
  assign take_attr = kop_ready_o && !take_key && !take_il && (at_state_q == AT_PEND);

  // The pending attribute command was passed over by an IL_PN.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_skip_q <= 1'b0;
    end else if (take_attr) begin
      at_skip_q <= 1'b0;
    end else if (take_il && (at_state_q == AT_PEND)) begin
      at_skip_q <= 1'b1;
    end
  end
  assign kop_done_o = (mo_state_q == MS_DONE) && (mo_own_q == OWN_KEY);
  assign arsp_load  = (mo_state_q == MS_DONE) && (mo_own_q == OWN_ATTR);

  always_comb begin
    mo_state_d = mo_state_q;
    case (mo_state_q)
      MS_IDLE: begin
        if (take_key) begin
          mo_state_d = (kop_ins_i || kop_scrub_i) ? MS_RD : MS_WR;
        end else if (take_il) begin
          mo_state_d = MS_RD;
        end else if (take_attr) begin
          mo_state_d = at_oor ? MS_DONE : MS_RD;
        end
      end
      MS_RD:   if (int_gnt_q) mo_state_d = MS_RDW;
      MS_RDW:  mo_state_d = (op_wr_key_q || op_wr_hpow_q || op_wr_st_q) ? MS_WR : MS_DONE;
      // An IL_PN ends with its write (il_upd_done_o); it has no response to give.
      MS_WR:   if (int_gnt_q) mo_state_d = (mo_own_q == OWN_IL) ? MS_IDLE : MS_DONE;
      MS_DONE: mo_state_d = MS_IDLE;
      default: mo_state_d = MS_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mo_state_q   <= MS_IDLE;
      mo_own_q     <= OWN_KEY;
      mo_idx_q     <= '0;
      op_rd_all_q  <= 1'b0;
      op_wr_key_q  <= 1'b0;
      op_wr_hpow_q <= 1'b0;
      op_wr_st_q   <= 1'b0;
      op_zero_q    <= 1'b0;
      op_oor_q     <= 1'b0;
    end else begin
      mo_state_q <= mo_state_d;
      if (take_key) begin
        mo_own_q     <= OWN_KEY;
        mo_idx_q     <= kop_idx_i;
        op_rd_all_q  <= kop_scrub_i;
        op_wr_key_q  <= kop_ins_i || kop_zero_i;
        op_wr_hpow_q <= kop_hpw_i || kop_zero_i;
        op_wr_st_q   <= kop_ins_i || kop_zero_i;
        op_zero_q    <= kop_zero_i;
        op_oor_q     <= 1'b0;
      end else if (take_il) begin
        mo_own_q     <= OWN_IL;
        mo_idx_q     <= il_upd_idx_i;
        op_rd_all_q  <= 1'b0;
        op_wr_key_q  <= 1'b0;
        op_wr_hpow_q <= 1'b0;
        op_wr_st_q   <= 1'b1;
        op_zero_q    <= 1'b0;
        op_oor_q     <= 1'b0;
      end else if (take_attr) begin
        mo_own_q     <= OWN_ATTR;
        mo_idx_q     <= at_idx_q;
        op_rd_all_q  <= 1'b0;
        op_wr_key_q  <= 1'b0;
        op_wr_hpow_q <= 1'b0;
        op_wr_st_q   <= at_write_q && !at_oor;
        op_zero_q    <= 1'b0;
        op_oor_q     <= at_oor;
      end
    end
  end

  // The field and value of an IL_PN, held from its take to its write.
  always_ff @(posedge clk_i) begin
    if (take_il) begin
      il_rx_q  <= il_upd_rx_i;
      il_pn_q  <= il_upd_pn_i;
      il_exh_q <= il_upd_exh_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Port arbiter. The grant is a register: the sequencer asks in cycle t and, if granted,
  // owns the port in t+1 (both read readies low). Key operations always win; an attribute
  // access or an IL_PN yields to a context read (formatter or inline) once, then wins.
  // Between the two read requesters the inline unit has strict priority.
  // ---------------------------------------------------------------------------------------
  assign int_req   = ((mo_state_q == MS_RD) || (mo_state_q == MS_WR)) && !int_gnt_q;
  assign int_prio  = (mo_own_q == OWN_KEY);
  assign int_gnt_d = int_req && (int_prio || !(rd_valid_i || il_rd_valid_i) || int_wait_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_gnt_q  <= 1'b0;
      int_wait_q <= 1'b0;
    end else begin
      int_gnt_q  <= int_gnt_d;
      int_wait_q <= int_req && !int_gnt_d;
    end
  end

  assign il_rd_ready_o = !int_gnt_q;
  assign rd_ready_o    = !int_gnt_q && !il_rd_valid_i;
  assign il_use        = il_rd_valid_i && !int_gnt_q;
  assign fmt_use       = rd_valid_i && rd_ready_o;
  assign rd_use        = fmt_use || il_use;
  assign int_rd        = int_gnt_q && (mo_state_q == MS_RD);
  assign int_wr        = int_gnt_q && (mo_state_q == MS_WR);

  // ---------------------------------------------------------------------------------------
  // Merge of the state word: install replaces key size, policy, has_key and xpn and clears
  // rx_exh; an IL_PN replaces tx_pn, or rx_next_pn and sets rx_exh when it carries it (no
  // IL_PN clears it); an attribute write replaces the fields selected by its mask (never
  // xpn or rx_exh). Both operands are registers.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    mg_mask = '0;
    mg_new  = '0;
    if (mo_own_q == OWN_KEY) begin
      mg_mask.has_key    = 1'b1;
      mg_mask.key_size   = key_size_e'(2'b11);
      mg_mask.policy     = '1;
      mg_mask.xpn        = 1'b1;
      mg_mask.rx_exh     = 1'b1;
      mg_mask.usage      = usage_e'(2'b11);
      mg_new.has_key     = 1'b1;
      mg_new.key_size    = kop_key_size_i;
      mg_new.policy      = kop_policy_i;
      mg_new.policy.rsvd = '0;
      mg_new.xpn         = kop_xpn_i;
      mg_new.usage       = kop_usage_i;
    end else if (mo_own_q == OWN_IL) begin
      mg_mask.tx_pn      = {PN_W{!il_rx_q}};
      mg_mask.rx_next_pn = {PN_W{il_rx_q}};
      mg_mask.rx_exh     = il_rx_q;
      mg_new.tx_pn       = il_pn_q;
      mg_new.rx_next_pn  = il_pn_q;
      mg_new.rx_exh      = st_q.rx_exh || il_exh_q;
    end else begin
      mg_mask.sci        = {SCI_W{at_wmask_q[jice_reg_pkg::CTXW_SCI_BIT]}};
      mg_mask.tx_pn      = {PN_W{at_wmask_q[jice_reg_pkg::CTXW_TX_PN_BIT]}};
      mg_mask.pn_thresh  = {PN_W{at_wmask_q[jice_reg_pkg::CTXW_PN_THR_BIT]}};
      mg_mask.rx_next_pn = {PN_W{at_wmask_q[jice_reg_pkg::CTXW_RX_PN_BIT]}};
      mg_mask.replay_win = {WINDOW_W{at_wmask_q[jice_reg_pkg::CTXW_WINDOW_BIT]}};
      mg_mask.replay_en  = at_wmask_q[jice_reg_pkg::CTXW_REPLAY_BIT];
      mg_new             = at_wdata_q;
    end
  end

  assign mg_word = (st_q & ~mg_mask) | (mg_new & mg_mask);

  // ---------------------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------------------
  always_comb begin
    if (int_gnt_q) begin
      ram_addr = mo_idx_q[AW-1:0];
    end else if (il_rd_valid_i) begin
      ram_addr = il_rd_idx_i[AW-1:0];
    end else begin
      ram_addr = rd_idx_i[AW-1:0];
    end
  end
  assign key_req   = rd_use || (int_rd && op_rd_all_q) || (int_wr && op_wr_key_q);
  assign key_we    = int_wr && op_wr_key_q;
  assign hp_req    = rd_use || (int_rd && op_rd_all_q) || (int_wr && op_wr_hpow_q);
  assign hp_we     = int_wr && op_wr_hpow_q;
  assign st_req    = rd_use || int_rd || (int_wr && op_wr_st_q);
  assign st_we     = int_wr && op_wr_st_q;
  assign key_wdata = op_zero_q ? '0 : kop_key_i;
  assign hp_wdata  = op_zero_q ? '0 : kop_hpow_i;
  assign st_wdata  = op_zero_q ? '0 : mg_word[ST_USED_W-1:0];
  assign st_rword  = ctx_state_t'(st_rdata);

  jice_ram_1p #(
      .DEPTH(NUM_CTX),
      .WIDTH(KEY_W)
  ) u_key_ram (
      .clk_i         (clk_i),
      .req_i         (key_req),
      .we_i          (key_we),
      .addr_i        (ram_addr),
      .wdata_i       (key_wdata),
      .rdata_o       (key_rdata),
      .ecc_ce_o      (),           // ECC = 0: no code word stored
      .ecc_ue_o      (),
      .ecc_syndrome_o()
  );

  jice_ram_1p #(
      .DEPTH(NUM_CTX),
      .WIDTH(HW)
  ) u_hpow_ram (
      .clk_i         (clk_i),
      .req_i         (hp_req),
      .we_i          (hp_we),
      .addr_i        (ram_addr),
      .wdata_i       (hp_wdata),
      .rdata_o       (hp_rdata),
      .ecc_ce_o      (),          // ECC = 0: no code word stored
      .ecc_ue_o      (),
      .ecc_syndrome_o()
  );

  jice_ram_1p #(
      .DEPTH(NUM_CTX),
      .WIDTH(ST_USED_W)
  ) u_state_ram (
      .clk_i         (clk_i),
      .req_i         (st_req),
      .we_i          (st_we),
      .addr_i        (ram_addr),
      .wdata_i       (st_wdata),
      .rdata_o       (st_rdata),
      .ecc_ce_o      (),          // ECC = 0: no code word stored
      .ecc_ue_o      (),
      .ecc_syndrome_o()
  );

  // The salt word is written with the key (install, zero) and read with every context read
  // and the scrub.
  assign salt_req   = rd_use || (int_rd && op_rd_all_q) || (int_wr && op_wr_key_q);
  assign salt_we    = int_wr && op_wr_key_q;
  assign salt_wdata = op_zero_q ? '0 : kop_salt_i;

  jice_ram_1p #(
      .DEPTH(NUM_CTX),
      .WIDTH(SALT_WORD_W)
  ) u_salt_ram (
      .clk_i         (clk_i),
      .req_i         (salt_req),
      .we_i          (salt_we),
      .addr_i        (ram_addr),
      .wdata_i       (salt_wdata),
      .rdata_o       (salt_rdata),
      .ecc_ce_o      (),            // ECC = 0: no code word stored
      .ecc_ue_o      (),
      .ecc_syndrome_o()
  );

  // The inverse-cipher key is written with the H-power word (both known only after the HKEY
  // pass; the macros have no write mask, so it cannot share the key array's word) and read
  // with every context read and the scrub.
  assign ik_req   = hp_req;
  assign ik_we    = hp_we;
  assign ik_wdata = op_zero_q ? '0 : kop_ikey_i;

  jice_ram_1p #(
      .DEPTH(NUM_CTX),
      .WIDTH(KEY_W)
  ) u_ikey_ram (
      .clk_i         (clk_i),
      .req_i         (ik_req),
      .we_i          (ik_we),
      .addr_i        (ram_addr),
      .wdata_i       (ik_wdata),
      .rdata_o       (ik_rdata),
      .ecc_ce_o      (),          // ECC = 0: no code word stored
      .ecc_ue_o      (),
      .ecc_syndrome_o()
  );

  // The sequencer's copy of the state word (SRAM output register).
  always_ff @(posedge clk_i) begin
    if (mo_state_q == MS_RDW) begin
      st_q <= st_rword;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Context read answer: the SRAM output register of all five arrays, shared by the
  // formatter's and the inline unit's reads (a requester flag goes through the pipeline, so
  // at most one answer per cycle). A scrub loads it too, without an answer, so that no
  // earlier key, SSCI or salt stays in it.
  // ---------------------------------------------------------------------------------------
  assign rsp_load = rd_pend_q || ((mo_state_q == MS_RDW) && op_rd_all_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q      <= 1'b0;
      rd_pend_il_q   <= 1'b0;
      rsp_valid_q    <= 1'b0;
      il_rsp_valid_q <= 1'b0;
    end else begin
      rd_pend_q      <= rd_use;
      rd_pend_il_q   <= il_use;
      rsp_valid_q    <= rd_pend_q && !rd_pend_il_q;
      il_rsp_valid_q <= rd_pend_q && rd_pend_il_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_use) begin
      rd_pidx_q <= il_use ? il_rd_idx_i : rd_idx_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_load) begin
      rsp_ctx_q  <= rd_pend_q ? rd_pidx_q : mo_idx_q;
      rsp_key_q  <= key_rdata;
      rsp_ikey_q <= ik_rdata;
      rsp_hpow_q <= hp_rdata;
      rsp_st_q   <= st_rword;
      rsp_salt_q <= salt_rdata;
    end
  end

  assign rd_rsp_valid_o = rsp_valid_q;
  assign il_rsp_valid_o = il_rsp_valid_q;
  assign il_upd_done_o  = int_wr && (mo_own_q == OWN_IL);
  assign rd_rsp_o.ctx   = rsp_ctx_q;
  assign rd_rsp_o.key   = rsp_key_q;
  assign rd_rsp_o.ikey  = rsp_ikey_q;
  if (HW < HPOW_W) begin : g_hpow_pad
    assign rd_rsp_o.hpow = {{(HPOW_W - HW) {1'b0}}, rsp_hpow_q};
  end else begin : g_hpow_full
    assign rd_rsp_o.hpow = rsp_hpow_q;
  end
  assign rd_rsp_o.state = rsp_st_q;
  assign rd_rsp_o.salt  = rsp_salt_q;

  // ---------------------------------------------------------------------------------------
  // Attribute response: loaded only from the state array's register (st_q) or the merged
  // state word, never from the key, H-power or salt arrays.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arsp_valid_q <= 1'b0;
    end else begin
      arsp_valid_q <= arsp_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arsp_load) begin
      if (op_oor_q) begin
        arsp_word_q <= '0;
        arsp_cv_q   <= 1'b0;
        arsp_pd_q   <= 1'b0;
      end else begin
        arsp_word_q <= op_wr_st_q ? mg_word : st_q;
        arsp_cv_q   <= ctx_valid_i[mo_idx_q[AW-1:0]];
        arsp_pd_q   <= ctx_hold_i[mo_idx_q[AW-1:0]];
      end
    end
  end

  assign attr_rsp_valid_o     = arsp_valid_q;
  assign attr_rsp_o           = arsp_word_q;
  assign attr_rsp_ctx_valid_o = arsp_cv_q;
  assign attr_rsp_pending_o   = arsp_pd_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_HS(rd_hs, rd_valid_i, rd_ready_o, rd_idx_i)
  `JICE_ASSERT_HS(attr_hs, attr_valid_i, attr_ready_o, {attr_write_i, attr_idx_i, attr_wmask_i,
                                                        attr_wdata_i})
  `JICE_ASSERT_HS(il_rd_hs, il_rd_valid_i, il_rd_ready_o, il_rd_idx_i)
  `JICE_ASSERT_HS(il_upd_hs, il_upd_valid_i, il_upd_ready_o, {il_upd_idx_i, il_upd_rx_i,
                                                              il_upd_pn_i, il_upd_exh_i})
  `JICE_ASSERT_KNOWN(rd_valid_known_a, rd_valid_i)
  `JICE_ASSERT_KNOWN(il_rd_valid_known_a, il_rd_valid_i)
  `JICE_ASSERT_KNOWN(il_upd_valid_known_a, il_upd_valid_i)
  `JICE_ASSERT_KNOWN(attr_valid_known_a, attr_valid_i)
  // One RAM user per cycle; a grant is used by an access state.
  `JICE_ASSERT_ONEHOT0(port_onehot_a, {fmt_use, il_use, int_rd, int_wr})
  // One answer per cycle, to one requester.
  `JICE_ASSERT_ONEHOT0(rsp_onehot_a, {rsp_valid_q, il_rsp_valid_q})
  // An attribute command is passed over by at most one IL_PN.
  `JICE_ASSERT(attr_skip_a, at_skip_q |-> !take_il)
  `JICE_ASSERT(il_upd_range_a, take_il |-> ({1'b0, il_upd_idx_i} < (CTX_W + 1)'(NUM_CTX)))
  `JICE_ASSERT(il_rd_range_a, il_use |-> ({1'b0, il_rd_idx_i} < (CTX_W + 1)'(NUM_CTX)))
  `JICE_ASSERT(gnt_used_a, int_gnt_q |-> (mo_state_q == MS_RD) || (mo_state_q == MS_WR))
  // An attribute access yields to the formatter at most once.
  `JICE_ASSERT(gnt_wait_a, int_wait_q |-> int_gnt_d)
  `JICE_ASSERT_ONEHOT0(kop_onehot_a, {kop_ins_i, kop_hpw_i, kop_zero_i, kop_scrub_i})
  `JICE_ASSERT(rd_idx_range_a, fmt_use |-> ({1'b0, rd_idx_i} < (CTX_W + 1)'(NUM_CTX)))
  `JICE_ASSERT(kop_idx_range_a, take_key |-> ({1'b0, kop_idx_i} < (CTX_W + 1)'(NUM_CTX)))
  // Attribute responses carry the state word only: reserved bits are never set.
  `JICE_ASSERT(attr_rsvd_a,
               attr_rsp_valid_o |-> (attr_rsp_o.rsvd == '0) && (attr_rsp_o.policy.rsvd == '0))
  // The salt array is written only by INSTALL (with the key and the state word) and ZERO.
  `JICE_ASSERT(salt_wr_op_a,
               salt_we |-> (mo_own_q == OWN_KEY) && op_wr_st_q && (op_zero_q || !op_wr_hpow_q))
  // An install writes a salt word other than zero only with the XPN flag it writes into the
  // state word, so a context without XPN always has a zero salt word.
  `JICE_ASSERT(salt_wr_xpn_a, salt_we && !op_zero_q |-> kop_xpn_i || (kop_salt_i == '0))
  `JICE_ASSERT(st_wr_xpn_a,
               st_we && (mo_own_q == OWN_KEY) && !op_zero_q |-> mg_word.xpn == kop_xpn_i)
  // The attribute window and the inline PN updates never change xpn.
  `JICE_ASSERT(st_wr_xpn_keep_a, st_we && (mo_own_q != OWN_KEY) |-> mg_word.xpn == st_q.xpn)
  // rx_exh: set only by an IL_PN of rx_next_pn that carries it, never cleared by one, kept
  // by the attribute window, cleared by install (zeroize writes zeros); a TX update never
  // carries it.
  `JICE_ASSERT(il_exh_tx_a, take_il && !il_upd_rx_i |-> !il_upd_exh_i)
  `JICE_ASSERT(
      st_wr_exh_il_a,
      st_we && (mo_own_q == OWN_IL) |-> mg_word.rx_exh == (st_q.rx_exh || (il_rx_q && il_exh_q)))
  `JICE_ASSERT(st_wr_exh_attr_a, st_we && (mo_own_q == OWN_ATTR) |-> mg_word.rx_exh == st_q.rx_exh)
  `JICE_ASSERT(st_wr_exh_ins_a, st_we && (mo_own_q == OWN_KEY) |-> op_zero_q || !mg_word.rx_exh)
  // Usage: written by install (the command's), zero by zeroize, kept by the attribute window
  // and the inline PN updates.
  `JICE_ASSERT(st_wr_usage_ins_a,
               st_we && (mo_own_q == OWN_KEY) && !op_zero_q |-> mg_word.usage == kop_usage_i)
  `JICE_ASSERT(st_wr_usage_keep_a, st_we && (mo_own_q != OWN_KEY) |-> mg_word.usage == st_q.usage)
  // Every answer of a context without XPN carries a zero salt word.
  `JICE_ASSERT(rsp_salt_xpn_a,
               rd_rsp_valid_o || il_rsp_valid_o |-> rd_rsp_o.state.xpn || (rd_rsp_o.salt == '0))
  // A scrub reads the context just zeroed: the RAM outputs it leaves in the answer register
  // hold no key, H power, SSCI or salt.
  `JICE_ASSERT(scrub_key_zero_a,
               (mo_state_q == MS_RDW) && op_rd_all_q |-> (key_rdata == '0) && (hp_rdata == '0))
  `JICE_ASSERT(scrub_salt_zero_a, (mo_state_q == MS_RDW) && op_rd_all_q |-> (salt_rdata == '0))
  `JICE_ASSERT(scrub_ikey_zero_a, (mo_state_q == MS_RDW) && op_rd_all_q |-> (ik_rdata == '0))
  // The inverse-cipher key array is written only by the H-power write and ZERO.
  `JICE_ASSERT(ikey_wr_op_a,
               ik_we |-> (mo_own_q == OWN_KEY) && op_wr_hpow_q && (op_zero_q || !op_wr_key_q))
  // A context without a key (zeroized, or never installed since reset) answers with zero key
  // and inverse-cipher key words: has_key and the key words are cleared together.
  `JICE_ASSERT(rsp_nokey_key_a,
               (rsp_valid_q || il_rsp_valid_q) && !rsp_st_q.has_key |-> (rsp_key_q == '0))
  `JICE_ASSERT(rsp_nokey_ikey_a,
               (rsp_valid_q || il_rsp_valid_q) && !rsp_st_q.has_key |-> (rsp_ikey_q == '0))
  // XTS: the H-power word an XTS install writes holds Key2 in bits [255:0] and zeros above,
  // and an answer of an XTS context carries zeros above bit 255 of the H-power word.
  if (HW > KEY_W) begin : g_xts_hpow_a
    `JICE_ASSERT(hp_wr_xts_a,
                 hp_we && !op_zero_q && (kop_usage_i == USE_XTS) |-> (hp_wdata[HW-1:KEY_W] == '0))
    `JICE_ASSERT(rsp_xts_hpow_a,
                 (rsp_valid_q || il_rsp_valid_q) && (rsp_st_q.usage == USE_XTS) |->
                 (rsp_hpow_q[HW-1:KEY_W] == '0))
  end

endmodule : jice_ctx_store
