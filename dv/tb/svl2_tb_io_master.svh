typedef logic [IoAxiIdBits-1:0] io_id_t;

localparam logic [1:0] AxiBurstIncr = 2'b01;
localparam logic [1:0] AxiBurstWrap = 2'b10;
localparam logic [1:0] AxiRespOkay = 2'b00;
localparam logic [1:0] AxiRespSlverr = 2'b10;
localparam int unsigned IoBeatBytes = IoDataBits / 8;

class svl2_tb_io_burst;
  int serial;
  bit write;
  io_id_t id;
  logic [39:0] addr;
  logic [7:0] len;
  logic [2:0] size;
  logic [1:0] kind;
  bit lock;

  // per beat: its visit, its bytes in the line and, for writes, the W payload
  int beat_visit[$];
  logic [LineBytes-1:0] beat_mask[$];
  logic [IoDataBits-1:0] wdata[$];
  logic [IoBeatBytes-1:0] wstrb[$];

  // a visit is a run of beats in one line; a WRAP burst that starts inside a line and spans
  // more than one line comes back to that line in a second visit, which is a request of its own
  line_addr_t visit_line[$];
  int visit_last_beat[$];
  logic [LineBytes-1:0] visit_strb[$];
  line_data_t visit_data[$];
  svl2_tb_io_write handles[$];
  svl2_tb_io_read_line views[$];
  line_addr_t lines[$];

  // progress
  bit addr_done;
  int w_sent;
  int r_beats;
  bit done;
  bit timed_out;
  logic [1:0] resp;
  logic [IoDataBits-1:0] rdata[$];
  logic [1:0] rresp[$];
  longint created;
  longint addr_at;
  longint finished;
endclass

