// jice_route: route stage after the AES unit.
// Function: TEXT: out = (data XOR keystream) with bytes at and beyond nbytes zero; GHASH gets
//           the ciphertext (out on encryption, the masked input on decryption); out goes to
//           the channel's output buffer. AAD (masked) and LEN go to GHASH, inline AAD also to
//           the inline output buffer; NULL goes to GHASH as GH_NULL with its status. J0 gives
//           E(K,J0) with the tag length to the tag unit, TAG the masked expected tag; HKEY
//           gives H to the H-power unit unless it is a flush token, and every HKEY token
//           (flush included) loads its inverse-cipher key into h_ikey_o; FILL goes nowhere.
//           A token with comp.last writes a job-end marker into its channel's output buffer
//           (det set for a chain-end marker, FILL with cend; sres set with the status and
//           phase of data[11:0] for an XTS end marker, FILL with sres). A return token
//           (comp.ret, a TEXT token of the chain unit or an XTS stealing return) gives only
//           {chain, AES output XOR data} on ret_o; a CMAC MAC token (comp.mac) gives only
//           {slot, AES output} on cmac_mac_o. XTS (comp.xts): a TEXT token writes AES output
//           XOR data (the tweak) to the look-aside buffer, a FILL without last (the stealing
//           tail) writes data masked to nbytes; neither goes to GHASH.
// Latency:  one cycle (registered outputs).
// Handshakes: none: every input token is taken and every output is a one-cycle valid that
//           its consumer takes (output buffer room is the formatter's credits).
`include "jice_assert.svh"

module jice_route
  import jice_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // AES output
    input  logic                      aes_valid_i,
    input  logic          [    127:0] aes_block_i,       // keystream / E(K,J0) / H
    input  comp_t                     aes_comp_i,
    input  logic          [KEY_W-1:0] aes_ikey_i,        // forward token: its inverse-cipher key
    // GHASH input
    output logic                      gh_valid_o,
    output gh_in_t                    gh_o,
    // tag unit: E(K,J0) and expected tag
    output logic                      ekj0_valid_o,
    output tag_ekj0_t                 ekj0_o,
    output logic                      exp_valid_o,
    output tag_exp_t                  exp_o,
    // H-power unit: HKEY result, not for flush tokens
    output logic                      h_valid_o,
    output logic          [    127:0] h_o,
    output logic          [KEY_W-1:0] h_ikey_o,          // last HKEY token's inverse-cipher key
    // chain unit: AES output of a return token
    output logic                      ret_valid_o,
    output chain_ret_t                ret_o,
    // tag unit: C_n of a CMAC job's MAC token
    output logic                      cmac_mac_valid_o,
    output tag_cmac_mac_t             cmac_mac_o,
    // output buffer writes, per channel (index chan_e)
    output logic          [      1:0] obuf_we_o,
    output obuf_t                     obuf_o
);

  // Byte mask of a block: byte i (bits [127-8i -: 8]) kept when i < nbytes.
  function automatic logic [BLK_W-1:0] byte_mask(logic [NBYTES_W-1:0] nbytes);
    logic [BLK_W-1:0] m;
    for (int unsigned i = 0; i < BLK_BYTES; i++) begin
      m[BLK_W-1-8*i-:8] = (NBYTES_W'(i) < nbytes) ? 8'hFF : 8'h00;
    end
    return m;
  endfunction

  // Status [7:0] and phase [11:8] of an XTS end marker: the only bits of its data kept.
  localparam logic [BLK_W-1:0] SRES_MASK = BLK_W'(12'hFFF);

  comp_t                c;
  logic                 is_text;
  logic                 is_aad;
  logic                 is_len;
  logic                 is_null;
  logic                 is_j0;
  logic                 is_tag;
  logic                 is_hkey;
  logic                 is_fill;
  logic                 is_ret;  // return token: its output goes to the chain unit only
  logic                 is_mac;  // CMAC MAC token: its output goes to the tag unit only
  logic                 is_ptext;  // TEXT with a plain result (output buffer; GHASH unless XTS)
  logic                 is_xtext;  // XTS TEXT token: output buffer only
  logic                 is_xtail;  // XTS stealing tail (FILL, not last): output buffer only
  logic                 is_sres;  // XTS end marker (FILL, last, sres): job end with its status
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

  assign c = aes_comp_i;
  assign is_text = (c.kind == TOK_TEXT);
  assign is_aad = (c.kind == TOK_AAD);
  assign is_len = (c.kind == TOK_LEN);
  assign is_null = (c.kind == TOK_NULL);
  assign is_j0 = (c.kind == TOK_J0);
  assign is_tag = (c.kind == TOK_TAG);
  assign is_hkey = (c.kind == TOK_HKEY);
  assign is_fill = (c.kind == TOK_FILL);
  assign is_ret = c.ret;
  assign is_mac = c.mac;
  assign is_ptext = is_text && !is_ret && !is_mac;
  assign is_xtext = is_ptext && c.xts;
  assign is_xtail = is_fill && c.xts && !c.last;
  assign is_sres = is_fill && c.sres;

  // XTS tokens have no GHASH input: their jobs have no tag.
  assign gh_bound = (is_ptext && !is_xtext) || is_aad || is_len || is_null;
  assign side_used = is_text || is_aad || is_j0 || is_tag || is_hkey || is_xtail || is_sres;
  // A return block is the whole AES output XOR data, not cut to a byte count; a MAC token's
  // C_n is the AES output itself; an XTS end marker's data is its status and phase.
  assign masked_kind = is_ptext || is_aad || is_tag || is_xtail;

  // ---------------------------------------------------------------------------------------
  // Data path: XOR, mask, selection
  // ---------------------------------------------------------------------------------------
  assign mask = masked_kind ? byte_mask(c.nbytes) : (is_sres ? SRES_MASK : '1);
  assign data_m = c.data & mask;
  assign text_out = (c.data ^ aes_block_i) & mask;

  // GHASH takes the ciphertext: the output when encrypting, the input when decrypting.
  assign gh_data_d = (is_text && (c.dir == DIR_ENC)) ? text_out : data_m;
  // One side result per token: output text (XTS: AES output XOR tweak), a return block, C_n
  // of a MAC token, inline AAD, E(K,J0), H, the expected tag, the masked XTS tail or the XTS
  // end marker's status and phase.
  assign side_d = (is_text && !is_mac) ? text_out :
                  ((is_j0 || is_hkey || is_mac) ? aes_block_i : data_m);

  always_comb begin
    case (c.kind)
      TOK_TEXT: gh_kind_d = GH_TEXT;
      TOK_LEN:  gh_kind_d = GH_LEN;
      TOK_NULL: gh_kind_d = GH_NULL;
      default:  gh_kind_d = GH_AAD;
    endcase
  end

  // Output buffer entries: look-aside TEXT (not a return token; XTS TEXT included), the XTS
  // tail, inline AAD and TEXT, and every job-end marker (chain-end and XTS end markers
  // included).
  always_comb begin
    obuf_we_d        = '0;
    obuf_we_d[CH_LA] = aes_valid_i && (c.chan == CH_LA) && (is_ptext || is_xtail || c.last);
    obuf_we_d[CH_IL] = aes_valid_i && (c.chan == CH_IL) && (is_text || is_aad || c.last);
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  logic                    gh_valid_q;
  logic                    ekj0_valid_q;
  logic                    exp_valid_q;
  logic                    h_valid_q;
  logic                    ret_valid_q;
  logic                    mac_valid_q;
  logic     [   KEY_W-1:0] h_ikey_q;
  logic     [ CHAIN_W-1:0] chain_q;
  logic                    det_q;
  logic                    sres_q;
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
      ret_valid_q  <= 1'b0;
      mac_valid_q  <= 1'b0;
      obuf_we_q    <= '0;
    end else begin
      gh_valid_q   <= aes_valid_i && gh_bound;
      ekj0_valid_q <= aes_valid_i && is_j0;
      exp_valid_q  <= aes_valid_i && is_tag;
      h_valid_q    <= aes_valid_i && is_hkey && !c.data[0];
      ret_valid_q  <= aes_valid_i && is_ret;
      mac_valid_q  <= aes_valid_i && is_mac;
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
      chain_q   <= c.chain;
      det_q     <= c.cend;
      sres_q    <= is_sres;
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

  // Inverse-cipher key of an install's HKEY token (to the H-power unit with H). A flush
  // token loads it too, with the zero key's inverse-cipher key, so the zeroize flush clears
  // every installed key from it.
  always_ff @(posedge clk_i) begin
    if (aes_valid_i && is_hkey) begin
      h_ikey_q <= aes_ikey_i;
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

  assign h_valid_o   = h_valid_q;
  assign h_o         = side_q;
  assign h_ikey_o    = h_ikey_q;

  assign ret_valid_o = ret_valid_q;
  always_comb begin
    ret_o.chain = chain_q;
    ret_o.block = side_q;
  end

  assign cmac_mac_valid_o = mac_valid_q;
  always_comb begin
    cmac_mac_o.slot = slot_q;
    cmac_mac_o.mac  = side_q;
  end

  assign obuf_we_o = obuf_we_q;
  always_comb begin
    obuf_o.det     = det_q;
    obuf_o.sres    = sres_q;
    obuf_o.job_end = last_q;
    obuf_o.slot    = slot_q;
    obuf_o.nbytes  = nbytes_q;
    obuf_o.data    = side_q;
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(aes_valid_known_a, aes_valid_i)
  `JICE_ASSERT_KNOWN(
      kind_known_a,
      aes_valid_i ? {c.kind, c.chan, c.last, c.ret, c.cend, c.mac, c.xts, c.sres} : '0)
  `JICE_ASSERT_KNOWN(out_valid_known_a, {gh_valid_o, ekj0_valid_o, exp_valid_o, h_valid_o,
                                         obuf_we_o, cmac_mac_valid_o})
  // Only job-end kinds carry last (a FILL only as a chain-end or XTS end marker); TEXT and
  // AAD never do, so one entry per token.
  `JICE_ASSERT(
      last_kind_a,
      aes_valid_i && c.last |-> (is_len || is_tag || is_null || (is_fill && (c.cend || c.sres))))
  `JICE_ASSERT_ONEHOT0(obuf_one_a, obuf_we_o)
  // Byte counts: data kinds 1..16, a tag 4..16.
  `JICE_ASSERT(
      nbytes_a,
      aes_valid_i && (is_text || is_aad) |-> (c.nbytes != '0) && (c.nbytes <= NBYTES_W'(BLK_BYTES)))
  `JICE_ASSERT(tag_len_a, aes_valid_i && (is_tag || is_j0) |-> tag_len_ok(c.nbytes))
  // One consumer result per token; a return token's output goes nowhere else.
  `JICE_ASSERT_ONEHOT0(one_result_a, {gh_valid_o, ekj0_valid_o, exp_valid_o, h_valid_o,
                                      ret_valid_o, cmac_mac_valid_o})
  `JICE_ASSERT(ret_alone_a, ret_valid_o |-> (obuf_we_o == '0))
  `JICE_ASSERT(mac_alone_a, cmac_mac_valid_o |-> (obuf_we_o == '0))
  // A MAC token is a TEXT token of the look-aside channel, never a return token nor the
  // last of a job.
  `JICE_ASSERT(mac_kind_a,
               aes_valid_i && is_mac |-> is_text && (c.chan == CH_LA) && !c.last && !is_ret)
  `JICE_ASSERT(mac_known_a, cmac_mac_valid_o |-> !$isunknown(cmac_mac_o))
  // A return token is a TEXT token of the look-aside channel and never the last of a job;
  // a chain-end marker is a look-aside FILL with last.
  `JICE_ASSERT(ret_kind_a, aes_valid_i && is_ret |-> is_text && (c.chan == CH_LA) && !c.last)
  `JICE_ASSERT(cend_kind_a,
               aes_valid_i && c.cend |-> (c.kind == TOK_FILL) && c.last && (c.chan == CH_LA))
  `JICE_ASSERT(det_la_a, obuf_we_o[CH_IL] |-> !obuf_o.det && !obuf_o.sres)
  // An XTS end marker (sres) is a look-aside FILL with last, never also a chain-end marker.
  `JICE_ASSERT(sres_kind_a,
               aes_valid_i && c.sres |-> is_fill && c.last && (c.chan == CH_LA) && !c.cend)
  // XTS tokens: look-aside TEXT (data tokens and the stealing return) or FILL (the tail and
  // the end marker), never a MAC token, a chain-end marker or a job's first GHASH token, and
  // never GHASH-bound.
  `JICE_ASSERT(xts_kind_a, aes_valid_i && c.xts |-> (is_text || is_fill) && (c.chan == CH_LA))
  `JICE_ASSERT(xts_flags_a, aes_valid_i && c.xts |-> !c.mac && !c.cend && !c.first)
  `JICE_ASSERT(xts_no_gh_a, aes_valid_i && c.xts |-> !gh_bound)
  // A data token of XTS is a full block; the stealing tail has 1..15 bytes.
  `JICE_ASSERT(xts_text_bytes_a, aes_valid_i && is_xtext |-> (c.nbytes == NBYTES_W'(BLK_BYTES)))
  `JICE_ASSERT(xts_tail_bytes_a,
               aes_valid_i && is_xtail |-> (c.nbytes != '0) && (c.nbytes < NBYTES_W'(BLK_BYTES)))
  // h_ikey_o changes only with an HKEY token: an install's (with h_valid_o) or a flush token.
  `JICE_ASSERT(h_ikey_load_a, !$stable(h_ikey_o) |-> h_valid_o || $past
                              (aes_valid_i && is_hkey && c.data[0]))
  `JICE_ASSERT(h_ikey_known_a, h_valid_o |-> !$isunknown(h_ikey_o))
  `JICE_ASSERT_KNOWN(ret_valid_known_a, ret_valid_o)
  `JICE_COVER(ret_c, ret_valid_o)
  `JICE_COVER(mac_c, cmac_mac_valid_o)
  `JICE_COVER(cend_c, obuf_we_o[CH_LA] && obuf_o.det)
  // XTS: a data token's output, the stealing return (T1 XOR-ed in), the tail, an end marker.
  `JICE_COVER(xts_text_c, aes_valid_i && is_xtext)
  `JICE_COVER(xts_ret_c, aes_valid_i && is_ret && c.xts)
  `JICE_COVER(xts_tail_c, aes_valid_i && is_xtail)
  `JICE_COVER(sres_c, obuf_we_o[CH_LA] && obuf_o.sres)

endmodule : jice_route
