// jice_ghash_lanes: the q GHASH lanes: operand registers, multipliers, lane sum, reductions.
// Function: lane j multiplies its A and B operands (loaded with load_i[j]) in a pipelined
//           Karatsuba multiplier. MUL_STAGES cycles later the unreduced products of the
//           lanes that belong to the issuing data group are XORed and reduced once (grp_*);
//           lane 0's product is also reduced on its own for a spare-lane user (spare_*). The
//           issue's control fields travel beside the data (grp_meta, spare_meta). Operand
//           registers are kept as the value and a duplicate copy (keep attribute), which feed
//           the low/high and the middle Karatsuba branches. scrub_i loads zeros into
//           every lane not issuing in that cycle and sends a zero pass through its
//           multiplier stages, so that no operand or partial product outlives a zeroize.
// Latency:  operands loaded at the end of cycle t (issue); grp_sum_o and spare_sum_o are
//           combinational in cycle t+MUL_STAGES, with their valids and meta fields.
// Handshakes: none; one issue per cycle, no backpressure.
`include "jice_assert.svh"

module jice_ghash_lanes #(
    parameter int unsigned LANES        = 4,
    parameter int unsigned MUL_STAGES   = 2,
    parameter int unsigned GRP_META_W   = 8,
    parameter int unsigned SPARE_META_W = 2
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Issue (operands registered here at the end of the cycle)
    input  logic [       LANES-1:0] load_i,        // lane j takes an operand pair
    input  logic [   LANES*128-1:0] a_i,           // lane j at [128j +: 128]
    input  logic [   LANES*128-1:0] b_i,
    input  logic                    grp_vld_i,     // a data group or NULL issues
    input  logic [  GRP_META_W-1:0] grp_meta_i,
    input  logic                    spare_vld_i,   // lane 0 is loaded for a spare-lane user
    input  logic [SPARE_META_W-1:0] spare_meta_i,
    // Zeroize scrub: every lane not loaded in this cycle is loaded with zeros
    input  logic                    scrub_i,
    // Data group result, cycle t+MUL_STAGES
    output logic                    grp_vld_o,
    output logic [  GRP_META_W-1:0] grp_meta_o,
    output logic [           127:0] grp_sum_o,     // reduced, SP 800-38D bit order
    // Spare-lane result, cycle t+MUL_STAGES
    output logic                    spare_vld_o,
    output logic [SPARE_META_W-1:0] spare_meta_o,
    output logic [           127:0] spare_sum_o
);

  localparam int unsigned BLK = 128;
  localparam int unsigned PROD_W = 2 * BLK - 1;

  // ---------------------------------------------------------------------------------------
  // Lane operand registers and multipliers
  // ---------------------------------------------------------------------------------------
  logic [LANES-1:0] prod_vld;
  logic [PROD_W-1:0] prod[LANES];

  for (genvar j = 0; j < LANES; j++) begin : g_lane
    logic           op_vld_q;
    logic           op_clr_q;  // operands zeroed by a scrub: zero pass into the multiplier
    logic           zload;
    logic [BLK-1:0] a_q;
    logic [BLK-1:0] b_q;
    (* keep = "true" *)logic [BLK-1:0] a_dup_q;
    (* keep = "true" *)logic [BLK-1:0] b_dup_q;

    // A lane that issues in the scrub cycle is refreshed by its own operands.
    assign zload = scrub_i && !load_i[j];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        op_vld_q <= 1'b0;
        op_clr_q <= 1'b0;
      end else begin
        op_vld_q <= load_i[j];
        op_clr_q <= zload;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load_i[j]) begin
        a_q     <= a_i[BLK*j+:BLK];
        a_dup_q <= a_i[BLK*j+:BLK];
        b_q     <= b_i[BLK*j+:BLK];
        b_dup_q <= b_i[BLK*j+:BLK];
      end else if (zload) begin
        a_q     <= '0;
        a_dup_q <= '0;
        b_q     <= '0;
        b_dup_q <= '0;
      end
    end

    jice_gf128_kmul #(
        .STAGES(MUL_STAGES)
    ) u_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(op_vld_q),
        .clr_i  (op_clr_q),
        .a_i    (a_q),
        .a_dup_i(a_dup_q),
        .b_i    (b_q),
        .b_dup_i(b_dup_q),
        .valid_o(prod_vld[j]),
        .p_o    (prod[j])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Control fields beside the data: MUL_STAGES registers (the first one beside the operand
  // registers), valids reset, fields loaded with their valid.
  // ---------------------------------------------------------------------------------------
  logic [MUL_STAGES:0] grp_vld_p;
  logic [MUL_STAGES:0] spare_vld_p;
  logic [GRP_META_W-1:0] grp_meta_p[MUL_STAGES+1];
  logic [SPARE_META_W-1:0] spare_meta_p[MUL_STAGES+1];

  assign grp_vld_p[0]    = grp_vld_i;
  assign spare_vld_p[0]  = spare_vld_i;
  assign grp_meta_p[0]   = grp_meta_i;
  assign spare_meta_p[0] = spare_meta_i;

  for (genvar s = 0; s < MUL_STAGES; s++) begin : g_meta
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        grp_vld_p[s+1]   <= 1'b0;
        spare_vld_p[s+1] <= 1'b0;
      end else begin
        grp_vld_p[s+1]   <= grp_vld_p[s];
        spare_vld_p[s+1] <= spare_vld_p[s];
      end
    end
    always_ff @(posedge clk_i) begin
      if (grp_vld_p[s]) begin
        grp_meta_p[s+1] <= grp_meta_p[s];
      end
      if (spare_vld_p[s]) begin
        spare_meta_p[s+1] <= spare_meta_p[s];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Lane sum and reductions (last stage)
  // ---------------------------------------------------------------------------------------
  logic [LANES-1:0] lane_own;  // the lane's product belongs to the data group
  logic [PROD_W-1:0] grp_prod;
  logic [BLK-1:0] grp_red;
  logic [BLK-1:0] spare_red;

  always_comb begin
    lane_own    = prod_vld;
    lane_own[0] = prod_vld[0] && !spare_vld_p[MUL_STAGES];
  end

  always_comb begin
    grp_prod = '0;
    for (int unsigned j = 0; j < LANES; j++) begin
      grp_prod ^= prod[j] & {PROD_W{lane_own[j]}};
    end
  end

  jice_gf128_red u_red_grp (
      .p_i(grp_prod),
      .r_o(grp_red)
  );

  jice_gf128_red u_red_spare (
      .p_i(prod[0]),
      .r_o(spare_red)
  );

  for (genvar i = 0; i < BLK; i++) begin : g_rev
    assign grp_sum_o[i]   = grp_red[BLK-1-i];
    assign spare_sum_o[i] = spare_red[BLK-1-i];
  end

  assign grp_vld_o    = grp_vld_p[MUL_STAGES];
  assign grp_meta_o   = grp_meta_p[MUL_STAGES];
  assign spare_vld_o  = spare_vld_p[MUL_STAGES];
  assign spare_meta_o = spare_meta_p[MUL_STAGES];

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_STATIC_ASSERT(g_lanes_chk, (LANES >= 2) && (LANES <= jice_pkg::MAX_LANES),
                      "jice_ghash_lanes: LANES must be 2 to MAX_LANES")
  `JICE_STATIC_ASSERT(g_stages_chk, (MUL_STAGES >= 1) && (MUL_STAGES <= LANES),
                      "jice_ghash_lanes: MUL_STAGES must be 1 to LANES")

  // A spare-lane user loads lane 0 only.
  `JICE_ASSERT(a_spare_lane0, spare_vld_i |-> load_i[0])
  // A lane product comes out only with a group or a spare-lane issue beside it.
  `JICE_ASSERT(a_prod_owned, (|prod_vld) |-> (grp_vld_o || spare_vld_o))
  `JICE_ASSERT(a_spare_out, spare_vld_o |-> prod_vld[0])
  `JICE_ASSERT_KNOWN(a_vld_known, {grp_vld_o, spare_vld_o, prod_vld})
  `JICE_ASSERT_KNOWN(a_scrub_known, scrub_i)
  // After a scrub every lane's operands were loaded in its cycle: zeros or an issue.
  for (genvar j = 0; j < LANES; j++) begin : g_scrub_a
    `JICE_ASSERT(a_scrub_zero,
                 scrub_i && !load_i[j] |=> (g_lane[j].a_q == '0) &&
                               (g_lane[j].b_q == '0) && (g_lane[j].a_dup_q == '0) &&
                               (g_lane[j].b_dup_q == '0))
  end

endmodule : jice_ghash_lanes
