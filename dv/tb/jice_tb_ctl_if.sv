// jice_tb_ctl_if: clocks, resets, interrupt and cycle count of the top-level bench.
// Function: tb_top generates clk (500 MHz) and pclk (100 MHz, asynchronous) and counts core
//           cycles; the environment drives the two resets and test_en and watches irq.
interface jice_tb_ctl_if (
    input logic clk,
    input logic pclk
);
  logic            rst_n;
  logic            presetn;
  logic            test_en;
  logic            irq;
  longint unsigned cycle;
endinterface : jice_tb_ctl_if
