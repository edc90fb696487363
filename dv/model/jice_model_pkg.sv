// jice_model_pkg: transaction-level reference model of Jerez-ICE.
// Function: AES cipher and inverse cipher (FIPS-197), AES key wrap KW and KWP (NIST SP
//           800-38F), GF(2^128) multiplication, GHASH and GCM (NIST SP 800-38D), AES-CMAC
//           (NIST SP 800-38B), AES-XTS (IEEE Std 1619-2018), look-aside job semantics
//           (descriptor checks, status and error phase, output bytes, completion record)
//           with key import (unwrap, install of the target), CMAC jobs (generate, verify)
//           and XTS jobs,
//           MACsec framing of the inline port (IEEE 802.1AE), and a sparse byte memory.
//           Written from the standards and the specification; shares only jice_pkg with
//           the design. One class per file, included here.
// Byte strings are bytes_t, index 0 first; a 128-bit block holds byte 0 in bits [127:120].
package jice_model_pkg;
  import jice_pkg::*;

  typedef byte unsigned bytes_t[$];

  // AXI responses.
  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_SLVERR = 2'b10;
  localparam logic [1:0] AXI_DECERR = 2'b11;

  // Engine configuration as the job model needs it (parameters of jice_top).
  typedef struct {
    int unsigned num_ctx;     // NUM_CTX
    int unsigned num_queues;  // NUM_QUEUES
    logic [2:0]  ks_mask;     // AES_KS_MASK: bit 0 AES-128, 1 AES-192, 2 AES-256
    int unsigned axi_addr_w;  // AXI_ADDR_W
    bit          cmac_en;     // CMAC_EN: AES-CMAC built
    bit          xts_en;      // XTS_EN: AES-XTS built
    bit          kwrap_en;    // KWRAP_EN: key import built
  } jice_eng_cfg_t;

  // A context as the model sees it: validity, key, the state word (key size, policy, XPN
  // flag, SCI, transmit PN and threshold, receive next PN, replay window and enable), the
  // salt word (SSCI and salt of an XPN context, zero otherwise) and Key2 (XTS context).
  typedef struct {
    bit           valid;
    logic [255:0] key;    // key bytes from bit 255 down (Key1 of an XTS context)
    ctx_state_t   state;
    ctx_salt_t    salt;
    logic [255:0] key2;   // usage XTS: Key2, bytes from bit 255 down; zero otherwise
  } jice_ctx_info_t;

  // Injected bus error: the phase whose access fails and the AXI response it gets.
  typedef struct {
    phase_e     phase;  // PH_NONE: no error
    logic [1:0] resp;   // AXI_SLVERR or AXI_DECERR
  } jice_err_inj_t;

  // Expectation of one destination byte.
  typedef enum {
    EXP_EXACT,   // must equal value
    EXP_EITHER,  // value, or old (may or may not have been written)
    EXP_ANY,     // not defined
    EXP_OLD      // (argument of jice_job_ref::expect_dst only) must keep its old value
  } jice_exp_kind_e;

  typedef struct {
    byte unsigned   value;
    byte unsigned   old;     // the byte before the job
    jice_exp_kind_e kind;
    bit             is_tag;  // a tag byte (encryption), else a payload byte
  } jice_exp_byte_t;

  // The algorithm enables default to 0 (the first release's engine: every ALG but 0 ends
  // with DESC_MALFORMED).
  function automatic jice_eng_cfg_t eng_cfg(
      int unsigned num_ctx, int unsigned num_queues, logic [2:0] ks_mask, int unsigned axi_addr_w,
      bit cmac_en = 1'b0, bit xts_en = 1'b0, bit kwrap_en = 1'b0);
    jice_eng_cfg_t c;
    c.num_ctx    = num_ctx;
    c.num_queues = num_queues;
    c.ks_mask    = ks_mask;
    c.axi_addr_w = axi_addr_w;
    c.cmac_en    = cmac_en;
    c.xts_en     = xts_en;
    c.kwrap_en   = kwrap_en;
    return c;
  endfunction

  `include "jice_bytes.sv"
  `include "jice_aes_ref.sv"
  `include "jice_keywrap_ref.sv"
  `include "jice_gf128_ref.sv"
  `include "jice_ghash_ref.sv"
  `include "jice_gcm_ref.sv"
  `include "jice_mem_model.sv"
  `include "jice_import_ref.sv"
  `include "jice_xts_ref.sv"
  `include "jice_cmac_ref.sv"
  `include "jice_job_ref.sv"
  `include "jice_macsec_ref.sv"
endpackage : jice_model_pkg
