// tb_common_stream: random valid/ready traffic and a queue model for one storage element
// (jice_fifo or jice_skid) of the common cells testbench.
// Drives in_valid/in_data with random gaps (holding both until accepted), out_ready with
// random backpressure and, for a FIFO, random flushes. Checks against a SystemVerilog queue:
// the order and value of every word, count_o and in_ready against the model's count, the
// capacity, first-word fall-through (a word pushed into an empty element is valid the next
// cycle), that it fills up when the output is slower, and, with both rates at 100 %, one
// transfer per cycle after the start (FULL_RATE).
module tb_common_stream #(
    parameter string       NAME      = "stream",
    parameter int unsigned WIDTH     = 32,
    parameter int unsigned DEPTH     = 4,         // capacity checked against the model
    parameter bit          HAS_COUNT = 1'b1,      // count_o and in_ready follow the model exactly
    parameter bit          FULL_RATE = 1'b1,      // one transfer per cycle when never stalled
    parameter int unsigned CW        = 3
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    run_i,
    input  int unsigned             words_i,       // words to transfer
    input  int unsigned             in_rate_i,     // percent of cycles with a new word offered
    input  int unsigned             out_rate_i,    // percent of cycles with out_ready high
    input  int unsigned             flush_rate_i,  // per mille of cycles with flush (FIFO only)
    output logic                    done_o,
    // DUT
    output logic                    flush_o,
    output logic                    in_valid_o,
    input  logic                    in_ready_i,
    output logic        [WIDTH-1:0] in_data_o,
    input  logic                    out_valid_i,
    output logic                    out_ready_o,
    input  logic        [WIDTH-1:0] out_data_i,
    input  logic        [   CW-1:0] count_i
);

  logic        [WIDTH-1:0] model        [$];
  int unsigned             pushed;
  int unsigned             popped;
  int unsigned             flushed;
  int unsigned             cycles;
  int unsigned             max_level;
  bit                      expect_valid;

  function automatic logic [WIDTH-1:0] rand_word();
    logic [WIDTH-1:0] w;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      w = (w << 32) | WIDTH'($urandom());
    end
    return w;
  endfunction

  initial begin
    done_o       = 1'b0;
    flush_o      = 1'b0;
    in_valid_o   = 1'b0;
    in_data_o    = '0;
    out_ready_o  = 1'b0;
    pushed       = 0;
    popped       = 0;
    flushed      = 0;
    cycles       = 0;
    max_level    = 0;
    expect_valid = 1'b0;
  end

  always @(posedge clk_i) begin
    if (rst_ni && run_i && !done_o) begin
      bit push;
      bit pop;
      cycles++;
      push = in_valid_o && in_ready_i;
      pop  = out_valid_i && out_ready_o;
      // Checks on the values seen before this edge.
      if (HAS_COUNT) begin
        if (int'(count_i) != model.size()) begin
          $error("%s: count_o %0d, model holds %0d", NAME, count_i, model.size());
        end
        if (in_ready_i != (model.size() < DEPTH)) begin
          $error("%s: in_ready %0b with %0d of %0d words", NAME, in_ready_i, model.size(), DEPTH);
        end
      end
      if (model.size() > DEPTH) begin
        $error("%s: %0d words held, capacity %0d", NAME, model.size(), DEPTH);
      end
      if (out_valid_i && (model.size() == 0)) begin
        $error("%s: out_valid with no word in the model", NAME);
      end
      if (expect_valid && !out_valid_i) begin
        $error("%s: word pushed into the empty element not at the output next cycle", NAME);
      end
      if (FULL_RATE && (in_rate_i == 100) && (out_rate_i == 100) && (flush_rate_i == 0) &&
          (cycles > 8) &&
          (pushed < words_i) && !pop) begin
        $error("%s: no transfer in cycle %0d at full rate", NAME, cycles);
      end
      if (pop) begin
        if (out_data_i !== model[0]) begin
          $error("%s: word %0d is %h, expected %h", NAME, popped, out_data_i, model[0]);
        end
        void'(model.pop_front());
        popped++;
      end
      expect_valid = push && !flush_o && (model.size() == 0) && !pop;
      if (flush_o) begin
        flushed += model.size() + (push ? 1 : 0);
        model.delete();
        expect_valid = 1'b0;
      end else if (push) begin
        model.push_back(in_data_o);
      end
      if (push) begin
        pushed++;
      end
      if (model.size() > max_level) begin
        max_level = model.size();
      end
      // Next inputs: a word offered stays with its data until accepted.
      if (!in_valid_o || push) begin
        in_valid_o <= (pushed < words_i) && ($urandom_range(99) < in_rate_i);
        in_data_o  <= rand_word();
      end
      out_ready_o <= ($urandom_range(99) < out_rate_i);
      flush_o     <= (flush_rate_i != 0) && ($urandom_range(999) < flush_rate_i);
      if ((pushed >= words_i) && (model.size() == 0) && !in_valid_o) begin
        done_o <= 1'b1;
        $display("%s: %0d words in, %0d out, %0d flushed, %0d cycles, max level %0d", NAME, pushed,
                 popped, flushed, cycles, max_level);
        if (popped + flushed != pushed) begin
          $error("%s: %0d words in, %0d out, %0d flushed", NAME, pushed, popped, flushed);
        end
        if ((out_rate_i < in_rate_i) && (max_level != DEPTH)) begin
          $error("%s: never filled (max level %0d of %0d)", NAME, max_level, DEPTH);
        end
      end
    end
  end

endmodule : tb_common_stream
