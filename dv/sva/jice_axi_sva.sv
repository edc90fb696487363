// jice_axi_sva: AXI4 master protocol assertions on jice_top's memory port (bound by
//               jice_sva_bind.sv).
// Function: AW, W and AR held with a stable payload until accepted; AxLEN at most 15 (16
//           beats), AxSIZE the full bus width, INCR bursts, no burst across a 4 KB boundary;
//           W beats paired with the AWs in order: WLAST exactly on beat AWLEN, no WSTRB lane
//           below the start address on the first beat; RREADY and BREADY constant 1 and the
//           valids known, from READY_DELAY cycles after reset release (the engine releases
//           its reset through a synchronizer).
module jice_axi_sva #(
    parameter int unsigned DATA_W = 128,
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned ID_W   = 4
) (
    input logic                clk_i,
    input logic                rst_ni,
    // write address
    input logic [    ID_W-1:0] awid,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic                awvalid,
    input logic                awready,
    // write data
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast,
    input logic                wvalid,
    input logic                wready,
    // write response
    input logic                bvalid,
    input logic                bready,
    // read address
    input logic [    ID_W-1:0] arid,
    input logic [  ADDR_W-1:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic                arvalid,
    input logic                arready,
    // read data
    input logic                rvalid,
    input logic                rready
);
  `include "jice_assert.svh"

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned SIZE = $clog2(BYTES);
  localparam int unsigned READY_DELAY = 4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // Cycles since reset release, saturating.
  logic [3:0] up_cnt;
  logic       up;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) up_cnt <= '0;
    else if (up_cnt != 4'hF) up_cnt <= up_cnt + 4'd1;
  end
  assign up = (up_cnt >= 4'(READY_DELAY));

  // Bytes from the size-aligned start of a burst to the end of its 4 KB page.
  function automatic logic cross_4k(logic [ADDR_W-1:0] a, logic [7:0] len);
    logic [12:0] start;
    logic [12:0] span;
    start = {1'b0, a[11:0]} & ~13'(BYTES - 1);
    span  = 13'((int'(len) + 1) * BYTES);
    return (14'(start) + 14'(span)) > 14'd4096;
  endfunction

  // Handshakes
  `JICE_ASSERT_HS(a_aw_hs, awvalid, awready, {awid, awaddr, awlen, awsize, awburst})
  `JICE_ASSERT_HS(a_w_hs, wvalid, wready, {wdata, wstrb, wlast})
  `JICE_ASSERT_HS(a_ar_hs, arvalid, arready, {arid, araddr, arlen, arsize, arburst})

  // Burst rules
  `JICE_ASSERT(a_awlen, awvalid |-> awlen <= 8'd15)
  `JICE_ASSERT(a_arlen, arvalid |-> arlen <= 8'd15)
  `JICE_ASSERT(a_awsize, awvalid |-> awsize == 3'(SIZE))
  `JICE_ASSERT(a_arsize, arvalid |-> arsize == 3'(SIZE))
  `JICE_ASSERT(a_awburst, awvalid |-> awburst == BURST_INCR)
  `JICE_ASSERT(a_arburst, arvalid |-> arburst == BURST_INCR)
  `JICE_ASSERT(a_aw_4k, awvalid |-> !cross_4k(awaddr, awlen))
  `JICE_ASSERT(a_ar_4k, arvalid |-> !cross_4k(araddr, arlen))

  // Constant ready of the responses and known valids, once out of reset.
  `JICE_ASSERT(a_rready_one, up |-> rready === 1'b1)
  `JICE_ASSERT(a_bready_one, up |-> bready === 1'b1)
  `JICE_ASSERT(a_valids_known, up |-> !$isunknown({awvalid, wvalid, arvalid}))
  `JICE_ASSERT(a_aw_known, up && awvalid |-> !$isunknown({awid, awaddr, awlen, awsize, awburst}))
  `JICE_ASSERT(a_ar_known, up && arvalid |-> !$isunknown({arid, araddr, arlen, arsize, arburst}))
  `JICE_ASSERT(a_w_known, up && wvalid |-> !$isunknown({wstrb, wlast}))

  // W beats against the AWs, in order (W may precede its AW).
  logic        [ SIZE-1:0] aw_ofs_q[$];
  logic        [      7:0] aw_len_q[$];
  logic        [BYTES-1:0] w_strb_q[$];
  logic                    w_last_q[$];
  int unsigned             beat;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ofs_q.delete();
      aw_len_q.delete();
      w_strb_q.delete();
      w_last_q.delete();
      beat = 0;
    end else begin
      if (awvalid && awready) begin
        aw_ofs_q.push_back(awaddr[SIZE-1:0]);
        aw_len_q.push_back(awlen);
      end
      if (wvalid && wready) begin
        w_strb_q.push_back(wstrb);
        w_last_q.push_back(wlast);
      end
      while (aw_len_q.size() > 0 && w_strb_q.size() > 0) begin
        logic [BYTES-1:0] s;
        logic             l;
        s = w_strb_q.pop_front();
        l = w_last_q.pop_front();
        a_wlast :
        assert (l == (beat == int'(aw_len_q[0])))
        else $error("%m: WLAST %0d on beat %0d of a burst of AWLEN %0d", l, beat, aw_len_q[0]);
        if (beat == 0) begin
          for (int unsigned k = 0; k < BYTES; k++) begin
            a_wstrb_start :
            assert (!(s[k] && k < int'(aw_ofs_q[0])))
            else $error("%m: WSTRB lane %0d below the burst start offset %0d", k, aw_ofs_q[0]);
          end
        end
        if (beat == int'(aw_len_q[0])) begin
          void'(aw_len_q.pop_front());
          void'(aw_ofs_q.pop_front());
          beat = 0;
        end else begin
          beat++;
        end
      end
    end
  end

endmodule : jice_axi_sva
