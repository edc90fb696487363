// jice_tb_cfg: configuration of the top-level bench.
// Function: the jice_top parameters of the configuration under test (from tb_top's
//           parameters) and the run-time knobs given as plusargs:
//             +rd_lat=N        AXI read latency: cycles from the AR handshake to the
//                              first beat's RVALID (default 50; the beat is taken a
//                              cycle later at the earliest)
//             +rd_jitter=N     extra random read latency 0..N (default 8)
//             +bp=P            backpressure: every AXI ready/valid of the memory is low in
//                              P percent of the cycles (default 10; 0 = none)
//             +reorder=P       percent of R beats that switch to another ready burst (30)
//             +b_lat=N         BVALID 1..N cycles after a write burst is complete (12)
//             +JOBS=N          job count of the random tests (test default if absent)
//             +max_len=N       largest AAD and payload of random jobs in bytes
//             +max_cycles=N    overall cycle limit (default 3,000,000)
//             +stall_cycles=N  cycles without progress before the watchdog fails (50,000)
//             +verbose=N       message level
//             +max_print=N     error messages printed (default 40; every error counts)
//           The performance tests set the memory's exact timing instead (jice_test_base,
//           perf_memory()).
class jice_tb_cfg;

  // jice_top parameters
  int unsigned           axi_data_w;
  int unsigned           axi_addr_w;
  int unsigned           axi_id_w;
  int unsigned           strm_data_w;
  int unsigned           aes_unrolled;
  logic            [2:0] ks_mask;
  int unsigned           lanes;
  int unsigned           mul_stages;
  int unsigned           num_ctx;
  int unsigned           num_queues;
  int unsigned           rd_max_out;
  int unsigned           job_slots;
  int unsigned           inline_frames;
  int unsigned           axi_bytes;
  // Algorithms built (jice_top parameters KWRAP_EN, CMAC_EN, XTS_EN and CHAINS, set by
  // tb_top). The XTS tests, the XTS jobs of the generator and the XTS installs of the key
  // driver are behind xts_en: an XTS test run with xts_en 0 fails.
  bit                    kwrap_en;
  bit                    cmac_en;
  bit                    xts_en;
  int unsigned           chains;
  string                 name;

  // run-time knobs
  int unsigned           rd_lat;
  int unsigned           rd_jitter;
  int unsigned           bp;
  int unsigned           reorder;
  int unsigned           b_lat;
  int unsigned           jobs;
  bit                    jobs_given;
  int unsigned           max_len;
  bit                    max_len_given;
  longint unsigned       max_cycles;
  longint unsigned       stall_cycles;
  int unsigned           verbose;

  function new();
    rd_lat        = 50;
    rd_jitter     = 8;
    bp            = 10;
    reorder       = 30;
    b_lat         = 12;
    jobs          = 0;
    jobs_given    = 1'b0;
    max_len       = 1024;
    max_len_given = 1'b0;
    max_cycles    = 3_000_000;
    stall_cycles  = 50_000;
    verbose       = 0;
    kwrap_en      = 1'b0;
    cmac_en       = 1'b0;
    xts_en        = 1'b0;
    chains        = 0;
  endfunction

  function void set_params(int unsigned axi_data_w_p, int unsigned axi_addr_w_p,
                           int unsigned axi_id_w_p, int unsigned strm_data_w_p,
                           int unsigned aes_unrolled_p, int unsigned ks_mask_p,
                           int unsigned lanes_p, int unsigned mul_stages_p, int unsigned num_ctx_p,
                           int unsigned num_queues_p, int unsigned rd_max_out_p,
                           int unsigned job_slots_p, int unsigned inline_frames_p);
    axi_data_w = axi_data_w_p;
    axi_addr_w = axi_addr_w_p;
    axi_id_w = axi_id_w_p;
    strm_data_w = strm_data_w_p;
    aes_unrolled = aes_unrolled_p;
    ks_mask = 3'(ks_mask_p);
    lanes = lanes_p;
    mul_stages = mul_stages_p;
    num_ctx = num_ctx_p;
    num_queues = num_queues_p;
    rd_max_out = rd_max_out_p;
    job_slots = job_slots_p;
    inline_frames = inline_frames_p;
    axi_bytes = axi_data_w / 8;
    name          = (axi_data_w == 128 && num_queues == 8) ? "zonal-gateway" :
        (axi_data_w == 64 && num_queues == 2) ? "body-controller" : "custom";
  endfunction

  // The algorithm parameters of jice_top: KWRAP_EN, CHAINS and, once jice_top has it,
  // XTS_EN (0 until then).
  function void set_algs(int unsigned kwrap_en_p, int unsigned chains_p, int unsigned xts_en_p = 0);
    kwrap_en = (kwrap_en_p != 0);
    chains   = chains_p;
    xts_en   = (xts_en_p != 0);
  endfunction

  function void read_plusargs();
    int unsigned v;
    longint unsigned lv;
    if ($value$plusargs("rd_lat=%d", v)) rd_lat = v;
    if ($value$plusargs("rd_jitter=%d", v)) rd_jitter = v;
    if ($value$plusargs("bp=%d", v)) bp = (v > 95) ? 95 : v;
    if ($value$plusargs("reorder=%d", v)) reorder = (v > 100) ? 100 : v;
    if ($value$plusargs("b_lat=%d", v)) b_lat = (v == 0) ? 1 : v;
    if ($value$plusargs("JOBS=%d", v)) begin
      jobs       = v;
      jobs_given = 1'b1;
    end
    if ($value$plusargs("max_len=%d", v)) begin
      max_len       = v;
      max_len_given = 1'b1;
    end
    if ($value$plusargs("max_cycles=%d", lv)) max_cycles = lv;
    if ($value$plusargs("stall_cycles=%d", lv)) stall_cycles = lv;
    if ($value$plusargs("verbose=%d", v)) verbose = v;
    jice_tb_log::verbosity = verbose;
    if ($value$plusargs("max_print=%d", v)) jice_tb_log::max_print = v;
  endfunction

  function jice_eng_cfg_t eng();
    return eng_cfg(num_ctx, num_queues, ks_mask, axi_addr_w, cmac_en, xts_en, kwrap_en);
  endfunction

  function bit ks_ok(key_size_e ks);
    return (ks != 2'd3) && ks_mask[ks];
  endfunction

  // A key size the configuration supports, chosen at random.
  function key_size_e rand_ks();
    key_size_e ks;
    do ks = key_size_e'($urandom_range(2, 0)); while (!ks_ok(ks));
    return ks;
  endfunction

  function string describe();
    return $sformatf(
        {
          "%s: AXI %0d bits, address %0d bits, AES %s mask %b, q=%0d, %0d contexts,",
          " %0d queues, %0d reads, %0d slots; rd_lat %0d, bp %0d%%"
        },
        name,
        axi_data_w,
        axi_addr_w,
        (aes_unrolled != 0) ? "unrolled" : "iterative",
        ks_mask,
        lanes,
        num_ctx,
        num_queues,
        rd_max_out,
        job_slots,
        rd_lat,
        bp
    );
  endfunction

endclass : jice_tb_cfg
