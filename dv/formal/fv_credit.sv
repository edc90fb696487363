// fv_credit: formal wrapper of jice_credit for SymbiYosys.
// Environment (assumptions, the counter's handshake rules): reset in the first cycle;
// take_i only while avail_o is high; give_i only for a credit that was taken (never above
// MAX). Properties, each the formal copy of a concurrent assertion of jice_credit: the count
// starts at MAX, never exceeds MAX, follows the takes and returns, and avail_o is high
// exactly when a credit is left.
module fv_credit #(
    parameter  int unsigned MAX = 5,
    localparam int unsigned CW  = $clog2(MAX + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic take_i,
    input logic give_i
);

  logic          avail;
  logic [CW-1:0] count;

  jice_credit #(
      .MAX(MAX)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (take_i),
      .give_i (give_i),
      .avail_o(avail),
      .count_o(count)
  );

  logic init = 1'b1;
  always @(posedge clk_i) init <= 1'b0;
  always_comb if (init) assume (!rst_ni);

  logic          past_ok;
  logic          past_rst;
  logic [CW-1:0] past_count;
  logic          past_take;
  logic          past_give;
  always @(posedge clk_i) begin
    past_ok    <= rst_ni && !init;
    past_rst   <= !rst_ni;
    past_count <= count;
    past_take  <= take_i;
    past_give  <= give_i;
  end

  always_comb begin
    if (rst_ni && !init) begin
      assume (!take_i || avail);
      assume (!give_i || take_i || (count != CW'(MAX)));
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !init) begin
      count_max_a : assert (count <= CW'(MAX));
      avail_a : assert (avail == (count != '0));
      if (past_rst) begin
        count_start_a : assert (count == CW'(MAX));
      end
      if (past_ok) begin
        count_track_a : assert (count == past_count - CW'(past_take) + CW'(past_give));
      end
    end
  end

endmodule : fv_credit
