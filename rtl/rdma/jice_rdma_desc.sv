// jice_rdma_desc: descriptor prefetch of the read DMA.
// Function: request side: one burst per request on a 128-bit bus (cnt * 4 beats); on a 64-bit
//           bus bursts of up to two descriptors (16 beats), the second at address + 128 (the
//           request never crosses 4 KB, so only the low 12 bits change). Delivery side: the
//           beats of each descriptor, in AR order, concatenated with beat 0 in the low bits
//           (the record is little-endian); err = the first non-OKAY response of its beats.
// Latency:  request to candidate one cycle; last beat to drd_valid_o one cycle.
// Handshakes: drd_req valid/ready (ready while no request is being split); the candidate is
//           held until cand_take_i; drd_* valid/ready through a four-entry FIFO; space_o
//           tells the read engine that a descriptor in flight will fit.
`include "jice_assert.svh"

module jice_rdma_desc #(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned AXI_ADDR_W = 40
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // requests from sched
    input  logic                                             req_valid_i,
    output logic                                             req_ready_o,
    input  logic                     [jice_pkg::QUEUE_W-1:0] req_qid_i,
    input  logic                     [  jice_pkg::PTR_W-1:0] req_addr_i,
    input  logic                     [                  2:0] req_cnt_i,
    input  logic                     [                  2:0] req_prot_i,
    input  logic                     [                  3:0] req_cache_i,
    // AR candidate
    output logic                                             cand_valid_o,
    input  logic                                             cand_take_i,
    output jice_rdma_pkg::ar_cand_t                          cand_o,
    output jice_rdma_pkg::desc_rec_t                         rec_o,
    // elements of the read engine and reorder-buffer data
    output logic                                             space_o,
    input  logic                                             el_valid_i,
    input  jice_rdma_pkg::desc_rec_t                         el_rec_i,
    input  logic                     [       AXI_DATA_W-1:0] rob_data_i,
    input  logic                     [                  1:0] rob_resp_i,
    // descriptors to sched
    output logic                                             drd_valid_o,
    input  logic                                             drd_ready_i,
    output jice_pkg::desc_t                                  drd_desc_o,
    output jice_pkg::status_e                                drd_err_o,
    output logic                     [jice_pkg::QUEUE_W-1:0] drd_qid_o
);

  import jice_pkg::*;
  import jice_rdma_pkg::*;

  localparam int unsigned DBEATS = DESC_W / AXI_DATA_W;  // beats per descriptor
  localparam int unsigned DPB = 16 / DBEATS;  // descriptors per burst
  localparam int unsigned BTW = $clog2(DBEATS);
  localparam int unsigned OUTW = DESC_W + 8 + QUEUE_W;
  localparam int unsigned OUT_DEPTH = 4;

  `JICE_STATIC_ASSERT(g_width_chk, (AXI_DATA_W == 64) || (AXI_DATA_W == 128),
                      "jice_rdma_desc: AXI_DATA_W must be 64 or 128")

  typedef struct packed {
    desc_t              desc;
    status_e            err;
    logic [QUEUE_W-1:0] qid;
  } out_t;

  // Request split
  logic                  rq_vld_q;
  logic    [ ADDR_W-1:0] rq_addr_q;
  logic    [        2:0] rq_cnt_q;  // descriptors still to request
  logic    [QUEUE_W-1:0] rq_qid_q;
  logic    [        2:0] rq_prot_q;
  logic    [        3:0] rq_cache_q;
  logic    [        2:0] bcnt;  // descriptors of the offered burst
  logic                  take;
  // Assembly
  logic    [    BTW-1:0] beat_q;
  logic    [ DESC_W-1:0] asm_q;
  status_e               err_q;
  logic                  dlast;
  status_e               err_d;
  out_t                  out_in;
  out_t                  out_head;
  logic    [        2:0] out_cnt;
  logic                  out_in_ready;

  // ---------------------------------------------------------------------------------------
  // Request split
  // ---------------------------------------------------------------------------------------
  assign take         = cand_valid_o && cand_take_i;
  assign req_ready_o  = !rq_vld_q;
  assign bcnt         = (rq_cnt_q > 3'(DPB)) ? 3'(DPB) : rq_cnt_q;
  assign cand_valid_o = rq_vld_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_vld_q <= 1'b0;
    end else if (req_valid_i && req_ready_o) begin
      rq_vld_q <= (req_cnt_i != '0);
    end else if (take && (rq_cnt_q == bcnt)) begin
      rq_vld_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i && req_ready_o) begin
      rq_addr_q  <= ADDR_W'(req_addr_i[AXI_ADDR_W-1:0]);
      rq_cnt_q   <= req_cnt_i;
      rq_qid_q   <= req_qid_i;
      rq_prot_q  <= req_prot_i;
      rq_cache_q <= req_cache_i;
    end else if (take) begin
      rq_cnt_q        <= rq_cnt_q - bcnt;
      rq_addr_q[11:0] <= rq_addr_q[11:0] + 12'd128;
    end
  end

  always_comb begin
    cand_o        = '0;
    cand_o.marker = 1'b0;
    cand_o.addr   = rq_addr_q;
    cand_o.arlen  = 4'((32'(bcnt) * DBEATS) - 1);
    cand_o.prot   = rq_prot_q;
    cand_o.cache  = rq_cache_q;
    rec_o.qid     = rq_qid_q;
  end

  // ---------------------------------------------------------------------------------------
  // Assembly: beat k of a descriptor at bits [k*W +: W]
  // ---------------------------------------------------------------------------------------
  assign dlast = (beat_q == BTW'(DBEATS - 1));
  assign err_d = ((err_q == ST_OK) && rob_resp_i[1]) ? resp_status(rob_resp_i) : err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      err_q  <= ST_OK;
    end else if (el_valid_i) begin
      beat_q <= dlast ? '0 : beat_q + 1'b1;
      err_q  <= dlast ? ST_OK : err_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (el_valid_i) begin
      asm_q[beat_q*AXI_DATA_W+:AXI_DATA_W] <= rob_data_i;
    end
  end

  always_comb begin
    out_in.desc = asm_q;
    out_in.desc[DESC_W-1-:AXI_DATA_W] = rob_data_i;
    out_in.err = err_d;
    out_in.qid = el_rec_i.qid;
  end

  jice_fifo #(
      .WIDTH(OUTW),
      .DEPTH(OUT_DEPTH),
      .RAM  (1'b0)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (el_valid_i && dlast),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(drd_valid_o),
      .out_ready_i(drd_ready_i),
      .out_data_o (out_head),
      .count_o    (out_cnt)
  );

  // At most one descriptor completes within the read latency (a descriptor is at least four
  // beats), so two free entries are enough for what is in flight.
  assign space_o    = (out_cnt <= 3'(OUT_DEPTH - 2));
  assign drd_desc_o = out_head.desc;
  assign drd_err_o  = out_head.err;
  assign drd_qid_o  = out_head.qid;

  logic unused_chk;
  assign unused_chk = ^{out_in_ready, req_addr_i[jice_pkg::PTR_W-1:AXI_ADDR_W]};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_HS(req_hs_a, req_valid_i, req_ready_o, {req_qid_i, req_addr_i, req_cnt_i,
                                                       req_prot_i, req_cache_i})
  `JICE_ASSERT_HS(drd_hs_a, drd_valid_o, drd_ready_i, {drd_desc_o, drd_err_o, drd_qid_o})
  `JICE_ASSERT(cand_hold_a, cand_valid_o && !cand_take_i |=> cand_valid_o && $stable(cand_o))
  `JICE_ASSERT(req_cnt_a, req_valid_i |-> (req_cnt_i >= 3'd1) && (req_cnt_i <= 3'd4))
  `JICE_ASSERT(req_align_a, req_valid_i |-> req_addr_i[5:0] == '0)
  `JICE_ASSERT(req_page_a, req_valid_i |-> (7'(req_addr_i[11:6]) + 7'(req_cnt_i)) <= 7'd64)
  `JICE_ASSERT(out_room_a, el_valid_i && dlast |-> out_cnt != 3'(OUT_DEPTH))

endmodule : jice_rdma_desc
