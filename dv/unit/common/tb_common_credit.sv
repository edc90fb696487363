// tb_common_credit: random credit takes and returns for jice_credit against a counter model.
// A sender takes a credit at random cycles while avail_o is high; each taken credit comes back
// through give_i after a random delay (a model of the buffer draining). Checks count_o and
// avail_o against the model every cycle, the start at MAX, and that all credits come back.
module tb_common_credit #(
    parameter string       NAME = "credit",
    parameter int unsigned MAX  = 4,
    parameter int unsigned CW   = 3
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 run_i,
    input  int unsigned          takes_i,      // credits to take
    input  int unsigned          take_rate_i,  // percent of cycles the sender wants a credit
    input  int unsigned          give_rate_i,  // percent of cycles the buffer returns one
    output logic                 done_o,
    // DUT
    output logic                 take_o,
    output logic                 give_o,
    input  logic                 avail_i,
    input  logic        [CW-1:0] count_i
);

  int unsigned model;
  int unsigned outstanding;
  int unsigned takes;
  int unsigned empty_cycles;
  logic        want_q;
  logic        give_q;

  assign take_o = want_q && avail_i && run_i && !done_o && (takes < takes_i);
  assign give_o = give_q && (outstanding != 0) && run_i && !done_o;

  initial begin
    done_o       = 1'b0;
    want_q       = 1'b0;
    give_q       = 1'b0;
    model        = MAX;
    outstanding  = 0;
    takes        = 0;
    empty_cycles = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni && run_i && !done_o) begin
      if (int'(count_i) != model) begin
        $error("%s: count_o %0d, model %0d", NAME, count_i, model);
      end
      if (avail_i != (model != 0)) begin
        $error("%s: avail_o %0b with %0d credits", NAME, avail_i, model);
      end
      if (model == 0) begin
        empty_cycles++;
      end
      if (take_o) begin
        takes++;
      end
      model       = model - (take_o ? 1 : 0) + (give_o ? 1 : 0);
      outstanding = outstanding + (take_o ? 1 : 0) - (give_o ? 1 : 0);
      want_q <= ($urandom_range(99) < take_rate_i);
      give_q <= ($urandom_range(99) < give_rate_i);
      if ((takes >= takes_i) && (outstanding == 0)) begin
        done_o <= 1'b1;
        $display("%s: %0d credits taken and returned, %0d cycles without credit", NAME, takes,
                 empty_cycles);
        if (model != MAX) begin
          $error("%s: %0d credits at the end, expected %0d", NAME, model, MAX);
        end
        if ((take_rate_i > give_rate_i) && (empty_cycles == 0)) begin
          $error("%s: credits never ran out", NAME);
        end
      end
    end
  end

endmodule : tb_common_credit
