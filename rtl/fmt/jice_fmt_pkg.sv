// jice_fmt_pkg: records passed between the stages of the job formatter.
// Function: the job fields the formatter keeps, the context answer it keeps, the request tag
//           that pairs an answer with its job, and the prepared job handed from the J0 stage
//           to the look-aside token generator; helpers for the length block.
// Latency:  none (definitions only).
// Handshakes: none (definitions only).
package jice_fmt_pkg;

  import jice_pkg::*;

  // Width of the high part of J0 that the counter blocks keep (inc32 changes only the low
  // 32 bits).
  localparam int unsigned J0_HI_W = BLK_W - 32;

  // IV length in bytes that gives J0 = IV || 0^31 || 1.
  localparam logic [IVLEN_W-1:0] IV_LEN_96 = IVLEN_W'(12);

  // Fields of job_t that the formatter keeps while the context read is in flight.
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [QUEUE_W-1:0]  qid;
    dir_e                dir;
    logic                iv_inline;
    logic [TAGLEN_W-1:0] tag_len;
    logic [IVLEN_W-1:0]  iv_len;
    logic [LEN_W-1:0]    aad_len;
    logic [LEN_W-1:0]    pld_len;
    logic [BLK_W-1:0]    iv;         // inline IV, zero padded
    status_e             status;     // status found at dispatch
  } fmt_job_t;

  // Request tag: the job an outstanding context read belongs to.
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [QUEUE_W-1:0] qid;
    dir_e               dir;
    logic               ok;    // dispatch status ST_OK: the answer is used
    logic [CTX_W-1:0]   idx;   // index requested
  } fmt_rtag_t;

  // The part of the context answer that the formatter keeps.
  typedef struct packed {
    logic [KEY_W-1:0] key;
    key_size_e        key_size;
    logic             pol_ok;    // usage policy and key size allow the job
  } fmt_ctx_t;

  // A job prepared by the J0 stage for the token generator.
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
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
  } fmt_prep_t;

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
