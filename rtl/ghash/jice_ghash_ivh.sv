// jice_ghash_ivh: spare-lane users of the GHASH lanes: IV hash and multiplier side port.
// Function: IV hash: Y = (Y XOR X) * H over the padded IV blocks and the length block, Y = 0
//           at the start, J0 = the last Y (NIST SP 800-38D, section 7.1, step 2); H is H^1 of
//           the job slot ivh_slot_i, read from the job-slot RAM at the hash's first block.
//           One block register; a block issues when H is loaded and the previous block's
//           product is MUL_STAGES or more cycles old (its reduced value is forwarded in the
//           cycle it appears). Side port: a two-entry FIFO of (a, b) pairs; each product
//           a * b comes back on mul_rsp_o in request order. The two users share the spare
//           lane (lane 0 when the data stream leaves it free) by round robin. H, the
//           running value, J0 and side products are zeroed once used; the side FIFO zeroes
//           its words as they are popped.
// Latency:  spare-lane issue at t, result on sp_res at t+MUL_STAGES, registered outputs
//           (ivh_j0_o with the ivh_done_o pulse, mul_rsp_o with mul_rsp_valid_o) at
//           t+MUL_STAGES+1. ivh_ready_o and mul_ready_o come from registers.
// Handshakes: ivh_valid_i/ivh_ready_o and mul_valid_i/mul_ready_o valid/ready; ivh_done_o
//           and mul_rsp_valid_o one-cycle pulses without backpressure; rd_req_o held until
//           rd_gnt_i, the RAM data (h_load_i) the cycle after the grant.
`include "jice_assert.svh"

module jice_ghash_ivh #(
    parameter int unsigned MUL_STAGES = 2
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // IV-hash port
    input  logic                        ivh_valid_i,
    output logic                        ivh_ready_o,
    input  logic [jice_pkg::SLOT_W-1:0] ivh_slot_i,
    input  logic [               127:0] ivh_data_i,
    input  logic                        ivh_last_i,
    output logic                        ivh_done_o,
    output logic [               127:0] ivh_j0_o,
    // Multiplier side port
    input  logic                        mul_valid_i,
    output logic                        mul_ready_o,
    input  logic [               127:0] mul_a_i,
    input  logic [               127:0] mul_b_i,
    output logic                        mul_rsp_valid_o,
    output logic [               127:0] mul_rsp_o,
    // H read from the job-slot RAM
    output logic                        rd_req_o,
    output logic [jice_pkg::SLOT_W-1:0] rd_slot_o,
    input  logic                        rd_gnt_i,
    input  logic                        h_load_i,
    input  logic [               127:0] h_data_i,
    // Spare lane
    input  logic                        spare_free_i,
    output logic                        sp_vld_o,
    output logic [               127:0] sp_a_o,
    output logic [               127:0] sp_b_o,
    output logic [                 1:0] sp_meta_o,
    input  logic                        sp_res_vld_i,
    input  logic [                 1:0] sp_res_meta_i,
    input  logic [               127:0] sp_res_i
);

  import jice_pkg::*;

  localparam int unsigned BLK = 128;
  localparam int unsigned CNT_W = $clog2(MUL_STAGES + 1);
  localparam logic [CNT_W-1:0] CNT_READY = CNT_W'(MUL_STAGES);
  // Spare-lane user kinds carried beside the product
  localparam logic [1:0] SP_IV = 2'd0;  // IV block, not the last
  localparam logic [1:0] SP_IV_LAST = 2'd1;  // last block of the IV hash: J0
  localparam logic [1:0] SP_SIDE = 2'd2;  // side-port product
  localparam int unsigned SIDE_W = 2 * BLK;
  localparam int unsigned SIDE_DEPTH = 2;

  // ---------------------------------------------------------------------------------------
  // IV hash state
  // ---------------------------------------------------------------------------------------
  logic              busy_q;  // a hash is in progress (first block taken, J0 not out)
  logic              last_taken_q;  // its last block has been taken
  logic              blk_vld_q;
  logic [   BLK-1:0] blk_q;
  logic              blk_last_q;
  logic              blk_first_q;
  logic              rd_pend_q;
  logic              h_vld_q;
  logic [   BLK-1:0] h_q;
  logic [SLOT_W-1:0] slot_q;
  logic [ CNT_W-1:0] cnt_q;  // cycles since the last IV issue, saturating
  logic [   BLK-1:0] acc_q;
  logic              done_q;
  logic [   BLK-1:0] j0_q;
  logic              accept;
  logic              iv_req;
  logic              gnt_iv;
  logic              res_iv;
  logic              res_iv_last;

  assign ivh_ready_o = !blk_vld_q && !last_taken_q;
  assign accept      = ivh_valid_i && ivh_ready_o;
  assign iv_req      = blk_vld_q && h_vld_q && (blk_first_q || (cnt_q >= CNT_READY));
  assign res_iv      = sp_res_vld_i && (sp_res_meta_i == SP_IV);
  assign res_iv_last = sp_res_vld_i && (sp_res_meta_i == SP_IV_LAST);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      last_taken_q <= 1'b0;
      blk_vld_q    <= 1'b0;
      rd_pend_q    <= 1'b0;
      h_vld_q      <= 1'b0;
      cnt_q        <= CNT_READY;
      done_q       <= 1'b0;
    end else begin
      done_q <= res_iv_last;
      if (accept) begin
        blk_vld_q <= 1'b1;
      end else if (gnt_iv) begin
        blk_vld_q <= 1'b0;
      end
      if (accept && !busy_q) begin
        busy_q    <= 1'b1;
        rd_pend_q <= 1'b1;
        h_vld_q   <= 1'b0;
      end else begin
        if (rd_gnt_i) begin
          rd_pend_q <= 1'b0;
        end
        if (h_load_i) begin
          h_vld_q <= 1'b1;
        end
        if (res_iv_last) begin
          busy_q <= 1'b0;
        end
      end
      if (accept && ivh_last_i) begin
        last_taken_q <= 1'b1;
      end else if (res_iv_last) begin
        last_taken_q <= 1'b0;
      end
      if (gnt_iv) begin
        cnt_q <= CNT_W'(1);
      end else if (cnt_q < CNT_READY) begin
        cnt_q <= cnt_q + CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      blk_q       <= ivh_data_i;
      blk_last_q  <= ivh_last_i;
      blk_first_q <= !busy_q;
    end
    if (accept && !busy_q) begin
      slot_q <= ivh_slot_i;
    end
  end

  // H, the running value and J0 are written with zeros once used: H and the running value
  // at the hash's last product, J0 in the cycle after its ivh_done_o pulse (the formatter
  // takes it with the pulse). The next hash loads H only after its first block is taken,
  // at least one cycle after the last product.
  always_ff @(posedge clk_i) begin
    if (h_load_i) begin
      h_q <= h_data_i;
    end else if (res_iv_last) begin
      h_q <= '0;
    end
    if (res_iv) begin
      acc_q <= sp_res_i;
    end else if (res_iv_last) begin
      acc_q <= '0;
    end
    if (res_iv_last) begin
      j0_q <= sp_res_i;
    end else if (done_q) begin
      j0_q <= '0;
    end
  end

  assign rd_req_o   = rd_pend_q;
  assign rd_slot_o  = slot_q;
  assign ivh_done_o = done_q;
  assign ivh_j0_o   = j0_q;

  // Operand: the block, XOR the previous product (forwarded in the cycle it appears).
  logic [BLK-1:0] iv_y;
  logic [BLK-1:0] iv_a;
  assign iv_y = res_iv ? sp_res_i : acc_q;
  assign iv_a = blk_first_q ? blk_q : (blk_q ^ iv_y);

  // ---------------------------------------------------------------------------------------
  // Side port FIFO and response register
  // ---------------------------------------------------------------------------------------
  logic              side_vld;
  logic [SIDE_W-1:0] side_data;
  logic              gnt_side;
  logic              rsp_vld_q;
  logic [   BLK-1:0] rsp_q;

  jice_fifo #(
      .WIDTH(SIDE_W),
      .DEPTH(SIDE_DEPTH),
      .RAM(1'b0),
      .CLEAR_ON_POP(1'b1)
  ) u_side_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (mul_valid_i),
      .in_ready_o (mul_ready_o),
      .in_data_i  ({mul_a_i, mul_b_i}),
      .out_valid_o(side_vld),
      .out_ready_i(gnt_side),
      .out_data_o (side_data),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_vld_q <= 1'b0;
    end else begin
      rsp_vld_q <= sp_res_vld_i && (sp_res_meta_i == SP_SIDE);
    end
  end

  // The H-power unit takes the product with its valid; zeros follow unless a new one does.
  always_ff @(posedge clk_i) begin
    if (sp_res_vld_i && (sp_res_meta_i == SP_SIDE)) begin
      rsp_q <= sp_res_i;
    end else if (rsp_vld_q) begin
      rsp_q <= '0;
    end
  end

  assign mul_rsp_valid_o = rsp_vld_q;
  assign mul_rsp_o       = rsp_q;

  // ---------------------------------------------------------------------------------------
  // Spare-lane round robin: the turn passes to the other user after a grant while both wait
  // ---------------------------------------------------------------------------------------
  logic turn_side_q;

  assign gnt_iv   = spare_free_i && iv_req && (!side_vld || !turn_side_q);
  assign gnt_side = spare_free_i && side_vld && (!iv_req || turn_side_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_side_q <= 1'b0;
    end else if (gnt_iv && side_vld) begin
      turn_side_q <= 1'b1;
    end else if (gnt_side && iv_req) begin
      turn_side_q <= 1'b0;
    end
  end

  assign sp_vld_o  = gnt_iv || gnt_side;
  assign sp_a_o    = gnt_iv ? iv_a : side_data[SIDE_W-1:BLK];
  assign sp_b_o    = gnt_iv ? h_q : side_data[BLK-1:0];
  assign sp_meta_o = gnt_iv ? (blk_last_q ? SP_IV_LAST : SP_IV) : SP_SIDE;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_STATIC_ASSERT(g_stages_chk, (MUL_STAGES >= 1) && (MUL_STAGES <= jice_pkg::MAX_LANES),
                      "jice_ghash_ivh: MUL_STAGES must be 1 to MAX_LANES")

  `JICE_ASSERT_HS(a_ivh_hs, ivh_valid_i, ivh_ready_o, {ivh_slot_i, ivh_data_i, ivh_last_i})
  `JICE_ASSERT_HS(a_mul_hs, mul_valid_i, mul_ready_o, {mul_a_i, mul_b_i})
  // The slot of an IV hash is held for the whole hash.
  `JICE_ASSERT(a_ivh_slot_held, ivh_valid_i && busy_q |-> (ivh_slot_i == slot_q))
  `JICE_ASSERT_ONEHOT0(a_spare_onehot, {gnt_iv, gnt_side})
  `JICE_ASSERT(a_done_in_hash, res_iv_last |-> busy_q && last_taken_q)
  `JICE_ASSERT(a_rd_gnt_pending, rd_gnt_i |-> rd_pend_q)
  // H is never loaded in the cycle of a hash's last product (the clear would lose it), and
  // once a hash has ended nothing of it stays.
  `JICE_ASSERT(a_h_load_not_last, h_load_i |-> !res_iv_last)
  `JICE_ASSERT(a_hash_cleared, res_iv_last |=> (h_q == '0) && (acc_q == '0))
  `JICE_ASSERT(a_j0_cleared, done_q && !res_iv_last |=> (j0_q == '0))
  `JICE_ASSERT(a_rsp_cleared,
               rsp_vld_q && !(sp_res_vld_i && (sp_res_meta_i == SP_SIDE)) |=> (rsp_q == '0))
  `JICE_ASSERT_KNOWN(a_out_known, {ivh_ready_o, ivh_done_o, mul_ready_o, mul_rsp_valid_o, sp_vld_o,
                                   rd_req_o})

`ifndef SYNTHESIS
  // No starvation: a waiting user gets the spare lane within 6 cycles (the data stream uses
  // lane 0 in at most two consecutive cycles, and the other user may take one free cycle);
  // the H read gets the RAM port within 4 cycles.
  logic [3:0] side_wait_q;
  logic [3:0] iv_wait_q;
  logic [3:0] rd_wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_wait_q <= '0;
      iv_wait_q   <= '0;
      rd_wait_q   <= '0;
    end else begin
      side_wait_q <= (side_vld && !gnt_side) ? side_wait_q + 4'd1 : '0;
      iv_wait_q   <= (iv_req && !gnt_iv) ? iv_wait_q + 4'd1 : '0;
      rd_wait_q   <= (rd_pend_q && !rd_gnt_i) ? rd_wait_q + 4'd1 : '0;
    end
  end
  `JICE_ASSERT(a_side_no_starve, side_wait_q <= 4'd5)
  `JICE_ASSERT(a_iv_no_starve, iv_wait_q <= 4'd5)
  `JICE_ASSERT(a_rd_no_starve, rd_wait_q <= 4'd4)
`endif

endmodule : jice_ghash_ivh
