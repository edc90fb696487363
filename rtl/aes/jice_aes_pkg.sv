// jice_aes_pkg: widths, round numbering and key-size helpers of the AES unit.
// Function: definitions shared by the AES unit's modules only (round-number encoding, key
//           window layout, key-size legalization); the unit's ports use jice_pkg types.
// Latency:  none (definitions only).
// Handshakes: none (definitions only).
package jice_aes_pkg;

  localparam int unsigned WORD_W = 32;  // key schedule word
  localparam int unsigned WIN_WORDS = 8;  // words of the key window
  localparam int unsigned WIN_W = WIN_WORDS * WORD_W;  // key window, word 0 at the top
  localparam int unsigned RND_W = 4;  // round number
  localparam int unsigned STAGES = jice_pkg::AES_ROUND_STAGES;

  // Round number of a block in a round unit: 1..14; RND_DONE marks a block of the iterative
  // architecture whose last round is done (it passes the round unit unchanged).
  localparam logic [RND_W-1:0] RND_DONE = 4'd15;

  // Number of rounds of a key size.
  function automatic logic [RND_W-1:0] num_rounds(jice_pkg::key_size_e ks);
    case (ks)
      jice_pkg::KS_128: return 4'd10;
      jice_pkg::KS_192: return 4'd12;
      default:          return 4'd14;
    endcase
  endfunction

  // A key size that the configuration supports (bit jice_pkg::KS_MASK_* of mask).
  function automatic logic ks_supported(jice_pkg::key_size_e ks, logic [2:0] mask);
    case (ks)
      jice_pkg::KS_128: return mask[jice_pkg::KS_MASK_128];
      jice_pkg::KS_192: return mask[jice_pkg::KS_MASK_192];
      jice_pkg::KS_256: return mask[jice_pkg::KS_MASK_256];
      default:          return 1'b0;
    endcase
  endfunction

  // Key size as processed: a supported size is kept; any other value (an assertion error at
  // the unit input) is processed as the largest supported size. With a constant mask this
  // lets synthesis remove the logic of the sizes the configuration lacks.
  function automatic jice_pkg::key_size_e ks_legal(jice_pkg::key_size_e ks, logic [2:0] mask);
    if (ks_supported(ks, mask)) begin
      return ks;
    end else if (mask[jice_pkg::KS_MASK_256]) begin
      return jice_pkg::KS_256;
    end else if (mask[jice_pkg::KS_MASK_192]) begin
      return jice_pkg::KS_192;
    end else begin
      return jice_pkg::KS_128;
    end
  endfunction

endpackage : jice_aes_pkg
