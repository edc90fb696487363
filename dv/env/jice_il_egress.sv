// jice_il_egress: one frame as the inline egress port gave it (collected by jice_axis_slave).
// Function: the bytes with TKEEP set in beat order, TUSER of the last beat, and per beat the
//           frame byte offset it starts at, its byte count, the cycle (the link's edge
//           count) in which it was first valid and the cycle of its handshake. beat_of(k)
//           gives the beat holding byte k. The slave also records the protocol faults it
//           saw inside the frame (TUSER not zero before the last beat, TKEEP shape).
// Usage:    jice_il_scoreboard pops these from the slave and compares them with the
//           predicted frames; tests read the cycles for latency figures.
class jice_il_egress;

  bytes_t                        data;
  logic            [TUSER_W-1:0] user;
  int unsigned                   beat_off  [$];
  int unsigned                   beat_n    [$];
  longint unsigned               beat_valid[$];
  longint unsigned               beat_hs   [$];
  string                         faults;

  function new();
    data   = {};
    user   = '0;
    faults = "";
  endfunction

  function int unsigned beats();
    return beat_off.size();
  endfunction

  // Beat holding frame byte k (the last beat when k is past the end; 0 for no beat).
  function int unsigned beat_of(int unsigned k);
    foreach (beat_off[b]) if (k >= beat_off[b] && k < beat_off[b] + beat_n[b]) return b;
    return (beat_off.size() > 0) ? beat_off.size() - 1 : 0;
  endfunction

  function longint unsigned first_valid();
    return (beat_valid.size() > 0) ? beat_valid[0] : 0;
  endfunction

  function longint unsigned last_valid();
    return (beat_valid.size() > 0) ? beat_valid[beat_valid.size()-1] : 0;
  endfunction

endclass : jice_il_egress
