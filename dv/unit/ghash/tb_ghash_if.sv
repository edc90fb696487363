// tb_ghash_if: the ports of jice_ghash, driven and sampled by the GHASH unit testbench.
// The bench drives every input with nonblocking assignments after a rising edge and samples
// every signal at the next rising edge (values of the cycle that edge ends).
interface tb_ghash_if (
    input logic clk
);
  logic                                     rst_n;
  // Route stage
  logic                                     in_valid;
  jice_pkg::gh_in_t                         in_tok;
  // Formatter: job-slot H-power RAM write port and IV-hash port
  logic                                     hp_we;
  logic              [jice_pkg::SLOT_W-1:0] hp_slot;
  logic              [jice_pkg::HPOW_W-1:0] hp_data;
  logic                                     ivh_valid;
  logic                                     ivh_ready;
  logic              [jice_pkg::SLOT_W-1:0] ivh_slot;
  logic              [               127:0] ivh_data;
  logic                                     ivh_last;
  logic                                     ivh_done;
  logic              [               127:0] ivh_j0;
  // H-power unit: multiplier side port
  logic                                     mul_valid;
  logic                                     mul_ready;
  logic              [               127:0] mul_a;
  logic              [               127:0] mul_b;
  logic                                     mul_rsp_valid;
  logic              [               127:0] mul_rsp;
  // Tag unit
  logic                                     sum_valid;
  jice_pkg::gh_sum_t                        sum;
endinterface : tb_ghash_if
