// jice_job_spec: what a test asks of one look-aside job, before it is laid out in memory.
// Function: queue, context, direction, IV (inline or by pointer), AAD, input payload
//           (plaintext to encrypt or ciphertext to decrypt), the expected tag that a
//           decryption reads after the payload, tag length, the SG use of each field (a
//           number of entries split at random, or explicit segment lengths), the descriptor
//           IRQ bit, the buffer alignment and the placement of the SG lists. Published
//           outputs (exp_out, exp_tag) are set by the tests that have independent vectors.
//           A key import (alg ALG_KW_IMPORT or ALG_KWP_IMPORT): ctx is the KEK context, and
//           the spec holds the install attributes (imp_attr: target, key size, usage, XPN,
//           policy, SSCI) and the wrapped blob; exp_key, exp_salt: the key and salt an
//           independent vector says the blob holds (has_exp). An AES-XTS job (alg ALG_XTS):
//           ctx an XTS context, the payload (plaintext or ciphertext), the tweak value of its
//           first data unit (the descriptor's inline IV field, byte 24 its least significant
//           byte) and the data-unit size; no IV, AAD or tag (iv, aad, etag empty, tag_len 0).
//           An AES-CMAC job (alg ALG_CMAC):
//           dir DIR_ENC generates, DIR_DEC verifies; pld is the message, etag the expected MAC
//           that a verify reads after it (tag_len bytes), src_sg_n or src_seg_lens its source
//           SG list; exp_tag the MAC an independent vector gives (generate) and exp_status the
//           status it gives (verify: OK or AUTH_FAIL), with has_exp. jice_job_gen turns a spec
//           into a job.
class jice_job_spec;

  int unsigned qid;
  int unsigned ctx;
  dir_e dir;
  bytes_t iv;
  bit iv_inline;
  bytes_t aad;
  bytes_t pld;
  bytes_t etag;
  int unsigned tag_len;
  // SG use per field: entries > 0 (or explicit lengths) makes the field an SG list.
  int unsigned aad_sg_n;
  int unsigned src_sg_n;
  int unsigned dst_sg_n;
  // CMAC generate: the MAC at this byte offset into a 4 KB page (0: placed as align says)
  int unsigned mac_page_ofs;
  int unsigned aad_seg_lens[$];
  int unsigned src_seg_lens[$];
  int unsigned dst_seg_lens[$];
  bit zero_segs;  // random splits may contain zero-length segments
  bit junk_high;  // SG entry addresses get junk above AXI_ADDR_W (ignored bits)
  bit irq;
  int unsigned align;  // 0: any byte alignment, else buffers aligned to align bytes
  bit align_exact;  // with align: buffers at an odd multiple of align, never more aligned
  // SG lists start at an address whose offset modulo list_align (a power of two, at least
  // 16) is list_ofs (a multiple of 16), so that a test knows how the list bursts split.
  int unsigned list_align;
  int unsigned list_ofs;
  // Independent expectation (published vectors): output payload and tag.
  bit has_exp;
  bytes_t exp_out;
  bytes_t exp_tag;
  // Key import
  alg_e alg;
  imp_attr_t imp_attr;
  bytes_t blob;
  logic [255:0] exp_key;
  logic [95:0] exp_salt;
  // AES-XTS
  logic [127:0] tweak;
  du_size_e du_size;
  // AES-CMAC: the status an independent vector gives a verify.
  status_e exp_status;
  string label;
  // The destination's output bytes read back at completion into jice_job.out_got, before the
  // queue sequence frees the job's buffers (for tests that reuse a job's output).
  bit keep_out;

  function new();
    qid          = 0;
    ctx          = 0;
    dir          = DIR_ENC;
    iv_inline    = 1'b1;
    tag_len      = 16;
    aad_sg_n     = 0;
    src_sg_n     = 0;
    dst_sg_n     = 0;
    mac_page_ofs = 0;
    zero_segs    = 1'b1;
    junk_high    = 1'b0;
    irq          = 1'b1;
    align        = 0;
    align_exact  = 1'b0;
    list_align   = 16;
    list_ofs     = 0;
    has_exp      = 1'b0;
    alg          = ALG_GCM;
    imp_attr     = '0;
    exp_key      = '0;
    exp_salt     = '0;
    tweak        = '0;
    du_size      = DU_WHOLE;
    exp_status   = ST_OK;
    label        = "";
    keep_out     = 1'b0;
  endfunction

  function bit is_xts();
    return alg == ALG_XTS;
  endfunction

  function bit is_import();
    return alg == ALG_KW_IMPORT || alg == ALG_KWP_IMPORT;
  endfunction

  function bit is_cmac();
    return alg == ALG_CMAC;
  endfunction

  function string describe();
    if (is_cmac()) begin
      return $sformatf(
          "%s q%0d ctx %0d CMAC %s msg %0d mac %0d sg %0d",
          label,
          qid,
          ctx,
          (dir == DIR_ENC) ? "generate" : "verify",
          pld.size(),
          tag_len,
          src_sg_n + src_seg_lens.size()
      );
    end
    if (is_import()) begin
      return $sformatf(
          "%s q%0d %s import under KEK ctx %0d into ctx %0d: size %0d usage %0d xpn %0d blob %0d",
          label,
          qid,
          (alg == ALG_KW_IMPORT) ? "KW" : "KWP",
          ctx,
          imp_attr.tgt_ctx,
          imp_attr.key_size,
          imp_attr.usage,
          imp_attr.xpn,
          blob.size()
      );
    end
    if (is_xts()) begin
      return $sformatf(
          "%s q%0d ctx %0d XTS %s tweak %h units %s pld %0d sg %0d/%0d",
          label,
          qid,
          ctx,
          (dir == DIR_ENC) ? "enc" : "dec",
          tweak,
          du_size.name(),
          pld.size(),
          src_sg_n + src_seg_lens.size(),
          dst_sg_n + dst_seg_lens.size()
      );
    end
    return $sformatf(
        "%s q%0d ctx %0d %s iv %0d%s aad %0d pld %0d tag %0d sg %0d/%0d/%0d",
        label,
        qid,
        ctx,
        (dir == DIR_ENC) ? "enc" : "dec",
        iv.size(),
        iv_inline ? "i" : "p",
        aad.size(),
        pld.size(),
        tag_len,
        aad_sg_n + aad_seg_lens.size(),
        src_sg_n + src_seg_lens.size(),
        dst_sg_n + dst_seg_lens.size()
    );
  endfunction

endclass : jice_job_spec
