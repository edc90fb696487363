// jice_axis_master: AXI4-Stream master of the top-level bench (the MAC side of the inline
//                   ingress port).
// Function: send() streams one frame (bytes in order, STRM_DATA_W/8 bytes a beat, TKEEP on
//           the last beat, the sideband word on TUSER of the first beat) with random TVALID
//           gaps (valid_rate percent of the cycles), holding each beat until TREADY. Between
//           frames TVALID is low. With expect_idle set, monitor() reports any cycle with TREADY
//           high: the inline port of this release holds its ingress TREADY low.
class jice_axis_master;

  virtual jice_tb_axis_if vif;
  jice_tb_cfg             cfg;
  int unsigned            valid_rate;
  bit                     expect_idle;
  longint unsigned        n_ready_cycles;

  function new(jice_tb_cfg c, virtual jice_tb_axis_if v);
    cfg            = c;
    vif            = v;
    valid_rate     = 80;
    expect_idle    = 1'b1;
    n_ready_cycles = 0;
    vif.tvalid     = 1'b0;
    vif.tdata      = '0;
    vif.tkeep      = '0;
    vif.tlast      = 1'b0;
    vif.tuser      = '0;
  endfunction

  task monitor();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) continue;
      if (vif.tready !== 1'b0) begin
        n_ready_cycles++;
        if (expect_idle && n_ready_cycles <= 4) begin
          jice_tb_log::error($sformatf(
                             "inline ingress TREADY is %b; this release holds it low", vif.tready));
        end
      end
    end
  endtask

  task send(bytes_t frame, logic [63:0] tuser);
    int unsigned nb;
    int unsigned off;
    nb  = cfg.strm_data_w / 8;
    off = 0;
    while (off < frame.size()) begin
      logic [127:0] d;
      logic [ 15:0] k;
      d = '0;
      k = '0;
      for (int unsigned i = 0; i < nb && off + i < frame.size(); i++) begin
        d[8*i+:8] = frame[off+i];
        k[i]      = 1'b1;
      end
      while ($urandom_range(
          99, 0
      ) >= valid_rate) begin
        @(posedge vif.clk);
        vif.tvalid <= 1'b0;
      end
      @(posedge vif.clk);
      vif.tvalid <= 1'b1;
      vif.tdata  <= d;
      vif.tkeep  <= k;
      vif.tlast  <= (off + nb >= frame.size());
      vif.tuser  <= (off == 0) ? tuser : 64'h0;
      do @(posedge vif.clk); while (vif.tready !== 1'b1);
      vif.tvalid <= 1'b0;
      off += nb;
    end
  endtask

endclass : jice_axis_master
