// jice_stream_raise: receive next-PN raise of the register file (CTX_CMD RAISE).
// Function: makes a context's receive next PN max(N, W), N its next PN with every earlier
//           update applied: reads the context on the unit's read port, looks up the RX log
//           one cycle after the read (as a frame does), compares in the answer's cycle and
//           pushes W into the RX update path in the next cycle (P), from where the log, the
//           snoops of the read pipeline and the frames' copies take it. The verdicts are held
//           from RS_ARM to P, so no frame update falls between the lookup and the push, and
//           every verdict is either before P or after it. No push with RX_EXH or W <= N.
// Latency:  with nothing waiting, the read one cycle after RS_ARM, P three cycles after the
//           read's acceptance, raise_done_o one cycle after P (about seven cycles from the
//           request); RS_WAIT waits for the context's install or zeroize.
// Handshakes: raise_valid_i/raise_ready_o valid/ready (ready from the state register);
//           rd_valid_o/rd_ready_i valid/ready (rd_valid_o a flop), answered exactly two
//           cycles after acceptance; raise_done_o a pulse with raise_next_o.
`include "jice_assert.svh"

module jice_stream_raise
  import jice_pkg::*;
  import jice_stream_pkg::*;
#(
    parameter int unsigned NUM_CTX = 256
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // register file (CTX_CMD RAISE): request, completion with the resulting next PN
    input  logic                   raise_valid_i,
    output logic                   raise_ready_o,
    input  logic     [  CTX_W-1:0] raise_ctx_i,
    input  logic     [   PN_W-1:0] raise_pn_i,       // W
    output logic                   raise_done_o,     // pulse, a flop
    output logic     [   PN_W-1:0] raise_next_o,     // max(N, W), or N
    // interlock: the context hold flops, the admission's pending read
    input  logic     [NUM_CTX-1:0] ctx_hold_i,
    input  logic                   adm_rd_valid_i,   // admission request register
    output logic                   adm_hold_o,       // no admission in this cycle
    // context read (shares the unit's read port)
    output logic                   rd_valid_o,
    input  logic                   rd_ready_i,
    output logic     [  CTX_W-1:0] rd_idx_o,
    input  logic                   ctx_rsp_valid_i,
    input  ctx_rsp_t               ctx_rsp_i,
    output logic                   rsp_own_o,        // this cycle's answer is the raise's
    // RX log: room and lookup (the lookup context is the raise's in RS_LOOK)
    input  logic                   rx_full_i,
    output logic                   look_own_o,
    output logic     [  CTX_W-1:0] look_ctx_o,
    input  logic                   rx_look_hit_i,
    input  logic     [   PN_W-1:0] rx_look_val_i,
    input  logic                   rx_look_exh_i,
    // verdicts held, the raise's push; this cycle's RX push (checks and cover points)
    output logic                   hold_o,           // RS_ARM .. RS_PUSH
    output logic                   push_o,           // RS_PUSH and W > N
    output logic     [  CTX_W-1:0] push_ctx_o,
    output logic     [   PN_W-1:0] push_val_o,       // W
    input  logic                   rx_push_i,
    input  logic     [  CTX_W-1:0] rx_push_ctx_i,
    // drain match and idle
    input  logic     [  CTX_W-1:0] drain_ctx_i,
    output logic                   drain_hit_o,
    output logic                   idle_o
);

  localparam int unsigned IDX_W = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;

  `JICE_STATIC_ASSERT(g_ctx_chk, (NUM_CTX >= 2) && (NUM_CTX <= MAX_CTX),
                      "jice_stream_raise: NUM_CTX must be 2..256")

  // ---------------------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------------------
  raise_st_e             st_q;
  raise_st_e             st_d;
  logic                  take;
  logic                  held;  // the hold flop of the raise's context
  logic                  go_read;  // RS_ARM to RS_READ
  logic      [CTX_W-1:0] ctx_q;
  logic      [ PN_W-1:0] w_q;
  logic                  rd_valid_q;
  logic                  lk_hit_q;
  logic      [ PN_W-1:0] lk_val_q;
  logic                  lk_exh_q;
  logic      [ PN_W-1:0] cur;  // N: the RX log's value on a hit, else the state word's
  logic                  cur_exh;
  logic                  up_d;
  logic                  up_q;
  logic      [ PN_W-1:0] next_q;
  logic      [ PN_W-1:0] cur_q;  // N and its RX_EXH, for the assertions
  logic                  cur_exh_q;
  logic                  done_q;

  assign take    = raise_valid_i && raise_ready_o;
  assign held    = ctx_hold_i[ctx_q[IDX_W-1:0]];
  assign go_read = !held && !adm_rd_valid_i && !rx_full_i;

  // ---------------------------------------------------------------------------------------
  // State: wait for the context's hold, hold verdicts and admission, read, look up, compare,
  // push. In RS_ARM no new frame read is requested and no RX push is made, so once the
  // admission's request is gone the read port is free, and the RX log, not full, cannot fill
  // before the push.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    st_d = st_q;
    case (st_q)
      RS_IDLE: if (take) st_d = RS_WAIT;
      RS_WAIT: if (!held) st_d = RS_ARM;
      RS_ARM: begin
        if (held) begin
          st_d = RS_WAIT;
        end else if (go_read) begin
          st_d = RS_READ;
        end
      end
      RS_READ: if (rd_ready_i) st_d = RS_LOOK;
      RS_LOOK: st_d = RS_ANS;
      RS_ANS:  st_d = RS_PUSH;
      RS_PUSH: st_d = RS_IDLE;
      default: st_d = RS_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q       <= RS_IDLE;
      rd_valid_q <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      st_q       <= st_d;
      rd_valid_q <= (st_d == RS_READ);
      done_q     <= (st_q == RS_PUSH);
    end
  end

  // Request: context and W, held until the next request.
  always_ff @(posedge clk_i) begin
    if (take) begin
      ctx_q <= raise_ctx_i;
      w_q   <= raise_pn_i;
    end
  end

  assign raise_ready_o = (st_q == RS_IDLE);
  assign hold_o        = (st_q != RS_IDLE) && (st_q != RS_WAIT);
  // The admission waits in RS_ARM and while the raise's read is not accepted; in the cycle
  // of acceptance it may request its own read for the next cycle.
  assign adm_hold_o    = (st_q == RS_ARM) || (rd_valid_q && !rd_ready_i);
  assign rd_valid_o    = rd_valid_q;
  assign rd_idx_o      = ctx_q;

  // ---------------------------------------------------------------------------------------
  // Lookup (RS_LOOK) and compare (RS_ANS): N from the RX log when it holds an update of the
  // context not yet in the word read, else from the word; RX_EXH from the same source.
  // ---------------------------------------------------------------------------------------
  assign look_own_o    = (st_q == RS_LOOK);
  assign look_ctx_o    = ctx_q;
  assign rsp_own_o     = (st_q == RS_ANS);

  always_ff @(posedge clk_i) begin
    if (st_q == RS_LOOK) begin
      lk_hit_q <= rx_look_hit_i;
      lk_val_q <= rx_look_val_i;
      lk_exh_q <= rx_look_exh_i;
    end
  end

  assign cur     = lk_hit_q ? lk_val_q : ctx_rsp_i.state.rx_next_pn;
  assign cur_exh = lk_hit_q ? lk_exh_q : ctx_rsp_i.state.rx_exh;
  assign up_d    = !cur_exh && (w_q > cur);

  always_ff @(posedge clk_i) begin
    if (st_q == RS_ANS) begin
      up_q      <= up_d;
      next_q    <= up_d ? w_q : cur;
      cur_q     <= cur;
      cur_exh_q <= cur_exh;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Push (RS_PUSH, the cycle P) and completion
  // ---------------------------------------------------------------------------------------
  assign push_o       = (st_q == RS_PUSH) && up_q;
  assign push_ctx_o   = ctx_q;
  assign push_val_o   = w_q;
  assign raise_done_o = done_q;
  assign raise_next_o = next_q;

  assign drain_hit_o  = hold_o && (ctx_q == drain_ctx_i);
  assign idle_o       = (st_q == RS_IDLE);

  // The raise takes only next PN and RX_EXH of the answer (no key, H power or salt bit is
  // registered here); N and its RX_EXH, the answer's valid and this cycle's RX push are for
  // the assertions and cover points only.
  logic unused_rsp;
  assign unused_rsp = ^{ctx_rsp_i, ctx_rsp_valid_i, rx_push_i, rx_push_ctx_i, cur_q, cur_exh_q};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(raise_known_a, raise_valid_i)
  `JICE_ASSERT_HS(raise_hs, raise_valid_i, raise_ready_o, {raise_ctx_i, raise_pn_i})
  `JICE_ASSERT_HS(rd_hs, rd_valid_o, rd_ready_i, rd_idx_o)
  `JICE_ASSERT(raise_ctx_a, raise_valid_i |-> (32'(raise_ctx_i) < NUM_CTX))
  // The read starts only with the context not held and no admission read pending, and it
  // never shares the port with one.
  `JICE_ASSERT(rd_start_a, (st_q == RS_ARM) && (st_d == RS_READ) |-> !held && !adm_rd_valid_i)
  `JICE_ASSERT(rd_excl_a, rd_valid_o |-> !adm_rd_valid_i)
  // The answer of RS_ANS is the raise's read.
  `JICE_ASSERT(rsp_own_a, rsp_own_o |-> ctx_rsp_valid_i && (ctx_rsp_i.ctx == ctx_q))
  // No frame update between the lookup and the push: the only RX push of RS_LOOK .. RS_PUSH
  // is the raise's own.
  `JICE_ASSERT(hold_push_a, (st_q == RS_LOOK) || (st_q == RS_ANS) |-> !rx_push_i)
  `JICE_ASSERT(push_own_a, (st_q == RS_PUSH) |-> (rx_push_i == push_o))
  // The push has room, is above N (next PN never falls) and is never made with RX_EXH.
  `JICE_ASSERT(push_room_a, push_o |-> !rx_full_i)
  `JICE_ASSERT(push_rise_a, push_o |-> (w_q > cur_q) && !cur_exh_q)
  `JICE_ASSERT(next_max_a,
               raise_done_o |-> (raise_next_o == ((!cur_exh_q && (w_q > cur_q)) ? w_q : cur_q)))

  // Cover points: raised, kept, RX_EXH set; N from the RX log and from the state word; a
  // wait for the context's hold and for room in the RX log; a raise meeting a frame update
  // of its context in the cycle it enters RS_ARM (the update is ordered first).
  `JICE_COVER(c_raise_up, push_o)
  `JICE_COVER(c_raise_keep, (st_q == RS_PUSH) && !up_q && !cur_exh_q)
  `JICE_COVER(c_raise_exh, (st_q == RS_PUSH) && cur_exh_q)
  `JICE_COVER(c_raise_look, (st_q == RS_ANS) && lk_hit_q)
  `JICE_COVER(c_raise_store, (st_q == RS_ANS) && !lk_hit_q)
  `JICE_COVER(c_raise_held, (st_q == RS_WAIT) && held)
  `JICE_COVER(c_raise_full, (st_q == RS_ARM) && rx_full_i)
  `JICE_COVER(c_raise_meet, (st_q == RS_WAIT) && !held && rx_push_i && (rx_push_ctx_i == ctx_q))

endmodule : jice_stream_raise
