// jice_axis_master: AXI4-Stream master of the top-level bench (the MAC side of the inline
//                   ingress port).
// Function: send() streams one frame (bytes in order, STRM_DATA_W/8 bytes a beat, byte k of a
//           beat on lane k, TKEEP all ones but on the last beat, which has lanes 0..n-1, the
//           sideband word on TUSER of the first beat and zero on the others) with random
//           TVALID gaps (valid_rate percent of the beats go out without a gap cycle before
//           them), holding each beat until TREADY. Between frames TVALID is low. send()
//           returns the cycles (the link's edge count) of the first and the last beat's
//           handshake in t_first and t_last; a core reset during the frame ends it at once
//           with aborted set (the rest of the frame is not sent). monitor() counts beats
//           taken and reports TREADY unknown out of reset.
// Usage:    the inline frame sequence (jice_il_seq) is the only caller; a test sets
//           valid_rate (100: no gaps inside a frame).
class jice_axis_master;

  virtual jice_tb_axis_if vif;
  jice_tb_cfg             cfg;
  int unsigned            valid_rate;
  longint unsigned        n_beats;
  longint unsigned        n_frames;
  longint unsigned        last_activity;
  longint unsigned        t_first;
  longint unsigned        t_last;
  bit                     aborted;

  function new(jice_tb_cfg c, virtual jice_tb_axis_if v);
    cfg           = c;
    vif           = v;
    valid_rate    = 80;
    n_beats       = 0;
    n_frames      = 0;
    last_activity = 0;
    t_first       = 0;
    t_last        = 0;
    aborted       = 1'b0;
    vif.tvalid    = 1'b0;
    vif.tdata     = '0;
    vif.tkeep     = '0;
    vif.tlast     = 1'b0;
    vif.tuser     = '0;
  endfunction

  task monitor();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) continue;
      if ($isunknown(vif.tready)) jice_tb_log::error("inline ingress TREADY unknown out of reset");
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        n_beats++;
        last_activity = vif.cycle;
      end
    end
  endtask

  task send(bytes_t frame, logic [TUSER_W-1:0] tuser);
    int unsigned nb;
    int unsigned off;
    nb      = cfg.strm_data_w / 8;
    off     = 0;
    aborted = 1'b0;
    while (off < frame.size()) begin
      logic [127:0] d;
      logic [ 15:0] k;
      d = '0;
      k = '0;
      for (int unsigned i = 0; i < nb && off + i < frame.size(); i++) begin
        d[8*i+:8] = frame[off+i];
        k[i]      = 1'b1;
      end
      // Gap cycles before the beat, then the beat from this edge on: a beat follows the
      // previous handshake with no idle cycle unless a gap is drawn.
      while ($urandom_range(
          99, 0
      ) >= valid_rate) begin
        vif.tvalid <= 1'b0;
        @(posedge vif.clk);
      end
      vif.tvalid <= 1'b1;
      vif.tdata  <= d;
      vif.tkeep  <= k;
      vif.tlast  <= (off + nb >= frame.size());
      vif.tuser  <= (off == 0) ? tuser : '0;
      do begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          vif.tvalid <= 1'b0;
          aborted = 1'b1;
          return;
        end
      end while (vif.tready !== 1'b1);
      if (off == 0) t_first = vif.cycle;
      t_last = vif.cycle;
      off += nb;
    end
    vif.tvalid <= 1'b0;
    n_frames++;
  endtask

endclass : jice_axis_master
