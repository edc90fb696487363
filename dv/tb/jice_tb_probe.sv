// jice_tb_probe: bench monitor of internal interfaces of jice_top (records in
//                jice_tb_pkg::jice_probe).
// Function: reads, through hierarchical references into tb_top.u_dut and with no port or
//           switch of the design, the formatter's token output, the GHASH unit's token
//           input, IV-hash port and spare lane, the formatter's field input, the read
//           DMA's job port (slot and destination pointer of each job it takes), and the
//           register crossing's destination side (a response dropped because the request
//           level fell while it was served: the condition of jice_hs_cdc's cover point
//           dst_drop_c, counted whether or not recording is on); with il_on, the inline
//           unit's MACsec state traffic at the ports the specification gives
//           jice_stream_check (rd_valid_i, rd_ready_i, rd_idx_i, look_ctx_o, rx_look_hit_i,
//           rx_push_i, rx_push_ctx_i, rx_push_val_i), jice_stream_pnrec (in_valid_i,
//           in_idx_i, in_ctx_i, rec_valid_o, rec_idx_o) and jice_ctx (il_upd_*), the context
//           store's INSTALL operation and the key-load port's acceptances; with imp_on, the
//           return tokens of the chain unit at the formatter output (comp.ret set) and the
//           rises of the key-load port's ready (key_req_ready_o). Always checks the
//           inline unit's token output: an AAD token has no byte set at or beyond its
//           nbytes ("Inline stream unit": split items are zero beyond nbytes, and a frame
//           failing a check before the crypto has its header AAD cut at the header with
//           the data zeroed beyond it, so no byte after the header enters the token
//           stream).
// Timing: samples at every rising edge of the core clock; cycle numbers are tb_top's
//           ctl.cycle.
module jice_tb_probe (
    input logic clk_i
);
  import jice_pkg::*;
  import jice_tb_pkg::jice_probe;
  import jice_tb_pkg::jice_tb_log;

  // Bytes at and beyond n of a block (byte k at bits [127-8k -: 8]).
  function automatic logic [BLK_W-1:0] beyond_mask(logic [NBYTES_W-1:0] n);
    logic [BLK_W-1:0] m;
    for (int unsigned k = 0; k < BLK_BYTES; k++) begin
      m[BLK_W-1-8*k-:8] = (NBYTES_W'(k) < n) ? 8'h00 : 8'hFF;
    end
    return m;
  endfunction

  // The inline token taken by the formatter's arbiter and its bytes at and beyond nbytes.
  tok_t             il_tok;
  logic             il_take;
  logic [BLK_W-1:0] il_extra;
  assign il_tok   = tb_top.u_dut.il_tok;
  assign il_take  = tb_top.u_dut.il_tok_valid && tb_top.u_dut.il_tok_ready;
  assign il_extra = il_tok.comp.data & beyond_mask(il_tok.comp.nbytes);

  always @(posedge clk_i) begin
    if (tb_top.ctl.rst_n === 1'b1 && il_take && il_tok.comp.kind == TOK_AAD && il_extra != '0) begin
      jice_tb_log::error($sformatf(
                         "inline AAD token of slot %0d: bytes set beyond nbytes %0d: %h",
                         il_tok.comp.slot,
                         il_tok.comp.nbytes,
                         il_tok.comp.data
                         ));
    end
  end

  // Zeroize of one context: acceptance on the key-load port to the end of its ZERO write
  // (the key port runs one command at a time, so one pending acceptance is enough).
  longint unsigned zero_acc;
  bit              zero_pend = 1'b0;
  bit              zero_op = 1'b0;
  always @(posedge clk_i) begin
    if (tb_top.ctl.rst_n !== 1'b1) begin
      zero_pend = 1'b0;
      zero_op   = 1'b0;
    end else begin
      if (tb_top.u_dut.key_req_valid_i && tb_top.u_dut.key_req_ready_o &&
          tb_top.u_dut.key_req_cmd_i == 2'(KCMD_ZEROIZE)) begin
        zero_acc  = tb_top.ctl.cycle;
        zero_pend = 1'b1;
      end
      if (zero_pend && tb_top.u_dut.u_ctx.kop_zero && tb_top.u_dut.u_ctx.kop_ready) begin
        zero_op = 1'b1;
      end
      if (zero_op && tb_top.u_dut.u_ctx.kop_done) begin
        jice_probe::zero_lat.push_back(tb_top.ctl.cycle - zero_acc);
        zero_pend = 1'b0;
        zero_op   = 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (tb_top.u_dut.u_regs.u_cdc.dst_serve_q && tb_top.u_dut.u_regs.u_cdc.dst_ack_i &&
        !tb_top.u_dut.u_regs.u_cdc.dst_keep && tb_top.ctl.rst_n === 1'b1) begin
      jice_probe::n_cdc_drop++;
    end
    if (jice_probe::rd_on && tb_top.ctl.rst_n === 1'b1 && tb_top.u_dut.u_rdma.job_valid_i &&
        tb_top.u_dut.u_rdma.job_ready_o) begin
      jice_probe::rj_cyc.push_back(tb_top.ctl.cycle);
      jice_probe::rj_slot.push_back(int'(tb_top.u_dut.u_rdma.job_i.slot));
      jice_probe::rj_dst.push_back(64'(tb_top.u_dut.u_rdma.job_i.dst_ptr));
      jice_probe::rj_st.push_back(tb_top.u_dut.u_rdma.job_i.status);
    end
    if (jice_probe::on && tb_top.ctl.rst_n === 1'b1) begin
      if (tb_top.u_dut.u_fmt.tok_valid_o && tb_top.u_dut.u_fmt.tok_ready_i &&
          tb_top.u_dut.u_fmt.tok_o.comp.chan == CH_LA) begin
        jice_probe::ft_cyc.push_back(tb_top.ctl.cycle);
        jice_probe::ft_kind.push_back(tb_top.u_dut.u_fmt.tok_o.comp.kind);
        jice_probe::ft_slot.push_back(int'(tb_top.u_dut.u_fmt.tok_o.comp.slot));
        jice_probe::ft_blk.push_back(tb_top.u_dut.u_fmt.tok_o.block);
      end
      if (tb_top.u_dut.u_ghash.in_valid_i && tb_top.u_dut.u_ghash.in_i.chan == CH_LA) begin
        jice_probe::gh_cyc.push_back(tb_top.ctl.cycle);
        jice_probe::gh_kind.push_back(tb_top.u_dut.u_ghash.in_i.kind);
        jice_probe::gh_slot.push_back(int'(tb_top.u_dut.u_ghash.in_i.slot));
      end
      if (tb_top.u_dut.u_fmt.fld_valid_i && tb_top.u_dut.u_fmt.fld_ready_o) begin
        jice_probe::fd_cyc.push_back(tb_top.ctl.cycle);
        jice_probe::fd_fld.push_back(tb_top.u_dut.u_fmt.fld_i.fld);
        jice_probe::fd_slot.push_back(int'(tb_top.u_dut.u_fmt.fld_i.slot));
      end
      if (tb_top.u_dut.u_ghash.ivh_valid_i && tb_top.u_dut.u_ghash.ivh_ready_o) begin
        jice_probe::iv_take_cyc.push_back(tb_top.ctl.cycle);
        jice_probe::iv_take_slot.push_back(int'(tb_top.u_dut.u_ghash.ivh_slot_i));
      end
      if (tb_top.u_dut.u_ghash.ivh_done_o) begin
        jice_probe::iv_done_cyc.push_back(tb_top.ctl.cycle);
        jice_probe::iv_done_j0.push_back(tb_top.u_dut.u_ghash.ivh_j0_o);
      end
      if (tb_top.u_dut.u_ghash.u_ivh.sp_vld_o && tb_top.u_dut.u_ghash.u_ivh.sp_meta_o != 2'd2) begin
        jice_probe::iv_sp_cyc.push_back(tb_top.ctl.cycle);
      end
    end
  end

  // Key import: return tokens taken by the AES, and the key-load port's ready rising (the
  // sequencer back in idle after an import's imp_done_o).
  bit krdy_prev = 1'b0;
  always @(posedge clk_i) begin
    if (jice_probe::imp_on && tb_top.ctl.rst_n === 1'b1) begin
      if (tb_top.u_dut.u_fmt.tok_valid_o && tb_top.u_dut.u_fmt.tok_ready_i &&
          tb_top.u_dut.u_fmt.tok_o.comp.ret) begin
        jice_probe::ret_cyc.push_back(tb_top.ctl.cycle);
        jice_probe::ret_dir.push_back(tb_top.u_dut.u_fmt.tok_o.aes_dir);
        jice_probe::ret_chain.push_back(int'(tb_top.u_dut.u_fmt.tok_o.comp.chain));
      end
      if (tb_top.u_dut.key_req_ready_o === 1'b1 && !krdy_prev) begin
        jice_probe::krdy_cyc.push_back(tb_top.ctl.cycle);
      end
    end
    krdy_prev = (tb_top.u_dut.key_req_ready_o === 1'b1);
  end

  // Inline MACsec state traffic. A read accepted in t has its RX log lookup registered in
  // t + 1 ("Check stage and frame table", context read pipeline), recorded with the read.
  bit rd_prev = 1'b0;
  always @(posedge clk_i) begin
    if (jice_probe::il_on && tb_top.ctl.rst_n === 1'b1) begin
      if (rd_prev) begin
        jice_probe::look_hit.push_back(tb_top.u_dut.u_stream.u_state.u_check.rx_look_hit_i);
        jice_probe::look_ctx.push_back(int'(tb_top.u_dut.u_stream.u_state.u_check.look_ctx_o));
      end
      rd_prev = tb_top.u_dut.u_stream.u_state.u_check.rd_valid_i &&
          tb_top.u_dut.u_stream.u_state.u_check.rd_ready_i;
      if (rd_prev) begin
        jice_probe::rd_cyc.push_back(tb_top.ctl.cycle);
        jice_probe::rd_ctx.push_back(int'(tb_top.u_dut.u_stream.u_state.u_check.rd_idx_i));
      end
      if (tb_top.u_dut.u_stream.u_state.u_check.rx_push_i) begin
        jice_probe::push_cyc.push_back(tb_top.ctl.cycle);
        jice_probe::push_ctx.push_back(int'(tb_top.u_dut.u_stream.u_state.u_check.rx_push_ctx_i));
        jice_probe::push_val.push_back(64'(tb_top.u_dut.u_stream.u_state.u_check.rx_push_val_i));
      end
      if (tb_top.u_dut.u_stream.u_state.u_check.u_pnrec.in_valid_i) begin
        jice_probe::pr_in_cyc.push_back(tb_top.ctl.cycle);
        jice_probe::pr_in_idx.push_back(
            int'(tb_top.u_dut.u_stream.u_state.u_check.u_pnrec.in_idx_i));
        jice_probe::pr_in_ctx.push_back(
            int'(tb_top.u_dut.u_stream.u_state.u_check.u_pnrec.in_ctx_i));
      end
      if (tb_top.u_dut.u_stream.u_state.u_check.u_pnrec.rec_valid_o) begin
        jice_probe::pr_rec_cyc.push_back(tb_top.ctl.cycle);
        jice_probe::pr_rec_idx.push_back(
            int'(tb_top.u_dut.u_stream.u_state.u_check.u_pnrec.rec_idx_o));
      end
      if (tb_top.u_dut.u_ctx.il_upd_valid_i && tb_top.u_dut.u_ctx.il_upd_ready_o) begin
        jice_probe::upd_cyc.push_back(tb_top.ctl.cycle);
        jice_probe::upd_ctx.push_back(int'(tb_top.u_dut.u_ctx.il_upd_idx_i));
        jice_probe::upd_rx.push_back(tb_top.u_dut.u_ctx.il_upd_rx_i);
      end
      if (tb_top.u_dut.u_ctx.il_upd_done_o) jice_probe::upd_done_cyc.push_back(tb_top.ctl.cycle);
      if (tb_top.u_dut.u_ctx.kop_ins && tb_top.u_dut.u_ctx.kop_ready) begin
        jice_probe::ins_cyc.push_back(tb_top.ctl.cycle);
        jice_probe::ins_ctx.push_back(int'(tb_top.u_dut.u_ctx.kop_idx));
      end
      if (tb_top.u_dut.key_req_valid_i && tb_top.u_dut.key_req_ready_o) begin
        jice_probe::kacc_cyc.push_back(tb_top.ctl.cycle);
        jice_probe::kacc_cmd.push_back(int'(tb_top.u_dut.key_req_cmd_i));
        jice_probe::kacc_ctx.push_back(int'(tb_top.u_dut.key_req_ctx_i));
      end
    end else begin
      rd_prev = 1'b0;
    end
  end

endmodule : jice_tb_probe
