// tb_common_misc: jice_sync, jice_rst_sync and jice_clk_gate in one checker.
// jice_sync: a random input word that changes at most every 8 cycles must appear at q_o
// after exactly STAGES clk_i edges. jice_rst_sync: the raw reset is asserted at random points
// of the clock period and must reach rst_no at once; its release must take exactly two clk_i
// edges; with test_en_i high rst_no follows the raw reset. jice_clk_gate: en_i changes at
// random times, also while clk_i is high; every clk_o pulse must be a whole clk_i pulse, and
// there is one for each rising edge of clk_i where the enable latched in the low phase was on.
module tb_common_misc #(
    parameter string NAME = "misc"
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              run_i,
    input  int unsigned       cycles_i,
    output logic              done_o,
    // jice_sync, WIDTH 4, STAGES 2
    output logic        [3:0] sync_d_o,
    input  logic        [3:0] sync_q_i,
    // jice_rst_sync
    output logic              rs_rst_no,
    output logic              rs_test_en_o,
    input  logic              rs_rst_ni,
    // jice_clk_gate
    output logic              cg_en_o,
    output logic              cg_test_en_o,
    input  logic              cg_clk_i
);

  int unsigned       cycles;
  logic        [3:0] sync_hist     [3];
  int unsigned       cg_expected;
  int unsigned       cg_seen;
  logic              cg_en_latched;
  realtime           clk_rise;
  realtime           cg_rise;
  int unsigned       releases;

  initial begin
    done_o       = 1'b0;
    sync_d_o     = '0;
    rs_rst_no    = 1'b0;
    rs_test_en_o = 1'b0;
    cg_en_o      = 1'b0;
    cg_test_en_o = 1'b0;
    cycles       = 0;
    cg_expected  = 0;
    cg_seen      = 0;
    releases     = 0;
    for (int i = 0; i < 3; i++) begin
      sync_hist[i] = '0;
    end
  end

  // jice_sync: q_o is d_o of two edges earlier.
  always @(posedge clk_i) begin
    if (rst_ni && run_i && !done_o) begin
      cycles++;
      if ((cycles > 3) && (sync_q_i !== sync_hist[1])) begin
        $error("%s: jice_sync q_o %h, expected %h", NAME, sync_q_i, sync_hist[1]);
      end
      sync_hist[1] = sync_hist[0];
      sync_hist[0] = sync_d_o;
      if ((cycles % 8) == 0) begin
        sync_d_o <= 4'($urandom());
      end
      if (cycles >= cycles_i) begin
        done_o <= 1'b1;
        $display("%s: %0d cycles, %0d gated pulses, %0d reset releases", NAME, cycles, cg_seen,
                 releases);
        if (cg_seen != cg_expected) begin
          $error("%s: %0d gated clock pulses, expected %0d", NAME, cg_seen, cg_expected);
        end
      end
    end
  end

  // jice_rst_sync: random raw reset pulses, checked asynchronously and at each edge.
  initial begin
    @(posedge rst_ni);
    while (!done_o) begin
      int unsigned wait_cycles;
      wait_cycles = $urandom_range(20, 5);
      repeat (wait_cycles) @(posedge clk_i);
      #($urandom_range(900, 100) * 1ps);
      rs_test_en_o = ($urandom_range(3) == 0);
      rs_rst_no    = 1'b0;
      #1ps;
      if (rs_rst_ni !== 1'b0) begin
        $error("%s: jice_rst_sync did not assert the reset at once", NAME);
      end
      repeat ($urandom_range(3, 1)) @(posedge clk_i);
      #($urandom_range(900, 100) * 1ps);
      rs_rst_no = 1'b1;
      #1ps;
      if (rs_test_en_o) begin
        if (rs_rst_ni !== 1'b1) begin
          $error("%s: jice_rst_sync does not follow the raw reset with test_en_i", NAME);
        end
      end else begin
        @(posedge clk_i);
        #1ps;
        if (rs_rst_ni !== 1'b0) begin
          $error("%s: jice_rst_sync released after one edge", NAME);
        end
        @(posedge clk_i);
        #1ps;
        if (rs_rst_ni !== 1'b1) begin
          $error("%s: jice_rst_sync not released after two edges", NAME);
        end
        releases++;
      end
    end
  end

  // jice_clk_gate: enable changes at random times in both clock phases.
  initial begin
    @(posedge rst_ni);
    while (!done_o) begin
      // Change only away from the clock edges (every 1 ns), in either phase.
      repeat ($urandom_range(3)) @(posedge clk_i or negedge clk_i);
      #($urandom_range(900, 100) * 1ps);
      cg_en_o = ($urandom_range(1) == 1);
      cg_test_en_o = ($urandom_range(7) == 0);
    end
  end

  always @(negedge clk_i or cg_en_o or cg_test_en_o) begin
    if (!clk_i) begin
      cg_en_latched = cg_en_o || cg_test_en_o;
    end
  end

  always @(posedge clk_i) begin
    clk_rise = $realtime;
    if (rst_ni && run_i && !done_o && cg_en_latched) begin
      cg_expected++;
    end
  end

  always @(posedge cg_clk_i) begin
    if (rst_ni && run_i && !done_o) begin
      cg_seen++;
    end
    cg_rise = $realtime;
    #1ps;
    if (cg_rise != clk_rise) begin
      $error("%s: clk_o rose at %t, not on a clk_i edge", NAME, cg_rise);
    end
  end

  always @(negedge cg_clk_i) begin
    if (clk_i !== 1'b0) begin
      $error("%s: clk_o pulse cut short at %t", NAME, $realtime);
    end
  end

endmodule : tb_common_misc
