// jice_mem_model: sparse byte-addressed memory of the reference model and the AXI memory
//                 agent.
// Function: an associative array of bytes indexed by a 64-bit byte address. Bytes never
//           written read as the fill value (0 unless set). Byte strings are in string order
//           (byte 0 at the lowest address); numbers and records are little-endian: byte k of
//           a record is bits [8k+7:8k] of the record, as the specification's memory formats
//           define. Beat helpers give an AXI data bus view: lane i of a beat at an aligned
//           address a is byte a + i.
class jice_mem_model;

  byte unsigned mem[longint unsigned];
  byte unsigned fill;

  function new(byte unsigned fill_value = 8'h00);
    fill = fill_value;
  endfunction

  function void clear();
    mem.delete();
  endfunction

  function bit written(longint unsigned addr);
    return mem.exists(addr);
  endfunction

  function void write_byte(longint unsigned addr, byte unsigned b);
    mem[addr] = b;
  endfunction

  function byte unsigned read_byte(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return fill;
  endfunction

  function void write_bytes(longint unsigned addr, bytes_t b);
    foreach (b[k]) mem[addr+64'(k)] = b[k];
  endfunction

  function bytes_t read_bytes(longint unsigned addr, int unsigned n);
    bytes_t b;
    for (int unsigned k = 0; k < n; k++) b.push_back(read_byte(addr + 64'(k)));
    return b;
  endfunction

  // Little-endian number or record of n bytes (n <= 64).
  function void write_le(longint unsigned addr, logic [511:0] v, int unsigned n);
    for (int unsigned k = 0; k < n && k < 64; k++) mem[addr+64'(k)] = v[8*k+:8];
  endfunction

  function logic [511:0] read_le(longint unsigned addr, int unsigned n);
    logic [511:0] v;
    v = '0;
    for (int unsigned k = 0; k < n && k < 64; k++) v[8*k+:8] = read_byte(addr + 64'(k));
    return v;
  endfunction

  function void write64(longint unsigned addr, logic [63:0] v);
    write_le(addr, 512'(v), 8);
  endfunction

  function logic [63:0] read64(longint unsigned addr);
    logic [511:0] v;
    v = read_le(addr, 8);
    return v[63:0];
  endfunction

  function void write128(longint unsigned addr, logic [127:0] v);
    write_le(addr, 512'(v), 16);
  endfunction

  function logic [127:0] read128(longint unsigned addr);
    logic [511:0] v;
    v = read_le(addr, 16);
    return v[127:0];
  endfunction

  // Records of the specification's memory formats.
  function void write_desc(longint unsigned addr, desc_t d);
    write_le(addr, d, DESC_BYTES);
  endfunction

  function desc_t read_desc(longint unsigned addr);
    return desc_t'(read_le(addr, DESC_BYTES));
  endfunction

  function void write_sg(longint unsigned addr, sg_t e);
    write128(addr, e);
  endfunction

  function sg_t read_sg(longint unsigned addr);
    return sg_t'(read128(addr));
  endfunction

  function void write_cpl(longint unsigned addr, cpl_t c);
    write128(addr, c);
  endfunction

  function cpl_t read_cpl(longint unsigned addr);
    return cpl_t'(read128(addr));
  endfunction

  // AXI beat of nbytes lanes (nbytes <= 16) at the lane-aligned address addr: lane i in bits
  // [8i+7:8i].
  function logic [127:0] read_beat(longint unsigned addr, int unsigned nbytes);
    logic [511:0] v;
    v = read_le(addr, nbytes);
    return v[127:0];
  endfunction

  // Writes the lanes whose strobe bit is set.
  function void write_beat(longint unsigned addr, logic [127:0] data, logic [15:0] strb,
                           int unsigned nbytes);
    for (int unsigned k = 0; k < nbytes && k < 16; k++) begin
      if (strb[k]) mem[addr+64'(k)] = data[8*k+:8];
    end
  endfunction

  // A copy, e.g. the memory before a job for comparing bytes that may stay unchanged.
  function jice_mem_model copy();
    jice_mem_model m;
    m     = new(fill);
    m.mem = mem;
    return m;
  endfunction

endclass : jice_mem_model
