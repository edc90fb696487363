// jice_route: route stage after the AES unit.
// Function: TEXT: out = (data XOR keystream) with bytes at and beyond nbytes zero; GHASH gets
//           the ciphertext (out on encryption, the masked input on decryption); out goes to
//           the channel's output buffer. AAD (masked) and LEN go to GHASH, inline AAD also to
//           the inline output buffer; NULL goes to GHASH as GH_NULL with its status. J0 gives
//           E(K,J0) with the tag length to the tag unit, TAG the masked expected tag; HKEY
//           gives H to the H-power unit unless it is a flush token; FILL goes nowhere. A
//           token with comp.last writes a job-end marker into its channel's output buffer.
// Latency:  one cycle (registered outputs).
// Handshakes: none: every input token is taken and every output is a one-cycle valid that
//           its consumer takes (output buffer room is the formatter's credits).
`include "jice_assert.svh"

module jice_route
  import jice_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    // AES output
    input  logic              aes_valid_i,
    input  logic      [127:0] aes_block_i,   // keystream / E(K,J0) / H
    input  comp_t             aes_comp_i,
    // GHASH input
    output logic              gh_valid_o,
    output gh_in_t            gh_o,
    // tag unit: E(K,J0) and expected tag
    output logic              ekj0_valid_o,
    output tag_ekj0_t         ekj0_o,
    output logic              exp_valid_o,
    output tag_exp_t          exp_o,
    // H-power unit: HKEY result, not for flush tokens
    output logic              h_valid_o,
    output logic      [127:0] h_o,
    // output buffer writes, per channel (index chan_e)
    output logic      [  1:0] obuf_we_o,
    output obuf_t             obuf_o
);

  // Byte mask of a block: byte i (bits [127-8i -: 8]) kept when i < nbytes.
  function automatic logic [BLK_W-1:0] byte_mask(logic [NBYTES_W-1:0] nbytes);
    logic [BLK_W-1:0] m;
    for (int unsigned i = 0; i < BLK_BYTES; i++) begin
      m[BLK_W-1-8*i-:8] = (NBYTES_W'(i) < nbytes) ? 8'hFF : 8'h00;
    end
    return m;
  endfunction

  comp_t                c;
  logic                 is_text;
  logic                 is_aad;
  logic                 is_len;
  logic                 is_null;
  logic                 is_j0;
  logic                 is_tag;
  logic                 is_hkey;
  logic                 gh_bound;
  logic                 side_used;
  logic                 masked_kind;  // the kind's data is cut to nbytes
  logic     [BLK_W-1:0] mask;
  logic     [BLK_W-1:0] data_m;  // input data, masked
  logic     [BLK_W-1:0] text_out;  // data XOR keystream, masked
  logic     [BLK_W-1:0] gh_data_d;
  logic     [BLK_W-1:0] side_d;
  gh_kind_e             gh_kind_d;
  logic     [      1:0] obuf_we_d;

  assign c           = aes_comp_i;
  assign is_text     = (c.kind == TOK_TEXT);
  assign is_aad      = (c.kind == TOK_AAD);
  assign is_len      = (c.kind == TOK_LEN);
  assign is_null     = (c.kind == TOK_NULL);
  assign is_j0       = (c.kind == TOK_J0);
  assign is_tag      = (c.kind == TOK_TAG);
  assign is_hkey     = (c.kind == TOK_HKEY);

  assign gh_bound    = is_text || is_aad || is_len || is_null;
  assign side_used   = is_text || is_aad || is_j0 || is_tag || is_hkey;
  assign masked_kind = is_text || is_aad || is_tag;

  // ---------------------------------------------------------------------------------------
  // Data path: XOR, mask, selection
  // ---------------------------------------------------------------------------------------
  assign mask        = masked_kind ? byte_mask(c.nbytes) : '1;
  assign data_m      = c.data & mask;
  assign text_out    = (c.data ^ aes_block_i) & mask;

  // GHASH takes the ciphertext: the output when encrypting, the input when decrypting.
  assign gh_data_d   = (is_text && (c.dir == DIR_ENC)) ? text_out : data_m;
  // One side result per token: output text, inline AAD, E(K,J0), H or the expected tag.
  assign side_d      = is_text ? text_out : ((is_j0 || is_hkey) ? aes_block_i : data_m);

  always_comb begin
    case (c.kind)
      TOK_TEXT: gh_kind_d = GH_TEXT;
      TOK_LEN:  gh_kind_d = GH_LEN;
      TOK_NULL: gh_kind_d = GH_NULL;
      default:  gh_kind_d = GH_AAD;
    endcase
  end

  // Output buffer entries: look-aside TEXT, inline AAD and TEXT, and every job-end marker.
  always_comb begin
    obuf_we_d        = '0;
    obuf_we_d[CH_LA] = aes_valid_i && (c.chan == CH_LA) && (is_text || c.last);
    obuf_we_d[CH_IL] = aes_valid_i && (c.chan == CH_IL) && (is_text || is_aad || c.last);
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  logic                    gh_valid_q;
  logic                    ekj0_valid_q;
  logic                    exp_valid_q;
  logic                    h_valid_q;
  logic     [         1:0] obuf_we_q;
  logic     [   BLK_W-1:0] gh_data_q;
  logic     [   BLK_W-1:0] side_q;
  gh_kind_e                gh_kind_q;
  chan_e                   chan_q;
  logic     [  SLOT_W-1:0] slot_q;
  dir_e                    dir_q;
  logic     [NBYTES_W-1:0] nbytes_q;
  logic                    first_q;
  logic                    last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gh_valid_q   <= 1'b0;
      ekj0_valid_q <= 1'b0;
      exp_valid_q  <= 1'b0;
      h_valid_q    <= 1'b0;
      obuf_we_q    <= '0;
    end else begin
      gh_valid_q   <= aes_valid_i && gh_bound;
      ekj0_valid_q <= aes_valid_i && is_j0;
      exp_valid_q  <= aes_valid_i && is_tag;
      h_valid_q    <= aes_valid_i && is_hkey && !c.data[0];
      obuf_we_q    <= obuf_we_d;
    end
  end

  // Companion fields of the token, with every token.
  always_ff @(posedge clk_i) begin
    if (aes_valid_i) begin
      gh_kind_q <= gh_kind_d;
      chan_q    <= c.chan;
      slot_q    <= c.slot;
      dir_q     <= c.dir;
      nbytes_q  <= c.nbytes;
      first_q   <= c.first;
      last_q    <= c.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aes_valid_i && gh_bound) begin
      gh_data_q <= gh_data_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aes_valid_i && side_used) begin
      side_q <= side_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign gh_valid_o = gh_valid_q;
  always_comb begin
    gh_o.kind  = gh_kind_q;
    gh_o.chan  = chan_q;
    gh_o.slot  = slot_q;
    gh_o.first = first_q;
    gh_o.data  = gh_data_q;
  end

  assign ekj0_valid_o = ekj0_valid_q;
  always_comb begin
    ekj0_o.chan    = chan_q;
    ekj0_o.slot    = slot_q;
    ekj0_o.dir     = dir_q;
    ekj0_o.tag_len = nbytes_q;
    ekj0_o.ekj0    = side_q;
  end

  assign exp_valid_o = exp_valid_q;
  always_comb begin
    exp_o.chan = chan_q;
    exp_o.slot = slot_q;
    exp_o.tag  = side_q;
  end

  assign h_valid_o = h_valid_q;
  assign h_o       = side_q;

  assign obuf_we_o = obuf_we_q;
  always_comb begin
    obuf_o         = '0;  // det and sres: no chain job or self-result marker yet
    obuf_o.job_end = last_q;
    obuf_o.slot    = slot_q;
    obuf_o.nbytes  = nbytes_q;
    obuf_o.data    = side_q;
  end

  // Companion fields of the return path, CMAC and XTS, not yet used by this stage.
  logic unused_comp;
  assign unused_comp = ^{c.ret, c.chain, c.cend, c.mac, c.xts, c.sres};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(aes_valid_known_a, aes_valid_i)
  `JICE_ASSERT_KNOWN(kind_known_a, aes_valid_i ? {c.kind, c.chan, c.last} : '0)
  `JICE_ASSERT_KNOWN(out_valid_known_a, {
                     gh_valid_o, ekj0_valid_o, exp_valid_o, h_valid_o, obuf_we_o})
  // Only job-end kinds carry last; TEXT and AAD never do, so one entry per token.
  `JICE_ASSERT(last_kind_a, aes_valid_i && c.last |-> (is_len || is_tag || is_null))
  `JICE_ASSERT_ONEHOT0(obuf_one_a, obuf_we_o)
  // Byte counts: data kinds 1..16, a tag 4..16.
  `JICE_ASSERT(
      nbytes_a,
      aes_valid_i && (is_text || is_aad) |-> (c.nbytes != '0) && (c.nbytes <= NBYTES_W'(BLK_BYTES)))
  `JICE_ASSERT(tag_len_a, aes_valid_i && (is_tag || is_j0) |-> tag_len_ok(c.nbytes))
  // One consumer result per token.
  `JICE_ASSERT_ONEHOT0(one_result_a, {gh_valid_o, ekj0_valid_o, exp_valid_o, h_valid_o})

endmodule : jice_route
