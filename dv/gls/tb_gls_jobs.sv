// tb_gls_jobs: directed look-aside job test of jice_top for the netlist checks (Icarus on the
//              netlist, Verilator on the RTL; plain module code, no classes).
// Function: both resets from time 0; the ID register and the end of the context store's
//           reset initialization are read over APB; four keys are installed over the key-load
//           port; queue 0 gets a descriptor ring and a completion ring in a memory model filled
//           with random bytes; NJOBS jobs built from cases of "The Galois/Counter Mode of
//           Operation (GCM)", appendix B (+cases=<file>, default
//           dv/tests/fixtures/gcm_spec_cases.txt) run from one doorbell: encryptions with full and
//           truncated tags, inline, 64-bit and 480-bit IVs, unaligned buffers, an empty job, a
//           decryption and a decryption with a forged tag (AUTH_FAIL). Each completion record
//           (cookie, status, phase, queue, context, bytes written) is checked as it appears, with
//           the output and tag bytes already in memory; the coalesced interrupt comes only with
//           the last completion; CR_PROD, Q_JOBS, STATUS and IRQ_STATUS are read at the end; no
//           byte outside the destinations and the completion ring may change. Every AR and AW is
//           checked (INCR, full-width beats, at most 16 beats, no 4 KB crossing, the queue's
//           AxCACHE and AxPROT), and so are WLAST and the strobes. Ends with TEST PASSED or
//           TEST FAILED; +max_cycles=<n> (default 300000) bounds the run; +trace=1 prints the
//           R and W beats.
// Timing:   the bench samples every output at the falling clock edge, where the zero-delay
//           netlist is settled, and changes its inputs right after the rising edge.
`timescale 1ns / 1ps
module tb_gls_jobs #(
    parameter int unsigned AXI_DATA_W         = 64,
    parameter int unsigned AXI_ADDR_W         = 32,
    parameter int unsigned AXI_ID_W           = 4,
    parameter int unsigned STRM_DATA_W        = 64,
    parameter int unsigned AES_UNROLLED       = 0,
    parameter int unsigned AES_KS_MASK        = 5,
    parameter int unsigned GHASH_LANES        = 2,
    parameter int unsigned GF_MUL_STAGES      = 2,
    parameter int unsigned NUM_CTX            = 16,
    parameter int unsigned NUM_QUEUES         = 2,
    parameter int unsigned RD_MAX_OUTSTANDING = 4,
    parameter int unsigned JOB_SLOTS          = 4,
    parameter int unsigned INLINE_FRAMES      = 4
);
  localparam int unsigned AXI_BYTES = AXI_DATA_W / 8;
  localparam int unsigned STRM_BYTES = STRM_DATA_W / 8;
  localparam int unsigned TUSER_W = jice_pkg::TUSER_W;
  localparam int unsigned CTX_W = jice_pkg::CTX_W;
  localparam int unsigned KEY_W = jice_pkg::KEY_W;
  localparam realtime CLK_HALF = 1.0;  // 500 MHz
  localparam realtime PCLK_HALF = 5.17;  // about 96.7 MHz, asynchronous to clk
  localparam int unsigned MEM_BYTES = 65536;  // memory model: addresses 0..64 KiB-1
  localparam int unsigned NCASES = 18;  // lines of the case file
  localparam int unsigned NJOBS = 7;  // jobs of the run (a ring of 8 holds 7)
  localparam int unsigned NKEYS = 4;
  localparam int unsigned RD_LAT = 12;  // core cycles from AR to the first R beat
  localparam int unsigned B_LAT = 3;  // core cycles from WLAST to B
  localparam int unsigned QDEPTH = 16;  // bursts the memory model holds per channel
  localparam int unsigned MAX_ERRORS = 30;  // errors printed
  // Memory map of the run.
  localparam int unsigned DR_BASE = 32'h1000;  // descriptor ring, 8 entries of 64 bytes
  localparam int unsigned CR_BASE = 32'h1400;  // completion ring, 8 entries of 16 bytes
  localparam int unsigned RING_LOG2 = 3;
  localparam int unsigned JOB_BASE = 32'h2000;  // job k's buffers at JOB_BASE + k*JOB_STRIDE
  localparam int unsigned JOB_STRIDE = 32'h400;
  // Register map ("Registers").
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h020;
  localparam logic [11:0] REG_STATUS = 12'h024;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [11:0] Q0 = 12'h100;
  localparam logic [11:0] Q_CTRL = 12'h000;
  localparam logic [11:0] Q_DR_BASE_LO = 12'h008;
  localparam logic [11:0] Q_DR_BASE_HI = 12'h00C;
  localparam logic [11:0] Q_DR_SIZE = 12'h010;
  localparam logic [11:0] Q_DR_PROD = 12'h014;
  localparam logic [11:0] Q_CR_BASE_LO = 12'h01C;
  localparam logic [11:0] Q_CR_BASE_HI = 12'h020;
  localparam logic [11:0] Q_CR_SIZE = 12'h024;
  localparam logic [11:0] Q_CR_PROD = 12'h028;
  localparam logic [11:0] Q_CR_CONS = 12'h02C;
  localparam logic [11:0] Q_COAL_CNT = 12'h030;
  localparam logic [11:0] Q_JOBS = 12'h038;
  localparam logic [31:0] ID_VALUE = 32'h4A49_4345;  // "JICE"
  // Queue 0 attributes: weight 1, AxPROT and AxCACHE checked on every AR and AW.
  localparam logic [2:0] Q_AXPROT = 3'b010;
  localparam logic [3:0] Q_AXCACHE = 4'b0011;
  localparam logic [15:0] POLICY_ALL = 16'hFF0F;  // every direction, path and queue
  localparam logic [7:0] ST_OK = 8'd0;
  localparam logic [7:0] ST_AUTH_FAIL = 8'd1;

  // ---------------------------------------------------------------------------------------
  // Clocks, resets, ports
  // ---------------------------------------------------------------------------------------
  logic clk_i;
  logic pclk_i;
  logic rst_ni;
  logic presetn_i;

  initial begin
    clk_i = 1'b0;
    forever #(CLK_HALF) clk_i = ~clk_i;
  end

  initial begin
    pclk_i = 1'b0;
    forever #(PCLK_HALF) pclk_i = ~pclk_i;
  end

  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [           11:0] paddr;
  logic [           31:0] pwdata;
  logic [            3:0] pstrb;
  logic [           31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic [   AXI_ID_W-1:0] awid;
  logic [ AXI_ADDR_W-1:0] awaddr;
  logic [            7:0] awlen;
  logic [            2:0] awsize;
  logic [            1:0] awburst;
  logic                   awlock;
  logic [            3:0] awcache;
  logic [            2:0] awprot;
  logic                   awvalid;
  logic                   awready;
  logic [ AXI_DATA_W-1:0] wdata;
  logic [  AXI_BYTES-1:0] wstrb;
  logic                   wlast;
  logic                   wvalid;
  logic                   wready;
  logic [   AXI_ID_W-1:0] bid;
  logic [            1:0] bresp;
  logic                   bvalid;
  logic                   bready;
  logic [   AXI_ID_W-1:0] arid;
  logic [ AXI_ADDR_W-1:0] araddr;
  logic [            7:0] arlen;
  logic [            2:0] arsize;
  logic [            1:0] arburst;
  logic                   arlock;
  logic [            3:0] arcache;
  logic [            2:0] arprot;
  logic                   arvalid;
  logic                   arready;
  logic [   AXI_ID_W-1:0] rid;
  logic [ AXI_DATA_W-1:0] rdata;
  logic [            1:0] rresp;
  logic                   rlast;
  logic                   rvalid;
  logic                   rready;
  logic                   s_tready;
  logic                   m_tvalid;
  logic [STRM_DATA_W-1:0] m_tdata;
  logic [ STRM_BYTES-1:0] m_tkeep;
  logic                   m_tlast;
  logic [    TUSER_W-1:0] m_tuser;
  logic                   kreq_valid;
  logic                   kreq_ready;
  logic [            1:0] kreq_cmd;
  logic [      CTX_W-1:0] kreq_ctx;
  logic [            1:0] kreq_size;
  logic [      KEY_W-1:0] kreq_key;
  logic [           15:0] kreq_policy;
  logic                   krsp_valid;
  logic [            2:0] krsp_status;
  logic [      CTX_W-1:0] krsp_ctx;
  logic                   irq;

  jice_top #(
      .AXI_DATA_W        (AXI_DATA_W),
      .AXI_ADDR_W        (AXI_ADDR_W),
      .AXI_ID_W          (AXI_ID_W),
      .STRM_DATA_W       (STRM_DATA_W),
      .AES_UNROLLED      (AES_UNROLLED),
      .AES_KS_MASK       (AES_KS_MASK),
      .GHASH_LANES       (GHASH_LANES),
      .GF_MUL_STAGES     (GF_MUL_STAGES),
      .NUM_CTX           (NUM_CTX),
      .NUM_QUEUES        (NUM_QUEUES),
      .RD_MAX_OUTSTANDING(RD_MAX_OUTSTANDING),
      .JOB_SLOTS         (JOB_SLOTS),
      .INLINE_FRAMES     (INLINE_FRAMES)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_en_i       (1'b0),
      .pclk_i          (pclk_i),
      .presetn_i       (presetn_i),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (3'b000),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awlock_o  (awlock),
      .m_axi_awcache_o (awcache),
      .m_axi_awprot_o  (awprot),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_bid_i     (bid),
      .m_axi_bresp_i   (bresp),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_arlock_o  (arlock),
      .m_axi_arcache_o (arcache),
      .m_axi_arprot_o  (arprot),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (arready),
      .m_axi_rid_i     (rid),
      .m_axi_rdata_i   (rdata),
      .m_axi_rresp_i   (rresp),
      .m_axi_rlast_i   (rlast),
      .m_axi_rvalid_i  (rvalid),
      .m_axi_rready_o  (rready),
      .s_axis_tvalid_i (1'b0),
      .s_axis_tready_o (s_tready),
      .s_axis_tdata_i  ({STRM_DATA_W{1'b0}}),
      .s_axis_tkeep_i  ({STRM_BYTES{1'b0}}),
      .s_axis_tlast_i  (1'b0),
      .s_axis_tuser_i  ({TUSER_W{1'b0}}),
      .m_axis_tvalid_o (m_tvalid),
      .m_axis_tready_i (1'b1),
      .m_axis_tdata_o  (m_tdata),
      .m_axis_tkeep_o  (m_tkeep),
      .m_axis_tlast_o  (m_tlast),
      .m_axis_tuser_o  (m_tuser),
      .key_req_valid_i (kreq_valid),
      .key_req_ready_o (kreq_ready),
      .key_req_cmd_i   (kreq_cmd),
      .key_req_ctx_i   (kreq_ctx),
      .key_req_size_i  (kreq_size),
      .key_req_key_i   (kreq_key),
      .key_req_policy_i(kreq_policy),
      .key_req_xpn_i   (1'b0),
      .key_req_ssci_i  ('0),
      .key_req_salt_i  ('0),
      .key_req_usage_i ('0),
      .key_req_key2_i  ('0),
      .key_rsp_valid_o (krsp_valid),
      .key_rsp_ready_i (1'b1),
      .key_rsp_status_o(krsp_status),
      .key_rsp_ctx_o   (krsp_ctx),
      .irq_o           (irq)
  );

  // ---------------------------------------------------------------------------------------
  // Log and cycle count
  // ---------------------------------------------------------------------------------------
  integer errors;
  integer trace;
  integer cycle;
  integer max_cycles;

  // An X or Z bit in v (written out: Icarus 13 gets $isunknown of a concatenation wrong).
  function automatic logic has_x(input logic [255:0] v);
    return (^v) === 1'bx;
  endfunction

  task automatic log_error(input string msg);
    errors = errors + 1;
    if (errors <= MAX_ERRORS) $display("ERROR: cycle %0d: %s", cycle, msg);
  endtask

  task automatic fail_now(input string msg);
    $display("TEST FAILED: cycle %0d: %s (%0d errors)", cycle, msg, errors);
    $fatal(1, "%s", msg);
  endtask

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail_now($sformatf("watchdog: %0d cycles", max_cycles));
  end

  // ---------------------------------------------------------------------------------------
  // Memory model: random fill; the bytes the engine may write are marked
  // ---------------------------------------------------------------------------------------
  logic [ 7:0] mem      [MEM_BYTES];
  logic [ 7:0] mem_fill [MEM_BYTES];
  logic        mem_wr_ok[MEM_BYTES];
  logic [31:0] seed;

  // xorshift32: the same fill in every simulator.
  function automatic logic [31:0] next_rand(input logic [31:0] x);
    logic [31:0] y;
    y = x ^ (x << 13);
    y = y ^ (y >> 17);
    return y ^ (y << 5);
  endfunction

  task automatic put_bytes_le(input integer a, input logic [63:0] v, input integer n);
    for (integer k = 0; k < n; k++) begin
      mem[a+k] = v[8*k+:8];
      mem_fill[a+k] = v[8*k+:8];
    end
  endtask

  function automatic logic [63:0] get_le(input integer a, input integer n);
    logic [63:0] v;
    v = '0;
    for (integer k = 0; k < n; k++) v[8*k+:8] = mem[a+k];
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------
  // AXI4 memory slave. Handshakes are decided at the falling edge from the settled outputs
  // and the inputs the bench drives for the coming rising edge; the next inputs are applied
  // at that rising edge. Reads answer in order after RD_LAT cycles, writes are answered in
  // order B_LAT cycles after WLAST; W beats are taken only behind an accepted AW.
  // ---------------------------------------------------------------------------------------
  integer                  rq_addr    [QDEPTH];
  integer                  rq_len     [QDEPTH];
  integer                  rq_id      [QDEPTH];
  integer                  rq_due     [QDEPTH];
  integer                  rq_head;
  integer                  rq_n;
  integer                  r_beat;
  integer                  wq_addr    [QDEPTH];
  integer                  wq_len     [QDEPTH];
  integer                  wq_id      [QDEPTH];
  integer                  wq_head;
  integer                  wq_n;
  integer                  w_beat;
  integer                  bq_id      [QDEPTH];
  integer                  bq_due     [QDEPTH];
  integer                  bq_head;
  integer                  bq_n;
  integer                  n_ar;
  integer                  n_r;
  integer                  n_aw;
  integer                  n_w;
  integer                  n_b;

  logic                    arready_nx;
  logic                    awready_nx;
  logic                    wready_nx;
  logic                    rvalid_nx;
  logic   [  AXI_ID_W-1:0] rid_nx;
  logic   [AXI_DATA_W-1:0] rdata_nx;
  logic                    rlast_nx;
  logic                    bvalid_nx;
  logic   [  AXI_ID_W-1:0] bid_nx;

  // Address checks of a burst on AR or AW.
  task automatic check_ax(input string ch, input logic [AXI_ADDR_W-1:0] a, input logic [7:0] len,
                          input logic [2:0] size, input logic [1:0] burst, input logic lock,
                          input logic [3:0] cache, input logic [2:0] prot);
    integer first;
    if (has_x(256'({a, len, size, burst, lock, cache, prot}))) begin
      log_error($sformatf("%s with unknown bits: addr %h len %h size %h", ch, a, len, size));
      return;
    end
    if (burst != 2'b01) log_error($sformatf("%s %h: burst type %0d, not INCR", ch, a, burst));
    if (32'(size) != $clog2(AXI_BYTES)) log_error($sformatf("%s %h: size %0d", ch, a, size));
    if (len > 8'd15) log_error($sformatf("%s %h: %0d beats", ch, a, len + 1));
    if (lock) log_error($sformatf("%s %h: exclusive access", ch, a));
    if (cache != Q_AXCACHE)
      log_error($sformatf("%s %h: AxCACHE %h, queue set %h", ch, a, cache, Q_AXCACHE));
    if (prot != Q_AXPROT)
      log_error($sformatf("%s %h: AxPROT %h, queue set %h", ch, a, prot, Q_AXPROT));
    first = int'(a) - (int'(a) % AXI_BYTES);
    if ((first % 4096) + (int'(len) + 1) * AXI_BYTES > 4096)
      log_error($sformatf("%s %h: %0d beats cross a 4 KB boundary", ch, a, len + 1));
    if (int'(a) + (int'(len) + 1) * AXI_BYTES > MEM_BYTES)
      log_error($sformatf("%s %h: outside the memory model", ch, a));
  endtask

  function automatic logic [AXI_DATA_W-1:0] read_beat(input integer a);
    logic   [AXI_DATA_W-1:0] d;
    integer                  base;
    base = a - (a % AXI_BYTES);
    for (integer l = 0; l < AXI_BYTES; l++) begin
      d[8*l+:8] = (base + l < MEM_BYTES) ? mem[base+l] : 8'hxx;
    end
    return d;
  endfunction

  task automatic write_beat(input integer a, input integer beat, input logic [AXI_DATA_W-1:0] d,
                            input logic [AXI_BYTES-1:0] s);
    integer base;
    base = a - (a % AXI_BYTES);
    if (has_x(256'(s))) begin
      log_error($sformatf("W beat at %h: unknown strobes %b", base, s));
      return;
    end
    for (integer l = 0; l < AXI_BYTES; l++) begin
      if (!s[l]) continue;
      if ((beat == 0) && (l < a % AXI_BYTES)) begin
        log_error($sformatf(
                  "W beat at %h: strobe of lane %0d below the start address %h", base, l, a));
      end else if (base + l >= MEM_BYTES || !mem_wr_ok[base+l]) begin
        log_error($sformatf(
                  "write of byte %h, outside the destinations and the completion ring", base + l));
      end else if (has_x(256'(d[8*l+:8]))) begin
        log_error($sformatf("write of byte %h with unknown data %h", base + l, d[8*l+:8]));
      end else begin
        mem[base+l] = d[8*l+:8];
      end
    end
  endtask

  always @(negedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      rq_n       = 0;
      wq_n       = 0;
      bq_n       = 0;
      r_beat     = 0;
      w_beat     = 0;
      arready_nx = 1'b0;
      awready_nx = 1'b0;
      wready_nx  = 1'b0;
      rvalid_nx  = 1'b0;
      bvalid_nx  = 1'b0;
    end else begin
      if (has_x(256'({arvalid, awvalid, wvalid, rready, bready}))) begin
        log_error($sformatf(
                  "AXI valid or ready unknown: AR %b AW %b W %b R %b B %b",
                  arvalid,
                  awvalid,
                  wvalid,
                  rready,
                  bready
                  ));
      end
      // Transfers of the coming rising edge.
      if (arvalid === 1'b1 && arready) begin
        check_ax("AR", araddr, arlen, arsize, arburst, arlock, arcache, arprot);
        rq_addr[(rq_head+rq_n)%QDEPTH] = int'(araddr);
        rq_len[(rq_head+rq_n)%QDEPTH]  = int'(arlen);
        rq_id[(rq_head+rq_n)%QDEPTH]   = int'(arid);
        rq_due[(rq_head+rq_n)%QDEPTH]  = cycle + RD_LAT;
        rq_n                           = rq_n + 1;
        n_ar                           = n_ar + 1;
      end
      if (rvalid && rready === 1'b1) begin
        n_r = n_r + 1;
        if (trace != 0)
          $display("trace: cycle %0d: R %h id %0d beat %0d", cycle, rdata, rid, r_beat);
        if (r_beat == rq_len[rq_head]) begin
          r_beat  = 0;
          rq_head = (rq_head + 1) % QDEPTH;
          rq_n    = rq_n - 1;
        end else begin
          r_beat = r_beat + 1;
        end
      end
      if (awvalid === 1'b1 && awready) begin
        check_ax("AW", awaddr, awlen, awsize, awburst, awlock, awcache, awprot);
        wq_addr[(wq_head+wq_n)%QDEPTH] = int'(awaddr);
        wq_len[(wq_head+wq_n)%QDEPTH]  = int'(awlen);
        wq_id[(wq_head+wq_n)%QDEPTH]   = int'(awid);
        wq_n                           = wq_n + 1;
        n_aw                           = n_aw + 1;
      end
      if (wvalid === 1'b1 && wready) begin
        n_w = n_w + 1;
        if (trace != 0) begin
          $display("trace: cycle %0d: W %h strb %b at %h", cycle, wdata, wstrb,
                   wq_addr[wq_head] + w_beat * AXI_BYTES);
        end
        write_beat(wq_addr[wq_head] + w_beat * AXI_BYTES, w_beat, wdata, wstrb);
        if (wlast !== (w_beat == wq_len[wq_head])) begin
          log_error($sformatf(
                    "WLAST %b on beat %0d of the %0d-beat burst at %h",
                    wlast,
                    w_beat,
                    wq_len[wq_head] + 1,
                    wq_addr[wq_head]
                    ));
        end
        if (w_beat == wq_len[wq_head]) begin
          bq_id[(bq_head+bq_n)%QDEPTH]  = wq_id[wq_head];
          bq_due[(bq_head+bq_n)%QDEPTH] = cycle + B_LAT;
          bq_n                          = bq_n + 1;
          w_beat                        = 0;
          wq_head                       = (wq_head + 1) % QDEPTH;
          wq_n                          = wq_n - 1;
        end else begin
          w_beat = w_beat + 1;
        end
      end
      if (bvalid && bready === 1'b1) begin
        n_b     = n_b + 1;
        bq_head = (bq_head + 1) % QDEPTH;
        bq_n    = bq_n - 1;
      end
      // Inputs for the next cycle.
      arready_nx = (rq_n < QDEPTH);
      awready_nx = (wq_n < QDEPTH);
      wready_nx  = (wq_n > 0) && (bq_n < QDEPTH);
      rvalid_nx  = (rq_n > 0) && (cycle >= rq_due[rq_head]);
      if (rq_n > 0) begin
        rid_nx   = AXI_ID_W'(rq_id[rq_head]);
        rdata_nx = read_beat(rq_addr[rq_head] + r_beat * AXI_BYTES);
        rlast_nx = (r_beat == rq_len[rq_head]);
      end
      bvalid_nx = (bq_n > 0) && (cycle >= bq_due[bq_head]);
      if (bq_n > 0) bid_nx = AXI_ID_W'(bq_id[bq_head]);
    end
  end

  always @(posedge clk_i) begin
    arready <= arready_nx;
    awready <= awready_nx;
    wready  <= wready_nx;
    rvalid  <= rvalid_nx;
    rid     <= rid_nx;
    rdata   <= rdata_nx;
    rresp   <= 2'b00;
    rlast   <= rlast_nx;
    bvalid  <= bvalid_nx;
    bid     <= bid_nx;
    bresp   <= 2'b00;
  end

  // ---------------------------------------------------------------------------------------
  // APB4 master and key-load port
  // ---------------------------------------------------------------------------------------
  task automatic apb(input logic wr, input logic [11:0] a, input logic [31:0] wd,
                     output logic [31:0] rd);
    integer n;
    @(posedge pclk_i);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= wr;
    paddr   <= a;
    pwdata  <= wr ? wd : 32'h0;
    pstrb   <= wr ? 4'hF : 4'h0;
    @(posedge pclk_i);
    penable <= 1'b1;
    n = 0;
    do begin
      @(negedge pclk_i);
      n = n + 1;
    end while (pready !== 1'b1 && n < 1000);
    if (pready !== 1'b1) fail_now($sformatf("APB access to %h: no PREADY in 1000 cycles", a));
    rd = prdata;
    if (pslverr !== 1'b0)
      log_error($sformatf("APB %s of %h: PSLVERR %b", wr ? "write" : "read", a, pslverr));
    if (!wr && has_x(256'(rd))) log_error($sformatf("APB read of %h: unknown data %h", a, rd));
    @(posedge pclk_i);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_wr(input logic [11:0] a, input logic [31:0] wd);
    logic [31:0] rd;
    apb(1'b1, a, wd, rd);
  endtask

  task automatic apb_rd(input logic [11:0] a, output logic [31:0] rd);
    apb(1'b0, a, 32'h0, rd);
  endtask

  // Install of context c with key size code ks (0 AES-128, 2 AES-256) and key bytes in
  // [255:...] ("Memory and record formats", key-load port); the response must be DONE.
  task automatic install(input integer c, input logic [1:0] ks, input logic [255:0] key);
    integer n;
    @(posedge clk_i);
    kreq_valid  <= 1'b1;
    kreq_cmd    <= 2'd0;
    kreq_ctx    <= CTX_W'(c);
    kreq_size   <= ks;
    kreq_key    <= KEY_W'(key);
    kreq_policy <= POLICY_ALL;
    n = 0;
    do begin
      @(negedge clk_i);
      n = n + 1;
    end while (kreq_ready !== 1'b1 && n < 10000);
    if (kreq_ready !== 1'b1) fail_now($sformatf("install of context %0d not accepted", c));
    @(posedge clk_i);
    kreq_valid <= 1'b0;
    n = 0;
    do begin
      @(negedge clk_i);
      n = n + 1;
    end while (krsp_valid !== 1'b1 && n < 20000);
    if (krsp_valid !== 1'b1) fail_now($sformatf("install of context %0d: no response", c));
    if (krsp_status !== 2'd0 || krsp_ctx !== CTX_W'(c)) begin
      log_error($sformatf(
                "install of context %0d: response status %0d context %0d", c, krsp_status, krsp_ctx
                ));
    end
    @(posedge clk_i);
  endtask

  // ---------------------------------------------------------------------------------------
  // Test cases: key_size key iv aad pt ct tag, hexadecimal, "-" empty
  // ---------------------------------------------------------------------------------------
  // Fields of the cases as bytes (Icarus keeps no arrays of strings): field f of case i at
  // c_byte[(i*NFIELDS+f)*MAX_FIELD + b], its length in c_len[i*NFIELDS+f].
  localparam integer NFIELDS = 6;
  localparam integer MAX_FIELD = 64;
  localparam integer F_KEY = 0;
  localparam integer F_IV = 1;
  localparam integer F_AAD = 2;
  localparam integer F_PT = 3;
  localparam integer F_CT = 4;
  localparam integer F_TAG = 5;
  integer       c_ks  [                  NCASES];
  integer       c_len [          NCASES*NFIELDS];
  logic   [7:0] c_byte[NCASES*NFIELDS*MAX_FIELD];

  function automatic integer flen(input integer i, input integer f);
    return c_len[i*NFIELDS+f];
  endfunction

  function automatic logic [7:0] fbyte(input integer i, input integer f, input integer b);
    return c_byte[(i*NFIELDS+f)*MAX_FIELD+b];
  endfunction

  function automatic integer hex_len(input string s);
    return (s == "-") ? 0 : s.len() / 2;
  endfunction

  function automatic logic [7:0] hex_byte(input string s, input integer i);
    logic [7:0] c;
    logic [7:0] v;
    v = '0;
    for (integer k = 0; k < 2; k++) begin
      c = s[2*i+k];
      if (c >= 8'h30 && c <= 8'h39) v = {v[3:0], 4'(c - 8'h30)};
      else if (c >= 8'h61 && c <= 8'h66) v = {v[3:0], 4'(c - 8'h57)};
      else v = 8'hxx;
    end
    return v;
  endfunction

  function automatic logic [255:0] key_word(input integer i);
    logic [255:0] k;
    k = '0;
    for (integer b = 0; b < flen(i, F_KEY); b++) k[255-8*b-:8] = fbyte(i, F_KEY, b);
    return k;
  endfunction

  task automatic put_field(input integer i, input integer f, input string s);
    if (hex_len(s) > MAX_FIELD) fail_now($sformatf("case %0d: field %0d too long", i + 1, f));
    c_len[i*NFIELDS+f] = hex_len(s);
    for (integer b = 0; b < hex_len(s); b++) c_byte[(i*NFIELDS+f)*MAX_FIELD+b] = hex_byte(s, b);
  endtask

  task automatic read_cases(input string path);
    integer fd;
    integer n;
    integer got;
    integer ks;
    string  line;
    string  f_key;
    string  f_iv;
    string  f_aad;
    string  f_pt;
    string  f_ct;
    string  f_tag;
    fd = $fopen(path, "r");
    if (fd == 0) fail_now({"cannot open ", path});
    n = 0;
    while ($feof(
        fd
    ) == 0) begin
      line = "";
      got  = $fgets(line, fd);
      if (got == 0 || line.len() < 2 || line[0] == "#") continue;
      if (n >= NCASES) fail_now($sformatf("%s: more than %0d cases", path, NCASES));
      got = $sscanf(line, "%d %s %s %s %s %s %s", ks, f_key, f_iv, f_aad, f_pt, f_ct, f_tag);
      if (got != 7) fail_now($sformatf("%s: case %0d has %0d fields, not 7", path, n + 1, got));
      c_ks[n] = ks;
      put_field(n, F_KEY, f_key);
      put_field(n, F_IV, f_iv);
      put_field(n, F_AAD, f_aad);
      put_field(n, F_PT, f_pt);
      put_field(n, F_CT, f_ct);
      put_field(n, F_TAG, f_tag);
      if (c_ks[n] != 8 * flen(n, F_KEY) || flen(n, F_TAG) != 16)
        fail_now($sformatf("%s: case %0d: key or tag length", path, n + 1));
      if (flen(n, F_PT) != flen(n, F_CT))
        fail_now($sformatf("%s: case %0d: plaintext and ciphertext lengths", path, n + 1));
      n = n + 1;
    end
    $fclose(fd);
    if (n != NCASES) fail_now($sformatf("%s: %0d cases, expected %0d", path, n, NCASES));
  endtask

  // ---------------------------------------------------------------------------------------
  // Jobs: the case (1-based), direction, tag length, forged tag, context, buffer offsets
  // ---------------------------------------------------------------------------------------
  integer j_case [NJOBS];
  logic   j_dec  [NJOBS];
  integer j_tlen [NJOBS];
  logic   j_forge[NJOBS];
  integer j_ctx  [NJOBS];
  integer j_dst  [NJOBS];  // destination address
  integer j_out  [NJOBS];  // destination bytes: payload, and the tag when encrypting
  integer k_case [NKEYS];  // case whose key context k holds

  task automatic define_jobs();
    // Contexts: 0 the AES-128 zero key (case 1), 1 the AES-128 key of cases 3-6, 2 the
    // AES-256 key of cases 15-18, 3 the AES-256 zero key (case 13).
    k_case[0] = 1;
    k_case[1] = 3;
    k_case[2] = 15;
    k_case[3] = 13;
    // case 2: 96-bit IV, one block.
    set_job(0, 2, 1'b0, 16, 1'b0, 0);
    // case 4: AAD and a 60-byte payload, unaligned buffers.
    set_job(1, 4, 1'b0, 16, 1'b0, 1);
    // case 6: 480-bit IV read through its pointer (IV hash), tag truncated to 12 bytes.
    set_job(2, 6, 1'b0, 12, 1'b0, 1);
    // case 16: AES-256 decryption, published ciphertext and tag.
    set_job(3, 16, 1'b1, 16, 1'b0, 2);
    // case 17: AES-256, 64-bit IV inline (IV hash), tag truncated to 8 bytes.
    set_job(4, 17, 1'b0, 8, 1'b0, 2);
    // case 13: AES-256 empty job (tag only).
    set_job(5, 13, 1'b0, 16, 1'b0, 3);
    // case 4 decrypted with a forged tag: AUTH_FAIL, the plaintext written.
    set_job(6, 4, 1'b1, 16, 1'b1, 1);
  endtask

  task automatic set_job(input integer k, input integer cs, input logic dec, input integer tlen,
                         input logic forge, input integer ctx);
    j_case[k]  = cs;
    j_dec[k]   = dec;
    j_tlen[k]  = tlen;
    j_forge[k] = forge;
    j_ctx[k]   = ctx;
  endtask

  // Writes job k's descriptor, IV, AAD and source into memory; marks its destination.
  task automatic place_job(input integer k);
    integer         i;
    integer         base;
    integer         iv_a;
    integer         aad_a;
    integer         src_a;
    integer         d;
    integer         iv_n;
    integer         aad_n;
    integer         pld_n;
    logic           inl;
    logic   [ 31:0] ctrl;
    logic   [127:0] iv_field;
    logic   [  7:0] tb;
    i        = j_case[k] - 1;
    base     = JOB_BASE + k * JOB_STRIDE;
    iv_a     = base;
    aad_a    = base + 32'h080 + k;
    src_a    = base + 32'h100 + 3 * k;
    d        = base + 32'h200 + 5 * k;
    iv_n     = flen(i, F_IV);
    aad_n    = flen(i, F_AAD);
    pld_n    = flen(i, F_PT);
    inl      = (iv_n <= 16);
    j_dst[k] = d;
    j_out[k] = pld_n + (j_dec[k] ? 0 : j_tlen[k]);
    for (integer b = 0; b < iv_n; b++) put_bytes_le(iv_a + b, 64'(fbyte(i, F_IV, b)), 1);
    for (integer b = 0; b < aad_n; b++) put_bytes_le(aad_a + b, 64'(fbyte(i, F_AAD, b)), 1);
    for (integer b = 0; b < pld_n; b++) begin
      put_bytes_le(src_a + b, 64'(fbyte(i, j_dec[k] ? F_CT : F_PT, b)), 1);
    end
    if (j_dec[k]) begin
      // The expected tag follows the payload in the source.
      for (integer b = 0; b < j_tlen[k]; b++) begin
        tb = fbyte(i, F_TAG, b);
        if (j_forge[k] && b == 0) tb = tb ^ 8'h01;
        put_bytes_le(src_a + pld_n + b, 64'(tb), 1);
      end
    end
    for (integer b = 0; b < j_out[k]; b++) mem_wr_ok[d+b] = 1'b1;
    // Descriptor ("Memory and record formats", descriptor): CTRL with the IRQ bit.
    ctrl = {
      8'(j_ctx[k]), 1'b0, 7'(iv_n), 3'b000, 5'(j_tlen[k]), 2'b00, 1'b1, 3'b000, inl, j_dec[k]
    };
    iv_field = '0;
    if (inl) begin
      for (integer b = 0; b < iv_n; b++) iv_field[8*b+:8] = fbyte(i, F_IV, b);
    end else begin
      iv_field[31:0] = 32'(iv_a);
    end
    put_bytes_le(DR_BASE + 64 * k + 0, 64'(ctrl), 4);
    put_bytes_le(DR_BASE + 64 * k + 4, 64'h0, 4);
    put_bytes_le(DR_BASE + 64 * k + 8, 64'h0C00_C1E5_0000_0000 | 64'(k), 8);
    put_bytes_le(DR_BASE + 64 * k + 16, 64'(aad_n), 4);
    put_bytes_le(DR_BASE + 64 * k + 20, 64'(pld_n), 4);
    put_bytes_le(DR_BASE + 64 * k + 24, iv_field[63:0], 8);
    put_bytes_le(DR_BASE + 64 * k + 32, iv_field[127:64], 8);
    put_bytes_le(DR_BASE + 64 * k + 40, 64'(aad_a), 8);
    put_bytes_le(DR_BASE + 64 * k + 48, 64'(src_a), 8);
    put_bytes_le(DR_BASE + 64 * k + 56, 64'(d), 8);
  endtask

  // Completion record and output of job k, at the cycle its record appears.
  task automatic check_job(input integer k);
    integer        i;
    integer        pld_n;
    logic   [63:0] cookie;
    logic   [ 7:0] st_exp;
    logic   [ 7:0] b;
    logic   [ 7:0] e;
    integer        a;
    integer        bad;
    string         got_s;
    string         exp_s;
    i      = j_case[k] - 1;
    pld_n  = flen(i, F_PT);
    a      = CR_BASE + 16 * k;
    cookie = get_le(a, 8);
    st_exp = j_forge[k] ? ST_AUTH_FAIL : ST_OK;
    if (cookie !== (64'h0C00_C1E5_0000_0000 | 64'(k)))
      log_error($sformatf("job %0d: completion cookie %h", k, cookie));
    if (mem[a+8] !== st_exp)
      log_error($sformatf("job %0d (case %0d): status %0d, expected %0d", k, i + 1, mem[a+8], st_exp
                ));
    if (mem[a+9] !== 8'h00)
      log_error($sformatf("job %0d: error phase and queue byte %h", k, mem[a+9]));
    if (mem[a+10] !== 8'(j_ctx[k])) log_error($sformatf("job %0d: context %0d", k, mem[a+10]));
    if (mem[a+11] !== 8'h80) log_error($sformatf("job %0d: phase byte %h", k, mem[a+11]));
    if (get_le(a + 12, 4) !== 64'(j_out[k]))
      log_error($sformatf("job %0d: %0d bytes written, expected %0d", k, get_le(a + 12, 4), j_out[k]
                ));
    bad = 0;
    for (integer n = 0; n < j_out[k]; n++) begin
      b = mem[j_dst[k]+n];
      if (n < pld_n) e = fbyte(i, j_dec[k] ? F_PT : F_CT, n);
      else e = fbyte(i, F_TAG, n - pld_n);
      if (b !== e) begin
        bad = bad + 1;
        if (bad <= 4) begin
          log_error($sformatf(
                    "job %0d (case %0d): %s byte %0d is %h, expected %h",
                    k,
                    i + 1,
                    (n < pld_n) ? "output" : "tag",
                    (n < pld_n) ? n : n - pld_n,
                    b,
                    e
                    ));
        end
      end
    end
    if (bad != 0) begin
      got_s = "";
      exp_s = "";
      for (integer n = 0; n < j_out[k]; n++) begin
        got_s = {got_s, $sformatf("%h", mem[j_dst[k]+n])};
        exp_s = {
          exp_s,
          $sformatf(
              "%h", (n < pld_n) ? fbyte(i, j_dec[k] ? F_PT : F_CT, n) : fbyte(i, F_TAG, n - pld_n)
          )
        };
      end
      $display("info: job %0d destination %h: %s", k, j_dst[k], got_s);
      $display("info: job %0d expected     %h: %s", k, j_dst[k], exp_s);
    end
    $display("info: cycle %0d: job %0d (case %0d, %s, tag %0d, status %0d): %0d of %0d bytes right",
             cycle, k, i + 1, j_dec[k] ? "decrypt" : "encrypt", j_tlen[k], mem[a+8],
             j_out[k] - bad, j_out[k]);
  endtask

  // ---------------------------------------------------------------------------------------
  // The run
  // ---------------------------------------------------------------------------------------
  initial begin : run
    logic   [31:0] v;
    string         path;
    integer        t0;
    integer        n;
    integer        changed;
    errors      = 0;
    cycle       = 0;
    seed        = 32'h4A49_4345;
    rst_ni      = 1'b0;
    presetn_i   = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    kreq_valid  = 1'b0;
    kreq_cmd    = '0;
    kreq_ctx    = '0;
    kreq_size   = '0;
    kreq_key    = '0;
    kreq_policy = '0;
    arready     = 1'b0;
    awready     = 1'b0;
    wready      = 1'b0;
    rvalid      = 1'b0;
    rid         = '0;
    rdata       = '0;
    rresp       = '0;
    rlast       = 1'b0;
    bvalid      = 1'b0;
    bid         = '0;
    bresp       = '0;
    rq_head     = 0;
    wq_head     = 0;
    bq_head     = 0;
    n_ar        = 0;
    n_r         = 0;
    n_aw        = 0;
    n_w         = 0;
    n_b         = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 300000;
    if (!$value$plusargs("trace=%d", trace)) trace = 0;
    if (!$value$plusargs("cases=%s", path)) path = "dv/tests/fixtures/gcm_spec_cases.txt";
    if (!AES_KS_MASK[0] || !AES_KS_MASK[2]) fail_now("the jobs need AES-128 and AES-256");
    read_cases(path);
    define_jobs();
    for (integer a = 0; a < MEM_BYTES; a++) begin
      seed         = next_rand(seed);
      mem[a]       = seed[7:0];
      mem_fill[a]  = mem[a];
      mem_wr_ok[a] = 1'b0;
    end
    for (integer k = 0; k < NJOBS; k++) place_job(k);
    // The completion ring starts zeroed; the engine may write all of it.
    for (integer a = CR_BASE; a < CR_BASE + (16 << RING_LOG2); a++) begin
      put_bytes_le(a, 64'h0, 1);
      mem_wr_ok[a] = 1'b1;
    end

    // Reset: both asserted from time 0, APB released first.
    repeat (4) @(posedge pclk_i);
    @(negedge pclk_i);
    presetn_i = 1'b1;
    repeat (20) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    apb_rd(REG_ID, v);
    if (v !== ID_VALUE) log_error($sformatf("ID register %h, expected %h", v, ID_VALUE));
    n = 0;
    do begin
      apb_rd(REG_STATUS, v);
      n = n + 1;
    end while (v[1] !== 1'b0 && n < 200);
    if (v[1] !== 1'b0) fail_now("STATUS.KEY_BUSY still set after reset");
    $display("info: cycle %0d: out of reset, context store initialized", cycle);

    for (integer k = 0; k < NKEYS; k++) begin
      install(k, (c_ks[k_case[k]-1] == 256) ? 2'd2 : 2'd0, key_word(k_case[k] - 1));
    end
    $display("info: cycle %0d: %0d keys installed", cycle, NKEYS);

    // Queue 0 ("Registers", per-queue registers), interrupt on the NJOBS-th completion.
    apb_wr(Q0 + Q_CTRL, 32'h0);
    apb_wr(Q0 + Q_DR_BASE_LO, DR_BASE);
    apb_wr(Q0 + Q_DR_BASE_HI, 32'h0);
    apb_wr(Q0 + Q_DR_SIZE, RING_LOG2);
    apb_wr(Q0 + Q_CR_BASE_LO, CR_BASE);
    apb_wr(Q0 + Q_CR_BASE_HI, 32'h0);
    apb_wr(Q0 + Q_CR_SIZE, RING_LOG2);
    apb_wr(Q0 + Q_CR_CONS, 32'h0);
    apb_wr(Q0 + Q_COAL_CNT, NJOBS);
    apb_wr(REG_IRQ_ENABLE, 32'h1);
    apb_wr(Q0 + Q_CTRL, {12'h0, Q_AXCACHE, 1'b0, Q_AXPROT, 4'h1, 8'h01});
    apb_wr(REG_CTRL, 32'h1);
    t0 = cycle;
    apb_wr(Q0 + Q_DR_PROD, NJOBS);
    $display("info: cycle %0d: %0d jobs posted", cycle, NJOBS);

    // Completions in ring order, each checked in the cycle its phase bit appears.
    for (integer k = 0; k < NJOBS; k++) begin
      n = 0;
      while (mem[CR_BASE+16*k+11][7] !== 1'b1 && n < 100000) begin
        @(negedge clk_i);
        n = n + 1;
      end
      if (mem[CR_BASE+16*k+11][7] !== 1'b1) fail_now($sformatf("no completion of job %0d", k));
      check_job(k);
      if (k < NJOBS - 1 && irq !== 1'b0)
        log_error($sformatf("irq_o %b before the last completion", irq));
    end
    $display("info: cycle %0d: %0d completions in %0d cycles from the doorbell", cycle, NJOBS,
             cycle - t0);

    // End state.
    repeat (100) @(posedge clk_i);
    if (irq !== 1'b1) log_error($sformatf("irq_o %b after the last completion", irq));
    apb_rd(Q0 + Q_CR_PROD, v);
    if (v[15:0] !== 16'(NJOBS)) log_error($sformatf("Q_CR_PROD %0d, expected %0d", v[15:0], NJOBS));
    apb_rd(Q0 + Q_JOBS, v);
    if (v !== NJOBS) log_error($sformatf("Q_JOBS %0d, expected %0d", v, NJOBS));
    apb_rd(REG_STATUS, v);
    if (v[0] !== 1'b1 || v[15:8] !== 8'h00)
      log_error($sformatf("STATUS %h: not idle or halted", v));
    apb_rd(REG_IRQ_STATUS, v);
    if (v[0] !== 1'b1) log_error($sformatf("IRQ_STATUS %h: queue 0 completion bit not set", v));
    apb_wr(REG_IRQ_STATUS, 32'h1);
    repeat (20) @(posedge clk_i);
    if (irq !== 1'b0) log_error($sformatf("irq_o %b after IRQ_STATUS was cleared", irq));
    if (rq_n != 0 || wq_n != 0 || bq_n != 0)
      log_error($sformatf(
                "AXI bursts outstanding at the end: %0d read, %0d write, %0d B", rq_n, wq_n, bq_n));
    changed = 0;
    for (integer a = 0; a < MEM_BYTES; a++) begin
      if (!mem_wr_ok[a] && mem[a] !== mem_fill[a]) changed = changed + 1;
    end
    if (changed != 0) log_error($sformatf("%0d bytes outside the destinations changed", changed));
    $display("info: AXI: %0d AR, %0d R, %0d AW, %0d W, %0d B", n_ar, n_r, n_aw, n_w, n_b);
    if (n_ar == 0 || n_aw == 0) log_error("no AXI traffic");
    if (errors == 0) begin
      $display("TEST PASSED: %0d jobs, completions, output, tags and end state as expected", NJOBS);
    end else begin
      fail_now($sformatf("%0d errors", errors));
    end
    $finish;
  end

endmodule : tb_gls_jobs
