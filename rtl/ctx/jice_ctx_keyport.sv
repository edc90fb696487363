// jice_ctx_keyport: key-load command sequencer of the context store: request checks (usage
//           included), per-context valid and hold flops, drain interlock, install, zeroize,
//           zeroize-all walk, reset initialization, responses, and the install of a key
//           import (reservation for the scheduler, the unwrapped key taken from the chain
//           unit, the install sequence or the AES flush alone). Every zeroize ends with a scrub
//           of the RAM output registers, the zero-key AES flush and the GHASH scrub. With
//           XTS_EN an XTS install carries Key2 (refused with BAD_KEY2, or an import refused,
//           when it equals Key1 over the key size).
// Latency:  a command is checked the cycle after acceptance (an import the cycle after its
//           result is taken); hold (and valid for zeroize) change at the next edge, kill_*
//           pulse in the first cycle valid is low. Drain: DRAIN_SETTLE cycles, then
//           DRAIN_STABLE consecutive low samples of drain_busy_i. Install: drain, key write,
//           H and its powers, H-power and inverse-cipher key write. Reset: every context
//           written with zeros (about 4 cycles each) before the first command.
// Handshakes: kreq_*, krsp_* and imp_res_* are valid/ready; kreq_ready_o is high only when
//           idle and no import goes first, so one command or import is in progress at a time.
//           imp_req_i/imp_gnt_o are levels, imp_take_i and imp_done_o pulses. Store and
//           H-power unit operations are request levels taken with the ready input and ended
//           by a done pulse; sub_issued_q marks one in flight.
// Ordering: hold is set before the drain, the key written only after it; valid rises and
//           hold falls together after the H powers are written. An import holds the
//           sequencer from its reservation to imp_done_o.
`include "jice_assert.svh"

module jice_ctx_keyport #(
    parameter int unsigned NUM_CTX = 256,
    parameter logic [2:0] KS_MASK = 3'b111,
    parameter int unsigned KWRAP_EN = 1,  // 1: key import built (usage KEK installable)
    parameter int unsigned CMAC_EN = 0,  // 1: AES-CMAC built (usage CMAC installable)
    parameter int unsigned XTS_EN = 0  // 1: AES-XTS built (usage XTS installable)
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
    output jice_pkg::usage_e kop_usage_o,
    output logic [jice_pkg::KEY_W-1:0] kop_key2_o,  // XTS install: Key2, else zero
    // H-power unit commands
    output logic hp_install_o,
    output logic hp_flush_o,
    input logic hp_ready_i,
    input logic hp_done_i,
    output logic hp_clear_o,  // pulse: zero the H registers
    // GHASH zeroize scrub (request pulse, done pulse)
    output logic gh_scrub_o,
    input logic gh_scrubbed_i,
    // Key import: reservation (scheduler), unwrap result and end (chain unit)
    input logic imp_req_i,  // level: an import waits at a queue head
    output logic imp_gnt_o,  // level: reserved for the import
    input logic imp_take_i,  // pulse: the scheduler took the import
    input logic imp_res_valid_i,
    output logic imp_res_ready_o,
    input jice_pkg::imp_res_t imp_res_i,
    output logic imp_done_o,  // pulse: the import's install or flush has ended
    output logic imp_refused_o,  // with imp_done_o: the install was refused (Key1 = Key2)
    // Zeroize: pulse in the first cycle the context (or every context) is invalid
    output logic kill_valid_o,
    output logic kill_all_o,
    output logic [jice_pkg::CTX_W-1:0] kill_ctx_o,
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
  `JICE_STATIC_ASSERT(g_kwrap_chk, KWRAP_EN < 2, "jice_ctx_keyport: KWRAP_EN must be 0 or 1")
  `JICE_STATIC_ASSERT(g_cmac_chk, CMAC_EN < 2, "jice_ctx_keyport: CMAC_EN must be 0 or 1")
  `JICE_STATIC_ASSERT(g_xts_chk, XTS_EN < 2, "jice_ctx_keyport: XTS_EN must be 0 or 1")

  typedef enum logic [3:0] {
    KS_IDLE  = 4'd0,   // ready for a command
    KS_CHECK = 4'd1,   // checks of the registered command
    KS_DRAIN = 4'd2,   // wait until no job of idx_q is in flight
    KS_KEYWR = 4'd3,   // store: key and state words
    KS_HKEY  = 4'd4,   // H-power unit: H and its powers
    KS_HPWR  = 4'd5,   // store: H-power word
    KS_ZWR   = 4'd6,   // store: zeros at idx_q
    KS_SCRUB = 4'd7,   // store: clear the RAM output and response registers
    KS_FLUSH = 4'd8,   // H-power unit: zero-key flush tokens
    KS_RESP  = 4'd9,   // response held until taken
    KS_GSCRB = 4'd10,  // GHASH: lane operands and job-slot H powers cleared
    KS_IRSV  = 4'd11,  // reserved for an import: imp_gnt_o, waiting for the take
    KS_IRUN  = 4'd12,  // import in flight in the chain unit: waiting for its result
    KS_IDONE = 4'd13   // import ended: imp_done_o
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
  usage_e                  usage_q;  // usage of an install, else USE_GCM
  logic      [  KEY_W-1:0] key2_q;  // Key2 of an XTS install, else zero
  logic                    refused_q;  // the import's install was refused (Key1 = Key2)
  logic                    imp_q;  // the command in progress is an import's install or flush
  logic                    imp_last_q;  // the last tie between import and command: import
  logic                    kill_q;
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
  logic                    usage_bad;
  logic                    key2_bad;  // XTS install with Key1 equal to Key2
  logic                    key2_eq;  // the command's key and Key2 registers are equal
  logic                    req_xts;  // the command is an install of usage XTS
  logic                    imp_sel;  // command registers load from the import result
  logic                    imp_take_res;
  logic                    imp_first;  // in idle, an import goes before a command
  logic                    enter_idone;
  logic                    cmd_clr;  // key material of the command registers zeroed
  // Command source: the key-load request or the import's result (2:1 select)
  kcmd_e                   c_cmd;
  logic      [  CTX_W-1:0] c_ctx;
  key_size_e               c_ks;
  logic      [  KEY_W-1:0] c_key;
  policy_t                 c_policy;
  logic                    c_xpn;
  ctx_salt_t               c_salt;
  usage_e                  c_usage;
  logic      [  KEY_W-1:0] c_key2;

  // In idle an import waiting at a queue head and a key-load request alternate: the one
  // that did not go last goes first, so neither starves the other.
  assign imp_first       = imp_req_i && !imp_last_q;
  assign kreq_ready_o    = (state_q == KS_IDLE) && !imp_first;
  assign accept          = kreq_valid_i && kreq_ready_o;
  assign imp_gnt_o       = (state_q == KS_IRSV);
  assign imp_res_ready_o = (state_q == KS_IRUN);
  assign imp_take_res    = imp_res_valid_i && imp_res_ready_o;
  assign imp_done_o      = (state_q == KS_IDONE);
  assign walk            = init_q || (cmd_q == KCMD_ZEROIZE_ALL);
  assign last_idx        = (idx_q == LAST_CTX);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      imp_last_q <= 1'b0;
    end else if (accept) begin
      imp_last_q <= 1'b0;
    end else if ((state_q == KS_IDLE) && imp_req_i) begin
      imp_last_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Command registers, loaded from the key-load request or, in KS_IRUN, from the import's
  // result (an install of the unwrapped key). The key is kept only for an install, masked
  // to its key size; SSCI and salt only for an install with extended packet numbers; the
  // usage only for an install (else USE_GCM).
  // ---------------------------------------------------------------------------------------
  assign imp_sel = (state_q == KS_IRUN);

  always_comb begin
    if (imp_sel) begin
      c_cmd    = KCMD_INSTALL;
      c_ctx    = imp_res_i.tgt;
      c_ks     = imp_res_i.key_size;
      c_key    = imp_res_i.key;
      c_policy = imp_res_i.policy;
      c_xpn    = imp_res_i.xpn;
      c_salt   = imp_res_i.salt;
      c_usage  = imp_res_i.usage;
      c_key2   = imp_res_i.key2;
      req_ins  = imp_res_i.install;
    end else begin
      c_cmd    = kreq_i.cmd;
      c_ctx    = kreq_i.ctx;
      c_ks     = kreq_i.key_size;
      c_key    = kreq_i.key;
      c_policy = kreq_i.policy;
      c_xpn    = kreq_i.xpn;
      c_salt   = kreq_i.salt;
      c_usage  = kreq_i.usage;
      c_key2   = kreq_i.key2;
      req_ins  = (kreq_i.cmd == KCMD_INSTALL);
    end
  end
  assign req_xpn = req_ins && c_xpn;

  always_comb begin
    key_mask = '1;
    case (c_ks)
      KS_128:  key_mask[KEY_W-129:0] = '0;
      KS_192:  key_mask[KEY_W-193:0] = '0;
      default: key_mask = '1;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (accept || imp_take_res) begin
      ks_q      <= c_ks;
      policy_q  <= c_policy;
      req_ctx_q <= c_ctx;
      xpn_q     <= req_xpn;
      usage_q   <= req_ins ? c_usage : USE_GCM;
    end
  end

  // The key, SSCI and salt registers are key material: zeroed with every response, at the
  // end of every import, when a check fails and at the end of the reset initialization, so
  // none stays after its command and they hold zeros (not power-up contents) in between.
  assign cmd_clr = enter_resp || enter_idone || init_end || ((state_q == KS_CHECK) && chk_fail);

  always_ff @(posedge clk_i) begin
    if (accept || imp_take_res) begin
      key_q <= req_ins ? (c_key & key_mask) : '0;
    end else if (cmd_clr) begin
      key_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept || imp_take_res) begin
      salt_q <= req_xpn ? c_salt : '0;
    end else if (cmd_clr) begin
      salt_q <= '0;
    end
  end

  // Key2 of an XTS install (key-load or import), masked to the key size like the key and
  // cleared with it; zero for every other command and usage. Not built without XTS.
  if (XTS_EN != 0) begin : g_key2
    always_ff @(posedge clk_i) begin
      if (accept || imp_take_res) begin
        key2_q <= (req_ins && (c_usage == USE_XTS)) ? (c_key2 & key_mask) : '0;
      end else if (cmd_clr) begin
        key2_q <= '0;
      end
    end
  end else begin : g_no_key2
    assign key2_q = '0;
    logic unused_key2;
    assign unused_key2 = ^c_key2;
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

  // Usage: GCM always; KEK with the key import built; CMAC with AES-CMAC built; XTS with
  // AES-XTS built and a 128- or 256-bit key. Extended packet numbers only with usage GCM.
  always_comb begin
    case (usage_q)
      USE_GCM:  usage_bad = 1'b0;
      USE_KEK:  usage_bad = (KWRAP_EN == 0) || xpn_q;
      USE_CMAC: usage_bad = (CMAC_EN == 0) || xpn_q;
      USE_XTS:  usage_bad = (XTS_EN == 0) || xpn_q || (ks_q == KS_192);
      default:  usage_bad = 1'b1;
    endcase
  end

  // IEEE Std 1619-2018 requires the two XTS keys to differ. Both registers are masked to the
  // key size at their load, so the compare is one 256-bit equality of two registers: an XOR
  // and an OR-reduction tree in the check cycle (key2_q is zero for every other usage).
  assign key2_eq  = (key_q == key2_q);
  assign req_xts  = (usage_q == USE_XTS);
  assign key2_bad = (XTS_EN != 0) && req_xts && key2_eq;

  always_comb begin
    chk_fail = 1'b1;
    chk_code = KRSP_DONE;
    if (cmd_q == KCMD_RSVD) begin
      chk_code = KRSP_BAD_CMD;
    end else if ((cmd_q != KCMD_ZEROIZE_ALL) && idx_bad) begin
      chk_code = KRSP_BAD_INDEX;
    end else if ((cmd_q == KCMD_INSTALL) && ks_bad) begin
      chk_code = KRSP_BAD_KEY_SIZE;
    end else if ((cmd_q == KCMD_INSTALL) && usage_bad) begin
      chk_code = KRSP_BAD_USAGE;
    end else if ((cmd_q == KCMD_INSTALL) && key2_bad) begin
      chk_code = KRSP_BAD_KEY2;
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
  assign kop_usage_o = usage_q;
  assign kop_key2_o = key2_q;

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
      KS_IDLE: begin
        if (accept) begin
          state_d = KS_CHECK;
        end else if (imp_req_i) begin
          state_d = KS_IRSV;
        end
      end
      // An import that fails the checks is not installed; its key has passed the AES, so
      // flush. The scheduler checks the attributes at dispatch (asserted below), so the only
      // failure is an XTS key pair with Key1 equal to Key2, which the unwrap alone decides:
      // the import is refused (imp_refused_o with imp_done_o) and the target is untouched.
      KS_CHECK: begin
        if (!chk_fail) begin
          state_d = KS_DRAIN;
        end else begin
          state_d = imp_q ? KS_FLUSH : KS_RESP;
        end
      end
      KS_DRAIN: if (drained) state_d = (cmd_q == KCMD_INSTALL) ? KS_KEYWR : KS_ZWR;
      KS_KEYWR: if (sub_done) state_d = KS_HKEY;
      KS_HKEY:  if (sub_done) state_d = KS_HPWR;
      KS_HPWR:  if (sub_done) state_d = imp_q ? KS_IDONE : KS_RESP;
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
      KS_FLUSH: if (sub_done) state_d = imp_q ? KS_IDONE : KS_GSCRB;
      KS_GSCRB: if (sub_done) state_d = KS_RESP;
      KS_RESP:  if (krsp_ready_i) state_d = KS_IDLE;
      // Reservation: the scheduler takes the import, or its request falls (the import was
      // dropped by a flush of its queue).
      KS_IRSV: begin
        if (imp_take_i) begin
          state_d = KS_IRUN;
        end else if (!imp_req_i) begin
          state_d = KS_IDLE;
        end
      end
      // The import's result: install, flush only, or nothing.
      KS_IRUN: begin
        if (imp_take_res) begin
          if (imp_res_i.install) begin
            state_d = KS_CHECK;
          end else begin
            state_d = imp_res_i.flush ? KS_FLUSH : KS_IDONE;
          end
        end
      end
      KS_IDONE: state_d = KS_IDLE;
      default:  state_d = KS_IDLE;
    endcase
  end

  assign enter_drain = ((state_q == KS_CHECK) && !chk_fail) ||
                       ((state_q == KS_ZWR) && sub_done && walk && !init_q && !last_idx);
  assign enter_resp = (state_d == KS_RESP) && (state_q != KS_RESP);
  assign enter_idone = (state_d == KS_IDONE) && (state_q != KS_IDONE);
  assign init_end = (state_q == KS_SCRUB) && init_q && sub_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= KS_ZWR;
      init_q      <= 1'b1;
      imp_q       <= 1'b0;
      cmd_q       <= KCMD_ZEROIZE_ALL;
      idx_q       <= '0;
      drain_ctx_q <= '0;
    end else begin
      state_q <= state_d;
      if (imp_take_res) begin
        imp_q <= 1'b1;
      end else if (state_q == KS_IDONE) begin
        imp_q <= 1'b0;
      end
      if (accept || imp_take_res) begin
        cmd_q <= c_cmd;
        idx_q <= c_ctx;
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

  // Zeroize kill: registered from the check cycle that clears valid, so it pulses in the
  // first cycle the context (zeroize-all: every context) is invalid. The chain unit ends the
  // chains of that context. kill_ctx_o is the command's context (any value with kill_all_o).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= 1'b0;
    end else begin
      kill_q <= (state_q == KS_CHECK) && !chk_fail && (cmd_q != KCMD_INSTALL);
    end
  end

  assign kill_valid_o = kill_q;
  assign kill_all_o   = (cmd_q == KCMD_ZEROIZE_ALL);
  assign kill_ctx_o   = req_ctx_q;

  // Import refused: set in the check cycle of an import whose install fails (Key1 = Key2),
  // given with imp_done_o after the AES flush, cleared with imp_done_o.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
    end else if (state_q == KS_IDONE) begin
      refused_q <= 1'b0;
    end else if ((state_q == KS_CHECK) && imp_q && chk_fail) begin
      refused_q <= 1'b1;
    end
  end

  assign imp_refused_o = imp_done_o && refused_q;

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
  // The index is in range in every state that uses it (an import's result without an
  // install carries no target).
  if (NUM_CTX < MAX_CTX) begin : g_idx_range_a
    `JICE_ASSERT(idx_range_a,
                 (state_q inside {KS_DRAIN, KS_KEYWR, KS_HKEY, KS_HPWR, KS_ZWR, KS_SCRUB,
                                  KS_GSCRB}) || ((state_q == KS_FLUSH) && !imp_q) |->
                 (idx_q <= LAST_CTX))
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
  // Usage: checked for an install only, after the key size.
  `JICE_ASSERT(bad_usage_a, (chk_code == KRSP_BAD_USAGE) |-> (cmd_q == KCMD_INSTALL) && usage_bad)
  `JICE_ASSERT(usage_ins_a, (state_q == KS_KEYWR) |-> !usage_bad)

  // Key import. The reservation: granted only in KS_IRSV, taken only while granted; the
  // result comes only while the import runs; no key-load command is accepted from the
  // reservation to imp_done_o.
  `JICE_ASSERT_KNOWN(imp_req_known_a, imp_req_i)
  `JICE_ASSERT_KNOWN(imp_take_known_a, imp_take_i)
  `JICE_ASSERT_KNOWN(imp_res_valid_known_a, imp_res_valid_i)
  `JICE_ASSERT_HS(imp_res_hs, imp_res_valid_i, imp_res_ready_o, imp_res_i)
  `JICE_ASSERT(imp_gnt_state_a, imp_gnt_o |-> (state_q == KS_IRSV))
  `JICE_ASSERT(imp_take_gnt_a, imp_take_i |-> imp_gnt_o)
  `JICE_ASSERT(imp_res_state_a, imp_res_valid_i |-> (state_q == KS_IRUN))
  `JICE_ASSERT(imp_no_cmd_a,
               imp_q || (state_q inside {KS_IRSV, KS_IRUN, KS_IDONE}) |-> !kreq_ready_o)
  `JICE_ASSERT(imp_done_a, imp_done_o |-> imp_q)
  // The scheduler checked the attributes at dispatch: an import install passes the
  // INSTALL checks.
  `JICE_ASSERT(imp_chk_a,
               (state_q == KS_CHECK) && imp_q |-> !chk_fail || (chk_code == KRSP_BAD_KEY2))
  // No response for an import; its command registers hold key material only while its
  // install runs (zero in the reservation, the run, the flush alone and imp_done_o).
  `JICE_ASSERT(imp_no_rsp_a, imp_q |-> !enter_resp)
  `JICE_ASSERT(imp_cmd_clear_a,
               (state_q inside {KS_IRSV, KS_IRUN, KS_IDONE}) |-> (key_q == '0) && (salt_q == '0))
  `JICE_ASSERT(imp_fl_clear_a, imp_q && (state_q == KS_FLUSH) |-> (key_q == '0) && (salt_q == '0))
  // Zeroize kill: with every fall of a valid flag (a zeroize is the only cause), with the
  // context (or every context) invalid.
  `JICE_ASSERT(kill_fall_a, |($past(valid_q) & ~valid_q) |-> kill_valid_o)
  `JICE_ASSERT(kill_ctx_a,
               kill_valid_o |-> (kill_all_o ? (valid_q == '0) : !valid_q[kill_ctx_o[AW-1:0]]))
  `JICE_COVER(imp_install_c, imp_take_res && imp_res_i.install)
  `JICE_COVER(imp_flush_c, imp_take_res && !imp_res_i.install && imp_res_i.flush)
  `JICE_COVER(imp_none_c, imp_take_res && !imp_res_i.install && !imp_res_i.flush)
  `JICE_COVER(imp_drop_c, (state_q == KS_IRSV) && !imp_req_i && !imp_take_i)
  `JICE_COVER(imp_tie_c, (state_q == KS_IDLE) && imp_req_i && kreq_valid_i)
  `JICE_COVER(kill_c, kill_valid_o)

  // XTS: Key2 only in the command register of an XTS install, zero between commands;
  // BAD_KEY2 only for an XTS install with equal keys; an import refused only for that cause,
  // after its AES flush, and only with imp_done_o.
  `JICE_ASSERT(key2_clear_a,
               (state_q inside {KS_IDLE, KS_RESP, KS_IRSV, KS_IRUN, KS_IDONE}) |-> (key2_q == '0))
  `JICE_ASSERT(key2_usage_a,
               !init_q && (key2_q != '0) |-> (usage_q == USE_XTS) && (cmd_q == KCMD_INSTALL))
  `JICE_ASSERT(bad_key2_a,
               (chk_code == KRSP_BAD_KEY2) |-> req_xts && (cmd_q == KCMD_INSTALL) && key2_eq)
  `JICE_ASSERT(bad_key2_order_a, (chk_code == KRSP_BAD_KEY2) |-> !usage_bad && !ks_bad)
  `JICE_ASSERT(key2_ins_a, (state_q == KS_KEYWR) && (usage_q == USE_XTS) |-> (key_q != key2_q))
  `JICE_ASSERT(
      imp_refused_cause_a,
      (state_q == KS_CHECK) && imp_q && chk_fail |-> (usage_q == USE_XTS) && (key_q == key2_q))
  `JICE_ASSERT(imp_refused_done_a, imp_refused_o |-> imp_done_o && $past(state_q == KS_FLUSH))
  `JICE_ASSERT(refused_flush_a, refused_q |-> imp_q && (state_q inside {KS_FLUSH, KS_IDONE}))
  if (XTS_EN != 0) begin : g_xts_c
    `JICE_COVER(xts_install_c, (state_q == KS_KEYWR) && (usage_q == USE_XTS) && !imp_q)
    `JICE_COVER(bad_key2_c, enter_resp && (state_q == KS_CHECK) && (chk_code == KRSP_BAD_KEY2))
    `JICE_COVER(xts_imp_install_c, (state_q == KS_KEYWR) && (usage_q == USE_XTS) && imp_q)
    `JICE_COVER(xts_imp_refused_c, imp_refused_o)
  end

endmodule : jice_ctx_keyport
