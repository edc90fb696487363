// jice_drv_host: the shipped C driver (sw/jice_drv.c) as the bench's host CPU runs it.
// Function: each driver call (jice_init, jice_ring_setup, jice_enable, jice_desc_post,
//           jice_cpl_poll) runs in the C harness dv/tb/jice_tb_drv.cpp as a coroutine that
//           stops at every register access. call() starts it and steps it: each access is
//           performed with the APB master through jice_reg_seq (so a PSLVERR is an error),
//           read data goes back to the driver on the next step. Around every step the host
//           memory regions given to the driver (one per ring, at the ring's bus address) are
//           made coherent with the bench memory: bytes the driver changed are written to the
//           memory before the access is made (so a descriptor is in memory before its
//           doorbell), bytes the engine changed reach the driver before it runs on, and a
//           byte changed by both since the last step is an error. The accesses of the last
//           call are logged (read or write, byte offset, data, cycle) for checks of the
//           driver's procedure. One call runs at a time.
// Handshake: call() returns when the driver function has returned; its return value is rc.

import "DPI-C" function int jice_tb_drv_region_add(
  longint unsigned phys,
  int unsigned bytes
);
import "DPI-C" function void jice_tb_drv_region_clear();
import "DPI-C" function int jice_tb_drv_sync_byte(
  int id,
  int unsigned off,
  byte unsigned mem_b,
  output byte unsigned host_b
);
import "DPI-C" function byte unsigned jice_tb_drv_peek(
  int id,
  int unsigned off
);
import "DPI-C" function void jice_tb_drv_job(
  int unsigned alg,
  int unsigned ctx,
  int unsigned decrypt,
  int unsigned tag_len,
  int unsigned iv_len,
  int unsigned iv_inline,
  int unsigned aad_sg,
  int unsigned src_sg,
  int unsigned dst_sg,
  int unsigned irq,
  int unsigned aad_cnt,
  int unsigned src_cnt,
  int unsigned dst_cnt,
  longint unsigned cookie,
  int unsigned aad_len,
  int unsigned pld_len,
  longint unsigned iv_lo,
  longint unsigned iv_hi,
  longint unsigned iv_ptr,
  longint unsigned aad_ptr,
  longint unsigned src_ptr,
  longint unsigned dst_ptr
);
import "DPI-C" function int jice_tb_drv_begin(
  int op,
  int unsigned a0,
  int unsigned a1,
  int unsigned a2,
  int unsigned a3,
  int unsigned a4,
  int unsigned a5
);
import "DPI-C" function int jice_tb_drv_step(
  int unsigned rdata,
  output int unsigned off,
  output int unsigned wdata
);
import "DPI-C" function int jice_tb_drv_result();
import "DPI-C" function string jice_tb_drv_fault();
import "DPI-C" function void jice_tb_drv_cpl(
  output longint unsigned cookie,
  output int unsigned status,
  output int unsigned err_phase,
  output int unsigned qid,
  output int unsigned ctx,
  output int unsigned nbytes
);
import "DPI-C" function void jice_tb_drv_ring(
  int unsigned q,
  output int unsigned prod,
  output int unsigned cons,
  output int unsigned phase,
  output int unsigned dr_log2,
  output int unsigned cr_log2
);
import "DPI-C" function int unsigned jice_tb_drv_idle_polls();

