// jice_rdma_cfld: realigner of the read DMA's chain path (chain beats to dense chain items).
// Function: takes the chain beats in AR order (element FIFO; a request's beats are contiguous,
//           requests in AR order) and packs each field's bytes into 16-byte items with one
//           carry per chain (CHAINS x (128 + 4) bits of flops), so that a field continues
//           across requests of its chain (cont) whatever requests of other chains come in
//           between; a request with cont = 0 starts with an empty carry; fend = 1 flushes the
//           carry into a short last item. An SG entry request (sgl) uses a carry of its own
//           and leaves the chain's carry as it was. Exactly one item of each request has last:
//           its last data item, or an empty item (nbytes 0) when its last bytes stay in the
//           carry, or an error item (first non-OKAY beat; nbytes 0) after which the request's
//           other beats are dropped and the chain's carry is cleared. Stage 1 (control, 5-bit
//           arithmetic, the chain's byte count selected by the head's registered chain): total
//           t = k + n, rotate amount, masks, next k. Stage 2 (data): the beat rotated by a
//           16-way byte multiplexer, the chain's carry selected in parallel, a per-byte merge.
// Latency:  element FIFO head to crd_valid_o two cycles; one item per cycle sustained (an
//           element that gives two items holds stage 1 for one cycle).
// Handshakes: elements without backpressure (space_o gates the read engine, counting its
//           elements in flight); crd_valid_o/crd_o from registers, no backpressure.
`include "jice_assert.svh"

module jice_rdma_cfld #(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned CHAINS     = 16
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // elements and reorder-buffer data
    output logic                                     space_o,
    input  logic                    [           1:0] el_inflight_i,
    input  logic                                     el_valid_i,
    input  jice_rdma_pkg::el_kind_e                  el_kind_i,
    input  logic                                     el_first_i,
    input  logic                                     el_last_i,
    input  jice_rdma_pkg::chn_rec_t                  el_rec_i,
    input  logic                    [AXI_DATA_W-1:0] rob_data_i,
    input  logic                    [           1:0] rob_resp_i,
    // chain items (no backpressure)
    output logic                                     crd_valid_o,
    output jice_pkg::crd_item_t                      crd_o
);

  import jice_pkg::*;
  import jice_rdma_pkg::*;

  localparam int unsigned BB = AXI_DATA_W / 8;
  localparam int unsigned EDEPTH = 4;
  localparam int unsigned CW = (CHAINS > 1) ? $clog2(CHAINS) : 1;

  `JICE_STATIC_ASSERT(g_width_chk, (AXI_DATA_W == 64) || (AXI_DATA_W == 128),
                      "jice_rdma_cfld: AXI_DATA_W must be 64 or 128")
  `JICE_STATIC_ASSERT(g_chains_chk, (CHAINS >= 1) && (CHAINS <= MAX_CHAINS),
                      "jice_rdma_cfld: CHAINS must be 1..MAX_CHAINS")

  typedef struct packed {
    el_kind_e              kind;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic [CHAIN_W-1:0]    chain;
    fld_e                  fld;
    logic                  sgl;
    logic                  cont;
    logic                  fend;
    logic [LANE_W-1:0]     lo;
    logic [4:0]            n;      // bytes of the beat, 1..BB
    logic                  rf;     // first beat of the request
    logic                  rl;     // last beat of the request
  } elem_t;

  typedef enum logic {
    OP_DATA,  // merge the beat into the carry, maybe emit
    OP_ERR    // emit an error item
  } op_e;

  typedef struct packed {
    op_e                   op;
    logic [AXI_DATA_W-1:0] data;
    logic [CHAIN_W-1:0]    chain;
    fld_e                  fld;
    logic                  sgl;
    logic [3:0]            rot;     // rotate amount
    logic [15:0]           keep;    // byte p from the carry
    logic                  cadv;    // a block leaves the merged bytes: the carry is the rest
    logic                  emit1;   // emit an item from the merged bytes
    logic [15:0]           mask1;
    logic [4:0]            nb1;
    logic                  last1;
    logic                  end1;    // the item ends its field
    logic                  emit2;   // then a second item from the carry
    logic [15:0]           mask2;
    logic [4:0]            nb2;
    logic                  end2;
    status_e               status;
  } r1_t;

  elem_t el_in;
  elem_t head;
  logic head_vld;
  logic head_pop;
  logic [2:0] ecount;
  logic e_in_ready;
  logic [3:0] k_q[CHAINS];  // bytes in each chain's carry
  logic [127:0] carry_q[CHAINS];  // byte p at [8p+7:8p]
  logic [3:0] sk_q;  // bytes in the SG entry carry
  logic [127:0] scarry_q;
  logic drop_q;  // the rest of an errored request is dropped
  logic [3:0] k_cur;
  logic [3:0] k_eff;
  logic [4:0] t;
  logic fl;
  logic bad_beat;
  logic [CW-1:0] h_ci;  // chain index of the head, of stage 2
  logic [CW-1:0] r_ci;
  logic r1_vld_q;
  r1_t r1_q;
  r1_t r1_d;
  logic r1_second_q;
  logic r1_done;
  logic r1_free;
  logic r0_take;
  logic [127:0] carry_cur;
  logic [127:0] beat16;
  logic [127:0] rot16;
  logic [127:0] merged;
  logic [127:0] carry_new;
  logic carry_we;
  logic item_push;
  crd_item_t item;
  logic item_vld_q;
  crd_item_t item_q;

  // Byte-count masks: the first c bytes of a block.
  function automatic logic [15:0] lead_mask(logic [4:0] c);
    logic [15:0] m;
    for (int unsigned p = 0; p < 16; p++) begin
      m[p] = (5'(p) < c);
    end
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Element FIFO (the byte count of each beat is computed on the way in)
  // ---------------------------------------------------------------------------------------
  always_comb begin
    logic [LANE_W-1:0] lo;
    logic [LANE_W-1:0] hi;
    lo          = el_first_i ? el_rec_i.lo : '0;
    hi          = el_last_i ? el_rec_i.hi : LANE_W'(BB - 1);
    el_in       = '0;
    el_in.kind  = el_kind_i;
    el_in.data  = rob_data_i;
    el_in.resp  = rob_resp_i;
    el_in.chain = el_rec_i.chain;
    el_in.fld   = el_rec_i.fld;
    el_in.sgl   = el_rec_i.sgl;
    el_in.cont  = el_rec_i.cont;
    el_in.fend  = el_rec_i.fend;
    el_in.lo    = lo;
    el_in.n     = 5'(hi) - 5'(lo) + 5'd1;
    el_in.rf    = el_first_i && el_rec_i.rfirst;
    el_in.rl    = el_last_i && el_rec_i.rlast;
  end

  jice_fifo #(
      .WIDTH($bits(elem_t)),
      .DEPTH(EDEPTH),
      .RAM  (1'b0)
  ) u_elem (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (el_valid_i),
      .in_ready_o (e_in_ready),
      .in_data_i  (el_in),
      .out_valid_o(head_vld),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (ecount)
  );

  assign space_o  = (4'(ecount) + 4'(el_inflight_i)) < 4'(EDEPTH);

  // ---------------------------------------------------------------------------------------
  // Stage 1: control
  // ---------------------------------------------------------------------------------------
  assign h_ci     = CW'(head.chain);
  assign k_cur    = head.sgl ? sk_q : k_q[h_ci];
  // A request that starts a field (cont = 0), or an SG entry, starts with an empty carry.
  assign k_eff    = (head.rf && (head.sgl || !head.cont)) ? 4'd0 : k_cur;
  assign t        = 5'(k_eff) + head.n;
  assign fl       = head.rl && (head.fend || head.sgl);
  assign bad_beat = head.resp[1];
  assign r1_free  = !r1_vld_q || r1_done;
  assign r0_take  = head_vld && !drop_q && r1_free;
  assign head_pop = head_vld && (drop_q || r1_free);

  always_comb begin
    r1_d        = '0;
    r1_d.data   = head.data;
    r1_d.chain  = head.chain;
    r1_d.fld    = head.fld;
    r1_d.sgl    = head.sgl;
    r1_d.status = ST_OK;
    r1_d.rot    = k_eff - head.lo;
    r1_d.keep   = lead_mask(5'(k_eff));
    if (bad_beat) begin
      r1_d.op     = OP_ERR;
      r1_d.status = resp_status(head.resp);
    end else begin
      r1_d.op = OP_DATA;
      if (fl) begin
        // Field end: everything leaves, in one item or two (a block, then the rest).
        r1_d.cadv  = (t > 5'd16);
        r1_d.emit1 = 1'b1;
        r1_d.mask1 = (t >= 5'd16) ? 16'hffff : lead_mask(t);
        r1_d.nb1   = (t >= 5'd16) ? 5'd16 : t;
        r1_d.last1 = (t <= 5'd16);
        r1_d.end1  = (t <= 5'd16);
        r1_d.emit2 = (t > 5'd16);
        r1_d.mask2 = lead_mask(t - 5'd16);
        r1_d.nb2   = t - 5'd16;
        r1_d.end2  = 1'b1;
      end else if (head.rl) begin
        // Request end inside the field: a full block may leave; bytes that stay in the carry
        // give an empty last item (after the block, or alone).
        r1_d.cadv  = (t >= 5'd16);
        r1_d.emit1 = 1'b1;
        r1_d.mask1 = (t >= 5'd16) ? 16'hffff : 16'h0000;
        r1_d.nb1   = (t >= 5'd16) ? 5'd16 : 5'd0;
        r1_d.last1 = (t <= 5'd16);
        r1_d.emit2 = (t > 5'd16);
      end else begin
        r1_d.cadv  = (t >= 5'd16);
        r1_d.emit1 = (t >= 5'd16);
        r1_d.mask1 = 16'hffff;
        r1_d.nb1   = 5'd16;
      end
    end
  end

  // Byte counts: per chain, and of the SG entry carry. An error clears both.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < CHAINS; c++) k_q[c] <= '0;
      sk_q   <= '0;
      drop_q <= 1'b0;
    end else if (head_pop) begin
      if (drop_q) begin
        drop_q <= !head.rl;
      end else if (bad_beat) begin
        drop_q <= !head.rl;
        sk_q   <= '0;
        for (int unsigned c = 0; c < CHAINS; c++) begin
          if (h_ci == CW'(c)) k_q[c] <= '0;
        end
      end else if (head.sgl) begin
        sk_q <= fl ? 4'd0 : t[3:0];
      end else begin
        for (int unsigned c = 0; c < CHAINS; c++) begin
          if (h_ci == CW'(c)) k_q[c] <= fl ? 4'd0 : t[3:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: rotate, merge, emit
  // ---------------------------------------------------------------------------------------
  assign r_ci      = CW'(r1_q.chain);
  assign beat16    = 128'(r1_q.data);
  assign carry_cur = r1_q.sgl ? scarry_q : carry_q[r_ci];

  always_comb begin
    // The byte index wraps modulo 16 (the cast: the product with 8 is 32 bits wide).
    for (int unsigned p = 0; p < 16; p++) begin
      rot16[8*p+:8] = beat16[8*4'(4'(p)-r1_q.rot)+:8];
    end
    for (int unsigned p = 0; p < 16; p++) begin
      merged[8*p+:8] = r1_q.keep[p] ? carry_cur[8*p+:8] : rot16[8*p+:8];
    end
  end

  always_comb begin
    item       = '0;
    item.chain = r1_q.chain;
    item.fld   = r1_q.fld;
    item.sgl   = r1_q.sgl;
    item.err   = ST_OK;
    item_push  = 1'b0;
    r1_done    = 1'b0;
    if (r1_vld_q) begin
      if (r1_q.op == OP_ERR) begin
        item_push = 1'b1;
        item.err  = r1_q.status;
        item.last = 1'b1;
        r1_done   = 1'b1;
      end else if (r1_second_q) begin
        item_push   = 1'b1;
        item.nbytes = r1_q.nb2;
        item.last   = 1'b1;
        for (int unsigned p = 0; p < 16; p++) begin
          item.data[127-8*p-:8] = r1_q.mask2[p] ? carry_cur[8*p+:8] : 8'h00;
        end
        r1_done = 1'b1;
      end else begin
        item_push   = r1_q.emit1;
        item.nbytes = r1_q.nb1;
        item.last   = r1_q.last1;
        for (int unsigned p = 0; p < 16; p++) begin
          item.data[127-8*p-:8] = r1_q.mask1[p] ? merged[8*p+:8] : 8'h00;
        end
        r1_done = !r1_q.emit2;
      end
    end
  end

  // Carry: the rotated beat after a block has left (its wrapped bytes lead the next block),
  // else the merged bytes; written once per element, in its first stage-2 cycle.
  assign carry_we  = r1_vld_q && (r1_q.op == OP_DATA) && !r1_second_q;
  assign carry_new = r1_q.cadv ? rot16 : merged;

  always_ff @(posedge clk_i) begin
    if (carry_we && r1_q.sgl) begin
      scarry_q <= carry_new;
    end
    for (int unsigned c = 0; c < CHAINS; c++) begin
      if (carry_we && !r1_q.sgl && (r_ci == CW'(c))) begin
        carry_q[c] <= carry_new;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_vld_q    <= 1'b0;
      r1_second_q <= 1'b0;
    end else begin
      if (r1_free) begin
        r1_vld_q <= r0_take;
      end
      if (r1_done || !r1_vld_q) begin
        r1_second_q <= 1'b0;
      end else if ((r1_q.op == OP_DATA) && r1_q.emit2) begin
        r1_second_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r0_take) begin
      r1_q <= r1_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Item register
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_vld_q <= 1'b0;
    end else begin
      item_vld_q <= item_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_push) begin
      item_q <= item;
    end
  end

  assign crd_valid_o = item_vld_q;
  assign crd_o       = item_q;

  // The item ends its field (used by the assertions only).
  logic item_end;
  logic item_short;
  assign item_end   = r1_second_q ? r1_q.end2 : r1_q.end1;
  assign item_short = item_push && (item.err == ST_OK) && !item_end && (item.nbytes != 5'd16);

  logic unused_chk;
  assign unused_chk = ^{e_in_ready, head.kind, item_end, item_short};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT(elem_room_a, el_valid_i |-> ecount != 3'(EDEPTH))
  // The chain engine has no stop and no markers: every element is a beat.
  `JICE_ASSERT(elem_kind_a, el_valid_i |-> el_kind_i == EL_DATA)
  `JICE_ASSERT(chain_range_a, el_valid_i |-> int'(el_rec_i.chain) < CHAINS)
  `JICE_ASSERT(lanes_a, head_vld |-> (int'(head.lo) + int'(head.n)) <= BB)
  `JICE_ASSERT(beat_bytes_a, head_vld |-> (head.n != '0) && (int'(head.n) <= BB))
  // Items: a data item has 1..16 bytes; within a field every item but the field's last has
  // 16 bytes; an empty item is a request's last; an error item is a request's last.
  `JICE_ASSERT(item_bytes_a, item_push |-> item.nbytes <= 5'd16)
  `JICE_ASSERT(item_dense_a, item_short |-> (item.nbytes == '0) && item.last)
  `JICE_ASSERT(item_fend_a,
               item_push && (item.err == ST_OK) && item_end |-> (item.nbytes != '0) && item.last)
  `JICE_ASSERT(err_item_a, item_push && (item.err != ST_OK) |-> item.last && (item.nbytes == '0))
  `JICE_ASSERT(err_code_a, item_push |-> item.err inside {ST_OK, ST_RD_SLVERR, ST_RD_DECERR})
  `JICE_ASSERT(sgl_item_a,
               item_push && item.sgl && (item.err == ST_OK) |-> item.last && (item.nbytes == 5'd16))
  `JICE_ASSERT(second_a, r1_second_q |-> r1_vld_q && (r1_q.op == OP_DATA) && r1_q.emit2)
  `JICE_ASSERT_KNOWN(crd_valid_known_a, crd_valid_o)
  // A request with cont clears no carry; an error item clears the chain's carry count.
  `JICE_ASSERT(cont_keep_a, r0_take && head.rf && head.cont && !head.sgl |-> k_eff == k_cur)
`ifndef SYNTHESIS
  logic err_pop;  // an error beat leaves stage 1
  assign err_pop = head_pop && !drop_q && bad_beat;
  `JICE_ASSERT(err_clear_a, err_pop |=> (sk_q == '0) && (k_q[$past(h_ci)] == '0))
`endif
  // Multi-request fields: a request that continues a field with bytes in the carry; a field
  // end that gives two items; an empty last item of a request inside a field; an error item.
  `JICE_COVER(c_cont_carry, r0_take && head.rf && head.cont && !head.sgl && (k_cur != '0))
  `JICE_COVER(c_fend_two, r0_take && !bad_beat && fl && (t > 5'd16))
  `JICE_COVER(c_empty_last, item_push && item.last && (item.nbytes == '0) && (item.err == ST_OK))
  `JICE_COVER(c_err_item, item_push && (item.err != ST_OK))

endmodule : jice_rdma_cfld
