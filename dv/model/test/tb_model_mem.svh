// Memory test of tb_model: byte, little-endian word and record access of jice_mem_model, the
// descriptor round trip through memory and AXI beat strobes.
function automatic void test_mem_model();
  jice_mem_model m;
  jice_mem_model m2;
  desc_t d;
  desc_t d2;
  bytes_t b;
  m = new(8'ha5);
  check(m.read_byte(64'h1234) == 8'ha5, "mem: unwritten byte reads the fill value");
  check(!m.written(64'h1234), "mem: unwritten byte not marked written");
  m.write64(64'h100, 64'h0807060504030201);
  check(m.read_byte(64'h100) == 8'h01 && m.read_byte(64'h107) == 8'h08,
        "mem: 64-bit word little-endian");
  check(m.read64(64'h100) == 64'h0807060504030201, "mem: 64-bit word round trip");
  m.write128(64'h200, 128'h0f0e0d0c0b0a09080706050403020100);
  check(m.read_byte(64'h20f) == 8'h0f, "mem: 128-bit record byte 15 at the top");
  check(m.read128(64'h200) == 128'h0f0e0d0c0b0a09080706050403020100, "mem: 128-bit round trip");
  b = m.read_bytes(64'h200, 4);
  check(b.size() == 4 && b[0] == 8'h00 && b[3] == 8'h03, "mem: byte string in address order");
  d              = '0;
  d.ctrl.ctx     = 8'h5a;
  d.ctrl.tag_len = 5'd16;
  d.ctrl.iv_len  = 7'd12;
  d.ctrl.dir     = DIR_DEC;
  d.cookie       = 64'hfeed_face_dead_beef;
  d.dst_ptr      = 64'h1122_3344_5566_7788;
  m.write_desc(64'h1000, d);
  check(m.read_byte(64'h1000) == 8'h01, "mem: descriptor byte 0 is CTRL[7:0] (DIR)");
  check(m.read_byte(64'h1003) == 8'h5a, "mem: descriptor byte 3 is CTX");
  check(m.read_byte(64'h1001) == 8'h10, "mem: descriptor byte 1 is TAG_LEN");
  check(m.read_byte(64'h1008) == 8'hef, "mem: descriptor cookie little-endian at byte 8");
  check(m.read_byte(64'h103f) == 8'h11, "mem: descriptor byte 63 is DSTPTR[63:56]");
  d2 = m.read_desc(64'h1000);
  check(d2 == d, "mem: descriptor round trip");
  m.write_beat(64'h3000, {16{8'h77}}, 16'h00f0, 16);
  check(m.read_byte(64'h3003) == 8'ha5 && m.read_byte(64'h3004) == 8'h77 && m.read_byte(64'h3008
        ) == 8'ha5, "mem: beat write honours strobes");
  check(m.read_beat(64'h3000, 8) == 128'h7777_7777_a5a5_a5a5, "mem: 8-byte beat read, lane 0 low");
  m2 = m.copy();
  m2.write_byte(64'h3004, 8'h00);
  check(m.read_byte(64'h3004) == 8'h77, "mem: copy is independent");
endfunction
