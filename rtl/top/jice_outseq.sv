// jice_outseq: output sequencer of one channel: output buffer and job-end merge.
// Function: route-stage entries go into a jice_fifo of DEPTH obuf_t entries kept in a
//           jice_ram_1r1w (no backpressure: the formatter holds a credit for each entry
//           in the buffer or on its way to it). The output register takes the head as a
//           data item, or, at a job-end marker, waits for the tag unit's result and takes
//           the end record (tag, tag length, status, phase) with res_ready_o in the same
//           cycle. Look-aside instance: a marker with det set (chain job) or sres set (a
//           job with its own result) is taken at once as an end record without the tag
//           unit's result; the inline instance has no such marker (asserted). credit_o
//           pulses with every entry taken from the buffer.
// Latency:  entry written in cycle t: out_valid_o from cycle t+2 when the buffer was empty
//           (the FIFO's RAM bypass), later behind older entries. Full throughput: one item
//           per cycle while out_ready_i is high and entries (and results) are there.
// Handshakes: out_o and res_i valid/ready; out_valid_o and out_o from flops; res_ready_o
//           depends on res_valid_i and out_ready_i; credit_o depends on them too.
`include "jice_assert.svh"

module jice_outseq
  import jice_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter chan_e       CHAN  = CH_LA  // channel of this instance
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    // entries from the route stage, no backpressure
    input  logic      wr_valid_i,
    input  obuf_t     wr_i,
    // credit return to the formatter: pulse per entry freed
    output logic      credit_o,
    // tag unit result of this channel, in job order
    input  logic      res_valid_i,
    output logic      res_ready_o,
    input  tag_res_t  res_i,
    // output items
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output out_item_t out_o
);

  `JICE_STATIC_ASSERT(g_depth_chk, DEPTH >= 2, "jice_outseq: DEPTH must be at least 2")

  localparam int unsigned OBUF_W = $bits(obuf_t);

  logic                   buf_in_ready;
  logic                   head_valid;
  logic      [OBUF_W-1:0] head_data;
  obuf_t                  head;
  logic                   out_free;
  logic                   head_ok;
  logic                   head_self;  // marker that needs no tag result
  logic                   load;
  logic                   out_valid_q;
  out_item_t              out_q;
  out_item_t              out_d;

  // ---------------------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------------------
  jice_fifo #(
      .WIDTH(OBUF_W),
      .DEPTH(DEPTH),
      .RAM  (1'b1)
  ) u_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wr_valid_i),
      .in_ready_o (buf_in_ready),
      .in_data_i  (wr_i),
      .out_valid_o(head_valid),
      .out_ready_i(load),
      .out_data_o (head_data),
      .count_o    ()
  );

  assign head        = obuf_t'(head_data);
  assign credit_o    = load;

  // ---------------------------------------------------------------------------------------
  // Output register: data item, or end record merged with the tag result
  // ---------------------------------------------------------------------------------------
  // A detached chain job's marker ends its in-order part at once (its result reaches the
  // write DMA later); a self-result marker carries the status and phase in data[11:0], as
  // a NULL token does. Neither pops the tag unit's result FIFO, so a chain job never holds
  // the output of the jobs behind it.
  assign head_self   = (CHAN == CH_LA) && head.job_end && (head.det || head.sres);
  assign out_free    = !out_valid_q || out_ready_i;
  assign head_ok     = head_valid && (!head.job_end || head_self || res_valid_i);
  assign load        = out_free && head_ok;
  assign res_ready_o = load && head.job_end && !head_self;

  always_comb begin
    out_d         = '0;
    out_d.job_end = head.job_end;
    out_d.slot    = head.slot;
    out_d.nbytes  = head.nbytes;
    out_d.data    = head.data;
    out_d.status  = ST_OK;
    out_d.phase   = PH_NONE;
    if (head_self) begin
      out_d.det    = head.det;
      out_d.nbytes = '0;
      out_d.data   = '0;
      if (head.sres) begin
        out_d.status = status_e'(head.data[7:0]);
        out_d.phase  = phase_e'(head.data[11:8]);
      end
    end else if (head.job_end) begin
      out_d.nbytes = res_i.tag_len;
      out_d.data   = res_i.tag;
      out_d.status = res_i.status;
      out_d.phase  = res_i.phase;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= head_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q <= out_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;

  // Signals that only the assertions read.
  logic unused_chk;
  assign unused_chk = ^{res_i.slot, buf_in_ready};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(wr_valid_known_a, wr_valid_i)
  `JICE_ASSERT_KNOWN(res_valid_known_a, res_valid_i)
  `JICE_ASSERT_KNOWN(out_ready_known_a, out_ready_i)
  `JICE_ASSERT_HS(out_hs, out_valid_o, out_ready_i, out_o)
  `JICE_ASSERT_HS(res_hs, res_valid_i, res_ready_o, res_i)
  // The credits keep the buffer from overflowing (the FIFO also checks its count).
  `JICE_ASSERT(no_overflow_a, wr_valid_i |-> buf_in_ready)
  // The result is the one of the job whose marker is at the head.
  `JICE_ASSERT(res_slot_a, res_ready_o |-> (res_i.slot == head.slot))
  // Detached and self-result markers: job-end markers only, never both, look-aside only.
  `JICE_ASSERT(marker_end_a, wr_valid_i && (wr_i.det || wr_i.sres) |-> wr_i.job_end)
  `JICE_ASSERT(marker_one_a, wr_valid_i |-> !(wr_i.det && wr_i.sres))
  `JICE_ASSERT(marker_la_a, wr_valid_i && (CHAN != CH_LA) |-> !wr_i.det && !wr_i.sres)
  `JICE_ASSERT(det_out_a, out_valid_o && out_o.det |-> out_o.job_end && (out_o.nbytes == '0))
  `JICE_COVER(det_out_c, load && head.det)
  // An XTS end marker taken as its job's end record with its own status and phase.
  `JICE_COVER(sres_out_c, load && head_self && head.sres)

endmodule : jice_outseq
