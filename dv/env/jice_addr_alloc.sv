// jice_addr_alloc: address allocator of the top-level bench.
// Function: hands out byte ranges of the AXI address space for rings, descriptors' buffers
//           and SG lists, from bump pointers in a few regions: low memory, a region around
//           the 4 GiB boundary and one near the top of the address space (only when
//           AXI_ADDR_W > 32, so that 32-bit carries of address adds are exercised). Ranges of
//           one allocation never share an AXI beat with another one: allocations are at
//           least 64 bytes apart. A region wraps to its start when full; its size keeps the
//           ranges of jobs still in flight far from the wrap.
class jice_addr_alloc;

  longint unsigned lo                                                                 [$];
  longint unsigned hi                                                                 [$];
  longint unsigned nxt                                                                [$];
  int unsigned     high_pct;  // percent of the data buffers placed outside low memory

  function new(int unsigned addr_w);
    lo.push_back(64'h0100_0000);
    hi.push_back(64'h7000_0000);
    if (addr_w > 32) begin
      lo.push_back(64'hF800_0000);
      hi.push_back(64'h1_0800_0000);
      lo.push_back((64'h1 << addr_w) - 64'h1000_0000);
      hi.push_back((64'h1 << addr_w) - 64'h0010_0000);
      high_pct = 30;
    end else begin
      lo.push_back(64'h8000_0000);
      hi.push_back(64'hF000_0000);
      high_pct = 20;
    end
    foreach (lo[k]) nxt.push_back(lo[k]);
  endfunction

  // n bytes (n >= 1) at an address whose offset modulo align is ofs (align a power of 2).
  // region: -1 picks one at random (high_pct), else the region index.
  function longint unsigned get(int unsigned n, int unsigned align = 1, int unsigned ofs = 0,
                                int region = -1);
    int unsigned     r;
    longint unsigned a;
    longint unsigned gap;
    int unsigned     low;
    if (region < 0) begin
      r = ($urandom_range(99, 0) < high_pct) ? $urandom_range(lo.size() - 1, 1) : 0;
    end else begin
      r = region;
    end
    if (align == 0) align = 1;
    if (n == 0) n = 1;
    low = ofs & (align - 1);
    gap = 64 + longint'($urandom_range(3, 0)) * 64;
    a   = nxt[r] + gap;
    a   = (a + longint'(align) - 1) & ~(longint'(align) - 1);
    a   = a + longint'(low);
    if (a + longint'(n) + 64 > hi[r]) begin
      a = lo[r] + 64;
      a = (a + longint'(align) - 1) & ~(longint'(align) - 1);
      a = a + longint'(low);
    end
    nxt[r] = a + longint'(n);
    return a;
  endfunction

  // A buffer at a random byte alignment (align 0), or aligned to align; with exact at an odd
  // multiple of align (offset align modulo 2 x align), so that it is never more aligned.
  function longint unsigned get_buf(int unsigned n, int unsigned align = 0, bit exact = 1'b0);
    if (align == 0) return get(n, 64, $urandom_range(63, 0));
    if (exact) return get(n, 2 * align, align);
    return get(n, align, 0);
  endfunction

endclass : jice_addr_alloc
