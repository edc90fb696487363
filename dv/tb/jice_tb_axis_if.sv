// jice_tb_axis_if: one AXI4-Stream link (ingress or egress of the inline port), at the largest
//                  width of any configuration (128-bit data, jice_pkg::TUSER_W = 96-bit tuser),
//                  with a count of its clock edges that the master and the slave both read,
//                  so that ingress and egress times of a frame are on one time base.
interface jice_tb_axis_if (
    input logic clk,
    input logic rst_n
);
  logic                                    tvalid;
  logic                                    tready;
  logic            [                127:0] tdata;
  logic            [                 15:0] tkeep;
  logic                                    tlast;
  logic            [jice_pkg::TUSER_W-1:0] tuser;
  longint unsigned                         cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
endinterface : jice_tb_axis_if
