// jice_ctx_hpow: H-power unit of the context store. For an install it sends one HKEY token
//           (E(K, 0^128)) to the formatter's token arbiter, captures H and the key's
//           inverse-cipher key from the route stage and computes H^2..H^LANES on the GHASH
//           multiplier side port: H^2 = H*H, then H^3 = H^2*H and H^4 = H^2*H^2 back to
//           back. An XTS install (XTS_EN, xts_i) keeps only the inverse-cipher key of its
//           HKEY token (Key1's), requests no product, and gives Key2 as the H-power word
//           (bits [255:0], zero above). For a zeroize (and a failed or refused import) it
//           sends FLUSH_TOKENS zero-key flush tokens (with XTS_EN at least the AES companion
//           FIFO's depth) and waits FLUSH_WAIT cycles.
// Latency:  install: HKEY arbitration, the AES latency, then two multiplier round trips
//           (one for LANES = 2, none for LANES = 1 or XTS). Flush: FLUSH_TOKENS accepted tokens
//           plus FLUSH_WAIT cycles.
// Handshakes: install_i/flush_i are requests taken when ready_o is high; done_o pulses at the
//           end. hkey_valid_o/hkey_ready_i and mul_valid_o/mul_ready_i are valid/ready with
//           registered payloads; h_valid_i and mul_rsp_valid_i have no backpressure, and
//           products return in request order. key_i and key_size_i are held by the caller.
// Ordering: at most one HKEY token is in flight, so every h_valid_i belongs to it.
`include "jice_assert.svh"

module jice_ctx_hpow #(
    parameter int unsigned LANES = 4,
    parameter logic [2:0] KS_MASK = 3'b111,
    parameter int unsigned XTS_EN = 0  // 1: AES-XTS built (XTS installs, deeper flush)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Commands (from the key-load sequencer)
    input  logic                                      install_i,
    input  logic                                      flush_i,
    output logic                                      ready_o,
    output logic                                      done_o,
    input  logic                                      clear_i,          // zero H, operands
    input  logic                [jice_pkg::KEY_W-1:0] key_i,
    input  jice_pkg::key_size_e                       key_size_i,
    input  logic                                      xts_i,            // install of Key1/Key2
    input  logic                [jice_pkg::KEY_W-1:0] key2_i,           // XTS install: Key2
    output logic                [      LANES*128-1:0] hpow_o,           // H^1 at [127:0]
    output logic                [jice_pkg::KEY_W-1:0] ikey_o,           // inverse-cipher key
    // HKEY tokens through the formatter, H back from the route stage
    output logic                                      hkey_valid_o,
    input  logic                                      hkey_ready_i,
    output logic                [jice_pkg::KEY_W-1:0] hkey_key_o,
    output jice_pkg::key_size_e                       hkey_key_size_o,
    output logic                                      hkey_flush_o,
    input  logic                                      h_valid_i,
    input  logic                [              127:0] h_i,
    input  logic                [jice_pkg::KEY_W-1:0] h_ikey_i,         // with h_i
    // GHASH multiplier side port (master)
    output logic                                      mul_valid_o,
    input  logic                                      mul_ready_i,
    output logic                [              127:0] mul_a_o,
    output logic                [              127:0] mul_b_o,
    input  logic                                      mul_rsp_valid_i,
    input  logic                [              127:0] mul_rsp_i
);

  import jice_pkg::*;

  // The AES unit's companion FIFO depth (specification, "AES unit", "Companion FIFO": 64
  // entries in both AES variants). XTS tokens carry their tweaks in the companion field, so
  // with XTS the flush writes every entry of that FIFO with a flush token's companion.
  localparam int unsigned AES_COMP_DEPTH = 64;
  localparam int unsigned FLUSH_TOKENS = ((XTS_EN != 0) && (AES_COMP_DEPTH > AES_UNROLLED_LAT)) ?
      AES_COMP_DEPTH : AES_UNROLLED_LAT;
  localparam int unsigned FLUSH_WAIT = AES_UNROLLED_LAT + 4;
  localparam int unsigned CW = $clog2(
      ((FLUSH_WAIT > FLUSH_TOKENS) ? FLUSH_WAIT : FLUSH_TOKENS) + 1
  );
  localparam logic [CW-1:0] TOKENS_LAST = CW'(FLUSH_TOKENS - 1);
  localparam logic [CW-1:0] WAIT_LAST = CW'(FLUSH_WAIT - 1);
  localparam int unsigned PW = 3;  // power index, 2..LANES+1
  localparam logic [PW-1:0] P_END = PW'(LANES + 1);  // all powers requested / returned
  localparam logic [PW-1:0] P_H2 = PW'(2);
  localparam logic [PW-1:0] P_H4 = PW'(4);
  // Flush tokens run with the largest configured key size, so they pass every round.
  localparam key_size_e FLUSH_KS = KS_MASK[KS_MASK_256] ? KS_256 :
                                   KS_MASK[KS_MASK_192] ? KS_192 : KS_128;

  `JICE_STATIC_ASSERT(g_lanes_chk, (LANES >= 1) && (LANES <= MAX_LANES),
                      "jice_ctx_hpow: LANES must be 1..4")
  `JICE_STATIC_ASSERT(g_ks_chk, KS_MASK != 3'b000, "jice_ctx_hpow: KS_MASK is empty")
  `JICE_STATIC_ASSERT(g_xts_chk, XTS_EN < 2, "jice_ctx_hpow: XTS_EN must be 0 or 1")
  // The H-power word of an XTS context holds Key2 in bits [255:0].
  `JICE_STATIC_ASSERT(g_xts_lanes_chk, (XTS_EN == 0) || (LANES >= 2),
                      "jice_ctx_hpow: XTS_EN needs LANES >= 2")

  typedef enum logic [2:0] {
    HS_IDLE  = 3'd0,
    HS_HKEY  = 3'd1,  // HKEY token offered
    HS_HWAIT = 3'd2,  // waiting for H
    HS_POW   = 3'd3,  // products on the side port
    HS_FLUSH = 3'd4,  // flush tokens offered
    HS_FWAIT = 3'd5,  // wait after the last flush token
    HS_DONE  = 3'd6
  } hs_state_e;

  hs_state_e             state_q;
  hs_state_e             state_d;
  logic      [   CW-1:0] cnt_q;
  logic      [BLK_W-1:0] hp_q                                                  [LANES];
  logic                  mul_vld_q;
  logic      [BLK_W-1:0] mul_a_q;
  logic      [BLK_W-1:0] mul_b_q;
  logic      [   PW-1:0] req_p_q;  // next power to request
  logic      [   PW-1:0] rsp_p_q;  // next power to return
  logic      [   PW-1:0] out_cnt_q;  // products requested and not yet returned
  logic                  slot_free;
  logic                  can_issue;
  logic                  issue;
  logic                  mul_hs;
  logic                  h_take;
  logic      [KEY_W-1:0] ikey_q;
  logic                  xts;  // the install in progress is an XTS install

  assign ready_o = (state_q == HS_IDLE);
  assign done_o  = (state_q == HS_DONE);
  assign h_take  = (state_q == HS_HWAIT) && h_valid_i;
  assign mul_hs  = mul_vld_q && mul_ready_i;
  assign xts     = (XTS_EN != 0) && xts_i;

  // ---------------------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    case (state_q)
      HS_IDLE: begin
        if (install_i) begin
          state_d = HS_HKEY;
        end else if (flush_i) begin
          state_d = HS_FLUSH;
        end
      end
      HS_HKEY:  if (hkey_ready_i) state_d = HS_HWAIT;
      HS_HWAIT: if (h_valid_i) state_d = ((LANES > 1) && !xts) ? HS_POW : HS_DONE;
      HS_POW:   if (rsp_p_q == P_END) state_d = HS_DONE;
      HS_FLUSH: if (hkey_ready_i && (cnt_q == TOKENS_LAST)) state_d = HS_FWAIT;
      HS_FWAIT: if (cnt_q == WAIT_LAST) state_d = HS_DONE;
      HS_DONE:  state_d = HS_IDLE;
      default:  state_d = HS_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HS_IDLE;
      cnt_q   <= '0;
    end else begin
      state_q <= state_d;
      if (state_d != state_q) begin
        cnt_q <= '0;
      end else if (((state_q == HS_FLUSH) && hkey_ready_i) || (state_q == HS_FWAIT)) begin
        cnt_q <= cnt_q + 1'b1;
      end
    end
  end

  // HKEY port: the payload depends only on the state and the caller's held registers.
  assign hkey_valid_o = (state_q == HS_HKEY) || (state_q == HS_FLUSH);
  assign hkey_flush_o = (state_q == HS_FLUSH);
  assign hkey_key_o = (state_q == HS_FLUSH) ? '0 : key_i;
  assign hkey_key_size_o = (state_q == HS_FLUSH) ? FLUSH_KS : key_size_i;

  // ---------------------------------------------------------------------------------------
  // Products. H^2 needs H; H^3 and H^4 need H^2, so they wait for the first product.
  // ---------------------------------------------------------------------------------------
  assign slot_free = !mul_vld_q || mul_ready_i;
  assign can_issue = (state_q == HS_POW) && (req_p_q != P_END) &&
                     ((req_p_q == P_H2) || (rsp_p_q != P_H2));
  assign issue = slot_free && can_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_vld_q <= 1'b0;
      req_p_q   <= P_H2;
      rsp_p_q   <= P_H2;
      out_cnt_q <= '0;
    end else begin
      if (slot_free) begin
        mul_vld_q <= issue;
      end
      if (h_take) begin
        req_p_q <= P_H2;
      end else if (issue) begin
        req_p_q <= req_p_q + 1'b1;
      end
      if (h_take) begin
        rsp_p_q <= P_H2;
      end else if (mul_rsp_valid_i) begin
        rsp_p_q <= rsp_p_q + 1'b1;
      end
      if (mul_hs && !mul_rsp_valid_i) begin
        out_cnt_q <= out_cnt_q + 1'b1;
      end else if (!mul_hs && mul_rsp_valid_i) begin
        out_cnt_q <= out_cnt_q - 1'b1;
      end
    end
  end

  // The operand registers hold H and H^2 after the last product: zeroed on clear like the
  // H registers (clear comes after the sequence, so it never meets an issue).
  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      mul_a_q <= '0;
      mul_b_q <= '0;
    end else if (issue) begin
      mul_a_q <= (req_p_q == P_H2) ? hp_q[0] : hp_q[1%LANES];
      mul_b_q <= (req_p_q == P_H4) ? hp_q[1%LANES] : hp_q[0];
    end
  end

  assign mul_valid_o = mul_vld_q;
  assign mul_a_o     = mul_a_q;
  assign mul_b_o     = mul_b_q;

  // H registers: H from the route stage, H^k from the k-1-th product; zeroed on clear. An
  // XTS install loads Key2 instead when its HKEY token returns (Key2 bits [127:0] into the
  // first, [255:128] into the second, zeros above) and drops H = E(Key1, 0^128).
  for (genvar k = 0; k < LANES; k++) begin : g_hp
    logic [BLK_W-1:0] xts_word;
    if (k < KEY_W / BLK_W) begin : g_key2_word
      assign xts_word = key2_i[k*BLK_W+:BLK_W];
    end else begin : g_zero_word
      assign xts_word = '0;
    end
    always_ff @(posedge clk_i) begin
      if (clear_i) begin
        hp_q[k] <= '0;
      end else if (h_take && xts) begin
        hp_q[k] <= xts_word;
      end else if ((k == 0) && h_take) begin
        hp_q[k] <= h_i;
      end else if ((k > 0) && mul_rsp_valid_i && (rsp_p_q == PW'(k + 1))) begin
        hp_q[k] <= mul_rsp_i;
      end
    end
    assign hpow_o[k*BLK_W+:BLK_W] = hp_q[k];
  end

  if (XTS_EN == 0) begin : g_no_xts
    logic unused_xts;
    assign unused_xts = ^{xts_i, key2_i};
  end

  // The install key's inverse-cipher key, captured with H, zeroed on clear like H.
  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      ikey_q <= '0;
    end else if (h_take) begin
      ikey_q <= h_ikey_i;
    end
  end
  assign ikey_o = ikey_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_HS(hkey_port_hs, hkey_valid_o, hkey_ready_i, {hkey_key_o, hkey_key_size_o,
                                                             hkey_flush_o})
  `JICE_ASSERT_HS(mul_port_hs, mul_valid_o, mul_ready_i, {mul_a_o, mul_b_o})
  `JICE_ASSERT_KNOWN(h_valid_known_a, h_valid_i)
  `JICE_ASSERT_KNOWN(mul_rsp_known_a, mul_rsp_valid_i)
  // H only for the token in flight; products only when requested.
  `JICE_ASSERT(h_expected_a, h_valid_i |-> (state_q == HS_HWAIT))
  `JICE_ASSERT(mul_rsp_expected_a, mul_rsp_valid_i |-> (state_q == HS_POW) && (out_cnt_q != '0))
  `JICE_ASSERT(cmd_idle_a, (install_i || flush_i) |-> ready_o)
  `JICE_ASSERT(req_p_range_a, (req_p_q >= P_H2) && (req_p_q <= P_END))
  `JICE_ASSERT(rsp_p_range_a, (rsp_p_q >= P_H2) && (rsp_p_q <= req_p_q))
  `JICE_ASSERT(out_cnt_range_a, out_cnt_q <= PW'(LANES - 1))
  `JICE_ASSERT(flush_cnt_range_a, (state_q == HS_FLUSH) |-> (cnt_q <= TOKENS_LAST))
  `JICE_ASSERT(flush_key_zero_a, hkey_flush_o |-> (hkey_key_o == '0))
  // Clear only between sequences; afterwards no H bit stays in the unit.
  `JICE_ASSERT(clear_idle_a, clear_i |-> ready_o && !mul_vld_q)
  `JICE_ASSERT(clear_zero_a,
               clear_i |=> (mul_a_q == '0) && (mul_b_q == '0) && (hpow_o == '0) && (ikey_o == '0))
  `JICE_ASSERT(h_ikey_known_a, h_take |-> !$isunknown(h_ikey_i))
  // XTS: no product requested; the H-power word is Key2, zero above bit 255.
  `JICE_ASSERT(xts_no_mul_a, xts && (state_q == HS_HWAIT) |=> !mul_vld_q && (state_q != HS_POW))
  if (LANES > 2) begin : g_xts_hi_a
    `JICE_ASSERT(xts_hpow_a,
                 h_take && xts |=> (hpow_o[LANES*BLK_W-1:KEY_W] == '0) &&
                 (hpow_o[KEY_W-1:0] == $past(
                     key2_i
                 )))
  end else begin : g_xts_lo_a
    `JICE_ASSERT(xts_hpow_a,
                 h_take && xts |=> (hpow_o[LANES*BLK_W-1:0] == $past(key2_i[LANES*BLK_W-1:0])))
  end

endmodule : jice_ctx_hpow
