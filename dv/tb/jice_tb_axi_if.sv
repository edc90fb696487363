// jice_tb_axi_if: AXI4 bus between jice_top's master port and the bench's memory agent.
// Function: every signal at the largest width of any configuration (ID 8, address 64, data
//           128 bits); tb_top connects the configuration's low bits and zero-extends the
//           rest, so the agent classes need no parameters. The agent drives the slave side
//           with nonblocking assignments after a rising edge of clk and samples at the edge.
interface jice_tb_axi_if (
    input logic clk,
    input logic rst_n
);
  // write address
  logic [  7:0] awid;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic         awready;
  // write data
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  // write response
  logic [  7:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  // read address
  logic [  7:0] arid;
  logic [ 63:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         arvalid;
  logic         arready;
  // read data
  logic [  7:0] rid;
  logic [127:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
endinterface : jice_tb_axi_if
