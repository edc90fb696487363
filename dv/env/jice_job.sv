// jice_job: one look-aside job of the bench, from its layout in memory to its check.
// Function: the descriptor as written to the ring, the memory ranges of its buffers (IV,
//           AAD, source, destination, SG lists), the contexts it may have run with (normally
//           one; two while a key rotation or zeroize races with it) and one reference-model
//           prediction (jice_job_ref) per candidate context, the injected bus error, the
//           ring positions and cycles of its submission, and the completion record it got.
class jice_job;

  int unsigned id;
  jice_job_spec spec;
  desc_t desc;
  jice_ctx_info_t cands[$];
  int cand_tag[$];  // per candidate: the key event it comes from, -1 none
  jice_job_ref refs[$];
  jice_err_inj_t inj;
  jice_axi_err_rule rule;  // the agent rule of the injected error, if any
  bit inj_write;
  longint unsigned inj_lo;  // address range of the injected error (phases other than DESC
  longint unsigned inj_hi;  // and CPL_WR, which the queue sequence places)
  // Memory layout
  longint unsigned alloc_lo[$];
  longint unsigned alloc_hi[$];
  longint unsigned iv_addr;
  longint unsigned aad_list;
  longint unsigned src_list;
  longint unsigned dst_list;
  sg_t aad_segs[$];
  sg_t src_segs[$];
  sg_t dst_segs[$];
  // Ring positions and cycles
  int unsigned dr_idx;
  int unsigned cr_seq;  // position in the queue's completion order
  longint unsigned doorbell_start;
  longint unsigned doorbell_done;
  longint unsigned done_cycle;
  bit submitted;
  bit completed;
  bit abort_ok;  // in flight during a flush: ABORTED allowed
  // Result
  cpl_t cpl;
  bytes_t out_got;  // spec.keep_out: the output bytes in memory at completion
  int matched;  // index of the candidate that matched, -1 none

  function new(int unsigned id_i, jice_job_spec s);
    id        = id_i;
    spec      = s;
    inj       = '{PH_NONE, AXI_OKAY};
    rule      = null;
    submitted = 1'b0;
    completed = 1'b0;
    abort_ok  = 1'b0;
    matched   = -1;
  endfunction

  function int unsigned qid();
    return spec.qid;
  endfunction

  function void add_alloc(longint unsigned a, int unsigned n);
    if (n == 0) return;
    alloc_lo.push_back(a);
    alloc_hi.push_back(a + longint'(n) - 1);
  endfunction

  function string describe();
    return $sformatf("job %0d (%s, cookie %h)", id, spec.describe(), desc.cookie);
  endfunction

endclass : jice_job