class svl2_tb_io_master;
  svl2_tb_ref model;
  svl2_tb_io_ref io_model;
  int walk_cycles;
  longint now;
  longint reset_end;

  // knobs
  int addr_gap_pct = 0;
  int w_gap_pct = 0;
  int rready_pct = 100;
  int bready_pct = 100;
  bit w_before_aw = 1;
  int max_reads = 8;
  int max_writes = 8;
  int timeout = 20000;
  // a directed test may read lines beside a write of them; the io reference model orders both
  bit read_beside_write = 0;

  // random traffic
  int op_pct = 0;
  int write_pct = 50;
  int full_line_pct = 40;
  int strobe_pct = 85;
  int wrap_pct = 20;
  int lock_pct = 5;
  int max_len = 15;
  int ids = 4;
  line_addr_t footprint[$];

  // inputs, sampled at the clock edge
  logic in_awready;
  logic in_wready;
  io_id_t in_bid;
  logic [1:0] in_bresp;
  logic in_bvalid;
  logic in_arready;
  io_id_t in_rid;
  logic [IoDataBits-1:0] in_rdata;
  logic [1:0] in_rresp;
  logic in_rlast;
  logic in_rvalid;

  // outputs, applied after the clock edge
  io_id_t out_awid;
  logic [39:0] out_awaddr;
  logic [7:0] out_awlen;
  logic [2:0] out_awsize;
  logic [1:0] out_awburst;
  logic out_awlock;
  logic out_awvalid;
  logic [IoDataBits-1:0] out_wdata;
  logic [IoBeatBytes-1:0] out_wstrb;
  logic out_wlast;
  logic out_wvalid;
  logic out_bready;
  io_id_t out_arid;
  logic [39:0] out_araddr;
  logic [7:0] out_arlen;
  logic [2:0] out_arsize;
  logic [1:0] out_arburst;
  logic out_arlock;
  logic out_arvalid;
  logic out_rready;

  // queues
  int next_serial;
  svl2_tb_io_burst aw_q[$];
  svl2_tb_io_burst w_q[$];
  svl2_tb_io_burst ar_q[$];
  svl2_tb_io_burst reads_by_id[int][$];
  svl2_tb_io_burst writes_by_id[int][$];
  svl2_tb_io_burst r_open;
  svl2_tb_io_burst outstanding[int];
  int read_lines[line_addr_t];
  int write_lines[line_addr_t];
  int write_line_id[line_addr_t];

  // slave outputs held from the last cycle, for the stability checks
  bit r_waiting;
  logic [IoAxiIdBits+IoDataBits+2:0] r_held;
  bit b_waiting;
  logic [IoAxiIdBits+1:0] b_held;

  // measurement
  longint read_bytes;
  longint write_bytes;
  longint reads_done;
  longint writes_done;
  longint read_latency_sum;
  longint read_latency_max;
  longint first_ready;
  int ids_peak;
  longint bursts_taken;

  function new(svl2_tb_ref ref_model, svl2_tb_io_ref io_ref_model, int sets);
    model = ref_model;
    io_model = io_ref_model;
    walk_cycles = sets;
    reset();
  endfunction

  function void fail(string msg);
    model.fail($sformatf("io: %s", msg));
  endfunction

  function void reset();
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    reads_by_id.delete();
    writes_by_id.delete();
    r_open = null;
    outstanding.delete();
    read_lines.delete();
    write_lines.delete();
    write_line_id.delete();
    r_waiting = 0;
    b_waiting = 0;
    first_ready = -1;
    bursts_taken = 0;
    reset_end = now;
    op_pct = 0;
    drive_idle();
  endfunction

  function void drive_idle();
    out_awid = '0;
    out_awaddr = '0;
    out_awlen = '0;
    out_awsize = '0;
    out_awburst = '0;
    out_awlock = 0;
    out_awvalid = 0;
    out_wdata = '0;
    out_wstrb = '0;
    out_wlast = 0;
    out_wvalid = 0;
    out_bready = 0;
    out_arid = '0;
    out_araddr = '0;
    out_arlen = '0;
    out_arsize = '0;
    out_arburst = '0;
    out_arlock = 0;
    out_arvalid = 0;
    out_rready = 0;
  endfunction

  function bit idle();
    return outstanding.size() == 0;
  endfunction

  function string describe();
    string text = $sformatf("io: %0d bursts outstanding, %0d AW, %0d W, %0d AR queued",
                            outstanding.size(), aw_q.size(), w_q.size(), ar_q.size());
    foreach (outstanding[i]) begin
      svl2_tb_io_burst b = outstanding[i];
      text = {text, $sformatf("\n    burst %0d %s id %0d addr 0x%010h len %0d size %0d %s",
                              b.serial, b.write ? "write" : "read", b.id, b.addr, b.len, b.size,
                              b.kind == AxiBurstWrap ? "WRAP" : "INCR"),
              $sformatf(" address taken %0b, W beats %0d, R beats %0d, age %0d", b.addr_done,
                        b.w_sent, b.r_beats, now - b.created)};
    end
    return text;
  endfunction

  // address of beat n, as AXI4 defines it for INCR and WRAP
  static function logic [39:0] beat_address(logic [39:0] addr, logic [7:0] len, logic [2:0] size,
                                            logic [1:0] kind, int n);
    longint unsigned bytes = 1 << size;
    longint unsigned aligned = (addr / bytes) * bytes;
    longint unsigned total = bytes * (longint'(len) + 1);
    longint unsigned lower;
    longint unsigned a;
    if (kind == AxiBurstWrap) begin
      lower = (addr / total) * total;
      a = aligned + n * bytes;
      if (a >= lower + total) a -= total;
      return 40'(a);
    end
    return (n == 0) ? addr : 40'(aligned + n * bytes);
  endfunction

  // bytes of a beat: from its address up to the end of its size-aligned container
  static function void beat_bytes(logic [39:0] addr, logic [2:0] size, output int first,
                                  output int last);
    longint unsigned bytes = 1 << size;
    first = int'(addr % LineBytes);
    last = int'(((addr / bytes) * bytes + bytes - 1) % LineBytes);
  endfunction

  // a burst that fits AXI4: WRAP has 2, 4, 8 or 16 aligned beats, INCR stays in a 4 KiB page
  function svl2_tb_io_burst build(bit write, io_id_t id, logic [39:0] addr, int len, int size,
                                  logic [1:0] kind, bit lock, int strb_pct);
    svl2_tb_io_burst b = new();
    b.write = write;
    b.id = id;
    b.addr = addr;
    b.len = 8'(len);
    b.size = 3'(size);
    b.kind = kind;
    b.lock = lock;
    if (size > 4 || len > 255) return null;
    if (kind == AxiBurstWrap) begin
      if (!(len == 1 || len == 3 || len == 7 || len == 15)) return null;
      if (addr % (1 << size) != 0) return null;
    end else if ((addr & 40'hfff) + ((len + 1) << size) - (addr % (1 << size)) > 4096) begin
      return null;
    end
    for (int n = 0; n <= len; n++) begin
      logic [39:0] a = beat_address(addr, b.len, b.size, kind, n);
      line_addr_t line = line_addr_t'(a >> LineOffsetBits);
      logic [LineBytes-1:0] mask = '0;
      logic [IoDataBits-1:0] data = '0;
      logic [IoBeatBytes-1:0] strb = '0;
      int first;
      int last;
      int v = b.visit_line.size() - 1;
      beat_bytes(a, b.size, first, last);
      if (n == 0 || b.visit_line[v] != line) begin
        bit seen = 0;
        foreach (b.lines[i]) if (b.lines[i] == line) seen = 1;
        if (!seen) b.lines.push_back(line);
        b.visit_line.push_back(line);
        b.visit_last_beat.push_back(n);
        b.visit_strb.push_back('0);
        b.visit_data.push_back(model.get(line).data);
        v++;
      end
      b.visit_last_beat[v] = n;
      b.beat_visit.push_back(v);
      for (int k = first; k <= last; k++) begin
        int lane = k % IoBeatBytes;
        mask[k] = 1'b1;
        if (write && chance(strb_pct)) begin
          logic [7:0] golden = model.get(line).data[k*8+:8];
          logic [7:0] value = 8'($urandom());
          // differ from the line as it is now, so the model can tell when the write landed
          if (value == golden) value = ~golden;
          strb[lane] = 1'b1;
          data[lane*8+:8] = value;
          b.visit_strb[v][k] = 1'b1;
          b.visit_data[v][k*8+:8] = value;
        end else if (write) begin
          data[lane*8+:8] = 8'($urandom());
        end
      end
      b.beat_mask.push_back(mask);
      b.wdata.push_back(data);
      b.wstrb.push_back(strb);
    end
    return b;
  endfunction

  // one writer ID per line at a time, and no read of a line beside a write of it
  function bit conflicts(svl2_tb_io_burst b);
    foreach (b.lines[i]) begin
      line_addr_t line = b.lines[i];
      if (b.write) begin
        if (read_lines.exists(line) && !read_beside_write) return 1;
        if (write_lines.exists(line) && write_line_id[line] != int'(b.id)) return 1;
      end else if (write_lines.exists(line) && !read_beside_write) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function int reads_out();
    int n = ar_q.size();
    foreach (reads_by_id[i]) n += reads_by_id[i].size();
    return n;
  endfunction

  function int writes_out();
    int n = aw_q.size();
    foreach (writes_by_id[i]) n += writes_by_id[i].size();
    return n;
  endfunction

  // queue a burst; null when it breaks the rules above or a limit
  function svl2_tb_io_burst issue(bit write, io_id_t id, logic [39:0] addr, int len, int size,
                                  logic [1:0] kind = AxiBurstIncr, bit lock = 0,
                                  int strb_pct = 100);
    svl2_tb_io_burst b;
    if (write ? writes_out() >= max_writes : reads_out() >= max_reads) return null;
    b = build(write, id, addr, len, size, kind, lock, strb_pct);
    if (b == null || conflicts(b)) return null;
    b.serial = next_serial++;
    b.created = now;
    foreach (b.lines[i]) begin
      line_addr_t line = b.lines[i];
      if (write) begin
        write_lines[line] = write_lines.exists(line) ? write_lines[line] + 1 : 1;
        write_line_id[line] = int'(id);
      end else begin
        read_lines[line] = read_lines.exists(line) ? read_lines[line] + 1 : 1;
      end
    end
    outstanding[b.serial] = b;
    if (write) begin
      aw_q.push_back(b);
      w_q.push_back(b);
    end else begin
      ar_q.push_back(b);
    end
    return b;
  endfunction

  // a whole line in four 16-byte beats
  function svl2_tb_io_burst read_line(line_addr_t line, io_id_t id, bit lock = 0);
    return issue(0, id, 40'(line) << LineOffsetBits, 3, 4, AxiBurstIncr, lock);
  endfunction

  function svl2_tb_io_burst write_line(line_addr_t line, io_id_t id, bit lock = 0);
    return issue(1, id, 40'(line) << LineOffsetBits, 3, 4, AxiBurstIncr, lock, 100);
  endfunction

  function void release_lines(svl2_tb_io_burst b);
    foreach (b.lines[i]) begin
      line_addr_t line = b.lines[i];
      if (b.write) begin
        write_lines[line]--;
        if (write_lines[line] == 0) begin
          write_lines.delete(line);
          write_line_id.delete(line);
        end
      end else begin
        read_lines[line]--;
        if (read_lines[line] == 0) read_lines.delete(line);
      end
    end
  endfunction

  function void trace(svl2_tb_io_burst b, string what);
    foreach (b.lines[i]) begin
      model.trace(b.lines[i], $sformatf("io %s burst %0d %s ID %0d addr 0x%010h len %0d size %0d %s",
                                        b.write ? "write" : "read", b.serial, what, b.id, b.addr,
                                        b.len, b.size, b.kind == AxiBurstWrap ? "WRAP" : "INCR"));
    end
  endfunction

  function void finish(svl2_tb_io_burst b);
    b.done = 1;
    b.finished = now;
    outstanding.delete(b.serial);
    release_lines(b);
  endfunction

  // checks of what the slave drives

  function void stability();
    logic [IoAxiIdBits+IoDataBits+2:0] r_now = {in_rid, in_rdata, in_rresp, in_rlast};
    logic [IoAxiIdBits+1:0] b_now = {in_bid, in_bresp};
    if (r_waiting && (!in_rvalid || r_now !== r_held)) fail("R changed while waiting for RREADY");
    if (b_waiting && (!in_bvalid || b_now !== b_held)) fail("B changed while waiting for BREADY");
    r_waiting = in_rvalid && !out_rready;
    b_waiting = in_bvalid && !out_bready;
    r_held = r_now;
    b_held = b_now;
  endfunction

  // the invalidation walk takes one cycle per set, and no ready rises before it ends
  function void check_ready_timing();
    if (!(in_awready || in_wready || in_arready)) return;
    if (first_ready < 0) begin
      first_ready = now;
      if (now - reset_end < walk_cycles + 1) begin
        fail($sformatf("ready %0d cycles after reset, before the walk of %0d sets ended",
                       now - reset_end, walk_cycles));
      end
    end
  endfunction

  function void accept_aw();
    svl2_tb_io_burst b;
    if (!(out_awvalid && in_awready)) return;
    b = aw_q.pop_front();
    trace(b, "AW");
    bursts_taken++;
    b.addr_done = 1;
    b.addr_at = now;
    foreach (b.visit_line[v]) begin
      b.handles.push_back(io_model.write_start(b.serial, b.visit_line[v], b.visit_strb[v],
                                               b.visit_data[v]));
    end
    writes_by_id[int'(b.id)].push_back(b);
  endfunction

  function void accept_w();
    svl2_tb_io_burst b;
    if (!(out_wvalid && in_wready)) return;
    b = w_q[0];
    b.w_sent++;
    write_bytes += $countones(out_wstrb);
    if (b.w_sent == int'(b.len) + 1) void'(w_q.pop_front());
  endfunction

  function void accept_ar();
    svl2_tb_io_burst b;
    if (!(out_arvalid && in_arready)) return;
    b = ar_q.pop_front();
    trace(b, "AR");
    bursts_taken++;
    b.addr_done = 1;
    b.addr_at = now;
    foreach (b.visit_line[v]) b.views.push_back(io_model.read_start(b.serial, b.visit_line[v]));
    reads_by_id[int'(b.id)].push_back(b);
    begin
      int busy_ids = 0;
      foreach (reads_by_id[i]) if (reads_by_id[i].size() != 0) busy_ids++;
      if (busy_ids > ids_peak) ids_peak = busy_ids;
    end
  endfunction

  // R beats follow AR order per ID and bursts are not interleaved
  function void accept_r();
    svl2_tb_io_burst b;
    line_data_t data;
    int n;
    int v;
    if (!(in_rvalid && out_rready)) return;
    if (r_open != null && in_rid != r_open.id) begin
      fail($sformatf("R beat of ID %0d between beats of burst %0d (ID %0d)", in_rid, r_open.serial,
                     r_open.id));
    end
    if (!reads_by_id.exists(int'(in_rid)) || reads_by_id[int'(in_rid)].size() == 0) begin
      fail($sformatf("R beat of ID %0d with no read outstanding", in_rid));
      return;
    end
    b = reads_by_id[int'(in_rid)][0];
    r_open = b;
    n = b.r_beats;
    b.rdata.push_back(in_rdata);
    b.rresp.push_back(in_rresp);
    if (in_rresp != AxiRespOkay && in_rresp != AxiRespSlverr) begin
      fail($sformatf("burst %0d beat %0d: RRESP %0d", b.serial, n, in_rresp));
    end
    v = b.beat_visit[n];
    data = '0;
    for (int k = 0; k < LineBytes; k++) begin
      if (b.beat_mask[n][k]) data[k*8+:8] = in_rdata[(k%IoBeatBytes)*8+:8];
    end
    read_bytes += $countones(b.beat_mask[n]);
    io_model.read_beat(b.views[v], b.beat_mask[n], data, in_rresp);
    if (b.visit_last_beat[v] == n) io_model.read_done(b.views[v]);
    b.r_beats++;
    if (in_rlast != (b.r_beats == int'(b.len) + 1)) begin
      fail($sformatf("burst %0d: RLAST %0b on beat %0d of %0d", b.serial, in_rlast, n,
                     int'(b.len) + 1));
    end
    if (b.r_beats == int'(b.len) + 1 || in_rlast) begin
      void'(reads_by_id[int'(in_rid)].pop_front());
      r_open = null;
      reads_done++;
      read_latency_sum += now - b.addr_at;
      if (now - b.addr_at > read_latency_max) read_latency_max = now - b.addr_at;
      if (b.lock) model.count("io_exclusive_reads");
      finish(b);
    end
  endfunction

  // B follows AW order per ID, after the last W beat, and is OKAY
  function void accept_b();
    svl2_tb_io_burst b;
    if (!(in_bvalid && out_bready)) return;
    if (!writes_by_id.exists(int'(in_bid)) || writes_by_id[int'(in_bid)].size() == 0) begin
      fail($sformatf("B of ID %0d with no write outstanding", in_bid));
      return;
    end
    b = writes_by_id[int'(in_bid)].pop_front();
    if (b.w_sent != int'(b.len) + 1) begin
      fail($sformatf("B of burst %0d after %0d of its %0d W beats", b.serial, b.w_sent,
                     int'(b.len) + 1));
    end
    b.resp = in_bresp;
    if (in_bresp != AxiRespOkay) fail($sformatf("B of burst %0d: BRESP %0d", b.serial, in_bresp));
    foreach (b.handles[i]) io_model.write_done(b.handles[i]);
    writes_done++;
    if (b.lock) model.count("io_exclusive_writes");
    finish(b);
  endfunction

  // random traffic over the footprint
  function void generate_traffic();
    line_addr_t line;
    logic [39:0] addr;
    bit write;
    int size;
    int len;
    logic [1:0] kind;
    if (op_pct == 0 || footprint.size() == 0 || !chance(op_pct)) return;
    line = footprint[$urandom_range(footprint.size() - 1, 0)];
    write = chance(write_pct);
    if (write && chance(full_line_pct)) begin
      void'(issue(1, io_id_t'($urandom_range(ids - 1, 0)), 40'(line) << LineOffsetBits,
                  chance(50) ? 3 : 7, 4, AxiBurstIncr, chance(lock_pct), 100));
      return;
    end
    size = $urandom_range(4, 0);
    if (chance(wrap_pct)) begin
      kind = AxiBurstWrap;
      len = (2 << $urandom_range(3, 0)) - 1;
      addr = (40'(line) << LineOffsetBits) + 40'($urandom_range(LineBytes - 1, 0));
      addr = addr & ~40'((1 << size) - 1);
    end else begin
      kind = AxiBurstIncr;
      len = $urandom_range(max_len, 0);
      addr = (40'(line) << LineOffsetBits) + 40'($urandom_range(LineBytes - 1, 0));
      while (len > 0 && (addr & 40'hfff) + ((len + 1) << size) > 4096) len = len / 2;
    end
    void'(issue(write, io_id_t'($urandom_range(ids - 1, 0)), addr, len, size, kind,
                chance(lock_pct), strobe_pct));
  endfunction

  function void watchdog();
    if (now[5:0] != 0) return;
    foreach (outstanding[i]) begin
      svl2_tb_io_burst b = outstanding[i];
      if (!b.timed_out && now - b.created > timeout) begin
        b.timed_out = 1;
        fail($sformatf("%s burst %0d ID %0d addr 0x%010h not complete after %0d cycles",
                       b.write ? "write" : "read", b.serial, b.id, b.addr, now - b.created));
      end
    end
  endfunction

  // eager drives every channel that has work, without random gaps
  function void drive(bit eager = 0);
    svl2_tb_io_burst b;
    if (!(out_awvalid && !in_awready)) begin
      out_awvalid = 0;
      if (aw_q.size() != 0 && (eager || !chance(addr_gap_pct))) begin
        b = aw_q[0];
        out_awvalid = 1;
        out_awid = b.id;
        out_awaddr = b.addr;
        out_awlen = b.len;
        out_awsize = b.size;
        out_awburst = b.kind;
        out_awlock = b.lock;
      end
    end
    if (!(out_wvalid && !in_wready)) begin
      out_wvalid = 0;
      if (w_q.size() != 0 && (w_before_aw || w_q[0].addr_done) && (eager || !chance(w_gap_pct)))
      begin
        b = w_q[0];
        out_wvalid = 1;
        out_wdata = b.wdata[b.w_sent];
        out_wstrb = b.wstrb[b.w_sent];
        out_wlast = (b.w_sent == int'(b.len));
      end
    end
    if (!(out_arvalid && !in_arready)) begin
      out_arvalid = 0;
      if (ar_q.size() != 0 && (eager || !chance(addr_gap_pct))) begin
        b = ar_q[0];
        out_arvalid = 1;
        out_arid = b.id;
        out_araddr = b.addr;
        out_arlen = b.len;
        out_arsize = b.size;
        out_arburst = b.kind;
        out_arlock = b.lock;
      end
    end
    out_rready = chance(rready_pct);
    out_bready = chance(bready_pct);
  endfunction

  function void tick(longint cycle);
    now = cycle;
    stability();
    check_ready_timing();
    // a response taken at the same edge as its address or last W beat would be early
    accept_r();
    accept_b();
    accept_aw();
    accept_w();
    accept_ar();
    generate_traffic();
    drive();
    watchdog();
  endfunction
endclass
