// fv_m07: equivalence miter of mutant M07 of dv/mutants/mutants.tsv (a deliberate test fault)
// for SymbiYosys (dv/mutants/M07.sby): jice_wdma_wgen unmutated (wgen_gold) and with the
// fault (wgen_gate), both read by M07.sby and renamed there, driven by the same inputs.
// Assumptions, each the formal copy of a rule of the module's inputs: a reset in the first
// cycle; a block that is not a job's end block carries 16 bytes, a job's end block at most
// 16 (jice_wdma_pkg, blk_t); a burst entry's lanes are below the bus width (lanes_a), and
// a burst of one beat has its first lane at or below its last (jice_wdma_split: a segment
// of at least one byte inside one beat; a zero-length segment gives no burst); a burst
// entry is held, valid and unchanged, until it is taken (bent_hs_a). Properties:
// every valid and ready output of the two is equal in every cycle, and every payload is
// equal while its valid is high (W data, strobes and last; AW entry and slot; the ID
// record; the finish record). Covers show that both copies reach a W beat without a byte
// and a burst dropped before its first beat (the pad and skip cases of the fault).
module fv_m07
  import jice_pkg::*;
  import jice_wdma_pkg::*;
#(
    parameter int unsigned AXI_DATA_W = 64
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        bent_valid_i,
    input bent_t       bent_i,
    input logic        blk_valid_i,
    input blk_t        blk_i,
    input logic        id_valid_i,
    input logic  [3:0] id_i,
    input logic        aw_ready_i,
    input logic        w_space_i,
    input logic        fin_ready_i
);

  localparam int unsigned BB = AXI_DATA_W / 8;

  // Outputs of the two copies: index 0 unmutated, index 1 with the fault.
  logic [1:0]                     bent_ready;
  logic [1:0]                     blk_ready;
  logic [1:0]                     id_take;
  logic [1:0]                     aw_valid;
  aw_t  [1:0]                     aw;
  logic [1:0][        SLOT_W-1:0] aw_slot;
  logic [1:0]                     rec_we;
  logic [1:0][               3:0] rec_id;
  logic [1:0][        SLOT_W-1:0] rec_slot;
  logic [1:0][               8:0] rec_bytes;
  logic [1:0][$bits(phase_e)-1:0] rec_phase;  // the copies' ports are plain vectors
  logic [1:0]                     w_pipe;
  logic [1:0]                     w_valid;
  logic [1:0][    AXI_DATA_W-1:0] w_data;
  logic [1:0][            BB-1:0] w_strb;
  logic [1:0]                     w_last;
  logic [1:0]                     fin_valid;
  fin_t [1:0]                     fin;

  wgen_gold u_gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bent_valid_i(bent_valid_i),
      .bent_ready_o(bent_ready[0]),
      .bent_i      (bent_i),
      .blk_valid_i (blk_valid_i),
      .blk_ready_o (blk_ready[0]),
      .blk_i       (blk_i),
      .id_valid_i  (id_valid_i),
      .id_i        (id_i),
      .id_take_o   (id_take[0]),
      .aw_valid_o  (aw_valid[0]),
      .aw_ready_i  (aw_ready_i),
      .aw_o        (aw[0]),
      .aw_slot_o   (aw_slot[0]),
      .rec_we_o    (rec_we[0]),
      .rec_id_o    (rec_id[0]),
      .rec_slot_o  (rec_slot[0]),
      .rec_bytes_o (rec_bytes[0]),
      .rec_phase_o (rec_phase[0]),
      .w_space_i   (w_space_i),
      .w_pipe_o    (w_pipe[0]),
      .w_valid_o   (w_valid[0]),
      .w_data_o    (w_data[0]),
      .w_strb_o    (w_strb[0]),
      .w_last_o    (w_last[0]),
      .fin_valid_o (fin_valid[0]),
      .fin_ready_i (fin_ready_i),
      .fin_o       (fin[0])
  );

  wgen_gate u_gate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bent_valid_i(bent_valid_i),
      .bent_ready_o(bent_ready[1]),
      .bent_i      (bent_i),
      .blk_valid_i (blk_valid_i),
      .blk_ready_o (blk_ready[1]),
      .blk_i       (blk_i),
      .id_valid_i  (id_valid_i),
      .id_i        (id_i),
      .id_take_o   (id_take[1]),
      .aw_valid_o  (aw_valid[1]),
      .aw_ready_i  (aw_ready_i),
      .aw_o        (aw[1]),
      .aw_slot_o   (aw_slot[1]),
      .rec_we_o    (rec_we[1]),
      .rec_id_o    (rec_id[1]),
      .rec_slot_o  (rec_slot[1]),
      .rec_bytes_o (rec_bytes[1]),
      .rec_phase_o (rec_phase[1]),
      .w_space_i   (w_space_i),
      .w_pipe_o    (w_pipe[1]),
      .w_valid_o   (w_valid[1]),
      .w_data_o    (w_data[1]),
      .w_strb_o    (w_strb[1]),
      .w_last_o    (w_last[1]),
      .fin_valid_o (fin_valid[1]),
      .fin_ready_i (fin_ready_i),
      .fin_o       (fin[1])
  );

  // ---------------------------------------------------------------------------------------
  // Assumptions on the inputs
  // ---------------------------------------------------------------------------------------
  logic init = 1'b1;
  always @(posedge clk_i) init <= 1'b0;
  always_comb if (init) assume (!rst_ni);

  // The burst entry of the previous cycle and whether it was left waiting.
  logic  bent_wait_q;
  bent_t bent_q;
  always @(posedge clk_i) begin
    bent_wait_q <= rst_ni && bent_valid_i && !bent_ready[0];
    bent_q      <= bent_i;
  end

  always_comb begin
    if (blk_valid_i) assume (blk_i.jend ? (blk_i.nbytes <= 5'd16) : (blk_i.nbytes == 5'd16));
    if (bent_valid_i && !bent_i.jend) assume ((32'(bent_i.hi) < BB) && (32'(bent_i.lo) < BB));
    if (bent_valid_i && !bent_i.jend && (bent_i.awlen == '0)) assume (bent_i.lo <= bent_i.hi);
    if (rst_ni && bent_wait_q) assume (bent_valid_i && (bent_i == bent_q));
  end

  // ---------------------------------------------------------------------------------------
  // Properties: the two copies give the same outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    if (!init && rst_ni) begin
      assert (bent_ready[0] == bent_ready[1]);
      assert (blk_ready[0] == blk_ready[1]);
      assert (id_take[0] == id_take[1]);
      assert (aw_valid[0] == aw_valid[1]);
      assert (rec_we[0] == rec_we[1]);
      assert (w_pipe[0] == w_pipe[1]);
      assert (w_valid[0] == w_valid[1]);
      assert (fin_valid[0] == fin_valid[1]);
      if (aw_valid[0]) assert ((aw[0] == aw[1]) && (aw_slot[0] == aw_slot[1]));
      if (rec_we[0]) begin
        assert ((rec_id[0] == rec_id[1]) && (rec_slot[0] == rec_slot[1]));
        assert ((rec_bytes[0] == rec_bytes[1]) && (rec_phase[0] == rec_phase[1]));
      end
      if (w_valid[0]) begin
        assert ((w_data[0] == w_data[1]) && (w_strb[0] == w_strb[1]));
        assert (w_last[0] == w_last[1]);
      end
      if (fin_valid[0]) assert (fin[0] == fin[1]);
    end
  end

  // Non-vacuity: a W beat without a byte (pad) and a burst dropped before its first beat
  // (skip) are reachable under the assumptions.
  always_comb begin
    if (!init && rst_ni) begin
      cover (w_valid[0] && (w_strb[0] == '0));
      cover (bent_ready[0] && !rec_we[0] && !fin_valid[0] && bent_valid_i && !bent_i.jend);
    end
  end

endmodule : fv_m07
