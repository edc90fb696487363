// jice_aes_keyexp: one on-the-fly key expansion step beside a round unit, four stages.
// Function: the key window holds eight schedule words, word 0 at [255:224]. At the input of
//           round r it is w[4r-4..4r-1] in words 4..7 (AES-128), w[4r-6..4r+1] (AES-192),
//           w[4r-4..4r+3] (AES-256). The step computes four new words n0..n3 with one SubWord
//           on four composite-field S-boxes (jice_aes_sbox) and emits {words 4..7, n0..n3}.
//           Stage 1 picks the SubWord input (word 7, or for AES-192 word 3^2^7 when SubWord
//           falls on n2) and XORs every known-word term of n0..n3 (with Rcon) into Q0..Q3;
//           stage 3 forms nk = Qk ^ SubWord where the schedule has it: one XOR level. The
//           round key is in the stage-3 register (see jice_aes_round), so the key may change
//           every cycle and AES-192 runs at full rate. Sub-pipelined key expansion beside the
//           data: "High-Throughput GCM VLSI Architecture for IEEE 802.1ae Applications",
//           section IV.B.
// Latency:  4 cycles, the cut-sets of the round unit's data stages.
// Handshakes: none. en_i[k] enables the stage-(k+1) key registers (valid-driven).
`include "jice_assert.svh"

module jice_aes_keyexp #(
    parameter logic [2:0] KS_MASK = 3'b111
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,       // assertions only
    // register enables of stages 1..4
    input  logic                [jice_aes_pkg::STAGES-1:0] en_i,
    // block at the stage-1 input
    input  jice_pkg::key_size_e                            s1_ks_i,
    input  logic                [ jice_aes_pkg::RND_W-1:0] s1_round_i,
    // block in the stage-2 register (stage-3 logic)
    input  jice_pkg::key_size_e                            s3_ks_i,
    input  logic                [ jice_aes_pkg::RND_W-1:0] s3_round_i,
    // key window in, stage-3 register (round key source) and stage-4 register out
    input  logic                [ jice_aes_pkg::WIN_W-1:0] in_window_i,
    output logic                [ jice_aes_pkg::WIN_W-1:0] s3_window_o,
    output logic                [ jice_aes_pkg::WIN_W-1:0] out_window_o
);

  import jice_aes_pkg::WORD_W;
  import jice_aes_pkg::WIN_W;
  import jice_aes_pkg::WIN_WORDS;
  import jice_aes_pkg::RND_W;

  localparam int unsigned NEW_WORDS = 4;
  localparam int unsigned SB_BYTES = WORD_W / 8;

  // Position of the round's SubWord among the new words.
  typedef enum logic [1:0] {
    SUB_N0   = 2'd0,  // n0 = w[i-Nk] ^ SubWord(word 7): every AES-128/256 round
    SUB_N2   = 2'd1,  // n2 = w[i-Nk] ^ SubWord(n1): AES-192 rounds 2, 5, 8, 11
    SUB_NONE = 2'd2   // no SubWord: AES-192 rounds 3, 6, 9, 12
  } sub_pos_e;

  // SubWord position of round r.
  function automatic sub_pos_e sub_pos(jice_pkg::key_size_e ks, logic [RND_W-1:0] r);
    if (ks != jice_pkg::KS_192) begin
      return SUB_N0;
    end
    case (r)
      4'd1, 4'd4, 4'd7, 4'd10: return SUB_N0;
      4'd2, 4'd5, 4'd8, 4'd11: return SUB_N2;
      default:                 return SUB_NONE;
    endcase
  endfunction

  // RotWord and Rcon apply where i mod Nk = 0; AES-256 even rounds have SubWord alone.
  function automatic logic sub_rot(jice_pkg::key_size_e ks, logic round_odd);
    return (ks != jice_pkg::KS_256) || round_odd;
  endfunction

  // Rcon byte of round r (0 where the round's SubWord has none).
  function automatic logic [7:0] sub_rcon(jice_pkg::key_size_e ks, logic [RND_W-1:0] r);
    case (ks)
      jice_pkg::KS_128: begin
        case (r)
          4'd1:    return 8'h01;
          4'd2:    return 8'h02;
          4'd3:    return 8'h04;
          4'd4:    return 8'h08;
          4'd5:    return 8'h10;
          4'd6:    return 8'h20;
          4'd7:    return 8'h40;
          4'd8:    return 8'h80;
          4'd9:    return 8'h1B;
          4'd10:   return 8'h36;
          default: return 8'h00;
        endcase
      end
      jice_pkg::KS_192: begin
        case (r)
          4'd1:    return 8'h01;
          4'd2:    return 8'h02;
          4'd4:    return 8'h04;
          4'd5:    return 8'h08;
          4'd7:    return 8'h10;
          4'd8:    return 8'h20;
          4'd10:   return 8'h40;
          4'd11:   return 8'h80;
          default: return 8'h00;
        endcase
      end
      default: begin
        case (r)
          4'd1:    return 8'h01;
          4'd3:    return 8'h02;
          4'd5:    return 8'h04;
          4'd7:    return 8'h08;
          4'd9:    return 8'h10;
          4'd11:   return 8'h20;
          4'd13:   return 8'h40;
          default: return 8'h00;
        endcase
      end
    endcase
  endfunction

  // -----------------------------------------------------------------------------------------
  // Stage 1: SubWord input and the known-word terms Q0..Q3
  // -----------------------------------------------------------------------------------------
  jice_pkg::key_size_e              s1_ks;
  sub_pos_e                         s1_pos;
  logic                [WORD_W-1:0] win_w      [WIN_WORDS];
  logic                [WORD_W-1:0] prt_w      [NEW_WORDS];  // w[i-Nk] of the new words
  logic                [WORD_W-1:0] pre_w      [NEW_WORDS];  // prefix XORs of the partner words
  logic                [WORD_W-1:0] q_w        [NEW_WORDS];
  logic                [WORD_W-1:0] rcon_w;
  logic                [WORD_W-1:0] sub_in;
  logic                [WORD_W-1:0] sub_in_rot;
  logic                [ WIN_W-1:0] k1_d;
  logic                [ WIN_W-1:0] k1_q;
  logic                [ WIN_W-1:0] k2_q;

  assign s1_ks  = jice_aes_pkg::ks_legal(s1_ks_i, KS_MASK);
  assign s1_pos = sub_pos(s1_ks, s1_round_i);
  assign rcon_w = {sub_rcon(s1_ks, s1_round_i), 24'h0};

  always_comb begin
    for (int j = 0; j < WIN_WORDS; j++) begin
      win_w[j] = in_window_i[WIN_W-1-WORD_W*j-:WORD_W];
    end
  end

  // Partner words w[i-Nk]: words 4..7 (AES-128), 2..5 (AES-192), 0..3 (AES-256).
  always_comb begin
    for (int k = 0; k < NEW_WORDS; k++) begin
      case (s1_ks)
        jice_pkg::KS_128: prt_w[k] = win_w[k+4];
        jice_pkg::KS_192: prt_w[k] = win_w[k+2];
        default:          prt_w[k] = win_w[k];
      endcase
    end
  end

  always_comb begin
    pre_w[0] = prt_w[0];
    for (int k = 1; k < NEW_WORDS; k++) begin
      pre_w[k] = pre_w[k-1] ^ prt_w[k];
    end
  end

  // SubWord input: word 7, or n1 = word 7 ^ partners 0 and 1 (AES-192, SubWord on n2).
  always_comb begin
    if (s1_pos == SUB_N2) begin
      sub_in = pre_w[1] ^ win_w[7];
    end else begin
      sub_in = win_w[7];
    end
    if (sub_rot(s1_ks, s1_round_i[0])) begin
      sub_in_rot = {sub_in[WORD_W-9:0], sub_in[WORD_W-1-:8]};
    end else begin
      sub_in_rot = sub_in;
    end
  end

  // Known-word terms: nk = Qk, or Qk ^ SubWord where the schedule has it (stage 3).
  always_comb begin
    for (int k = 0; k < NEW_WORDS; k++) begin
      case (s1_pos)
        SUB_N0:  q_w[k] = pre_w[k] ^ rcon_w;
        SUB_N2:  q_w[k] = (k < 2) ? (pre_w[k] ^ win_w[7]) : (pre_w[k] ^ pre_w[1] ^ rcon_w);
        default: q_w[k] = pre_w[k] ^ win_w[7];
      endcase
    end
  end

  always_comb begin
    for (int j = 0; j < NEW_WORDS; j++) begin
      k1_d[WIN_W-1-WORD_W*j-:WORD_W] = win_w[j+4];
      k1_d[WIN_W-1-WORD_W*(j+4)-:WORD_W] = q_w[j];
    end
  end

  // -----------------------------------------------------------------------------------------
  // Stages 2 and 3: SubWord result combined into the new words
  // -----------------------------------------------------------------------------------------
  jice_pkg::key_size_e                 s3_ks;
  sub_pos_e                            s3_pos;
  logic                [   WORD_W-1:0] sub_out;
  logic                [NEW_WORDS-1:0] s3_sub_mask;  // new word k takes the SubWord term
  logic                [    WIN_W-1:0] k3_d;
  logic                [    WIN_W-1:0] k3_q;
  logic                [    WIN_W-1:0] k4_q;

  jice_aes_sbox #(
      .NBYTES (SB_BYTES),
      .OUT_REG(1'b0)
  ) u_sbox (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .s1_en_i  (en_i[0]),
      .s2_en_i  (en_i[1]),
      .s3_en_i  (en_i[2]),
      .s1_pass_i(1'b0),
      .s3_pass_i(1'b0),
      .in_i     (sub_in_rot),
      .out_o    (sub_out)
  );

  assign s3_ks  = jice_aes_pkg::ks_legal(s3_ks_i, KS_MASK);
  assign s3_pos = sub_pos(s3_ks, s3_round_i);

  always_comb begin
    case (s3_pos)
      SUB_N0:  s3_sub_mask = 4'b1111;
      SUB_N2:  s3_sub_mask = 4'b1100;
      default: s3_sub_mask = 4'b0000;
    endcase
  end

  always_comb begin
    k3_d[WIN_W-1-:WIN_W/2] = k2_q[WIN_W-1-:WIN_W/2];
    for (int k = 0; k < NEW_WORDS; k++) begin
      k3_d[WIN_W-1-WORD_W*(k+4)-:WORD_W] = k2_q[WIN_W-1-WORD_W*(k+4)-:WORD_W]
                                          ^ (sub_out & {WORD_W{s3_sub_mask[k]}});
    end
  end

  // -----------------------------------------------------------------------------------------
  // Registers (datapath: enables, no reset)
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (en_i[0]) begin
      k1_q <= k1_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[1]) begin
      k2_q <= k1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[2]) begin
      k3_q <= k3_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[3]) begin
      k4_q <= k3_q;
    end
  end

  assign s3_window_o  = k3_q;
  assign out_window_o = k4_q;

  `JICE_ASSERT_KNOWN(en_known_a, en_i)
  `JICE_ASSERT(s1_ctl_known_a, en_i[0] |-> !$isunknown({s1_ks_i, s1_round_i}))
  `JICE_ASSERT(s3_ctl_known_a, en_i[2] |-> !$isunknown({s3_ks_i, s3_round_i}))

endmodule : jice_aes_keyexp
