// jice_tb_key_if: key-load port between the bench's key driver (in place of the HSM) and
//                 jice_top.
// Function: request (valid/ready with command, context, key size, key, policy, XPN flag,
//           SSCI, salt, usage and Key2) and response
//           (valid/ready with status and context), core clock domain.
interface jice_tb_key_if (
    input logic clk,
    input logic rst_n
);
  logic         req_valid;
  logic         req_ready;
  logic [  1:0] req_cmd;
  logic [  7:0] req_ctx;
  logic [  1:0] req_size;
  logic [255:0] req_key;
  logic [ 15:0] req_policy;
  logic         req_xpn;
  logic [ 31:0] req_ssci;
  logic [ 95:0] req_salt;
  logic [  1:0] req_usage;
  logic [255:0] req_key2;
  logic         rsp_valid;
  logic         rsp_ready;
  logic [  2:0] rsp_status;
  logic [  7:0] rsp_ctx;
endinterface : jice_tb_key_if
