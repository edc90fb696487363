// jice_tb_axis_if: one AXI4-Stream link (ingress or egress of the inline port), at the largest
//                  width of any configuration (128-bit data, 64-bit tuser).
interface jice_tb_axis_if (
    input logic clk,
    input logic rst_n
);
  logic         tvalid;
  logic         tready;
  logic [127:0] tdata;
  logic [ 15:0] tkeep;
  logic         tlast;
  logic [ 63:0] tuser;
endinterface : jice_tb_axis_if
