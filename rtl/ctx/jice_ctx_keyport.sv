// jice_ctx_keyport: key-load command sequencer of the context store: request checks,
//           per-context valid and hold flops, drain interlock, install, zeroize, zeroize-all
//           walk, reset initialization and responses. An install writes the key, the XPN
//           flag and the SSCI and salt (zero without XPN). Every zeroize (one context or
//           all) ends with a scrub of the RAM output registers, the zero-key AES flush and
//           the GHASH scrub before its response.
// Latency:  a command is checked the cycle after acceptance; hold (and valid for zeroize)
//           change at the next edge. Drain: DRAIN_SETTLE cycles, then DRAIN_STABLE
//           consecutive low samples of drain_busy_i. Install: drain, key write, H and its
//           powers (AES and multiplier latency), H-power write. Reset: every context
//           written with zeros (about 4 cycles each) before the first command.
// Handshakes: kreq_valid_i/kreq_ready_o and krsp_valid_o/krsp_ready_i are valid/ready;
//           kreq_ready_o is high only when idle, so one command is in progress at a time.
//           Store operations and H-power unit commands are request levels taken with the
//           ready input and finished by a done pulse; sub_issued_q marks one in flight.
// Ordering: hold is set before the drain wait starts, so no job of the context can be
//           dispatched once the settle time has passed; the key is written only after the
//           drain; valid rises and hold falls together after the H powers are written.
`include "jice_assert.svh"

module jice_ctx_keyport #(
    parameter int unsigned NUM_CTX = 256,
    parameter logic [2:0] KS_MASK = 3'b111
) (
    input logic clk_i,
    input logic rst_ni,
    // Key-load port
    input logic kreq_valid_i,
    output logic kreq_ready_o,
    input jice_pkg::kreq_t kreq_i,
    output logic krsp_valid_o,
    input logic krsp_ready_i,
    output jice_pkg::krsp_t krsp_o,
    // Interlock
    output logic [NUM_CTX-1:0] ctx_valid_o,
    output logic [NUM_CTX-1:0] ctx_hold_o,
    output logic [jice_pkg::CTX_W-1:0] drain_ctx_o,
    input logic drain_busy_i,
    // Store operations
    output logic kop_ins_o,
    output logic kop_hpw_o,
    output logic kop_zero_o,
    output logic kop_scrub_o,
    input logic kop_ready_i,
    input logic kop_done_i,
    output logic [jice_pkg::CTX_W-1:0] kop_idx_o,
    output logic [jice_pkg::KEY_W-1:0] kop_key_o,
    output jice_pkg::key_size_e kop_key_size_o,
    output jice_pkg::policy_t kop_policy_o,
    output logic kop_xpn_o,
    output jice_pkg::ctx_salt_t kop_salt_o,
    // H-power unit commands
    output logic hp_install_o,
    output logic hp_flush_o,
    input logic hp_ready_i,
    input logic hp_done_i,
    output logic hp_clear_o,  // pulse: zero the H registers
    // GHASH zeroize scrub (request pulse, done pulse)
    output logic gh_scrub_o,
    input logic gh_scrubbed_i,
    // Status
    output logic key_busy_o,
    output logic key_done_evt_o,
    output logic lock_valid_o,  // idx drained, not yet released
    output logic [jice_pkg::CTX_W-1:0] lock_idx_o
);

  import jice_pkg::*;

  localparam int unsigned AW = $clog2(NUM_CTX);
  localparam int unsigned DRAIN_SETTLE = 2;  // samples skipped after drain_ctx_o changes
  localparam int unsigned DRAIN_STABLE = 2;  // consecutive low samples needed
  localparam int unsigned DCW = 3;
  localparam logic [DCW-1:0] DRAIN_DONE_CNT = DCW'(DRAIN_SETTLE + DRAIN_STABLE - 1);
  localparam logic [CTX_W-1:0] LAST_CTX = CTX_W'(NUM_CTX - 1);

  `JICE_STATIC_ASSERT(g_ctx_chk, (NUM_CTX >= 2) && (NUM_CTX <= MAX_CTX),
                      "jice_ctx_keyport: NUM_CTX must be 2..256")
  `JICE_STATIC_ASSERT(g_ks_chk, KS_MASK != 3'b000, "jice_ctx_keyport: KS_MASK is empty")

  typedef enum logic [3:0] {
    KS_IDLE  = 4'd0,  // ready for a command
    KS_CHECK = 4'd1,  // checks of the registered command
    KS_DRAIN = 4'd2,  // wait until no job of idx_q is in flight
    KS_KEYWR = 4'd3,  // store: key and state words
    KS_HKEY  = 4'd4,  // H-power unit: H and its powers
    KS_HPWR  = 4'd5,  // store: H-power word
    KS_ZWR   = 4'd6,  // store: zeros at idx_q
    KS_SCRUB = 4'd7,  // store: clear the RAM output and response registers
    KS_FLUSH = 4'd8,  // H-power unit: zero-key flush tokens
    KS_RESP  = 4'd9,  // response held until taken
    KS_GSCRB = 4'd10  // GHASH: lane operands and job-slot H powers cleared
  } ks_state_e;

  // ---------------------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------------------
  ks_state_e               state_q;
  ks_state_e               state_d;
  logic                    init_q;  // reset initialization walk in progress
  kcmd_e                   cmd_q;
  logic      [  CTX_W-1:0] idx_q;  // command context, or the walk counter
  logic      [  CTX_W-1:0] req_ctx_q;  // context field of the request, for the response
  key_size_e               ks_q;
  logic      [  KEY_W-1:0] key_q;
  policy_t                 policy_q;
  logic                    xpn_q;  // install with extended packet numbers
  ctx_salt_t               salt_q;  // SSCI and salt of an XPN install, else zero
  logic                    sub_issued_q;
  logic      [    DCW-1:0] dr_cnt_q;
  logic      [  CTX_W-1:0] drain_ctx_q;
  logic      [NUM_CTX-1:0] valid_q;
  logic      [NUM_CTX-1:0] hold_q;
  logic      [NUM_CTX-1:0] idx_dec;
  logic      [NUM_CTX-1:0] valid_set;
  logic      [NUM_CTX-1:0] valid_clr;
  logic      [NUM_CTX-1:0] hold_set;
  logic      [NUM_CTX-1:0] hold_clr;
  krsp_t                   rsp_q;
  logic                    rsp_valid_q;
  logic                    evt_q;
  logic                    accept;
  logic                    walk;  // zeroize-all or reset initialization
  logic                    idx_bad;
  logic                    ks_bad;
  logic                    chk_fail;
  krsp_e                   chk_code;
  logic                    drained;
  logic                    sub_req;
  logic                    sub_ready;
  logic                    sub_done;
  logic                    last_idx;
  logic                    enter_drain;
  logic                    enter_resp;
  logic      [  KEY_W-1:0] key_mask;
  logic                    req_ins;
  logic                    req_xpn;
  logic                    init_end;

  assign accept       = kreq_valid_i && kreq_ready_o;
  assign kreq_ready_o = (state_q == KS_IDLE);
  assign walk         = init_q || (cmd_q == KCMD_ZEROIZE_ALL);
  assign last_idx     = (idx_q == LAST_CTX);

  // ---------------------------------------------------------------------------------------
  // Command register; the key is kept only for an install, masked to its key size, and the
  // SSCI and salt only for an install with extended packet numbers
  // ---------------------------------------------------------------------------------------
  assign req_ins      = (kreq_i.cmd == KCMD_INSTALL);
  assign req_xpn      = req_ins && kreq_i.xpn;

  always_comb begin
    key_mask = '1;
    case (kreq_i.key_size)
      KS_128:  key_mask[KEY_W-129:0] = '0;
      KS_192:  key_mask[KEY_W-193:0] = '0;
      default: key_mask = '1;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      ks_q      <= kreq_i.key_size;
      policy_q  <= kreq_i.policy;
      req_ctx_q <= kreq_i.ctx;
      xpn_q     <= req_xpn;
    end
  end

  // The key, SSCI and salt registers are key material: zeroed with every response, so none
  // stays after its command, and at the end of the reset initialization, so that they hold
  // zeros (not power-up contents) between commands.
  always_ff @(posedge clk_i) begin
    if (accept) begin
      key_q <= req_ins ? (kreq_i.key & key_mask) : '0;
    end else if (enter_resp || init_end) begin
      key_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      salt_q <= req_xpn ? kreq_i.salt : '0;
    end else if (enter_resp || init_end) begin
      salt_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Checks (registered command)
  // ---------------------------------------------------------------------------------------
  if (NUM_CTX < MAX_CTX) begin : g_idx_chk
    assign idx_bad = ({1'b0, idx_q} >= (CTX_W + 1)'(NUM_CTX));
  end else begin : g_idx_all
    assign idx_bad = 1'b0;
  end

  always_comb begin
    case (ks_q)
      KS_128:  ks_bad = !KS_MASK[KS_MASK_128];
      KS_192:  ks_bad = !KS_MASK[KS_MASK_192];
      KS_256:  ks_bad = !KS_MASK[KS_MASK_256];
      default: ks_bad = 1'b1;
    endcase
  end

  always_comb begin
    chk_fail = 1'b1;
    chk_code = KRSP_DONE;
    if (cmd_q == KCMD_RSVD) begin
      chk_code = KRSP_BAD_CMD;
    end else if ((cmd_q != KCMD_ZEROIZE_ALL) && idx_bad) begin
      chk_code = KRSP_BAD_INDEX;
    end else if ((cmd_q == KCMD_INSTALL) && ks_bad) begin
      chk_code = KRSP_BAD_KEY_SIZE;
    end else begin
      chk_fail = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Drain wait
  // ---------------------------------------------------------------------------------------
  assign drained = (state_q == KS_DRAIN) && (dr_cnt_q == DRAIN_DONE_CNT) && !drain_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dr_cnt_q <= '0;
    end else if (state_q != KS_DRAIN) begin
      dr_cnt_q <= '0;
    end else if ((dr_cnt_q >= DCW'(DRAIN_SETTLE)) && drain_busy_i) begin
      dr_cnt_q <= DCW'(DRAIN_SETTLE);
    end else if (dr_cnt_q != DRAIN_DONE_CNT) begin
      dr_cnt_q <= dr_cnt_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sub-operations: store operations and H-power unit commands
  // ---------------------------------------------------------------------------------------
  assign kop_ins_o = (state_q == KS_KEYWR) && !sub_issued_q;
  assign kop_hpw_o = (state_q == KS_HPWR) && !sub_issued_q;
  assign kop_zero_o = (state_q == KS_ZWR) && !sub_issued_q;
  assign kop_scrub_o = (state_q == KS_SCRUB) && !sub_issued_q;
  assign hp_install_o = (state_q == KS_HKEY) && !sub_issued_q;
  assign hp_flush_o = (state_q == KS_FLUSH) && !sub_issued_q;
  assign gh_scrub_o = (state_q == KS_GSCRB) && !sub_issued_q;
  assign sub_req      = kop_ins_o || kop_hpw_o || kop_zero_o || kop_scrub_o ||
                        hp_install_o || hp_flush_o || gh_scrub_o;
  // The GHASH takes a scrub request in its cycle.
  always_comb begin
    sub_ready = kop_ready_i;
    sub_done  = kop_done_i;
    if (hp_install_o || hp_flush_o) begin
      sub_ready = hp_ready_i;
    end else if (gh_scrub_o) begin
      sub_ready = 1'b1;
    end
    if ((state_q == KS_HKEY) || (state_q == KS_FLUSH)) begin
      sub_done = hp_done_i;
    end else if (state_q == KS_GSCRB) begin
      sub_done = gh_scrubbed_i;
    end
  end
  assign kop_idx_o = idx_q;
  assign kop_key_o = key_q;
  assign kop_key_size_o = ks_q;
  assign kop_policy_o = policy_q;
  assign kop_xpn_o = xpn_q;
  assign kop_salt_o = salt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_issued_q <= 1'b0;
    end else if (sub_done) begin
      sub_issued_q <= 1'b0;
    end else if (sub_req && sub_ready) begin
      sub_issued_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    case (state_q)
      KS_IDLE:  if (accept) state_d = KS_CHECK;
      KS_CHECK: state_d = chk_fail ? KS_RESP : KS_DRAIN;
      KS_DRAIN: if (drained) state_d = (cmd_q == KCMD_INSTALL) ? KS_KEYWR : KS_ZWR;
      KS_KEYWR: if (sub_done) state_d = KS_HKEY;
      KS_HKEY:  if (sub_done) state_d = KS_HPWR;
      KS_HPWR:  if (sub_done) state_d = KS_RESP;
      KS_ZWR: begin
        if (sub_done) begin
          if (!walk || last_idx) begin
            state_d = KS_SCRUB;
          end else begin
            state_d = init_q ? KS_ZWR : KS_DRAIN;
          end
        end
      end
      KS_SCRUB: if (sub_done) state_d = init_q ? KS_IDLE : KS_FLUSH;
      KS_FLUSH: if (sub_done) state_d = KS_GSCRB;
      KS_GSCRB: if (sub_done) state_d = KS_RESP;
      KS_RESP:  if (krsp_ready_i) state_d = KS_IDLE;
      default:  state_d = KS_IDLE;
    endcase
  end

  assign enter_drain = ((state_q == KS_CHECK) && !chk_fail) ||
                       ((state_q == KS_ZWR) && sub_done && walk && !init_q && !last_idx);
  assign enter_resp = (state_d == KS_RESP) && (state_q != KS_RESP);
  assign init_end = (state_q == KS_SCRUB) && init_q && sub_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= KS_ZWR;
      init_q      <= 1'b1;
      cmd_q       <= KCMD_ZEROIZE_ALL;
      idx_q       <= '0;
      drain_ctx_q <= '0;
    end else begin
      state_q <= state_d;
      if (accept) begin
        cmd_q <= kreq_i.cmd;
        idx_q <= kreq_i.ctx;
      end else if ((state_q == KS_CHECK) && (cmd_q == KCMD_ZEROIZE_ALL)) begin
        idx_q <= '0;
      end else if ((state_q == KS_ZWR) && sub_done && walk && !last_idx) begin
        idx_q <= idx_q + 1'b1;
      end
      if (init_end) begin
        init_q <= 1'b0;
      end
      if (enter_drain) begin
        drain_ctx_q <= ((state_q == KS_CHECK) && (cmd_q == KCMD_ZEROIZE_ALL)) ? '0 :
                       (state_q == KS_CHECK) ? idx_q : idx_q + 1'b1;
      end
    end
  end

  assign drain_ctx_o = drain_ctx_q;

  // ---------------------------------------------------------------------------------------
  // Valid and hold flops. Out of reset every context is held (initialization walk).
  // ---------------------------------------------------------------------------------------
  always_comb begin
    idx_dec = '0;
    idx_dec[idx_q[AW-1:0]] = 1'b1;
  end

  always_comb begin
    valid_set = '0;
    valid_clr = '0;
    hold_set  = '0;
    hold_clr  = '0;
    if ((state_q == KS_CHECK) && !chk_fail) begin
      case (cmd_q)
        KCMD_INSTALL: hold_set = idx_dec;
        KCMD_ZEROIZE: begin
          hold_set  = idx_dec;
          valid_clr = idx_dec;
        end
        default: begin
          hold_set  = '1;
          valid_clr = '1;
        end
      endcase
    end
    if ((state_q == KS_HPWR) && sub_done) begin
      valid_set = idx_dec;
      hold_clr  = idx_dec;
    end
    if ((state_q == KS_ZWR) && sub_done && !walk) begin
      hold_clr = idx_dec;
    end
    if (init_end || ((state_q == KS_FLUSH) && walk && sub_done)) begin
      hold_clr = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      hold_q  <= '1;
    end else begin
      valid_q <= (valid_q & ~valid_clr) | valid_set;
      hold_q  <= (hold_q & ~hold_clr) | hold_set;
    end
  end

  assign ctx_valid_o = valid_q;
  assign ctx_hold_o  = hold_q;

  // ---------------------------------------------------------------------------------------
  // Response and status
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      evt_q       <= 1'b0;
    end else begin
      evt_q <= enter_resp;
      if (enter_resp) begin
        rsp_valid_q <= 1'b1;
      end else if (krsp_ready_i) begin
        rsp_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enter_resp) begin
      rsp_q.status <= (state_q == KS_CHECK) ? chk_code : KRSP_DONE;
      rsp_q.ctx    <= req_ctx_q;
    end
  end

  assign krsp_valid_o = rsp_valid_q;
  assign krsp_o = rsp_q;
  assign key_busy_o = (state_q != KS_IDLE);
  assign key_done_evt_o = evt_q;
  assign hp_clear_o = (state_q == KS_HPWR) && sub_done;
  assign lock_valid_o   = (state_q == KS_KEYWR) || (state_q == KS_HKEY) ||
                          (state_q == KS_HPWR) || ((state_q == KS_ZWR) && !walk);
  assign lock_idx_o = idx_q;

  // Install fields of the next release (usage, Key2), not yet used by the sequencer.
  logic unused_req;
  assign unused_req = ^{kreq_i.usage, kreq_i.key2};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_HS(kreq_hs, kreq_valid_i, kreq_ready_o, kreq_i)
  `JICE_ASSERT_HS(krsp_hs, krsp_valid_o, krsp_ready_i, krsp_o)
  `JICE_ASSERT_KNOWN(kreq_valid_known_a, kreq_valid_i)
  `JICE_ASSERT_KNOWN(drain_busy_known_a, drain_busy_i)
  // One command in progress: a response exists only in the response state, and nothing is
  // accepted before it has been taken.
  `JICE_ASSERT(rsp_state_a, krsp_valid_o |-> (state_q == KS_RESP))
  `JICE_ASSERT(one_cmd_a, (state_q != KS_IDLE) |-> !kreq_ready_o)
  `JICE_ASSERT_ONEHOT0(sub_onehot_a, {kop_ins_o, kop_hpw_o, kop_zero_o, kop_scrub_o, hp_install_o,
                                      hp_flush_o, gh_scrub_o})
  `JICE_ASSERT_KNOWN(gh_scrub_done_known_a, gh_scrubbed_i)
  `JICE_ASSERT(gh_scrub_done_a, gh_scrubbed_i |-> (state_q == KS_GSCRB))
  // Every zeroize ends with the store scrub, the AES flush and the GHASH scrub.
  `JICE_ASSERT(
      zero_resp_a,
      enter_resp && (state_q != KS_CHECK) && (cmd_q != KCMD_INSTALL) |-> (state_q == KS_GSCRB))
  `JICE_ASSERT(sub_done_a, (kop_done_i || hp_done_i || gh_scrubbed_i) |-> sub_issued_q)
  // Hold is one-hot except during the zeroize-all walk and the reset initialization.
  `JICE_ASSERT(hold_onehot_a, !walk || (state_q == KS_IDLE) || (state_q == KS_CHECK) |-> $onehot0
                              (hold_q))
  if (NUM_CTX < MAX_CTX) begin : g_idx_range_a
    `JICE_ASSERT(idx_range_a,
                 (state_q != KS_IDLE) && (state_q != KS_CHECK) &&
                              (state_q != KS_RESP) |-> (idx_q <= LAST_CTX))
  end
  `JICE_ASSERT(dr_cnt_range_a, dr_cnt_q <= DRAIN_DONE_CNT)
  `JICE_ASSERT(idle_hold_a, (state_q == KS_IDLE) |-> (hold_q == '0))
  // Key material of the command register: zero between commands (idle, and from the
  // response on), and SSCI and salt only with the XPN flag of an install.
  `JICE_ASSERT(cmd_key_clear_a,
               (state_q == KS_IDLE) || (state_q == KS_RESP) |-> (key_q == '0) && (salt_q == '0))
  `JICE_ASSERT(cmd_salt_xpn_a, !init_q && (salt_q != '0) |-> xpn_q && (cmd_q == KCMD_INSTALL))
  `JICE_COVER(drain_wait_c,
              (state_q == KS_DRAIN) && drain_busy_i && (dr_cnt_q >= DCW'(DRAIN_SETTLE)))

endmodule : jice_ctx_keyport
