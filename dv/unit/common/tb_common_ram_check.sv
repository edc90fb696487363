// tb_common_ram_check: random reads and writes of one RAM wrapper against an array model.
// DUAL=0 (jice_ram_1p): each cycle idle, a read or a write. DUAL=1 (jice_ram_1r1w): each cycle
// an independent read and write, with same-address collisions. Addresses favor a small set so
// that words are read back soon after they are written. Checks: read data the cycle after
// the read (a collision returns the old word), held while no new read is issued (1p: no new
// request), and that reads of written words happened.
module tb_common_ram_check #(
    parameter string       NAME  = "ram",
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit          DUAL  = 1'b0,
    parameter int unsigned AW    = 6
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    run_i,
    input  int unsigned             ops_i,
    output logic                    done_o,
    // jice_ram_1p: req/we/addr; jice_ram_1r1w: we/waddr and re/raddr
    output logic                    req_o,
    output logic                    we_o,
    output logic        [   AW-1:0] waddr_o,  // also the address of jice_ram_1p
    output logic        [WIDTH-1:0] wdata_o,
    output logic                    re_o,
    output logic        [   AW-1:0] raddr_o,
    input  logic        [WIDTH-1:0] rdata_i
);

  logic        [WIDTH-1:0] model                                     [DEPTH];
  bit                      written                                   [DEPTH];
  bit                      exp_valid;  // rdata_i must equal exp_data
  logic        [WIDTH-1:0] exp_data;
  int unsigned             ops;
  int unsigned             checked;
  int unsigned             collisions;

  function automatic logic [WIDTH-1:0] rand_word();
    logic [WIDTH-1:0] w;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      w = (w << 32) | WIDTH'($urandom());
    end
    return w;
  endfunction

  function automatic logic [AW-1:0] rand_addr();
    // Half of the accesses go to the first eight words (or all of a smaller array), the rest
    // anywhere, so that the upper rows of a tiled array are reached too.
    if ($urandom_range(1) == 0) begin
      return AW'($urandom_range((DEPTH < 8) ? DEPTH - 1 : 7));
    end
    return AW'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    done_o     = 1'b0;
    req_o      = 1'b0;
    we_o       = 1'b0;
    re_o       = 1'b0;
    waddr_o    = '0;
    raddr_o    = '0;
    wdata_o    = '0;
    exp_valid  = 1'b0;
    exp_data   = '0;
    ops        = 0;
    checked    = 0;
    collisions = 0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && run_i && !done_o) begin
      bit rd;
      bit wr;
      if (exp_valid && (rdata_i !== exp_data)) begin
        $error("%s: read data %h, expected %h", NAME, rdata_i, exp_data);
      end
      if (exp_valid) begin
        checked++;
      end
      rd = DUAL ? re_o : (req_o && !we_o);
      wr = DUAL ? we_o : (req_o && we_o);
      // Read first: a read and a write of one address in this cycle return the old word.
      if (rd) begin
        logic [AW-1:0] a;
        a         = DUAL ? raddr_o : waddr_o;
        exp_valid = written[a];
        exp_data  = model[a];
        if (wr && (waddr_o == raddr_o)) begin
          collisions++;
        end
      end else if (!DUAL && wr) begin
        exp_valid = 1'b0;  // a write request leaves the 1p read data undefined
      end
      if (wr) begin
        model[waddr_o]   = wdata_o;
        written[waddr_o] = 1'b1;
      end
      ops++;
      // Next access.
      if (DUAL) begin
        logic [AW-1:0] a;
        a = rand_addr();
        we_o    <= ($urandom_range(99) < 50);
        re_o    <= ($urandom_range(99) < 50);
        waddr_o <= a;
        raddr_o <= ($urandom_range(3) == 0) ? a : rand_addr();
      end else begin
        int unsigned kind;
        kind = $urandom_range(2);  // 0 idle, 1 read, 2 write
        req_o   <= (kind != 0);
        we_o    <= (kind == 2);
        waddr_o <= rand_addr();
        raddr_o <= '0;
      end
      wdata_o <= rand_word();
      if (ops >= ops_i) begin
        done_o <= 1'b1;
        $display("%s: %0d cycles, %0d reads checked, %0d read-write collisions", NAME, ops,
                 checked, collisions);
        if (checked < ops_i / 8) begin
          $error("%s: only %0d reads of written words", NAME, checked);
        end
        if (DUAL && (collisions == 0)) begin
          $error("%s: no read-write collision exercised", NAME);
        end
      end
    end
  end

endmodule : tb_common_ram_check
