// jice_fmt_pkg: records passed between the stages of the job formatter.
// Function: the job fields the formatter keeps, the context answer it keeps, the request tag
//           that pairs an answer with its job, the prepared job handed from the J0 stage
//           to the look-aside token generator, and the chain open record of a chain job
//           (token generator to chain unit), the XTS chain open record (J0 stage to chain
//           unit), the chain states; helpers for the length block, the algorithm of a
//           chain job, the CMAC subkey and the XTS multiplication by alpha.
// Latency:  none (definitions only).
// Handshakes: none (definitions only).
package jice_fmt_pkg;

  import jice_pkg::*;

  // Width of the high part of J0 that the counter blocks keep (inc32 changes only the low
  // 32 bits).
  localparam int unsigned J0_HI_W = BLK_W - 32;

  // IV length in bytes that gives J0 = IV || 0^31 || 1.
  localparam logic [IVLEN_W-1:0] IV_LEN_96 = IVLEN_W'(12);

  // Chain states of the chain unit (specification, "Chain unit and return path", "Chain
  // table").
  typedef enum logic [2:0] {
    CS_FREE = 3'd0,  // not open
    CS_LOAD = 3'd1,  // reads outstanding before the first step (import: the blob)
    CS_RUN  = 3'd2,  // steps running: a token in flight or ready to issue
    CS_INST = 3'd3,  // import: imp_res taken, waiting for imp_done_i
    CS_ENDW = 3'd4,  // ended: waiting for the token, the reads and the FIFO entry to go
    CS_DONE = 3'd5   // result offered to the write DMA
  } chain_st_e;

  // Fields of job_t that the formatter keeps while the context read is in flight.
  typedef struct packed {
    alg_e                alg;
    logic [SLOT_W-1:0]   slot;
    logic [QUEUE_W-1:0]  qid;
    logic [CTX_W-1:0]    ctx;        // the job's context (the KEK of an import)
    dir_e                dir;
    logic                iv_inline;
    logic [TAGLEN_W-1:0] tag_len;
    logic [IVLEN_W-1:0]  iv_len;
    logic [LEN_W-1:0]    aad_len;
    logic [LEN_W-1:0]    pld_len;
    logic [BLK_W-1:0]    iv;         // inline IV, zero padded; an import's imp_attr_t
    logic [PTR_W-1:0]    src_ptr;    // chain job: the blob or message pointer
    logic                src_sg;     // CMAC: the message pointer is an SG list
    logic [SGCNT_W-1:0]  src_cnt;    // CMAC: its entries (SGCNT[19:10])
    logic [2:0]          axprot;     // chain job: the queue's AXI attributes
    logic [3:0]          axcache;
    du_size_e            du_size;    // XTS: the data-unit size; DU_WHOLE otherwise
    status_e             status;     // status found at dispatch
  } fmt_job_t;

  // Request tag: the job an outstanding context read belongs to.
  typedef struct packed {
    alg_e               alg;
    logic [SLOT_W-1:0]  slot;
    logic [QUEUE_W-1:0] qid;
    dir_e               dir;
    logic               ok;    // dispatch status ST_OK: the answer is used
    logic [CTX_W-1:0]   idx;   // index requested
  } fmt_rtag_t;

  // The part of the context answer that the formatter keeps.
  typedef struct packed {
    logic [KEY_W-1:0] aux;       // CMAC: L = E(K, 0^128) in [255:128]; XTS: Key2; else 0
    logic [KEY_W-1:0] key;       // the key; an import: the KEK's inverse-cipher key
    key_size_e        key_size;
    logic             pol_ok;    // usage, usage policy and key size allow the job
  } fmt_ctx_t;

  // A job prepared by the J0 stage for the token generator.
  typedef struct packed {
    alg_e                alg;
    logic                chain_job;    // a chain job (import, CMAC): opens a chain, no GCM
                                       // tokens
    logic [SLOT_W-1:0]   slot;
    logic [CTX_W-1:0]    ctx;
    dir_e                dir;
    logic [TAGLEN_W-1:0] tag_len;
    logic [LEN_W-1:0]    aad_len;
    logic [LEN_W-1:0]    pld_len;
    logic [KEY_W-1:0]    key;
    key_size_e           key_size;
    logic [J0_HI_W-1:0]  j0_hi;        // J0 bits [127:32]; also of every counter block
    logic [31:0]         j0_lo;        // J0 bits [31:0]
    logic [31:0]         ctr_lo;       // low word of the first counter block, inc32(J0)
    logic                j0_item;      // J0 comes from the job's 96-bit IV item
    logic                has_data;     // AAD or payload not empty
    logic                pld_zero;     // payload empty
    logic                null_job;     // the job ends with one NULL token
    status_e             null_status;
    phase_e              null_phase;
    logic                items_due;    // field items of the job are still to be taken
    logic [PTR_W-1:0]    ptr;          // chain job: first byte to read (SRCPTR)
    logic [BLK_W-1:0]    attr;         // import: imp_attr_t
    logic [BLK_W-1:0]    aux;          // CMAC: the subkey K1 or K2; else zero
    logic                sg;           // CMAC: SRC_SG
    logic [SGCNT_W-1:0]  sg_cnt;       // CMAC: SGCNT[19:10]
    logic [2:0]          axprot;       // chain job: AXI attributes of its reads
    logic [3:0]          axcache;
    du_size_e            du_size;      // XTS: the data-unit size
    logic [CHAIN_W-1:0]  xchain;       // XTS: the job's XTS chain
    logic                xbuf;         // XTS: the chain's tweak buffer
  } fmt_prep_t;

  // Chain open record: a chain job handed from the token generator to the chain unit
  // (specification, "Chain unit and return path", "Chain jobs"). The CMAC fields (aux,
  // tag_len, sg, sg_cnt) are zero for an import.
  typedef struct packed {
    alg_e                alg;
    logic [SLOT_W-1:0]   slot;
    logic [CTX_W-1:0]    ctx;       // the job's context (the KEK of an import)
    dir_e                dir;
    logic [KEY_W-1:0]    key;       // key of the chain's tokens: an import's KEK
                                    // inverse-cipher key, a CMAC job's key
    key_size_e           key_size;
    aes_dir_e            aes_dir;   // AES_INV for an import, AES_FWD for CMAC
    logic [PTR_W-1:0]    ptr;       // first byte to read: the blob pointer of an import,
                                    // the message or its SG list of CMAC
    logic [LEN_W-1:0]    len;       // the blob length of an import, PLDLEN of CMAC
    logic [BLK_W-1:0]    aux;       // CMAC: the subkey; else zero
    logic [TAGLEN_W-1:0] tag_len;   // CMAC: TAG_LEN; else zero
    logic                sg;        // CMAC: SRC_SG; else zero
    logic [SGCNT_W-1:0]  sg_cnt;    // CMAC: SGCNT[19:10]; else zero
    logic [2:0]          axprot;    // AXI attributes of the chain's reads
    logic [3:0]          axcache;
    imp_attr_t           attr;      // import: target and install attributes
  } fmt_copen_t;

  // XTS: width of a job's data-unit count (1 .. 32,768 units).
  localparam int unsigned XUNITS_W = 16;

  // XTS chain open record: an XTS job handed from the J0 stage to the chain unit
  // (specification, "AES-XTS: tweak chains and ciphertext stealing", "Tweak chains").
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [KEY_W-1:0]    key;       // Key2 (the layout of a key)
    key_size_e           key_size;  // of Key1 and Key2
    logic [BLK_W-1:0]    tweak;     // i_0, internal block order (descriptor byte 24 in
                                    // bits [127:120], the value's least significant byte)
    logic [XUNITS_W-1:0] nunits;    // data units of the job
  } xopen_t;

  // Key import algorithms.
  function automatic logic alg_import(alg_e alg);
    return (alg == ALG_KW_IMPORT) || (alg == ALG_KWP_IMPORT);
  endfunction

  // Algorithms whose job is a chain job of the chain unit.
  function automatic logic alg_chain(alg_e alg);
    return alg_import(alg) || (alg == ALG_CMAC);
  endfunction

  // CMAC subkey from L = E(K, 0^128) (NIST SP 800-38B, section 6.1): K1 = dbl(L) when the
  // message is not empty and ends in a complete block, else K2 = dbl(dbl(L)); dbl is a
  // shift by one and R_128 = 8'h87 in bits [7:0] when the top bit was set (wiring and two
  // XOR levels).
  function automatic logic [BLK_W-1:0] cmac_subkey(logic [BLK_W-1:0] l, logic [LEN_W-1:0] len);
    logic [BLK_W-1:0] k1;
    logic [BLK_W-1:0] k2;
    k1 = {l[BLK_W-2:0], 1'b0} ^ (l[BLK_W-1] ? BLK_W'(8'h87) : '0);
    k2 = {k1[BLK_W-2:0], 1'b0} ^ (k1[BLK_W-1] ? BLK_W'(8'h87) : '0);
    return ((len != '0) && (len[3:0] == 4'd0)) ? k1 : k2;
  endfunction

  // XTS multiplication by the primitive element alpha (IEEE Std 1619-2018, section 5.2) in
  // internal block order: byte k in bits [127-8k -: 8], byte 0 the least significant; each
  // byte shifts left by one taking the top bit of the byte below, byte 0 takes 8'h87 when
  // the top bit of byte 15 was set (wiring and one 8-bit XOR).
  function automatic logic [BLK_W-1:0] xts_alpha(logic [BLK_W-1:0] t);
    logic [BLK_W-1:0] r;
    for (int k = 1; k < BLK_W / 8; k++) begin
      r[BLK_W-1-8*k-:8] = {t[BLK_W-2-8*k-:7], t[BLK_W-1-8*(k-1)]};
    end
    r[BLK_W-1-:8] = {t[BLK_W-2-:7], 1'b0} ^ (t[7] ? 8'h87 : 8'h00);
    return r;
  endfunction

  // Length block of GCM: [len(A)]_64 || [len(C)]_64, lengths in bits.
  function automatic logic [BLK_W-1:0] len_block(logic [LEN_W-1:0] aad_bytes,
                                                 logic [LEN_W-1:0] pld_bytes);
    return {
      {(64 - LEN_W - 3) {1'b0}}, aad_bytes, 3'b000, {(64 - LEN_W - 3) {1'b0}}, pld_bytes, 3'b000
    };
  endfunction

  // Length block of a non-96-bit IV hash: 0^64 || [len(IV)]_64, length in bits.
  function automatic logic [BLK_W-1:0] iv_len_block(logic [IVLEN_W-1:0] iv_bytes);
    return {64'd0, {(64 - IVLEN_W - 3) {1'b0}}, iv_bytes, 3'b000};
  endfunction

endpackage : jice_fmt_pkg
