// fv_fifo: formal wrapper of jice_fifo (flop storage) for SymbiYosys.
// The environment is free but for a reset in the first cycle. Properties, each the formal
// copy of a concurrent assertion of jice_fifo or of the testbench model: the count never
// exceeds DEPTH; out_valid_o and in_ready_o follow the count; the count follows the
// transfers; a stalled output holds its valid and data; and every word leaves in the order
// it entered (one arbitrary word is tracked from its push to its pop).
module fv_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 4,
    localparam int unsigned NW = $clog2(DEPTH) + 2  // push/pop numbers, modulo 2^NW
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             in_valid_i,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_ready_i,
    input logic [   NW-1:0] track_i
);

  localparam int unsigned CW = $clog2(DEPTH + 1);

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic [   CW-1:0] count;

  jice_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .RAM  (1'b0)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  logic init = 1'b1;
  always @(posedge clk_i) init <= 1'b0;
  always_comb if (init) assume (!rst_ni);

  logic push;
  logic pop;
  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  // Previous-cycle values for the properties over two cycles.
  logic             past_ok;
  logic [   CW-1:0] past_count;
  logic             past_push;
  logic             past_pop;
  logic             past_flush;
  logic             past_stall;
  logic [WIDTH-1:0] past_data;
  always @(posedge clk_i) begin
    past_ok    <= rst_ni && !init;
    past_count <= count;
    past_push  <= push;
    past_pop   <= pop;
    past_flush <= flush_i;
    past_stall <= out_valid && !out_ready_i && !flush_i;
    past_data  <= out_data;
  end

  // Order: the word of push number TRACK must be the word of pop number TRACK.
  // track_i is a free input held constant: the solver picks which word is tracked.
  logic [NW-1:0] track;
  logic [NW-1:0] past_track;
  assign track = track_i;
  always @(posedge clk_i) past_track <= track_i;
  always_comb if (!init) assume (track_i == past_track);
  logic [   NW-1:0] n_push;
  logic [   NW-1:0] n_pop;
  logic             held;
  logic [WIDTH-1:0] held_data;
  always @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      n_push <= '0;
      n_pop  <= '0;
      held   <= 1'b0;
    end else begin
      n_push <= n_push + NW'(push);
      n_pop  <= n_pop + NW'(pop);
      if (push && (n_push == track)) begin
        held      <= 1'b1;
        held_data <= in_data_i;
      end else if (pop && (n_pop == track)) begin
        held <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !init) begin
      count_max_a : assert (count <= CW'(DEPTH));
      valid_count_a : assert (out_valid == (count != '0));
      ready_count_a : assert (in_ready == (count != CW'(DEPTH)));
      order_a : assert (!(pop && held && (n_pop == track)) || (out_data == held_data));
      order_count_a : assert (NW'(n_push - n_pop) == NW'(count));
      if (past_ok && !past_flush) begin
        count_track_a : assert (count == past_count + CW'(past_push) - CW'(past_pop));
      end
      if (past_ok && past_stall) begin
        out_hold_a : assert (out_valid && (out_data == past_data));
      end
    end
  end

endmodule : fv_fifo
