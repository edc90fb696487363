// jice_axis_slave: AXI4-Stream slave of the top-level bench (the MAC side of the inline
//                  egress port).
// Function: drives TREADY at random (ready_rate percent of the cycles high; 100: always
//           ready) and collects the beats into frames (jice_il_egress: bytes with TKEEP set,
//           TUSER of the last beat, per beat its offset, byte count, first-valid and
//           handshake cycles). Per beat it checks what a MAC relies on: no unknown TDATA
//           lane with TKEEP set, TKEEP, TLAST or TUSER on a valid beat; TKEEP all ones before
//           the last beat; on the last beat TKEEP contiguous from lane 0 (zero only for a frame
//           with no byte); TUSER zero before the last beat. With expect_idle set (every test
//           that sends no inline frame) any cycle with TVALID high is an error.
// Usage:    the environment starts run(); jice_il_scoreboard pops frames[]; a test sets
//           ready_rate for egress backpressure.
class jice_axis_slave;

  virtual jice_tb_axis_if vif;
  jice_tb_cfg             cfg;
  int unsigned            ready_rate;
  bit                     expect_idle;
  longint unsigned        n_valid_cycles;
  longint unsigned        n_beats;
  longint unsigned        last_activity;
  jice_il_egress          frames         [$];
  jice_il_egress          cur;
  bit                     in_beat;

  function new(jice_tb_cfg c, virtual jice_tb_axis_if v);
    cfg            = c;
    vif            = v;
    ready_rate     = 70;
    expect_idle    = 1'b1;
    n_valid_cycles = 0;
    n_beats        = 0;
    last_activity  = 0;
    cur            = new();
    in_beat        = 1'b0;
    vif.tready     = 1'b0;
  endfunction

  // Drops a partly received frame (after a core reset).
  function void flush_partial();
    cur     = new();
    in_beat = 1'b0;
  endfunction

  task run();
    int unsigned nb;
    nb = cfg.strm_data_w / 8;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        vif.tready <= 1'b0;
        if (cur.beats() > 0 || in_beat) flush_partial();
        continue;
      end
      if (vif.tvalid !== 1'b0) begin
        n_valid_cycles++;
        if (expect_idle && n_valid_cycles <= 4) begin
          jice_tb_log::error($sformatf(
                             "inline egress TVALID is %b with no inline frame sent", vif.tvalid));
        end
      end
      if (vif.tvalid === 1'b1 && !in_beat) begin
        cur.beat_valid.push_back(vif.cycle);
        in_beat = 1'b1;
      end
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) take_beat(nb);
      vif.tready <= ($urandom_range(99, 0) < ready_rate);
    end
  endtask

  function void take_beat(int unsigned nb);
    logic [15:0] keep;
    int unsigned n;
    n_beats++;
    last_activity = vif.cycle;
    in_beat       = 1'b0;
    keep          = vif.tkeep & 16'((17'h1 << nb) - 17'h1);
    n             = 0;
    if ($isunknown({keep, vif.tlast, vif.tuser})) begin
      fault($sformatf(
            "beat %0d: TKEEP %h, TLAST %b or TUSER %h unknown",
            cur.beats(),
            vif.tkeep,
            vif.tlast,
            vif.tuser
            ));
    end
    for (int unsigned i = 0; i < nb; i++) begin
      if (keep[i] === 1'b1) begin
        if ($isunknown(vif.tdata[8*i+:8]))
          fault($sformatf("beat %0d: lane %0d unknown", cur.beats(), i));
        if (n != i)
          fault($sformatf("beat %0d: TKEEP %h not contiguous from lane 0", cur.beats(), keep));
        cur.data.push_back(vif.tdata[8*i+:8]);
        n++;
      end
    end
    cur.beat_off.push_back(cur.data.size() - n);
    cur.beat_n.push_back(n);
    cur.beat_hs.push_back(vif.cycle);
    if (vif.tlast !== 1'b1) begin
      if (n != nb)
        fault($sformatf("beat %0d: TKEEP %h before the last beat", cur.beats() - 1, keep));
      if (vif.tuser !== '0) begin
        fault($sformatf("beat %0d: TUSER %h before the last beat", cur.beats() - 1, vif.tuser));
      end
      return;
    end
    if (n == 0 && cur.data.size() != 0) fault("last beat with TKEEP zero after bytes");
    cur.user = vif.tuser;
    frames.push_back(cur);
    cur = new();
  endfunction

  function void fault(string msg);
    if (cur.faults == "") cur.faults = msg;
    jice_tb_log::error({"inline egress: ", msg});
  endfunction

endclass : jice_axis_slave
