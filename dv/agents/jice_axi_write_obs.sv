// jice_axi_write_obs: observer of the writes that reach the AXI memory agent.
// Function: the agent calls wrote() for every byte with its strobe set in a completed write
//           burst (whether or not the burst is answered with an error) and w_beat() for every
//           W beat accepted. The scoreboard extends this class to check write ranges and to
//           count payload beats; the base class does nothing.
class jice_axi_write_obs;

  virtual function void wrote(longint unsigned addr, byte unsigned value, logic [1:0] resp);
  endfunction

  virtual function void w_beat(longint unsigned cyc, longint unsigned addr, logic [15:0] strb);
  endfunction

endclass : jice_axi_write_obs
