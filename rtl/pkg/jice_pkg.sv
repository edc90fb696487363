// jice_pkg: shared widths, enumerations and record formats of the Jerez-ICE engine.
// Function: the single definition of every token, record and memory format that crosses a
//           unit boundary; byte-exact layouts are those of the specification, section
//           "Memory and record formats". Field widths here are the maxima of every shipped
//           configuration; a configuration uses the low part of a field and the units check
//           the rest at elaboration.
// Latency:  none (definitions only).
// Handshakes: none (definitions only).
// Byte order: an internal 128-bit block holds byte 0 of the string it carries in bits
//           [127:120] (the bit order of NIST SP 800-38D). Memory records (descriptor, SG
//           entry, completion) are little-endian: byte k of a record is bits [8k+7:8k].
package jice_pkg;

  // ---------------------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------------------
  localparam int unsigned BLK_W = 128;  // one AES/GHASH block
  localparam int unsigned BLK_BYTES = 16;
  localparam int unsigned KEY_W = 256;  // largest AES key
  localparam int unsigned NBYTES_W = 5;  // byte count of a block, 0..16
  localparam int unsigned MAX_CTX = 256;
  localparam int unsigned CTX_W = 8;  // context index
  localparam int unsigned MAX_QUEUES = 8;
  localparam int unsigned QUEUE_W = 3;  // queue index
  localparam int unsigned SLOT_W = 5;  // job slot: look-aside slots, then inline frames
  localparam int unsigned MAX_SLOTS = 32;
  localparam int unsigned MAX_LANES = 4;  // largest GHASH_LANES
  localparam int unsigned HPOW_W = MAX_LANES * BLK_W;  // H^1 at [127:0], H^k at k-th
  localparam int unsigned PTR_W = 64;  // pointer fields of memory records
  localparam int unsigned LEN_W = 24;  // byte length of AAD or payload (< 16 MiB)
  localparam int unsigned TAGLEN_W = 5;  // tag length in bytes, 4..16
  localparam int unsigned IVLEN_W = 7;  // IV length in bytes, 1..64
  localparam int unsigned SGCNT_W = 10;  // SG entries per list, 0..1023
  localparam int unsigned SGLEN_W = 32;  // SG entry length field
  localparam int unsigned RING_IDX_W = 16;  // ring index registers
  localparam int unsigned RING_LOG2_W = 4;  // ring size as log2(entries), 1..15
  localparam int unsigned POLICY_W = 16;
  localparam int unsigned SCI_W = 64;
  localparam int unsigned PN_W = 64;  // packet number fields; a 32-bit PN uses [31:0]
  localparam int unsigned PN32_W = 32;  // PN of a context without extended packet numbers
  localparam int unsigned WINDOW_W = 32;
  localparam int unsigned SSCI_W = 32;  // short secure channel identifier (XPN)
  localparam int unsigned SALT_W = 96;  // salt of an XPN context
  localparam int unsigned TUSER_W = 96;  // AXI4-Stream ingress and egress tuser
  localparam int unsigned WEIGHT_W = 4;  // WRR weight per queue
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned DESC_W = DESC_BYTES * 8;
  localparam int unsigned SG_BYTES = 16;
  localparam int unsigned CPL_BYTES = 16;
  localparam int unsigned BURST_MAX = 16;  // beats per AXI burst
  localparam int unsigned PAGE_BYTES = 4096;  // AXI bursts never cross this boundary

  // Chain unit and return path (specification, "Chain unit and return path").
  localparam int unsigned MAX_CHAINS = 16;  // largest CHAINS
  localparam int unsigned CHAIN_W = 4;  // chain index
  localparam int unsigned CRD_LEN_W = 9;  // bytes of one chain read request, 1..256
  localparam int unsigned CMSG_WORDS = 4;  // CMAC message buffer words per chain
  localparam int unsigned XTW_BUFS = 2;  // XTS tweak buffers
  localparam int unsigned XTW_DEPTH = 4;  // words per XTS tweak buffer

  // AES pipeline latency in cycles from an accepted input to its output, unrolled
  // architecture: initial AddRoundKey stage plus 14 round units of four stages.
  localparam int unsigned AES_ROUND_STAGES = 4;
  localparam int unsigned AES_MAX_ROUNDS = 14;
  localparam int unsigned AES_UNROLLED_LAT = 1 + AES_MAX_ROUNDS * AES_ROUND_STAGES;

  // GHASH slot spacing rule kept by the formatter: per channel, at least GH_JOB_GAP tokens of
  // the stream (any kind, either channel, TOK_FILL included) lie between the last token of
  // job k and the first GHASH-bound token of job k+2. The GHASH unit asserts it.
  localparam int unsigned GH_JOB_GAP = 4;

  // Key-size support mask bits (parameter AES_KS_MASK of jice_top).
  localparam int unsigned KS_MASK_128 = 0;
  localparam int unsigned KS_MASK_192 = 1;
  localparam int unsigned KS_MASK_256 = 2;

  // ---------------------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------------------
  // Token kinds of the crypto token stream.
  typedef enum logic [2:0] {
    TOK_J0   = 3'd0,  // counter block J0; its keystream E(K,J0) goes to the tag unit
    TOK_TEXT = 3'd1,  // counter block; output = data XOR keystream
    TOK_AAD  = 3'd2,  // additional authenticated data block; bypasses the cipher
    TOK_LEN  = 3'd3,  // len(A)64 || len(C)64 block; bypasses the cipher; closes GHASH
    TOK_TAG  = 3'd4,  // expected tag of a decryption; bypasses the cipher
    TOK_HKEY = 3'd5,  // E(K,0^128) for a key install, or a zero-key flush token
    TOK_NULL = 3'd6,  // ends a job that failed or was aborted; carries its status
    TOK_FILL = 3'd7   // spacing filler; bypasses the cipher and is dropped at the route stage
  } tok_kind_e;

  typedef enum logic [1:0] {
    KS_128 = 2'd0,
    KS_192 = 2'd1,
    KS_256 = 2'd2
  } key_size_e;

  typedef enum logic {
    CH_LA = 1'b0,  // look-aside channel (descriptor rings)
    CH_IL = 1'b1   // inline channel (AXI4-Stream frames)
  } chan_e;

  typedef enum logic {
    DIR_ENC = 1'b0,
    DIR_DEC = 1'b1
  } dir_e;

  // Algorithm of a look-aside job (descriptor CTRL[15:13]); 5..7 reserved.
  typedef enum logic [2:0] {
    ALG_GCM        = 3'd0,  // GCM or GMAC
    ALG_CMAC       = 3'd1,  // AES-CMAC generate or verify (NIST SP 800-38B)
    ALG_XTS        = 3'd2,  // AES-XTS (IEEE Std 1619-2018)
    ALG_KW_IMPORT  = 3'd3,  // key import, blob wrapped with KW (NIST SP 800-38F)
    ALG_KWP_IMPORT = 3'd4   // key import, blob wrapped with KWP (NIST SP 800-38F)
  } alg_e;

  // Usage of a context, set at install.
  typedef enum logic [1:0] {
    USE_GCM  = 2'd0,  // GCM, GMAC and inline MACsec
    USE_CMAC = 2'd1,
    USE_XTS  = 2'd2,
    USE_KEK  = 2'd3   // key-encryption key: key import only
  } usage_e;

  // Direction of the AES cipher for one token.
  typedef enum logic {
    AES_FWD = 1'b0,  // forward cipher, key field = the cipher key
    AES_INV = 1'b1   // inverse cipher, key field = the inverse-cipher key
  } aes_dir_e;

  // XTS data-unit size (descriptor CTRL[7:6]); 3 reserved.
  typedef enum logic [1:0] {
    DU_WHOLE = 2'd0,  // the whole payload is one data unit
    DU_512   = 2'd1,
    DU_4K    = 2'd2
  } du_size_e;

  // Completion and egress status codes.
  typedef enum logic [7:0] {
    ST_OK             = 8'd0,
    ST_AUTH_FAIL      = 8'd1,
    ST_DESC_MALFORMED = 8'd2,
    ST_CTX_INVALID    = 8'd3,
    ST_POLICY_DENIED  = 8'd4,
    ST_RD_SLVERR      = 8'd5,
    ST_RD_DECERR      = 8'd6,
    ST_WR_SLVERR      = 8'd7,
    ST_WR_DECERR      = 8'd8,
    ST_SG_MISMATCH    = 8'd9,
    ST_ABORTED        = 8'd10,
    ST_PN_INVALID     = 8'd11,  // inline transmit: PN not above the last transmitted PN
    ST_REPLAY         = 8'd12,  // inline receive: PN outside the replay window
    ST_UNWRAP_FAIL    = 8'd13,  // key import: integrity value, length or padding check failed
    ST_KEY_REFUSED    = 8'd14   // key import: the install was refused (XTS Key1 = Key2)
  } status_e;

  // Job phase in which an error was seen.
  typedef enum logic [3:0] {
    PH_NONE     = 4'd0,
    PH_SG       = 4'd1,   // SG list read
    PH_IV       = 4'd2,   // IV read
    PH_AAD      = 4'd3,   // AAD read
    PH_PLD      = 4'd4,   // payload read
    PH_ETAG     = 4'd5,   // expected-tag read
    PH_DATA_WR  = 4'd6,   // output data write
    PH_TAG_WR   = 4'd7,   // tag write
    PH_DESC     = 4'd8,   // descriptor read (halts the queue; no completion)
    PH_CPL_WR   = 4'd9,   // completion write (halts the queue)
    PH_DISPATCH = 4'd10,  // checks at dispatch (malformed, context, policy)
    PH_BLOB     = 4'd11   // key import: wrapped blob read
  } phase_e;

  // Fields of a look-aside job as delivered by the read DMA to the formatter.
  typedef enum logic [1:0] {
    FLD_IV  = 2'd0,
    FLD_AAD = 2'd1,
    FLD_PLD = 2'd2,
    FLD_TAG = 2'd3   // expected tag of a decryption (source, after the payload)
  } fld_e;

  // Kinds of the GHASH input.
  typedef enum logic [1:0] {
    GH_AAD  = 2'd0,
    GH_TEXT = 2'd1,
    GH_LEN  = 2'd2,
    GH_NULL = 2'd3
  } gh_kind_e;

  // Key-load port commands and response codes.
  typedef enum logic [1:0] {
    KCMD_INSTALL     = 2'd0,
    KCMD_ZEROIZE     = 2'd1,
    KCMD_ZEROIZE_ALL = 2'd2,
    KCMD_RSVD        = 2'd3
  } kcmd_e;

  typedef enum logic [2:0] {
    KRSP_DONE         = 3'd0,
    KRSP_BAD_INDEX    = 3'd1,
    KRSP_BAD_KEY_SIZE = 3'd2,
    KRSP_BAD_CMD      = 3'd3,
    KRSP_BAD_USAGE    = 3'd4,  // usage not built, or not allowed with the key size or XPN
    KRSP_BAD_KEY2     = 3'd5   // XTS install with Key1 equal to Key2
  } krsp_e;

  // Inline MACsec protection mode (sideband).
  typedef enum logic [1:0] {
    MS_BYPASS    = 2'd0,  // frame passes unchanged
    MS_INTEGRITY = 2'd1,  // A = whole frame, no encryption
    MS_CONF      = 2'd2,  // confidentiality, offset 0
    MS_CONF_OFS  = 2'd3   // confidentiality with offset
  } ms_mode_e;

  // ---------------------------------------------------------------------------------------
  // Usage policy (set only at install)
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0] allow_queue;  // [15:8] look-aside queue q allowed
    logic [3:0] rsvd;         // [7:4]  zero
    logic       allow_il;     // [3]    inline path allowed
    logic       allow_la;     // [2]    look-aside path allowed
    logic       allow_dec;    // [1]    decryption allowed
    logic       allow_enc;    // [0]    encryption allowed
  } policy_t;

  // ---------------------------------------------------------------------------------------
  // Memory records, little-endian (record byte k at bits [8k+7:8k])
  // ---------------------------------------------------------------------------------------
  // Descriptor control word, bytes 0..3.
  typedef struct packed {
    logic [7:0]          ctx;        // [31:24] context index
    logic                rsvd23;     // [23]
    logic [IVLEN_W-1:0]  iv_len;     // [22:16] IV length in bytes, 1..64
    logic [2:0]          alg;        // [15:13] algorithm (alg_e); 5..7 reserved
    logic [TAGLEN_W-1:0] tag_len;    // [12:8] tag length in bytes: 4, 8, 12..16
    logic [1:0]          du_size;    // [7:6] XTS data-unit size (du_size_e); else zero
    logic                irq;        // [5] completion counts toward the queue interrupt
    logic                dst_sg;     // [4] destination pointer is an SG list
    logic                src_sg;     // [3] source pointer is an SG list
    logic                aad_sg;     // [2] AAD pointer is an SG list
    logic                iv_inline;  // [1] IV is in descriptor bytes 24..39
    logic                dir;        // [0] 0 encrypt, 1 decrypt
  } desc_ctrl_t;

  // SG entry counts, bytes 4..7.
  typedef struct packed {
    logic [1:0]         rsvd;     // [31:30]
    logic [SGCNT_W-1:0] dst_cnt;  // [29:20]
    logic [SGCNT_W-1:0] src_cnt;  // [19:10]
    logic [SGCNT_W-1:0] aad_cnt;  // [9:0]
  } desc_sgcnt_t;

  // Descriptor, 64 bytes.
  typedef struct packed {
    logic [PTR_W-1:0] dst_ptr;   // bytes 56..63
    logic [PTR_W-1:0] src_ptr;   // bytes 48..55
    logic [PTR_W-1:0] aad_ptr;   // bytes 40..47
    logic [BLK_W-1:0] iv_field;  // bytes 24..39: inline IV (IV byte k at bits [8k+7:8k] of
                                 // the field) or IV pointer in bytes 24..31, 32..39 zero
    logic [31:0]      pld_len;   // bytes 20..23, bits [31:24] reserved
    logic [31:0]      aad_len;   // bytes 16..19, bits [31:24] reserved
    logic [63:0]      cookie;    // bytes 8..15, returned in the completion
    desc_sgcnt_t      sgcnt;     // bytes 4..7
    desc_ctrl_t       ctrl;      // bytes 0..3
  } desc_t;

  // Import attributes: descriptor bytes 24..39 of a key import (ALG 3 and 4), as they are.
  typedef struct packed {
    logic [63:0]      rsvd_hi;   // bytes 32..39, zero
    logic [31:0]      ssci;      // bytes 28..31, XPN: SSCI, byte 28 (its first) in [7:0]
    policy_t          policy;    // bytes 26..27
    logic [2:0]       rsvd;      // byte 25 [7:5], zero
    logic             xpn;       // byte 25 [4]
    logic [1:0]       usage;     // byte 25 [3:2] (usage_e)
    logic [1:0]       key_size;  // byte 25 [1:0] (key_size_e)
    logic [CTX_W-1:0] tgt_ctx;   // byte 24, target context
  } imp_attr_t;

  // Scatter-gather entry, 16 bytes.
  typedef struct packed {
    logic [31:0]        rsvd;  // bytes 12..15, zero
    logic [SGLEN_W-1:0] len;   // bytes 8..11, segment length in bytes
    logic [PTR_W-1:0]   addr;  // bytes 0..7, any byte address
  } sg_t;

  // Completion record, 16 bytes.
  typedef struct packed {
    logic [31:0] bytes_written;  // bytes 12..15: output payload plus tag bytes written
    logic        phase;          // byte 11 bit 7: flips on each completion ring wrap
    logic [6:0]  rsvd;           // byte 11 bits 6..0
    logic [7:0]  ctx;            // byte 10
    logic [3:0]  qid;            // byte 9 bits 7..4
    phase_e      err_phase;      // byte 9 bits 3..0
    status_e     status;         // byte 8
    logic [63:0] cookie;         // bytes 0..7
  } cpl_t;

  // ---------------------------------------------------------------------------------------
  // Look-aside job record: a parsed, checked descriptor bound to a job slot
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    alg_e                alg;
    du_size_e            du_size;    // XTS; DU_WHOLE for every other algorithm
    logic [SLOT_W-1:0]   slot;
    logic [QUEUE_W-1:0]  qid;
    logic [CTX_W-1:0]    ctx;
    dir_e                dir;
    logic                iv_inline;
    logic                aad_sg;
    logic                src_sg;
    logic                dst_sg;
    logic                irq;
    logic [TAGLEN_W-1:0] tag_len;
    logic [IVLEN_W-1:0]  iv_len;
    logic [SGCNT_W-1:0]  aad_cnt;
    logic [SGCNT_W-1:0]  src_cnt;
    logic [SGCNT_W-1:0]  dst_cnt;
    logic [LEN_W-1:0]    aad_len;
    logic [LEN_W-1:0]    pld_len;
    logic [BLK_W-1:0]    iv;         // inline IV, internal block order, zero padded; an
                                     // import's imp_attr_t; an XTS job's tweak
    logic [PTR_W-1:0]    iv_ptr;
    logic [PTR_W-1:0]    aad_ptr;
    logic [PTR_W-1:0]    src_ptr;
    logic [PTR_W-1:0]    dst_ptr;
    logic [2:0]          axprot;     // the queue's AXI attributes
    logic [3:0]          axcache;
    status_e             status;     // ST_OK, or the status found at dispatch
  } job_t;

  // One item of a job's field stream, read DMA to formatter. Items of one job come in the
  // order IV, AAD, payload, expected tag; a field of zero bytes has no item. An item with
  // err != ST_OK is the last item of its job; no further item of that job follows.
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    fld_e                fld;
    logic [BLK_W-1:0]    data;       // internal block order, zero beyond nbytes
    logic [NBYTES_W-1:0] nbytes;     // 1..16 (0 on an error item)
    logic                fld_last;   // last item of this field
    logic                job_last;   // last item of the job
    status_e             err;        // ST_OK, ST_RD_SLVERR, ST_RD_DECERR, ST_SG_MISMATCH,
                                     // ST_ABORTED
    phase_e              err_phase;
  } fld_item_t;

  // Destination segment for the write DMA (from the destination SG list or the pointer).
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [PTR_W-1:0]   addr;
    logic [SGLEN_W-1:0] len;
    logic               last;  // last segment of the job
    status_e            err;   // read error of the destination SG list
  } dst_seg_t;

  // ---------------------------------------------------------------------------------------
  // Token stream: formatter -> arbiter -> AES -> route stage
  // ---------------------------------------------------------------------------------------
  // Companion field: travels beside the cipher through the companion FIFO.
  typedef struct packed {
    logic                ret;     // return token: the AES output goes to the chain unit
    logic [CHAIN_W-1:0]  chain;   // chain of a return token, a chain-end marker or a MAC
    logic                cend;    // chain-end marker of a chain job (TOK_FILL, last)
    logic                mac;     // MAC token of a CMAC chain (its output to the tag unit)
    logic                xts;     // XTS TEXT token: output = AES output XOR data (tweak)
    logic                sres;    // job-end marker of a job that reports its own result
    tok_kind_e           kind;
    chan_e               chan;
    logic [SLOT_W-1:0]   slot;
    dir_e                dir;
    logic                first;   // first GHASH-bound token of the job (AAD, TEXT or LEN)
    logic                last;    // last token of the job (LEN on encrypt, TAG on decrypt,
                                  // NULL on failure)
    logic [NBYTES_W-1:0] nbytes;  // TEXT/AAD: valid bytes; J0: tag length; TAG: tag length
    logic [BLK_W-1:0]    data;    // TEXT: input text; AAD/LEN/TAG: the block;
                                  // NULL: status at [7:0], phase at [11:8];
                                  // HKEY: bit 0 set on a zero-key flush token
  } comp_t;

  localparam int unsigned COMP_W = $bits(comp_t);

  typedef struct packed {
    logic [BLK_W-1:0] block;     // AES input: J0, counter block, or 0^128 for HKEY
    logic [KEY_W-1:0] key;       // key bytes from bit 255 down; AES-128 in [255:128]
    key_size_e        key_size;
    aes_dir_e         aes_dir;   // forward or inverse cipher (key = inverse-cipher key)
    comp_t            comp;
  } tok_t;

  // ---------------------------------------------------------------------------------------
  // Route stage outputs
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    gh_kind_e          kind;
    chan_e             chan;
    logic [SLOT_W-1:0] slot;
    logic              first;  // first GHASH token of the job
    logic [BLK_W-1:0]  data;   // masked block; GH_NULL: status at [7:0], phase at [11:8]
  } gh_in_t;

  typedef struct packed {
    chan_e             chan;
    logic [SLOT_W-1:0] slot;
    logic              aborted;  // job ended by NULL; sum carries its status and phase
    logic [BLK_W-1:0]  sum;      // GHASH(H, A, C)
  } gh_sum_t;

  typedef struct packed {
    chan_e               chan;
    logic [SLOT_W-1:0]   slot;
    dir_e                dir;
    logic [TAGLEN_W-1:0] tag_len;
    logic [BLK_W-1:0]    ekj0;     // E(K, J0)
  } tag_ekj0_t;

  typedef struct packed {
    chan_e             chan;
    logic [SLOT_W-1:0] slot;
    logic [BLK_W-1:0]  tag;   // expected tag, zero beyond the tag length
  } tag_exp_t;

  // Tag unit result, one per job, per channel in job order.
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    status_e             status;   // ST_OK, ST_AUTH_FAIL, or the NULL token's status
    phase_e              phase;
    logic [TAGLEN_W-1:0] tag_len;
    logic [BLK_W-1:0]    tag;      // computed tag, truncated, zero beyond tag_len
  } tag_res_t;

  // Channel output buffer entry (route stage -> output sequencer).
  typedef struct packed {
    logic                det;      // job-end marker of a chain job (detached from the order)
    logic                sres;     // job-end marker of a job that reports its own result
    logic                job_end;  // marker written at the job's last token: take the result
    logic [SLOT_W-1:0]   slot;
    logic [NBYTES_W-1:0] nbytes;
    logic [BLK_W-1:0]    data;
  } obuf_t;

  // Output sequencer item: a job's data blocks, then one end record.
  typedef struct packed {
    logic                det;      // end record of a detached chain job (no result taken)
    logic                job_end;  // 1: end record (status, tag); 0: data block
    logic [SLOT_W-1:0]   slot;
    logic [NBYTES_W-1:0] nbytes;   // data: valid bytes; end: tag length
    logic [BLK_W-1:0]    data;     // data block, or the tag on an end record
    status_e             status;
    phase_e              phase;
  } out_item_t;

  // ---------------------------------------------------------------------------------------
  // Context store
  // ---------------------------------------------------------------------------------------
  // Non-key state word of a context (one 320-bit RAM word). The three PN fields are 64 bits
  // wide; a context without extended packet numbers uses their low 32 bits.
  typedef struct packed {
    logic [7:0]          rsvd;
    usage_e              usage;       // set by install
    logic                rx_exh;      // receive PN exhausted (XPN: good frame with PN 2^64-1),
                                      // set by the inline unit, cleared by install and zeroize
    logic                xpn;         // extended packet numbers (GCM-AES-XPN), set by install
    logic                replay_en;
    logic                has_key;     // a key has been installed since the last zeroize
    key_size_e           key_size;
    policy_t             policy;
    logic [WINDOW_W-1:0] replay_win;
    logic [PN_W-1:0]     rx_next_pn;
    logic [PN_W-1:0]     pn_thresh;
    logic [PN_W-1:0]     tx_pn;       // last transmitted PN
    logic [SCI_W-1:0]    sci;
  } ctx_state_t;

  // SSCI and salt of an XPN context (one 128-bit word of the context salt array), written
  // only by an install, zero for a context without extended packet numbers. Key material:
  // never returned by a register read.
  typedef struct packed {
    logic [SSCI_W-1:0] ssci;
    logic [SALT_W-1:0] salt;
  } ctx_salt_t;

  // Context read response to the formatter and the inline unit (the four arrays read in one
  // cycle).
  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [KEY_W-1:0]  key;
    logic [KEY_W-1:0]  ikey;   // inverse-cipher key (last Nk words of the key expansion)
    logic [HPOW_W-1:0] hpow;   // H^1 at [127:0], H^(k+1) at [128k +: 128]
    ctx_state_t        state;
    ctx_salt_t         salt;
  } ctx_rsp_t;

  // Key-load port request.
  typedef struct packed {
    kcmd_e            cmd;
    logic [CTX_W-1:0] ctx;
    key_size_e        key_size;
    logic [KEY_W-1:0] key;
    policy_t          policy;
    logic             xpn;       // INSTALL: extended packet numbers, with ssci and salt
    ctx_salt_t        salt;      // INSTALL with xpn: SSCI and salt; ignored otherwise
    usage_e           usage;     // INSTALL: usage of the context
    logic [KEY_W-1:0] key2;      // INSTALL with usage XTS: Key2 (same size as the key)
  } kreq_t;

  typedef struct packed {
    krsp_e            status;
    logic [CTX_W-1:0] ctx;
  } krsp_t;

  // ---------------------------------------------------------------------------------------
  // Chain unit records (specification, "Chain unit and return path", "Ports")
  // ---------------------------------------------------------------------------------------
  // AES output of a return token, route stage -> chain unit.
  typedef struct packed {
    logic [CHAIN_W-1:0] chain;
    logic [BLK_W-1:0]   block;
  } chain_ret_t;

  // One read extent of a chain, chain unit -> read DMA.
  typedef struct packed {
    logic [CHAIN_W-1:0]   chain;
    logic [SLOT_W-1:0]    slot;
    logic [PTR_W-1:0]     addr;
    logic [CRD_LEN_W-1:0] len;      // 1..256 bytes
    fld_e                 fld;      // FLD_PLD (blob, message, SG entry), FLD_TAG (CMAC MAC)
    logic                 cont;     // continues the chain's open field (carry kept)
    logic                 fend;     // ends the field (its last item may be short)
    logic                 sgl;      // an SG entry read: its own field, carry untouched
    logic [2:0]           axprot;
    logic [3:0]           axcache;
  } crd_req_t;

  // One item of a chain read, read DMA -> chain unit (no backpressure).
  typedef struct packed {
    logic [CHAIN_W-1:0]  chain;
    fld_e                fld;     // echoed from the request
    logic                sgl;     // echoed from the request
    logic [BLK_W-1:0]    data;    // internal block order, zero beyond nbytes
    logic [NBYTES_W-1:0] nbytes;  // 0..16
    logic                last;    // last item of the request
    status_e             err;     // ST_OK, ST_RD_SLVERR, ST_RD_DECERR (nbytes 0, last)
  } crd_item_t;

  // End of an import's unwrap, chain unit -> key-load sequencer.
  typedef struct packed {
    logic             install;   // 1: install the unwrapped key into tgt
    logic             flush;     // no install: push the AES flush first
    logic [CTX_W-1:0] tgt;
    key_size_e        key_size;
    usage_e           usage;
    policy_t          policy;
    logic             xpn;
    ctx_salt_t        salt;      // SSCI (byte 28 in [31:24]) and salt; zero without XPN
    logic [KEY_W-1:0] key;       // zero when install = 0
    logic [KEY_W-1:0] key2;      // XTS Key2; zero otherwise
  } imp_res_t;

  // Result of a chain job (import, early end of a CMAC job, CMAC MAC), to the write DMA.
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    status_e             status;
    phase_e              phase;
    logic [NBYTES_W-1:0] nbytes;  // CMAC generate: MAC length; else 0
    logic [BLK_W-1:0]    data;    // CMAC generate: the MAC, zero beyond nbytes; else 0
  } chain_res_t;

  // CMAC job's direction, tag length and expected MAC, chain unit -> tag unit.
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    dir_e                dir;
    logic [TAGLEN_W-1:0] tag_len;
    logic [BLK_W-1:0]    exp;      // expected MAC on verify, zero beyond tag_len
    logic                clr;      // clear the slot's registers (chain ended early)
  } tag_cmac_t;

  // C_n of a CMAC job's MAC token, route stage -> tag unit.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [BLK_W-1:0]  mac;
  } tag_cmac_mac_t;

  // ---------------------------------------------------------------------------------------
  // Inline stream sideband (tuser of the first ingress beat) and egress status
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [4:0]       rsvd;      // [95:91]
    dir_e             dir;       // [90] 0 transmit (encrypt), 1 receive (decrypt)
    ms_mode_e         mode;      // [89:88]
    logic [7:0]       conf_ofs;  // [87:80] confidentiality offset in bytes
    logic [7:0]       aad_len;   // [79:72] header bytes: DA, SA, SecTAG
    logic [PN_W-1:0]  pn;        // [71:8] packet number; [71:40] zero for a 32-bit PN
    logic [CTX_W-1:0] ctx;       // [7:0]
  } il_sideband_t;

  typedef struct packed {
    logic [TUSER_W-17:0] rsvd;    // [95:16]
    logic [CTX_W-1:0]    ctx;     // [15:8]
    status_e             status;  // [7:0] on the last egress beat
  } il_egress_t;

  // ---------------------------------------------------------------------------------------
  // Register file <-> core units
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic                   enable;
    logic                   stop;
    logic [WEIGHT_W-1:0]    weight;      // 0 is taken as 1
    logic [2:0]             axprot;
    logic [3:0]             axcache;
    logic [PTR_W-1:0]       dr_base;     // descriptor ring base, 64-byte aligned
    logic [RING_LOG2_W-1:0] dr_log2;     // descriptor ring entries = 2^dr_log2
    logic [RING_IDX_W-1:0]  dr_prod;     // software producer index (doorbell)
    logic [PTR_W-1:0]       cr_base;     // completion ring base, 16-byte aligned
    logic [RING_LOG2_W-1:0] cr_log2;
    logic [RING_IDX_W-1:0]  cr_cons;     // software consumer index
    logic                   dr_ring_wr;  // pulse: dr_base or dr_log2 written (a new ring)
    logic                   cr_ring_wr;  // pulse: cr_base or cr_log2 written (a new ring)
  } q_cfg_t;

  typedef struct packed {
    logic [RING_IDX_W-1:0] dr_cons;      // descriptors taken by the engine
    logic [RING_IDX_W-1:0] cr_prod;      // completions written (after their B response)
    logic                  cpl_adv;      // pulse: a completion advanced cr_prod
    logic                  halted;       // descriptor read or completion write error
    status_e               halt_status;
    phase_e                halt_phase;
    logic                  idle;         // no job of the queue in flight, no prefetch pending
    logic [5:0]            in_flight;    // dispatched jobs not yet completed
  } q_stat_t;

  // ---------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------
  // Number of AES rounds of a key size.
  function automatic int unsigned aes_rounds(key_size_e ks);
    case (ks)
      KS_128:  return 10;
      KS_192:  return 12;
      default: return 14;
    endcase
  endfunction

  // Tag lengths that NIST SP 800-38D allows, in bytes.
  function automatic logic tag_len_ok(logic [TAGLEN_W-1:0] tl);
    return (tl == 5'd4) || (tl == 5'd8) || ((tl >= 5'd12) && (tl <= 5'd16));
  endfunction

endpackage : jice_pkg