class jice_drv_host;

  // Driver calls of the harness (tb_op) and step results (tb_step), sync results (tb_sync).
  localparam int OP_INIT = 0;
  localparam int OP_RING_SETUP = 1;
  localparam int OP_ENABLE = 2;
  localparam int OP_DESC_POST = 3;
  localparam int OP_CPL_POLL = 4;
  localparam int STEP_FAULT = -1;
  localparam int STEP_DONE = 0;
  localparam int STEP_READ = 1;
  localparam int SYNC_TO_MEM = 1;
  localparam int SYNC_TO_HOST = 2;
  localparam int SYNC_BOTH = 3;
  // Return codes of jice_drv.h.
  localparam int JICE_OK = 0;
  localparam int JICE_EBUSY = -4;

  jice_tb_cfg cfg;
  jice_mem_model mem;
  jice_reg_seq regs;
  virtual jice_tb_ctl_if ctl;

  longint unsigned reg_phys[$];  // regions: bus address and size
  int unsigned reg_bytes[$];
  bit busy;
  // Accesses of the last call.
  bit acc_wr[$];
  logic [11:0] acc_off[$];
  logic [31:0] acc_data[$];
  longint unsigned acc_cycle[$];
  longint unsigned n_calls;
  longint unsigned n_accesses;
  longint unsigned n_to_mem;  // bytes the driver wrote, copied to the memory
  longint unsigned n_to_host;  // bytes the engine wrote, copied to the driver
  longint unsigned n_conflicts;

  function new(jice_tb_cfg c, jice_mem_model m, jice_reg_seq r, virtual jice_tb_ctl_if v);
    cfg         = c;
    mem         = m;
    regs        = r;
    ctl         = v;
    busy        = 1'b0;
    n_calls     = 0;
    n_accesses  = 0;
    n_to_mem    = 0;
    n_to_host   = 0;
    n_conflicts = 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Host memory
  // ---------------------------------------------------------------------------------------
  // A region of host memory at bus address phys; its index, for the driver calls. Its bytes
  // take the memory's values; bytes the memory never held are written with the host's zero,
  // so that the memory agent serves them (it answers never-written bytes with fill values).
  function int region(longint unsigned phys, int unsigned bytes);
    int r;
    reg_phys.push_back(phys);
    reg_bytes.push_back(bytes);
    r = jice_tb_drv_region_add(phys, bytes);
    for (int unsigned o = 0; o < bytes; o++) begin
      if (!mem.written(phys + 64'(o))) mem.write_byte(phys + 64'(o), 8'h00);
    end
    sync();
    return r;
  endfunction

  // The region starting at phys, -1 none.
  function int region_at(longint unsigned phys);
    foreach (reg_phys[r]) if (reg_phys[r] == phys) return r;
    return -1;
  endfunction

  function void clear_regions();
    reg_phys  = {};
    reg_bytes = {};
    jice_tb_drv_region_clear();
  endfunction

  // Host memory and bench memory made coherent, region by region.
  function void sync();
    byte unsigned    h;
    byte unsigned    m;
    int              st;
    longint unsigned a;
    foreach (reg_phys[r]) begin
      for (int unsigned o = 0; o < reg_bytes[r]; o++) begin
        a  = reg_phys[r] + 64'(o);
        m  = mem.read_byte(a);
        st = jice_tb_drv_sync_byte(r, o, m, h);
        if (st == SYNC_TO_MEM) begin
          mem.write_byte(a, h);
          n_to_mem++;
        end else if (st == SYNC_TO_HOST) begin
          n_to_host++;
        end else if (st == SYNC_BOTH) begin
          n_conflicts++;
          if (n_conflicts <= 8) begin
            jice_tb_log::error(
                $sformatf("driver memory at %h: the driver wrote %h and the engine %h", a, h, m));
          end
          mem.write_byte(a, h);
        end
      end
    end
  endfunction

  // The 16 bytes of host memory at bus address a (inside a region), as a completion record.
  function cpl_t peek_cpl(longint unsigned a);
    logic [127:0] v;
    int           r;
    v = '0;
    r = -1;
    foreach (reg_phys[k]) begin
      if (a >= reg_phys[k] && a + 16 <= reg_phys[k] + 64'(reg_bytes[k])) r = k;
    end
    if (r < 0) jice_tb_log::error($sformatf("driver memory: no region holds %h", a));
    else for (int k = 0; k < 16; k++) v[8*k+:8] = jice_tb_drv_peek(r, int'(a - reg_phys[r]) + k);
    return cpl_t'(v);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Driver calls
  // ---------------------------------------------------------------------------------------
  task call(int op, output int rc, input int unsigned a0 = 0, int unsigned a1 = 0,
            int unsigned a2 = 0, int unsigned a3 = 0, int unsigned a4 = 0, int unsigned a5 = 0);
    int                 kind;
    int unsigned        off;
    int unsigned        wdata;
    int unsigned        rdata;
    logic        [31:0] v;
    string              f;
    rc = -100;
    if (busy || jice_tb_drv_begin(op, a0, a1, a2, a3, a4, a5) != 0) begin
      f = jice_tb_drv_fault();
      jice_tb_log::error($sformatf("driver call %0d not started: %s", op, f));
      return;
    end
    busy      = 1'b1;
    acc_wr    = {};
    acc_off   = {};
    acc_data  = {};
    acc_cycle = {};
    rdata     = 0;
    n_calls++;
    forever begin
      sync();
      kind = jice_tb_drv_step(rdata, off, wdata);
      if (kind == STEP_DONE || kind == STEP_FAULT) break;
      sync();
      n_accesses++;
      if (off >= 4096 || off[1:0] != 2'b00) begin
        jice_tb_log::error($sformatf("driver call %0d: register access at offset %h", op, off));
      end
      acc_off.push_back(off[11:0]);
      acc_cycle.push_back(ctl.cycle);
      if (kind == STEP_READ) begin
        regs.rd(off[11:0], v);
        if ($isunknown(v)) jice_tb_log::error($sformatf("driver read of %h: %h", off, v));
        rdata = v;
        acc_wr.push_back(1'b0);
        acc_data.push_back(v);
      end else begin
        regs.wr(off[11:0], wdata);
        acc_wr.push_back(1'b1);
        acc_data.push_back(wdata);
      end
    end
    sync();
    f = jice_tb_drv_fault();
    if (f != "") jice_tb_log::error($sformatf("driver call %0d: %s", op, f));
    rc   = jice_tb_drv_result();
    busy = 1'b0;
  endtask

  task init(output int rc);
    call(OP_INIT, rc);
  endtask

  // jice_ring_setup of queue q with the rings of regions dr and cr.
  task ring_setup(int unsigned q, int dr, int unsigned dr_log2, int cr, int unsigned cr_log2,
                  int unsigned weight, output int rc);
    call(OP_RING_SETUP, rc, q, dr, dr_log2, cr, cr_log2, weight);
  endtask

  task enable(bit lookaside, bit inline_port);
    int rc;
    call(OP_ENABLE, rc, 32'(lookaside), 32'(inline_port));
  endtask

  // jice_desc_post of the job whose descriptor the bench built: its fields as struct
  // jice_job gives them (the driver serializes them again).
  task desc_post(int unsigned q, desc_t d, output int rc);
    logic [63:0] iv_lo;
    logic [63:0] iv_hi;
    logic [63:0] iv_ptr;
    iv_lo  = d.ctrl.iv_inline ? d.iv_field[63:0] : 64'h0;
    iv_hi  = d.ctrl.iv_inline ? d.iv_field[127:64] : 64'h0;
    iv_ptr = d.ctrl.iv_inline ? 64'h0 : d.iv_field[63:0];
    jice_tb_drv_job(32'(d.ctrl.alg), 32'(d.ctrl.ctx), 32'(d.ctrl.dir), 32'(d.ctrl.tag_len),
                    32'(d.ctrl.iv_len), 32'(d.ctrl.iv_inline), 32'(d.ctrl.aad_sg),
                    32'(d.ctrl.src_sg), 32'(d.ctrl.dst_sg), 32'(d.ctrl.irq), 32'(d.sgcnt.aad_cnt),
                    32'(d.sgcnt.src_cnt), 32'(d.sgcnt.dst_cnt), d.cookie, d.aad_len, d.pld_len,
                    iv_lo, iv_hi, iv_ptr, d.aad_ptr, d.src_ptr, d.dst_ptr);
    call(OP_DESC_POST, rc, q);
  endtask

  // jice_cpl_poll of queue q: got with the record as the driver parsed it (PHASE and the
  // reserved bits are not part of the driver's record; they read 0 here).
  task cpl_poll(int unsigned q, output bit got, output cpl_t c);
    int              rc;
    longint unsigned cookie;
    int unsigned     st;
    int unsigned     ph;
    int unsigned     qid;
    int unsigned     ctx;
    int unsigned     nb;
    call(OP_CPL_POLL, rc, q);
    got = (rc == 1);
    c   = '0;
    if (rc != 0 && rc != 1) jice_tb_log::error($sformatf("jice_cpl_poll returned %0d", rc));
    if (!got) return;
    jice_tb_drv_cpl(cookie, st, ph, qid, ctx, nb);
    c.cookie        = cookie;
    c.status        = status_e'(st);
    c.err_phase     = phase_e'(ph);
    c.qid           = 4'(qid);
    c.ctx           = 8'(ctx);
    c.bytes_written = nb;
  endtask

  // The driver's view of queue q's rings: next descriptor entry, next completion entry and
  // the PHASE it expects there.
  function void ring(int unsigned q, output int unsigned prod, output int unsigned cons,
                     output bit phase);
    int unsigned ph;
    int unsigned dl;
    int unsigned cl;
    jice_tb_drv_ring(q, prod, cons, ph, dl, cl);
    phase = ph[0];
  endfunction

  function int unsigned idle_polls();
    return jice_tb_drv_idle_polls();
  endfunction

  function string summary();
    return $sformatf(
        {
          "driver: %0d calls, %0d register accesses, %0d bytes to memory, %0d to the ",
          "driver, %0d conflicts"
        },
        n_calls,
        n_accesses,
        n_to_mem,
        n_to_host,
        n_conflicts
    );
  endfunction

endclass : jice_drv_host
