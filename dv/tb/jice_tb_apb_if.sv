// jice_tb_apb_if: APB4 bus between the bench's APB master and jice_top's register port.
// Function: signals of the APB4 protocol in the pclk domain; the master class drives them with
//           nonblocking assignments after a rising edge of pclk and samples at the edge.
interface jice_tb_apb_if (
    input logic pclk,
    input logic presetn
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface : jice_tb_apb_if
