// jice_stream_split: field split of inline frames into A, P (C) and ICV items, realigned into
//           16-byte blocks.
// Function: a byte queue of QB_N blocks of 16 bytes. Write side: each beat is written in one
//           cycle; every region (A, then P) starts at a fresh block, so a beat that holds the
//           end of A writes its A bytes at the write position and its P bytes from byte 0 of
//           the next block; per block one byte rotation (16:1 per byte lane, two levels of
//           4:1) from registered amounts. Read side: the head block of the current region is
//           released as an item when complete, or when its region or the body ends in it; on
//           receive (not bypass) a byte is released only with 16 more frame bytes behind it
//           or after tlast, and the ICV (the last 16 bytes, from a sliding 16-byte register)
//           follows the body as the frame's fin item. A short receive frame (L < 16) gives
//           only an ICV item with nbytes = L and zero data. The write side may run one frame
//           ahead of the read side.
// Latency:  a beat taken in cycle t can complete an item decided in t + 1, on item_o from
//           t + 2. One item per cycle; len_* in the cycle after the frame's last beat.
// Handshakes: beat_valid_i/beat_ready_o (beat_ready_o from registers and the head beat);
//           item_valid_o/item_ready_i through a jice_skid (the release decision sees only
//           the skid's registered ready); len_valid_o a pulse.
`include "jice_assert.svh"

module jice_stream_split
  import jice_pkg::*;
  import jice_stream_pkg::*;
#(
    parameter int unsigned STRM_DATA_W = 128
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // beats of the ingress head; a first beat only with the admission's first_ok
    input  logic                    beat_valid_i,
    output logic                    beat_ready_o,
    input  il_beat_t                beat_i,
    input  logic     [  SLOT_W-1:0] beat_slot_i,   // slot of a first beat's frame
    // items to the token generator
    output logic                    item_valid_o,
    input  logic                    item_ready_i,
    output il_item_t                item_o,
    // frame length to the frame table, in the cycle after the frame's last beat
    output logic                    len_valid_o,
    output logic     [  SLOT_W-1:0] len_slot_o,
    output logic     [IL_LEN_W-1:0] len_bytes_o
);

  localparam int unsigned B = STRM_DATA_W / 8;  // bytes per beat
  localparam int unsigned QB_N = 4;  // queue blocks
  localparam int unsigned QB_W = 2;
  localparam int unsigned FREE_W = 3;  // 0..QB_N
  localparam int unsigned REL_W = 8;  // releasable bytes, signed: -16 .. 64
  localparam logic [FREE_W-1:0] QB_ALL = FREE_W'(QB_N);
  localparam logic signed [REL_W-1:0] REL_RX_INIT = -REL_W'(IL_ICV_BYTES);
  localparam logic signed [REL_W-1:0] REL_16 = REL_W'(BLK_BYTES);
  localparam logic [NBYTES_W-1:0] NB_16 = NBYTES_W'(BLK_BYTES);

  `JICE_STATIC_ASSERT(g_width_chk, (STRM_DATA_W == 64) || (STRM_DATA_W == 128),
                      "jice_stream_split: STRM_DATA_W must be 64 or 128")
  `JICE_STATIC_ASSERT(g_qb_chk, QB_N == (1 << QB_W), "jice_stream_split: QB_N is 2^QB_W")

  typedef enum logic [1:0] {
    RS_A   = 2'd0,  // A blocks
    RS_P   = 2'd1,  // P blocks
    RS_ICV = 2'd2   // body released, the ICV item is due (receive)
  } rd_state_e;

  typedef logic [BLK_BYTES-1:0][7:0] blk_t;

  // ---------------------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------------------
  blk_t q_q[QB_N];  // byte queue
  logic take;
  logic starting;

  // write side: the frame being written (W frame)
  logic w_act_q;  // W frame partly written
  logic w_pend_q;  // W frame is not yet the read side's frame
  logic [QB_W-1:0] wblk_q;
  logic [3:0] wbyte_q;
  logic [NBYTES_W-1:0] wroom_q;  // 16 - wbyte_q
  logic w_reg_a_q;  // write side in region A
  logic [IL_ALEN_W-1:0] w_aleft_q;  // A bytes still to write
  logic [IL_ALEN_W-1:0] w_alen_q;
  logic w_a_all_q;
  logic w_rx_q;  // receive, not bypass: ICV held back
  logic [QB_W-1:0] w_sblk_q;  // first block of the W frame
  logic [SLOT_W-1:0] w_slot_q;
  logic signed [REL_W-1:0] w_rel_q;
  logic [FREE_W-1:0] w_nalloc_q;
  logic [IL_LEN_W-1:0] in_cnt_q;
  blk_t tail_q;  // last 16 bytes written (W frame)
  logic [FREE_W-1:0] free_q;

  // read side: the frame being released (R frame)
  logic r_act_q;
  rd_state_e r_state_q;
  logic [QB_W-1:0] rblk_q;
  logic [IL_ALEN_W-1:0] r_rem_q;  // A bytes left from the head block (region A)
  logic r_a_all_q;
  logic r_rx_q;
  logic [SLOT_W-1:0] r_slot_q;
  logic signed [REL_W-1:0] r_rel_q;  // releasable bytes from the head block
  logic r_last_q;  // the R frame's last beat is written
  blk_t r_icv_q;
  logic [IL_LEN_W-1:0] r_acnt_q;
  logic [IL_LEN_W-1:0] r_pcnt_q;
  logic [FREE_W-1:0] r_nalloc_q;

  // ---------------------------------------------------------------------------------------
  // Write side: the head beat's frame and its split
  // ---------------------------------------------------------------------------------------
  logic b_a_all;
  logic b_rx;
  logic cur_a_all;
  logic cur_rx;
  logic cur_reg_a;
  logic [IL_ALEN_W-1:0] cur_aleft;
  logic [NBYTES_W-1:0] n_w;
  logic in_a_lim;  // region A with a known end
  logic bnd;  // A ends inside this beat: A part and P part
  logic a_end;  // A ends in this beat (inside or at its end)
  logic [NBYTES_W-1:0] c0;  // bytes written through rotation 0
  logic sec;  // the beat writes into the next block too
  logic [FREE_W-1:0] alloc_inc;
  logic w_free;
  logic cap_ok;

  assign b_a_all      = (beat_i.sb.mode == MS_INTEGRITY) || (beat_i.sb.mode == MS_BYPASS);
  assign b_rx         = (beat_i.sb.dir == DIR_DEC) && (beat_i.sb.mode != MS_BYPASS);
  assign cur_a_all    = beat_i.first ? b_a_all : w_a_all_q;
  assign cur_rx       = beat_i.first ? b_rx : w_rx_q;
  assign cur_reg_a    = beat_i.first ? (b_a_all || (beat_i.alen != '0)) : w_reg_a_q;
  assign cur_aleft    = beat_i.first ? beat_i.alen : w_aleft_q;
  assign n_w          = beat_i.nbytes;
  assign in_a_lim     = cur_reg_a && !cur_a_all;
  assign bnd          = in_a_lim && (cur_aleft < IL_ALEN_W'(n_w));
  assign a_end        = in_a_lim && (cur_aleft <= IL_ALEN_W'(n_w));
  assign c0           = bnd ? NBYTES_W'(cur_aleft) : n_w;
  // A writes never cross a block (frames start at a block and A beats before the last are
  // full), so only a P part or a P beat writes the next block.
  assign sec          = bnd || (n_w > wroom_q);
  assign alloc_inc    = FREE_W'(wbyte_q == '0) + FREE_W'(sec);
  assign w_free       = !w_act_q && !w_pend_q;
  assign cap_ok       = (free_q >= alloc_inc);

  assign beat_ready_o = cap_ok && (beat_i.first ? w_free : 1'b1);
  assign take         = beat_valid_i && beat_ready_o;
  assign starting     = take && beat_i.first;

  // Rotations. Block wblk_q gets beat byte k at offset wbyte_q + k (rotation 0); in a beat
  // with the end of A the next block gets beat byte k >= cur_aleft at offset k - cur_aleft
  // (rotation 1), else the bytes of rotation 0 that wrap past offset 15.
  logic [QB_N-1:0] blk_b0;
  logic [QB_N-1:0] blk_b1;
  logic [BLK_BYTES-1:0] v0;  // beat bytes written through rotation 0
  logic [BLK_BYTES-1:0] v1;  // beat bytes of the P part
  logic [3:0] rot_amt[QB_N];  // offset of beat byte 0 in each block, modulo 16
  logic [BLK_BYTES-1:0] blk_src_v[QB_N];
  logic [BLK_BYTES-1:0] blk_win[QB_N];
  blk_t blk_data[QB_N];
  logic [BLK_BYTES-1:0] blk_we[QB_N];
  blk_t beat_bytes;

  always_comb begin
    for (int unsigned k = 0; k < BLK_BYTES; k++) begin
      beat_bytes[k] = (k < B) ? beat_i.data[BLK_W-1-8*k-:8] : 8'h00;
      v0[k]         = (k < 32'(c0));
      v1[k]         = (k >= 32'(cur_aleft)) && (k < 32'(n_w));
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < QB_N; b++) begin
      blk_b0[b]    = (QB_W'(b) == wblk_q);
      blk_b1[b]    = (QB_W'(b) == QB_W'(wblk_q + 1'b1));
      rot_amt[b]   = (blk_b1[b] && bnd) ? 4'(-cur_aleft[3:0]) : wbyte_q;
      blk_src_v[b] = (blk_b1[b] && bnd) ? v1 : v0;
      for (int unsigned j = 0; j < BLK_BYTES; j++) begin
        blk_win[b][j] = blk_b0[b] ? (j >= 32'(wbyte_q)) : blk_b1[b] && (bnd || (j < 32'(wbyte_q)));
      end
    end
  end

  // Byte lane j of block b takes beat byte (j - rot_amt[b]) mod 16.
  always_comb begin
    for (int unsigned b = 0; b < QB_N; b++) begin
      for (int unsigned j = 0; j < BLK_BYTES; j++) begin
        blk_data[b][j] = 8'h00;
        blk_we[b][j]   = 1'b0;
        for (int unsigned s = 0; s < BLK_BYTES; s++) begin
          if (rot_amt[b] == 4'(s)) begin
            blk_data[b][j] = beat_bytes[(j+BLK_BYTES-s)%BLK_BYTES];
            blk_we[b][j]   = take && blk_win[b][j] && blk_src_v[b][(j+BLK_BYTES-s)%BLK_BYTES];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < QB_N; b++) begin
      for (int unsigned j = 0; j < BLK_BYTES; j++) begin
        if (blk_we[b][j]) begin
          q_q[b][j] <= blk_data[b][j];
        end
      end
    end
  end

  // Sliding window of the last 16 frame bytes: byte i of (tail_q || beat) shifted by the
  // beat's length (16:1 per byte at 128 bits). On the last beat it is the ICV.
  blk_t tail_d;

  always_comb begin
    tail_d = tail_q;
    for (int unsigned s = 1; s <= B; s++) begin
      if (32'(n_w) == s) begin
        for (int unsigned i = 0; i < BLK_BYTES; i++) begin
          tail_d[i] = (i + s < BLK_BYTES) ? tail_q[(i+s)%BLK_BYTES] : beat_bytes[(i+s)%BLK_BYTES];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && cur_rx) begin
      tail_q <= tail_d;
    end
  end

  // Write position, region and counters of the W frame.
  logic [QB_W-1:0] wblk_d;
  logic [     3:0] wbyte_d;
  logic [     4:0] w_sum;
  logic [     3:0] p_part;  // bytes of the P part of a beat with the end of A

  assign w_sum  = {1'b0, wbyte_q} + n_w;
  assign p_part = 4'(n_w - NBYTES_W'(cur_aleft));

  always_comb begin
    wblk_d  = wblk_q;
    wbyte_d = wbyte_q;
    if (take) begin
      if (beat_i.last) begin
        // the next frame starts at a fresh block
        wblk_d  = wblk_q + QB_W'(1) + QB_W'(sec);
        wbyte_d = '0;
      end else if (bnd) begin
        wblk_d  = wblk_q + QB_W'(1);
        wbyte_d = p_part;
      end else if (a_end) begin
        // A ends with this beat: P starts at a fresh block
        wblk_d  = wblk_q + QB_W'(1);
        wbyte_d = '0;
      end else begin
        wblk_d  = wblk_q + QB_W'(w_sum[4]);
        wbyte_d = w_sum[3:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wblk_q  <= '0;
      wbyte_q <= '0;
      wroom_q <= NB_16;
    end else begin
      wblk_q  <= wblk_d;
      wbyte_q <= wbyte_d;
      wroom_q <= NB_16 - NBYTES_W'(wbyte_d);
    end
  end

  // Region and length of the W frame; in_len is the frame's length with this beat.
  logic [ IL_LEN_W-1:0] in_len;
  logic                 w_reg_a_d;
  logic [IL_ALEN_W-1:0] w_aleft_d;

  assign in_len    = (beat_i.first ? '0 : in_cnt_q) + IL_LEN_W'(n_w);
  assign w_reg_a_d = cur_reg_a && !a_end;
  assign w_aleft_d = a_end ? '0 : cur_aleft - IL_ALEN_W'(n_w);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_reg_a_q <= 1'b0;
      w_aleft_q <= '0;
      in_cnt_q  <= '0;
    end else if (take) begin
      w_reg_a_q <= w_reg_a_d;
      w_aleft_q <= w_aleft_d;
      in_cnt_q  <= in_len;
    end
  end

  // Static fields of the W frame, loaded with its first beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_alen_q  <= '0;
      w_a_all_q <= 1'b0;
      w_rx_q    <= 1'b0;
      w_sblk_q  <= '0;
      w_slot_q  <= '0;
    end else if (starting) begin
      w_alen_q  <= beat_i.alen;
      w_a_all_q <= b_a_all;
      w_rx_q    <= b_rx;
      w_sblk_q  <= wblk_q;
      w_slot_q  <= beat_slot_i;
    end
  end

  // Frame length to the frame table.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_valid_o <= 1'b0;
    end else begin
      len_valid_o <= take && beat_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && beat_i.last) begin
      len_slot_o  <= beat_i.first ? beat_slot_i : w_slot_q;
      len_bytes_o <= in_len;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read side: release decision for the head block
  // ---------------------------------------------------------------------------------------
  blk_t                        hb;  // head block
  logic                        body;
  logic                        rem_lim;  // region A ends within the head block
  logic                        rel_pos;
  logic                        rel_ge16;
  logic                        rel_gt16;
  logic                        rel_ge_rem;
  logic                        rel_gt_rem;
  logic                        b_rdy;  // the head block can be released
  logic                        b_reg_end;  // it ends region A
  logic                        b_body_end;  // it ends the body
  logic                        b_empty;  // no body byte is left (receive: the ICV is due)
  logic        [ NBYTES_W-1:0] b_n;
  logic                        b_n_rem;  // the block is the rest of region A
  logic                        b_n_rel;  // the block is the rest of the body
  logic        [BLK_BYTES-1:0] b_mask;
  logic        [BLK_BYTES-1:0] m_rem;
  logic        [BLK_BYTES-1:0] m_rel;
  logic signed [    REL_W-1:0] rem_s;
  logic                        icv_go;
  logic                        fire_b;  // a body item is released this cycle
  logic                        fire_i;  // the ICV item is released this cycle
  logic                        out_free;
  logic                        done;  // the R frame's last item is released
  il_item_t                    item_in;

  assign hb         = q_q[rblk_q];
  assign body       = r_act_q && ((r_state_q == RS_A) || (r_state_q == RS_P));
  assign rem_lim    = (r_state_q == RS_A) && !r_a_all_q && (r_rem_q <= IL_ALEN_W'(BLK_BYTES));
  assign rem_s      = REL_W'(r_rem_q[NBYTES_W-1:0]);
  assign rel_pos    = (r_rel_q > 0);
  assign rel_ge16   = (r_rel_q >= REL_16);
  assign rel_gt16   = (r_rel_q > REL_16);
  assign rel_ge_rem = (r_rel_q >= rem_s);
  assign rel_gt_rem = (r_rel_q > rem_s);

  always_comb begin
    for (int unsigned j = 0; j < BLK_BYTES; j++) begin
      m_rem[j] = (j < 32'(r_rem_q[NBYTES_W-1:0]));
      m_rel[j] = (j < 32'(r_rel_q[NBYTES_W-1:0]));
    end
  end

  // Block size: 16, the rest of region A (rem) or the rest of the body (rel, after tlast).
  always_comb begin
    b_rdy      = 1'b0;
    b_reg_end  = 1'b0;
    b_body_end = 1'b0;
    b_empty    = 1'b0;
    b_n        = NB_16;
    b_n_rem    = 1'b0;
    b_n_rel    = 1'b0;
    b_mask     = '1;
    if (!r_last_q) begin
      if (rem_lim) begin
        b_rdy     = rel_ge_rem;
        b_reg_end = 1'b1;
        b_n       = r_rem_q[NBYTES_W-1:0];
        b_n_rem   = 1'b1;
        b_mask    = m_rem;
      end else begin
        b_rdy = rel_ge16;
      end
    end else if (!rel_pos) begin
      b_empty = 1'b1;
    end else if (rem_lim && rel_ge_rem) begin
      b_rdy      = 1'b1;
      b_reg_end  = 1'b1;
      b_body_end = !rel_gt_rem;
      b_n        = r_rem_q[NBYTES_W-1:0];
      b_n_rem    = 1'b1;
      b_mask     = m_rem;
    end else if (!rem_lim && rel_ge16) begin
      b_rdy      = 1'b1;
      b_body_end = !rel_gt16;
    end else begin
      b_rdy      = 1'b1;
      b_body_end = 1'b1;
      b_n        = r_rel_q[NBYTES_W-1:0];
      b_n_rel    = 1'b1;
      b_mask     = m_rel;
    end
  end

  assign icv_go = r_act_q && r_rx_q && r_last_q && ((body && b_empty) || (r_state_q == RS_ICV));
  assign fire_b = out_free && body && b_rdy;
  assign fire_i = out_free && icv_go;
  assign done   = fire_i || (fire_b && b_body_end && !r_rx_q);

  // Byte counts with this cycle's block, from sums formed beside the release decision.
  logic [IL_LEN_W-1:0] acnt_16;
  logic [IL_LEN_W-1:0] acnt_rem;
  logic [IL_LEN_W-1:0] acnt_rel;
  logic [IL_LEN_W-1:0] pcnt_16;
  logic [IL_LEN_W-1:0] pcnt_rel;
  logic [IL_LEN_W-1:0] acnt_n;
  logic [IL_LEN_W-1:0] pcnt_n;

  assign acnt_16  = r_acnt_q + IL_LEN_W'(BLK_BYTES);
  assign acnt_rem = r_acnt_q + IL_LEN_W'(r_rem_q[NBYTES_W-1:0]);
  assign acnt_rel = r_acnt_q + IL_LEN_W'(r_rel_q[NBYTES_W-1:0]);
  assign pcnt_16  = r_pcnt_q + IL_LEN_W'(BLK_BYTES);
  assign pcnt_rel = r_pcnt_q + IL_LEN_W'(r_rel_q[NBYTES_W-1:0]);
  assign acnt_n   = b_n_rel ? acnt_rel : (b_n_rem ? acnt_rem : acnt_16);
  assign pcnt_n   = b_n_rel ? pcnt_rel : pcnt_16;

  // Item: a body block masked to its length, or the ICV.
  always_comb begin
    item_in      = '0;
    item_in.slot = r_slot_q;
    if (fire_i) begin
      item_in.kind = IT_ICV;
      for (int unsigned j = 0; j < BLK_BYTES; j++) begin
        item_in.data[BLK_W-1-8*j-:8] = (r_rel_q >= 0) ? r_icv_q[j] : 8'h00;
      end
      item_in.nbytes  = (r_rel_q < 0) ? {1'b0, r_rel_q[3:0]} : NB_16;
      item_in.fin     = 1'b1;
      item_in.a_bytes = r_acnt_q;
      item_in.p_bytes = r_pcnt_q;
    end else begin
      item_in.kind = (r_state_q == RS_A) ? IT_A : IT_P;
      for (int unsigned j = 0; j < BLK_BYTES; j++) begin
        item_in.data[BLK_W-1-8*j-:8] = b_mask[j] ? hb[j] : 8'h00;
      end
      item_in.nbytes  = b_n;
      item_in.fin     = b_body_end && !r_rx_q;
      item_in.a_bytes = (r_state_q == RS_A) ? acnt_n : r_acnt_q;
      item_in.p_bytes = (r_state_q == RS_P) ? pcnt_n : r_pcnt_q;
    end
  end

  jice_skid #(
      .WIDTH($bits(il_item_t))
  ) u_item_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fire_b || fire_i),
      .in_ready_o (out_free),
      .in_data_i  (item_in),
      .out_valid_o(item_valid_o),
      .out_ready_i(item_ready_i),
      .out_data_o (item_o)
  );

  // ---------------------------------------------------------------------------------------
  // Frame hand-over between the write and read sides
  // ---------------------------------------------------------------------------------------
  logic r_switch;  // the read side takes a new frame (or goes idle) at this edge
  logic sw_from_w;  // ... the pending W frame
  logic sw_from_beat;  // ... the frame whose first beat is taken now
  logic w_to_r;  // this cycle's beat belongs to the R frame of the next cycle

  assign r_switch     = done || !r_act_q;
  assign sw_from_w    = r_switch && w_pend_q;
  assign sw_from_beat = r_switch && !w_pend_q && starting;
  assign w_to_r       = (w_act_q && !w_pend_q) || sw_from_w || sw_from_beat;

  // Write side frame state: W frame active and pending, its releasable bytes and blocks.
  logic                     w_act_d;
  logic                     w_pend_d;
  logic signed [ REL_W-1:0] w_rel_d;
  logic        [FREE_W-1:0] w_nalloc_d;
  logic signed [ REL_W-1:0] rel_init;  // releasable bytes of a new frame before its first beat

  assign rel_init = b_rx ? REL_RX_INIT : '0;

  always_comb begin
    w_act_d = w_act_q;
    if (take) begin
      w_act_d = !beat_i.last;
    end
  end

  always_comb begin
    w_pend_d = w_pend_q;
    if (starting) begin
      w_pend_d = !sw_from_beat;
    end else if (sw_from_w) begin
      w_pend_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_act_q    <= 1'b0;
      w_pend_q   <= 1'b0;
      w_rel_q    <= '0;
      w_nalloc_q <= '0;
    end else begin
      w_act_q    <= w_act_d;
      w_pend_q   <= w_pend_d;
      w_rel_q    <= w_rel_d;
      w_nalloc_q <= w_nalloc_d;
    end
  end

  // Byte and block counts of both frames. take comes late in the cycle (through the
  // admission's first_ok), so each count is formed for both outcomes from the early terms
  // and take selects one: "_nt" as if no beat is taken, "_tk" as if the head beat is taken.
  logic                     sw_beat_tk;  // sw_from_beat if the beat is taken
  logic                     w_to_r_tk;  // w_to_r if the beat is taken
  logic                     w_to_r_nt;
  logic signed [ REL_W-1:0] r_rel_nt;
  logic signed [ REL_W-1:0] r_rel_tk;
  logic signed [ REL_W-1:0] r_rel_d;
  logic        [FREE_W-1:0] r_nalloc_nt;
  logic        [FREE_W-1:0] r_nalloc_tk;
  logic        [FREE_W-1:0] r_nalloc_d;
  logic        [FREE_W-1:0] w_nalloc_nt;
  logic        [FREE_W-1:0] w_nalloc_tk;
  logic signed [ REL_W-1:0] w_rel_tk;
  logic        [FREE_W-1:0] free_nt;
  logic        [FREE_W-1:0] free_tk;
  logic        [FREE_W-1:0] free_d;
  logic                     w_in_r;  // this cycle's beat is counted in the R frame

  assign sw_beat_tk = r_switch && !w_pend_q && beat_i.first;
  assign w_to_r_nt  = (w_act_q && !w_pend_q) || sw_from_w;
  assign w_to_r_tk  = w_to_r_nt || sw_beat_tk;
  assign w_in_r     = take && w_to_r;

  // Releasable bytes after this cycle's block, from differences formed beside the release
  // decision: 16 or the rest of region A taken, or the body's rest (nothing left).
  logic signed [REL_W-1:0] rel_m16;
  logic signed [REL_W-1:0] rel_mrem;
  logic signed [REL_W-1:0] rel_left;

  assign rel_m16  = r_rel_q - REL_16;
  assign rel_mrem = r_rel_q - rem_s;
  assign rel_left = b_n_rel ? '0 : (b_n_rem ? rel_mrem : rel_m16);

  // R frame: the frame taken over, or the current one less this cycle's release.
  always_comb begin
    if (sw_from_w) begin
      r_rel_nt    = w_rel_q;
      r_nalloc_nt = w_nalloc_q;
    end else if (r_switch) begin
      r_rel_nt    = '0;
      r_nalloc_nt = '0;
    end else begin
      r_rel_nt    = fire_b ? rel_left : r_rel_q;
      r_nalloc_nt = r_nalloc_q - FREE_W'(fire_b);
    end
  end

  // ... plus the beat when it belongs to the R frame (a new frame starts from rel_init).
  always_comb begin
    r_rel_tk    = r_rel_nt;
    r_nalloc_tk = r_nalloc_nt;
    if (w_to_r_tk) begin
      r_rel_tk    = (sw_beat_tk ? rel_init : r_rel_nt) + REL_W'(n_w);
      r_nalloc_tk = (sw_beat_tk ? '0 : r_nalloc_nt) + alloc_inc;
    end
  end

  // W frame: its blocks move to the R frame when the read side takes it over.
  always_comb begin
    w_nalloc_nt = w_to_r_nt ? '0 : w_nalloc_q;
    w_nalloc_tk = '0;
    w_rel_tk    = w_rel_q;
    if (!w_to_r_tk) begin
      w_nalloc_tk = (beat_i.first ? '0 : w_nalloc_q) + alloc_inc;
      w_rel_tk    = (beat_i.first ? rel_init : w_rel_q) + REL_W'(n_w);
    end
  end

  assign free_nt    = QB_ALL - r_nalloc_nt - w_nalloc_nt;
  assign free_tk    = QB_ALL - r_nalloc_tk - w_nalloc_tk;

  assign r_rel_d    = take ? r_rel_tk : r_rel_nt;
  assign r_nalloc_d = take ? r_nalloc_tk : r_nalloc_nt;
  assign w_nalloc_d = take ? w_nalloc_tk : w_nalloc_nt;
  assign w_rel_d    = take ? w_rel_tk : w_rel_q;
  assign free_d     = take ? free_tk : free_nt;

  // Read side frame state: active, region, last beat written.
  logic      r_act_d;
  rd_state_e r_state_d;
  logic      r_last_d;

  always_comb begin
    r_act_d   = r_act_q;
    r_state_d = r_state_q;
    r_last_d  = r_last_q;
    if (sw_from_w) begin
      r_act_d   = 1'b1;
      r_state_d = (w_a_all_q || (w_alen_q != '0)) ? RS_A : RS_P;
      r_last_d  = !w_act_q || (take && beat_i.last);
    end else if (sw_from_beat) begin
      r_act_d   = 1'b1;
      r_state_d = cur_reg_a ? RS_A : RS_P;
      r_last_d  = beat_i.last;
    end else if (r_switch) begin
      r_act_d  = 1'b0;
      r_last_d = 1'b0;
    end else begin
      r_last_d = r_last_q || (w_in_r && beat_i.last);
      if (fire_b && b_body_end) begin
        r_state_d = RS_ICV;
      end else if (fire_b && b_reg_end) begin
        r_state_d = RS_P;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_act_q    <= 1'b0;
      r_state_q  <= RS_A;
      r_last_q   <= 1'b0;
      r_rel_q    <= '0;
      r_nalloc_q <= '0;
      free_q     <= QB_ALL;
    end else begin
      r_act_q    <= r_act_d;
      r_state_q  <= r_state_d;
      r_last_q   <= r_last_d;
      r_rel_q    <= r_rel_d;
      r_nalloc_q <= r_nalloc_d;
      free_q     <= free_d;
    end
  end

  // Head block, region A bytes left and item byte counts of the R frame.
  logic [     QB_W-1:0] rblk_d;
  logic [IL_ALEN_W-1:0] r_rem_d;
  logic [ IL_LEN_W-1:0] r_acnt_d;
  logic [ IL_LEN_W-1:0] r_pcnt_d;

  always_comb begin
    rblk_d   = rblk_q;
    r_rem_d  = r_rem_q;
    r_acnt_d = r_acnt_q;
    r_pcnt_d = r_pcnt_q;
    if (sw_from_w || sw_from_beat) begin
      rblk_d   = sw_from_w ? w_sblk_q : wblk_q;
      r_rem_d  = sw_from_w ? w_alen_q : beat_i.alen;
      r_acnt_d = '0;
      r_pcnt_d = '0;
    end else if (fire_b) begin
      rblk_d = rblk_q + QB_W'(1);
      if (r_state_q == RS_A) begin
        // after a block of 16 the rest of A is rem - 16; after the last A block none is left
        r_rem_d  = (b_n_rem || b_n_rel) ? '0 : r_rem_q - IL_ALEN_W'(BLK_BYTES);
        r_acnt_d = acnt_n;
      end else begin
        r_pcnt_d = pcnt_n;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rblk_q   <= '0;
      r_rem_q  <= '0;
      r_acnt_q <= '0;
      r_pcnt_q <= '0;
    end else begin
      rblk_q   <= rblk_d;
      r_rem_q  <= r_rem_d;
      r_acnt_q <= r_acnt_d;
      r_pcnt_q <= r_pcnt_d;
    end
  end

  // Static fields of the R frame, loaded when it is taken over.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_a_all_q <= 1'b0;
      r_rx_q    <= 1'b0;
      r_slot_q  <= '0;
    end else if (sw_from_w) begin
      r_a_all_q <= w_a_all_q;
      r_rx_q    <= w_rx_q;
      r_slot_q  <= w_slot_q;
    end else if (sw_from_beat) begin
      r_a_all_q <= b_a_all;
      r_rx_q    <= b_rx;
      r_slot_q  <= beat_slot_i;
    end
  end

  // ICV of the R frame: from the window at its last beat, or the held window of a complete
  // pending frame when the read side takes it.
  always_ff @(posedge clk_i) begin
    if (w_in_r && cur_rx && beat_i.last) begin
      r_icv_q <= tail_d;
    end else if (sw_from_w && !w_act_q) begin
      r_icv_q <= tail_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(beat_valid_known_a, beat_valid_i)
  `JICE_ASSERT_KNOWN(beat_ctl_known_a,
                     beat_valid_i ? {beat_i.first, beat_i.last, beat_i.nbytes} : '0)
  `JICE_ASSERT_HS(beat_hs, beat_valid_i, beat_ready_o, {beat_i, beat_slot_i})
  `JICE_ASSERT_HS(item_hs, item_valid_o, item_ready_i, item_o)
  `JICE_ASSERT(beat_len_a, beat_valid_i |-> (beat_i.nbytes >= 1) && (32'(beat_i.nbytes) <= B))
  // Beats come in frames: a first beat only between frames, later beats inside one.
  `JICE_ASSERT(beat_first_a, take |-> (beat_i.first == !w_act_q))
  // Beats before the last are full; A parts never cross a block.
  `JICE_ASSERT(beat_full_a, take && !beat_i.last |-> (32'(beat_i.nbytes) == B))
  `JICE_ASSERT(a_part_a, take && in_a_lim |-> (32'(wbyte_q) + 32'(c0) <= BLK_BYTES))
  `JICE_ASSERT(frame_start_a, starting |-> (wbyte_q == '0))
  // Queue space: blocks of both frames never exceed the queue; releases only from held
  // blocks; the write side is at most one frame ahead.
  `JICE_ASSERT(alloc_a, (32'(r_nalloc_q) + 32'(w_nalloc_q) + 32'(free_q)) == QB_N)
  `JICE_ASSERT(release_held_a, fire_b |-> (r_nalloc_q != '0))
  `JICE_ASSERT(pend_a, w_pend_q |-> r_act_q)
  `JICE_ASSERT(w_r_a, w_act_q && !w_pend_q |-> r_act_q && !r_last_q)
  // A body block never waits for bytes that cannot come; TX frames end on a body block.
  `JICE_ASSERT(rel_range_a, r_act_q |-> (r_rel_q >= REL_RX_INIT) && (r_rel_q <= 64))
  `JICE_ASSERT(tx_empty_a, body && r_last_q && !r_rx_q |-> rel_pos)
  `JICE_ASSERT(rx_min_a, r_act_q && r_last_q && r_rx_q |-> (r_rel_q > REL_RX_INIT))
  `JICE_ASSERT(item_len_a, fire_b |-> (b_n != '0) && (b_n <= NB_16))

  // Cover points: the end of A inside a beat; a P beat across two blocks; the write side a
  // frame ahead; a beat refused for queue space; a body that ends inside region A (receive);
  // the ICV straight after the body's last block; a receive frame of fewer than 16 bytes.
  `JICE_COVER(c_a_end_in_beat, take && bnd)
  `JICE_COVER(c_p_cross, take && !bnd && sec)
  `JICE_COVER(c_frame_ahead, take && w_pend_q)
  `JICE_COVER(c_queue_full, beat_valid_i && !cap_ok)
  `JICE_COVER(c_rx_body_in_a, fire_b && b_body_end && r_rx_q && (r_state_q == RS_A) && !r_a_all_q)
  `JICE_COVER(c_icv_direct, fire_i && (r_state_q != RS_ICV) && (r_rel_q == '0))
  `JICE_COVER(c_rx_short, fire_i && (r_rel_q < 0))

endmodule : jice_stream_split
