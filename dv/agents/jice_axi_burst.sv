// jice_axi_burst: one AXI4 burst as the memory agent holds it.
// Function: address, ID, length and size of a read or write burst with the cycle from which
//           it may be answered; per-beat responses and progress of a read; collected beats
//           of a write. INCR bursts: beat i is at the size-aligned address plus i * bytes.
class jice_axi_burst;

  bit write;
  int unsigned id;
  longint unsigned addr;
  int unsigned len;  // AxLEN: beats - 1
  int unsigned size;  // AxSIZE: log2 of the bytes per beat
  int unsigned burst;  // AxBURST
  longint unsigned accept_cycle;
  longint unsigned ready_cycle;  // first cycle it may be answered
  int unsigned beat;  // next beat to send (read) or to collect (write)
  logic [1:0] resp[$];  // read: response of each beat
  logic [127:0] wdata[$];  // write: collected beats
  logic [15:0] wstrb[$];
  bit wlast[$];
  longint unsigned wcycle[$];  // write: cycle each beat was accepted
  logic [1:0] bresp;

  function int unsigned nbytes();
    return 1 << size;
  endfunction

  function longint unsigned beat_addr(int unsigned i);
    longint unsigned nb;
    nb = longint'(nbytes());
    return (addr & ~(nb - 1)) + longint'(i) * nb;
  endfunction

  function longint unsigned last_addr();
    return beat_addr(len) + longint'(nbytes()) - 1;
  endfunction

  function string describe();
    return
        $sformatf("%s id %0d addr %h len %0d size %0d", write ? "AW" : "AR", id, addr, len, size);
  endfunction

endclass : jice_axi_burst
