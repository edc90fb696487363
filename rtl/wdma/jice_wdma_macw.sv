// jice_wdma_macw: detached intake and MAC writer of the write DMA.
// Function: takes the results of detached chain jobs, the tag unit's CMAC results (mres_i)
//           first, the chain unit's (cres_i) next, each only while the writer is free; a
//           CMAC result only once its slot's in-order part has passed (det_seen_i). A
//           result with ST_OK and nbytes > 0 (a CMAC generate) is written: its nbytes MAC
//           bytes go to the slot's DSTPTR (detached record, written at the job intake) in
//           single-beat bursts, one per bus word the bytes touch, WSTRB on the bytes only;
//           each burst takes a write ID, writes its ID record {slot, bytes, PH_TAG_WR} and
//           counts in the slot's outstanding count. The job enters the detached-done FIFO
//           with its last burst's ID; any other result enters it when taken.
// Latency:  result taken in cycle t: window formed at t+1, first burst offered at t+2 (a
//           free ID and an empty offer register), one burst per cycle after.
// Handshakes: mres_*, cres_* valid/ready (ready combinational from the writer's state and
//           the slot's det_seen); the burst offer (bst_*) is a register held until
//           bst_take_i; id_req_o is a state flop that claims the next free ID from the beat
//           engine; take_o, dd_valid_o and rec_we_o are pulses.
`include "jice_assert.svh"

module jice_wdma_macw #(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned AXI_ADDR_W = 40,
    parameter int unsigned JOB_SLOTS  = 16,
    parameter bit          CMAC_EN    = 1'b1
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // job intake: the slot's detached record
    input  logic                                         job_take_i,
    input  logic                  [jice_pkg::SLOT_W-1:0] job_slot_i,
    input  logic                  [ jice_pkg::PTR_W-1:0] job_dptr_i,
    input  logic                  [                 2:0] job_prot_i,
    input  logic                  [                 3:0] job_cache_i,
    // the in-order part of each slot's detached job has passed
    input  logic                  [       JOB_SLOTS-1:0] det_seen_i,
    // CMAC results of the tag unit (normal end of a CMAC job)
    input  logic                                         mres_valid_i,
    output logic                                         mres_ready_o,
    input  jice_pkg::chain_res_t                         mres_i,
    // results of the chain unit (imports, early ends of CMAC jobs)
    input  logic                                         cres_valid_i,
    output logic                                         cres_ready_o,
    input  jice_pkg::chain_res_t                         cres_i,
    // a result taken (its slot's det_seen is cleared)
    output logic                                         take_o,
    output logic                  [jice_pkg::SLOT_W-1:0] take_slot_o,
    // the job to the detached-done FIFO
    output logic                                         dd_valid_o,
    output jice_wdma_pkg::ddone_t                        dd_o,
    // write IDs (shared with the beat engine, which yields while id_req_o is high)
    output logic                                         id_req_o,
    input  logic                                         id_valid_i,
    input  logic                  [                 3:0] id_i,
    output logic                                         id_take_o,
    // ID record of each burst, at its ID take (the slot's outstanding count rises)
    output logic                                         rec_we_o,
    output logic                  [                 3:0] rec_id_o,
    output logic                  [jice_pkg::SLOT_W-1:0] rec_slot_o,
    output logic                  [                 8:0] rec_bytes_o,
    // burst offer to the AW arbiter, with its one W beat
    output logic                                         bst_valid_o,
    input  logic                                         bst_take_i,
    output jice_wdma_pkg::aw_t                           bst_aw_o,
    output logic                  [      AXI_DATA_W-1:0] bst_data_o,
    output logic                  [    AXI_DATA_W/8-1:0] bst_strb_o
);

  import jice_pkg::*;
  import jice_wdma_pkg::*;

  localparam int unsigned BB = AXI_DATA_W / 8;
  localparam int unsigned BL = $clog2(BB);  // byte-lane bits
  localparam int unsigned WB = 32;  // window bytes: a MAC of 16 bytes touches at most 3 beats
  localparam int unsigned LOW = 12 - BL;  // beat index bits inside a 4 KB page
  localparam int unsigned PGW = AXI_ADDR_W - 12;  // page number bits
  localparam int unsigned SW = (JOB_SLOTS > 1) ? $clog2(JOB_SLOTS) : 1;

  `JICE_STATIC_ASSERT(g_width_chk, (AXI_DATA_W == 64) || (AXI_DATA_W == 128),
                      "jice_wdma_macw: AXI_DATA_W must be 64 or 128")
  `JICE_STATIC_ASSERT(g_addr_chk, (AXI_ADDR_W >= 32) && (AXI_ADDR_W <= ADDR_W),
                      "jice_wdma_macw: AXI_ADDR_W must be 32..40")

  typedef enum logic [1:0] {
    ST_IDLE,  // free: a result may be taken
    ST_LOAD,  // the write's window and strobes are formed
    ST_BURST  // one single-beat burst per free ID
  } mstate_e;

  // Detached record per slot (flops, JOB_SLOTS x (AXI_ADDR_W + 7) bits)
  logic [AXI_ADDR_W-1:0] dptr_q[JOB_SLOTS];
  logic [2:0] dprot_q[JOB_SLOTS];
  logic [3:0] dcache_q[JOB_SLOTS];

  mstate_e st_q;
  logic mres_sel;
  logic take;
  chain_res_t r;
  logic r_write;
  logic [SW-1:0] r_idx;
  // the write being made
  logic [SLOT_W-1:0] w_slot_q;
  logic [BLK_W-1:0] w_data_q;  // string order: byte 0 at [127:120]
  logic [NBYTES_W-1:0] w_nbytes_q;
  logic [AXI_ADDR_W-1:0] w_dptr_q;
  logic [2:0] w_prot_q;
  logic [3:0] w_cache_q;
  logic [8*WB-1:0] win_q;  // window byte j at [8j+7:8j]: bus lanes of beats 0..
  logic [WB-1:0] wstrb_q;
  logic [1:0] nbeats_q;  // beats less one
  logic [1:0] beat_q;
  logic [LOW-1:0] lo_q;  // beat index in the page
  logic [PGW-1:0] page_q;
  logic [PGW-1:0] page_inc_q;
  logic crossed_q;  // a beat index wrapped: the next page from then on
  logic bst_vld_q;
  logic bst_load;
  logic last_beat;
  logic [BB-1:0] b_strb;
  logic [8:0] b_bytes;

  // ---------------------------------------------------------------------------------------
  // Detached record: written at the job intake, read only by the MAC write
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
      if (job_take_i && (job_slot_i == SLOT_W'(s))) begin
        dptr_q[s]   <= job_dptr_i[AXI_ADDR_W-1:0];
        dprot_q[s]  <= job_prot_i;
        dcache_q[s] <= job_cache_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Intake: the tag unit's results first, then the chain unit's, while the writer is free
  // ---------------------------------------------------------------------------------------
  assign mres_sel     = CMAC_EN && mres_valid_i && det_seen_i[SW'(mres_i.slot)];
  assign mres_ready_o = CMAC_EN && (st_q == ST_IDLE) && det_seen_i[SW'(mres_i.slot)];
  assign cres_ready_o = (st_q == ST_IDLE) && !mres_sel;
  assign take         = (mres_valid_i && mres_ready_o) || (cres_valid_i && cres_ready_o);
  assign r            = mres_sel ? mres_i : cres_i;
  assign r_idx        = SW'(r.slot);
  assign r_write      = (r.status == ST_OK) && (r.nbytes != '0);

  assign take_o       = take;
  assign take_slot_o  = r.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q <= ST_IDLE;
    end else begin
      case (st_q)
        ST_IDLE:  if (take && r_write) st_q <= ST_LOAD;
        ST_LOAD:  st_q <= ST_BURST;
        ST_BURST: if (bst_load && last_beat) st_q <= ST_IDLE;
        default:  st_q <= ST_IDLE;
      endcase
    end
  end

  // The write's registers: loaded at the take, cleared when the write has issued (the MAC
  // leaves the unit only through the W beats).
  always_ff @(posedge clk_i) begin
    if (take && r_write) begin
      w_slot_q   <= r.slot;
      w_data_q   <= r.data;
      w_nbytes_q <= r.nbytes;
      w_dptr_q   <= dptr_q[r_idx];
      w_prot_q   <= dprot_q[r_idx];
      w_cache_q  <= dcache_q[r_idx];
    end else if (bst_load && last_beat) begin
      w_data_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Window: the MAC bytes rotated to their lanes (a 16-way byte select by the registered
  // DSTPTR bits), the strobes, the beat count (5-bit add) and the page numbers
  // ---------------------------------------------------------------------------------------
  logic [     4:0] ofs;
  logic [     4:0] end_b;  // window position of the last MAC byte
  logic [8*WB-1:0] win_d;
  logic [  WB-1:0] wstrb_d;

  assign ofs   = 5'(w_dptr_q[BL-1:0]);
  assign end_b = ofs + w_nbytes_q - 5'd1;

  always_comb begin
    for (int unsigned j = 0; j < WB; j++) begin
      logic [3:0] i;  // MAC byte at window position j (used where the strobe is set)
      i             = 4'(5'(j) - ofs);
      wstrb_d[j]    = (5'(j) >= ofs) && (5'(j) <= end_b);
      win_d[8*j+:8] = wstrb_d[j] ? w_data_q[BLK_W-1-8*i-:8] : 8'h00;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_q == ST_LOAD) begin
      win_q      <= win_d;
      wstrb_q    <= wstrb_d;
      nbeats_q   <= 2'(end_b >> BL);
      page_q     <= w_dptr_q[AXI_ADDR_W-1:12];
      page_inc_q <= w_dptr_q[AXI_ADDR_W-1:12] + 1'b1;
    end else if (bst_load && last_beat) begin
      win_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Bursts: one per free ID while the offer register is empty
  // ---------------------------------------------------------------------------------------
  assign id_req_o  = (st_q == ST_BURST) && !bst_vld_q;
  assign bst_load  = id_req_o && id_valid_i;
  assign id_take_o = bst_load;
  assign last_beat = (beat_q == nbeats_q);
  assign b_strb    = wstrb_q[BB*beat_q+:BB];

  always_comb begin
    b_bytes = '0;
    for (int unsigned l = 0; l < BB; l++) begin
      b_bytes = b_bytes + 9'(b_strb[l]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bst_vld_q <= 1'b0;
      beat_q    <= '0;
      crossed_q <= 1'b0;
    end else begin
      if (bst_load) begin
        bst_vld_q <= 1'b1;
      end else if (bst_take_i) begin
        bst_vld_q <= 1'b0;
      end
      if (st_q == ST_LOAD) begin
        beat_q    <= '0;
        crossed_q <= 1'b0;
      end else if (bst_load) begin
        beat_q <= beat_q + 1'b1;
        if (lo_q == '1) crossed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_q == ST_LOAD) begin
      lo_q <= w_dptr_q[11:BL];
    end else if (bst_load) begin
      lo_q <= lo_q + 1'b1;
    end
  end

  // The offer register: AW fields and the beat; zeroed once taken.
  always_ff @(posedge clk_i) begin
    if (bst_load) begin
      bst_aw_o       <= '0;
      bst_aw_o.id    <= id_i;
      bst_aw_o.addr  <= ADDR_W'({crossed_q ? page_inc_q : page_q, lo_q, BL'(0)});
      bst_aw_o.len   <= '0;
      bst_aw_o.prot  <= w_prot_q;
      bst_aw_o.cache <= w_cache_q;
      bst_data_o     <= win_q[AXI_DATA_W*beat_q+:AXI_DATA_W];
      bst_strb_o     <= b_strb;
    end else if (bst_take_i) begin
      bst_data_o <= '0;
    end
  end

  assign bst_valid_o = bst_vld_q;

  assign rec_we_o    = bst_load;
  assign rec_id_o    = id_i;
  assign rec_slot_o  = w_slot_q;
  assign rec_bytes_o = b_bytes;

  // The job enters the detached-done FIFO when taken (no write) or with its last burst's ID
  // (counted in its slot before the FIFO head can look at the count).
  always_comb begin
    dd_valid_o = 1'b0;
    dd_o       = '0;
    if (take && !r_write) begin
      dd_valid_o = 1'b1;
      dd_o       = '{slot: r.slot, status: r.status, phase: r.phase};
    end else if (bst_load && last_beat) begin
      dd_valid_o = 1'b1;
      dd_o       = '{slot: w_slot_q, status: ST_OK, phase: PH_NONE};
    end
  end

  // DSTPTR bits above AXI_ADDR_W are not used (the read DMA's pointer check at dispatch).
  logic unused_chk;
  assign unused_chk = ^{job_dptr_i};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_HS(mres_hs_a, mres_valid_i, mres_ready_o, mres_i)
  `JICE_ASSERT_HS(cres_hs_a, cres_valid_i, cres_ready_o, cres_i)
  `JICE_ASSERT(bst_hold_a, bst_valid_o && !bst_take_i |=> bst_valid_o && $stable(bst_aw_o)
                           && $stable(bst_strb_o))
  `JICE_ASSERT(bst_take_valid_a, bst_take_i |-> bst_valid_o)
  // Results: only of a slot with det_seen; a chain unit result carries no MAC; a MAC write
  // only with nbytes 4..16 and a result's data zero beyond nbytes.
  `JICE_ASSERT(cres_seen_a, cres_valid_i |-> det_seen_i[SW'(cres_i.slot)])
  `JICE_ASSERT(cres_nomac_a, cres_valid_i |-> (cres_i.nbytes == '0))
  `JICE_ASSERT(mres_slot_a, mres_valid_i |-> int'(mres_i.slot) < JOB_SLOTS)
  `JICE_ASSERT(mac_len_a,
               take && r_write |-> (r.nbytes >= NBYTES_W'(4)) && (r.nbytes <= NBYTES_W'(16)))
  `JICE_ASSERT(mres_built_a, CMAC_EN || !mres_valid_i)
  // One MAC write at a time: a take only while free; never two takes in a cycle.
  `JICE_ASSERT(take_free_a, take |-> (st_q == ST_IDLE))
  `JICE_ASSERT(one_take_a, !((mres_valid_i && mres_ready_o) && (cres_valid_i && cres_ready_o)))
  // A burst holds 1..16 bytes inside its beat, never more beats than the window has.
  `JICE_ASSERT(burst_bytes_a, bst_load |-> (b_bytes != '0) && (int'(b_bytes) <= BB))
  `JICE_ASSERT(beats_a, (st_q == ST_BURST) |-> (int'(nbeats_q) * BB) < WB)
  `JICE_ASSERT(id_take_a, id_take_o |-> id_valid_i)
  `JICE_ASSERT_KNOWN(state_known_a, {st_q, bst_vld_q})
  `JICE_COVER(mac_write_c, take && r_write)
  `JICE_COVER(mac_two_beats_c, bst_load && (beat_q == 2'd1))
  `JICE_COVER(mac_wait_seen_c, mres_valid_i && !det_seen_i[SW'(mres_i.slot)])
  `JICE_COVER(mac_page_c, bst_load && crossed_q)

endmodule : jice_wdma_macw
