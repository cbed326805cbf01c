package svl2_io_pkg;

  import svl2_pkg::*;

  localparam int unsigned BeatBytes = IoDataBits / 8;
  localparam int unsigned LaneBits = $clog2(BeatBytes);
  localparam int unsigned QuarterBits = LineOffsetBits - LaneBits;
  localparam int unsigned SegBits = LineOffsetBits + 1;
  localparam int unsigned LeftBits = 9;
  localparam int unsigned MaxSize = $clog2(BeatBytes);
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef logic [MaxPaBits-1:0] addr_t;
  typedef logic [LineOffsetBits-1:0] offset_t;

  // burst as accepted on AR or AW; wrap_mask is the wrap length minus one
  typedef struct packed {
    logic [IoAxiIdBits-1:0] id;
    addr_t                  addr;
    logic [7:0]             len;
    logic [2:0]             size;
    logic                   wrap;
    logic [7:0]             wrap_mask;
  } burst_t;

  function automatic burst_t make_burst(logic [IoAxiIdBits-1:0] id, addr_t addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst);
    burst_t b;
    b.id = id;
    b.addr = addr;
    b.len = len;
    b.size = (size > 3'(MaxSize)) ? 3'(MaxSize) : size;
    b.wrap = (burst == BurstWrap);
    b.wrap_mask = 8'((({1'b0, len} + 9'd1) << b.size) - 9'd1);
    return b;
  endfunction

  function automatic logic [7:0] size_mask(logic [2:0] size);
    return 8'((9'd1 << size) - 9'd1);
  endfunction

  // address of the next beat, within the 4 KiB page that an axi burst never leaves
  function automatic addr_t next_beat(addr_t addr, logic [2:0] size, logic wrap,
                                      logic [7:0] wrap_mask);
    logic [11:0] aligned;
    logic [11:0] step;
    addr_t next;
    aligned = addr[11:0] & ~12'(size_mask(size));
    step = aligned + (12'd1 << size);
    next = {addr[MaxPaBits-1:12], step};
    if (wrap) begin
      next = addr;
      next[7:0] = (addr[7:0] & ~wrap_mask) | (step[7:0] & wrap_mask);
    end
    return next;
  endfunction

  function automatic logic [BeatBytes-1:0] beat_lanes(logic [LaneBits-1:0] first, logic [2:0] size);
    logic [ LaneBits-1:0] base;
    logic [BeatBytes-1:0] lanes;
    base = first & ~LaneBits'(size_mask(size));
    for (int unsigned k = 0; k < BeatBytes; k++) begin
      lanes[k] = (LaneBits'(k) >= first) && ((k - 32'(base)) < (32'd1 << size));
    end
    return lanes;
  endfunction

  // a wrap of more than one line that starts inside a line comes back to that line at its end
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic revisits(burst_t burst);
    return burst.wrap && burst.wrap_mask >= 8'(LineBytes) && burst.addr[5:0] != '0;
  endfunction

  function automatic logic same_line(addr_t a, addr_t b);
    return a[MaxPaBits-1:LineOffsetBits] == b[MaxPaBits-1:LineOffsetBits];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
