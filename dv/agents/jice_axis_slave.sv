// jice_axis_slave: AXI4-Stream slave of the top-level bench (the MAC side of the inline
//                  egress port).
// Function: drives TREADY at random (ready_rate percent of the cycles) and collects the
//           beats into frames (bytes with TKEEP set, TUSER of the last beat). With expect_idle
//           set, any cycle with TVALID high is reported: the inline port of this release holds
//           its egress TVALID low.
class jice_axis_slave;

  virtual jice_tb_axis_if        vif;
  jice_tb_cfg                    cfg;
  int unsigned                   ready_rate;
  bit                            expect_idle;
  longint unsigned               n_valid_cycles;
  bytes_t                        frames         [$];
  logic                   [63:0] last_user      [$];
  bytes_t                        cur;

  function new(jice_tb_cfg c, virtual jice_tb_axis_if v);
    cfg            = c;
    vif            = v;
    ready_rate     = 70;
    expect_idle    = 1'b1;
    n_valid_cycles = 0;
    vif.tready     = 1'b0;
  endfunction

  task run();
    int unsigned nb;
    nb = cfg.strm_data_w / 8;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.tready <= 1'b0;
        cur = {};
        continue;
      end
      if (vif.tvalid !== 1'b0) begin
        n_valid_cycles++;
        if (expect_idle && n_valid_cycles <= 4) begin
          jice_tb_log::error($sformatf(
                             "inline egress TVALID is %b; this release holds it low", vif.tvalid));
        end
      end
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        for (int unsigned i = 0; i < nb; i++) if (vif.tkeep[i]) cur.push_back(vif.tdata[8*i+:8]);
        if (vif.tlast === 1'b1) begin
          frames.push_back(cur);
          last_user.push_back(vif.tuser);
          cur = {};
        end
      end
      vif.tready <= ($urandom_range(99, 0) < ready_rate);
    end
  endtask

endclass : jice_axis_slave
