task automatic io_wait(svl2_tb_io_burst b, int limit = 20000);
  int waited = 0;
  if (b == null) begin
    model.fail("io burst refused by the io master");
    return;
  end
  while (!b.done && waited < limit && !abort) begin
    @(posedge clk);
    waited++;
  end
  if (!b.done && !abort) begin
    model.fail($sformatf("io burst %0d not complete after %0d cycles", b.serial, limit));
    dump_state();
    abort = 1;
  end
endtask

task automatic io_wait_idle(int limit = 20000);
  int waited = 0;
  while (!io_master.idle() && waited < limit && !abort) begin
    @(posedge clk);
    waited++;
  end
  if (!io_master.idle() && !abort) begin
    model.fail($sformatf("io bursts outstanding after %0d cycles", limit));
    dump_state();
    abort = 1;
  end
endtask

// issue until the io master takes the burst
task automatic io_issue(output svl2_tb_io_burst b, input bit write, input io_id_t id,
                        input logic [39:0] addr, input int len, input int size,
                        input logic [1:0] kind = AxiBurstIncr, input bit lock = 0,
                        input int strb_pct = 100);
  int waited = 0;
  b = io_master.issue(write, id, addr, len, size, kind, lock, strb_pct);
  while (b == null && waited < 20000 && !abort) begin
    @(posedge clk);
    waited++;
    b = io_master.issue(write, id, addr, len, size, kind, lock, strb_pct);
  end
  if (b == null && !abort) begin
    model.fail($sformatf("io burst at 0x%010h never accepted by the io master", addr));
  end
endtask

function automatic logic [63:0] io_word(svl2_tb_io_burst b, int beat, int half);
  return b.rdata[beat][half*64+:64];
endfunction

function automatic logic [39:0] byte_addr(line_addr_t line, int offset);
  return (40'(line) << LineOffsetBits) + 40'(offset);
endfunction

function automatic void io_footprint_from_cores();
  io_master.footprint = l1[0].footprint;
endfunction

function automatic void add_to_sweep(line_addr_t line);
  for (int c = 0; c < Cores; c++) l1[c].footprint.push_back(line);
endfunction

function automatic bit io_expect_resps(svl2_tb_io_burst b, logic [1:0] want[$], string what);
  foreach (want[i]) begin
    if (b.rresp[i] != want[i]) begin
      model.fail($sformatf("%s: beat %0d RRESP %0d, expected %0d", what, i, b.rresp[i], want[i]));
      return 0;
    end
  end
  return 1;
endfunction

// io reads of lines that an L1 holds modified; the dirty data must also stay in the L2
task automatic test_io_owned_read();
  int iterations = arg_int("iterations", 16);
  int modified = 0;
  int kept_shared = 0;
  int evicted = 0;
  for (int i = 0; i < iterations && !abort; i++) begin
    line_addr_t x = line_at(i % Cfg.banks, i % Cfg.sets, 2000 + i);
    int c = i % Cores;
    int word = i % WordsPerLine;
    logic [63:0] v = random_word();
    svl2_tb_io_burst b;
    int t;
    add_to_sweep(x);
    t = l1[c].store(x, word, v);
    wait_op(c, t);
    if (l1[c].state_of(x) == L1_M) modified++;
    io_issue(b, 0, io_id_t'(i % 4), byte_addr(x, 0), 3, 4);
    io_wait(b);
    if (abort) break;
    if (io_word(b, word / 2, word % 2) !== v || b.rresp[word/2] != AxiRespOkay) begin
      model.fail($sformatf("io read of modified line 0x%09h word %0d: %016h resp %0d, %s %016h",
                           x, word, io_word(b, word / 2, word % 2), b.rresp[word/2], "expected",
                           v));
    end

    // the owner drops its copy silently, so only the L2 holds the data
    if (l1[c].state_of(x) == L1_S) kept_shared++;
    void'(l1[c].drop(x, 1));
    io_issue(b, 0, io_id_t'((i + 1) % 4), byte_addr(x, word * 8), 0, 3);
    io_wait(b);
    if (!abort && (b.rdata[0][(word%2)*64+:64] !== v || b.rresp[0] != AxiRespOkay)) begin
      model.fail($sformatf("io read after the owner dropped line 0x%09h: %016h, expected %016h",
                           x, b.rdata[0][(word%2)*64+:64], v));
    end
    t = l1[(c + 1) % Cores].load(x, word);
    wait_op((c + 1) % Cores, t);
    expect_load((c + 1) % Cores, t, v, 0, "core read after an io read of a modified line");
  end

  // evict the lines so the dirty data written by the snoops goes to memory
  for (int i = 0; i < iterations && !abort; i++) begin
    for (int k = 0; k < 2 * Cfg.ways; k++) begin
      void'(l1[k % Cores].load(line_at(i % Cfg.banks, i % Cfg.sets, 8000 + 64 * i + k), 0));
    end
    wait_quiet(20000);
  end
  for (int i = 0; i < iterations; i++) begin
    if (count_lines(mem.aw_seen, line_at(i % Cfg.banks, i % Cfg.sets, 2000 + i)) != 0) evicted++;
  end
  io_footprint_from_cores();
  report_case("io_read_of_modified_line", modified, iterations);
  report_case("owner_kept_shared_then_dropped", kept_shared, iterations);
  report_case("snooped_dirty_line_written_back", evicted, iterations);
endtask

// full and partial io writes race core stores and WriteBacks on a few lines
task automatic test_io_write_race();
  int writes;
  build_footprint(arg_int("fp_sets", 1), arg_int("fp_tags", 3), arg_int("tag_base", 2600));
  io_footprint_from_cores();
  for (int c = 0; c < Cores; c++) begin
    l1[c].op_pct = arg_int("op", 40);
    l1[c].store_pct = arg_int("store", 70);
    l1[c].drop_pml = arg_int("drop", 60);
    l1[c].silent_pct = arg_int("silent", 30);
    l1[c].unique_pct = arg_int("unique", 20);
  end
  io_master.op_pct = arg_int("io_op", 20);
  io_master.write_pct = arg_int("io_write", 80);
  io_master.full_line_pct = arg_int("io_full", 40);
  io_master.wrap_pct = 10;
  wait_cycles(arg_int("cycles", 20000));
  io_master.op_pct = 0;
  io_wait_idle();
  writes = int'(model.get_stat("io_full_line_writes") + model.get_stat("io_partial_line_writes"));
  report_case("io_write_meets_modified_line", int'(model.get_stat("io_write_meets_modified")),
              writes);
  report_case("io_write_meets_writeback", int'(model.get_stat("io_write_meets_writeback")), writes);
  report_case("io_full_line_write", int'(model.get_stat("io_full_line_writes")), 1);
  report_case("io_partial_line_write", int'(model.get_stat("io_partial_line_writes")), 1);
endtask

// writes of one ID to one line take effect in order, and R and B keep AR and AW order per ID
task automatic test_io_order();
  int rounds = arg_int("rounds", 24);
  int ids = 4;
  int several_ids = 0;
  for (int r = 0; r < rounds && !abort; r++) begin
    svl2_tb_io_burst last[$];
    svl2_tb_io_burst reads[$];
    line_addr_t lines[4];
    for (int k = 0; k < ids; k++) begin
      lines[k] = line_at(k % Cfg.banks, (r + k) % Cfg.sets, 2800 + 4 * r + k);
      add_to_sweep(lines[k]);
    end

    // three writes per ID to its line, then reads of other lines, several per ID
    for (int n = 0; n < 3; n++) begin
      for (int k = 0; k < ids; k++) begin
        svl2_tb_io_burst b;
        int offset = $urandom_range(3, 0) * 16;
        if (n == 0 || chance(30)) io_issue(b, 1, io_id_t'(k), byte_addr(lines[k], 0), 3, 4);
        else io_issue(b, 1, io_id_t'(k), byte_addr(lines[k], offset), $urandom_range(3, 0), 2);
        if (n == 2) last.push_back(b);
      end
    end
    for (int n = 0; n < 2; n++) begin
      for (int k = 0; k < ids; k++) begin
        svl2_tb_io_burst b;
        int tag = 3000 + 8 * r + 2 * k + n;
        line_addr_t other = line_at(k % Cfg.banks, (r + k + 1) % Cfg.sets, tag);
        io_issue(b, 0, io_id_t'(k), byte_addr(other, 0), n == 0 ? 7 : 1, n == 0 ? 3 : 4);
        reads.push_back(b);
        add_to_sweep(other);
      end
    end
    io_master.ids_peak = 0;
    io_wait_idle();
    if (io_master.ids_peak > 1) several_ids++;

    // read back each line after its last B; the model applies the writes in AW order
    for (int k = 0; k < ids && !abort; k++) begin
      svl2_tb_io_burst b;
      io_issue(b, 0, io_id_t'(k + 4), byte_addr(lines[k], 0), 3, 4);
      io_wait(b);
    end
  end
  io_footprint_from_cores();
  report_case("reads_of_several_ids_outstanding", several_ids, rounds);
endtask

// INCR bursts across lines, narrow and unaligned beats, sparse strobes and WRAP bursts
task automatic test_io_bursts();
  int iterations = arg_int("iterations", 200);
  int crossing = 0;
  int wrapped = 0;
  int narrow = 0;
  for (int i = 0; i < iterations && !abort; i++) begin
    line_addr_t base = line_at(i % Cfg.banks, i % Cfg.sets, 3400 + (i % 16));
    int size = $urandom_range(4, 0);
    int len;
    logic [1:0] kind;
    logic [39:0] addr;
    svl2_tb_io_burst w;
    svl2_tb_io_burst r;
    if (i % 3 == 2) begin
      kind = AxiBurstWrap;
      len = (2 << $urandom_range(3, 0)) - 1;
      addr = byte_addr(base, $urandom_range(LineBytes - 1, 0)) & ~40'((1 << size) - 1);
    end else begin
      kind = AxiBurstIncr;
      len = $urandom_range(arg_int("max_len", 40), 0);
      addr = byte_addr(base, $urandom_range(LineBytes - 1, 0));
      while (len > 0 && (addr & 40'hfff) - (addr % (1 << size)) + ((len + 1) << size) > 4096)
        len--;
      // some bursts end exactly at a 4 KiB boundary
      if (i % 7 == 0) addr = (addr | 40'hfff) - 40'(((len + 1) << size) - 1);
    end
    io_issue(w, 1, io_id_t'(i % 8), addr, len, size, kind, 0, i % 2 ? 100 : 70);
    if (w == null) break;
    if (w.lines.size() > 1) crossing++;
    if (kind == AxiBurstWrap && io_master.beat_address(addr, 8'(len), 3'(size), kind, len) < addr)
      wrapped++;
    if (size < 4) narrow++;
    foreach (w.lines[k]) add_to_sweep(w.lines[k]);
    io_wait(w);
    io_issue(r, 0, io_id_t'((i + 3) % 8), addr, len, size, kind);
    io_wait(r);
  end
  io_footprint_from_cores();
  report_case("burst_crossing_lines", crossing, iterations);
  report_case("wrap_burst_wrapped", wrapped, iterations);
  report_case("narrow_or_unaligned_burst", narrow, iterations);
endtask

// a WRAP write and a WRAP read of one 256-byte block, each coming back to its first line: the
// write starts at L0+48 and the read at L2+32, so each reaches a line that the other holds
task automatic test_io_wrap_cross();
  int rounds = arg_int("rounds", 4);
  int overlapped = 0;
  io_master.read_beside_write = 1;
  for (int i = 0; i < rounds && !abort; i++) begin
    logic [39:0] block = byte_addr(line_at(0, 0, 3700 + i), 0);
    svl2_tb_io_burst w;
    svl2_tb_io_burst r;
    svl2_tb_io_burst check;
    expect_true(block[7:0] == '0, "io_wrap_cross: block not 256-byte aligned");
    for (int k = 0; k < 4; k++) add_to_sweep(line_addr_t'((block >> LineOffsetBits) + k));
    io_issue(w, 1, io_id_t'(1), block + 40'd48, 15, 4, AxiBurstWrap);
    io_issue(r, 0, io_id_t'(2), block + 40'd160, 15, 4, AxiBurstWrap);
    if (w == null || r == null) break;
    io_wait(w, 5000);
    io_wait(r, 5000);
    if (abort) break;
    if (r.addr_at < w.finished && w.addr_at < r.finished) overlapped++;
    // the block read back afterwards shows the write
    io_issue(check, 0, io_id_t'(3), block, 15, 4);
    io_wait(check, 5000);
  end
  io_master.read_beside_write = 0;
  expect_true(overlapped > 0, "io_wrap_cross: the WRAP read and write never overlapped");
  report_case("wrap_read_beside_wrap_write", overlapped, rounds);
  io_footprint_from_cores();
endtask

// poison on io reads and through io merges, which leave a byte-written word poisoned
task automatic test_io_poison();
  line_addr_t a = line_at(Cfg.banks - 1, 1, 3600);
  line_addr_t m = line_at(0, 2, 3601);
  logic [1:0] all_error[$] = '{AxiRespSlverr, AxiRespSlverr, AxiRespSlverr, AxiRespSlverr};
  logic [1:0] mixed[$] = '{AxiRespSlverr, AxiRespOkay, AxiRespSlverr, AxiRespSlverr};
  logic [63:0] v = random_word();
  svl2_tb_io_burst b;
  int t;
  int hits = 0;
  add_to_sweep(a);
  add_to_sweep(m);

  // an io read whose fill fails returns SLVERR on every beat
  mem.force_rd_resp[a] = 2'b10;
  io_issue(b, 0, 0, byte_addr(a, 0), 3, 4);
  io_wait(b);
  if (!abort && io_expect_resps(b, all_error, "io read of a line whose fill failed")) hits++;

  // four bytes of word 0 and the whole of words 2 and 3
  io_issue(b, 1, 1, byte_addr(a, 0), 0, 2);
  io_wait(b);
  io_issue(b, 1, 1, byte_addr(a, 16), 0, 4);
  io_wait(b);
  io_issue(b, 0, 2, byte_addr(a, 0), 3, 4);
  io_wait(b);
  if (!abort && io_expect_resps(b, mixed, "io read after merges into a poisoned line")) hits++;
  io_issue(b, 0, 2, byte_addr(a, 24), 0, 3);
  io_wait(b);
  if (!abort && b.rresp[0] != AxiRespOkay) model.fail("narrow io read of a rewritten word: SLVERR");
  io_issue(b, 0, 2, byte_addr(a, 9), 0, 0);
  io_wait(b);
  if (!abort && b.rresp[0] != AxiRespSlverr) model.fail("narrow io read of a poisoned word: OKAY");
  t = l1[2].load(a, 0);
  wait_op(2, t);
  expect_load(2, t, '0, 1, "core load of a byte-written poisoned word");
  t = l1[2].load(a, 3);
  wait_op(2, t);
  expect_load(2, t, model.get(a).data[3*64+:64], 0, "core load of a word rewritten by io");

  // a core makes word 4 good and byte-writes word 5, then io merges into it while it is modified
  t = l1[3].store(a, 4, v);
  wait_op(3, t);
  t = l1[3].store(a, 5, random_word(), 8'h0f);
  wait_op(3, t);
  io_issue(b, 1, 3, byte_addr(a, 5 * 8 + 4), 0, 2);
  io_wait(b);
  io_issue(b, 0, 3, byte_addr(a, 32), 0, 4);
  io_wait(b);
  if (!abort && b.rresp[0] != AxiRespSlverr) begin
    model.fail("io read of a word merged by core and io: OKAY");
  end else if (!abort) begin
    hits++;
  end
  io_issue(b, 0, 3, byte_addr(a, 32), 0, 3);
  io_wait(b);
  if (!abort && (b.rresp[0] != AxiRespOkay || b.rdata[0][63:0] !== v)) begin
    model.fail($sformatf("io read of a word stored by a core: %016h resp %0d, expected %016h",
                         b.rdata[0][63:0], b.rresp[0], v));
  end

  // a partial io write that misses and whose fill fails
  mem.force_rd_resp[m] = 2'b11;
  io_issue(b, 1, 4, byte_addr(m, 8), 1, 3, AxiBurstIncr, 0, 100);
  io_wait(b);
  io_issue(b, 1, 4, byte_addr(m, 40), 0, 0);
  io_wait(b);
  io_issue(b, 0, 5, byte_addr(m, 0), 7, 3);
  io_wait(b);
  if (!abort && b.rresp[0] == AxiRespSlverr && b.rresp[1] == AxiRespOkay &&
      b.rresp[2] == AxiRespOkay && b.rresp[5] == AxiRespSlverr) begin
    hits++;
  end else if (!abort) begin
    model.fail("io read after a partial write merged into a failed fill: wrong RRESP pattern");
  end
  io_footprint_from_cores();
  report_case("io_poison_cases", hits, 4);
endtask

// exclusive reads and writes complete as normal accesses with OKAY
task automatic test_io_exclusive();
  int iterations = arg_int("iterations", 16);
  int hits = 0;
  for (int i = 0; i < iterations && !abort; i++) begin
    line_addr_t x = line_at(i % Cfg.banks, i % Cfg.sets, 3800 + i);
    svl2_tb_io_burst rd;
    svl2_tb_io_burst wr;
    svl2_tb_io_burst check;
    int t;
    add_to_sweep(x);
    t = l1[i % Cores].store(x, 1, random_word());
    wait_op(i % Cores, t);
    io_issue(rd, 0, io_id_t'(i % 16), byte_addr(x, 0), 3, 4, AxiBurstIncr, 1);
    io_wait(rd);
    io_issue(wr, 1, io_id_t'(i % 16), byte_addr(x, 8 * (i % 8)), 0, 3, AxiBurstIncr, 1);
    io_wait(wr);
    io_issue(check, 0, io_id_t'((i + 1) % 16), byte_addr(x, 0), 3, 4);
    io_wait(check);
    if (!abort && rd.rresp[0] == AxiRespOkay && wr.resp == AxiRespOkay) hits++;
  end
  io_footprint_from_cores();
  report_case("exclusive_access_completed_okay", hits, iterations);
  expect_true(model.get_stat("io_exclusive_reads") == iterations &&
              model.get_stat("io_exclusive_writes") == iterations,
              "io_exclusive: not every exclusive access completed");
endtask

// random core and io traffic with back-pressure everywhere and memory errors
task automatic test_io_random();
  build_footprint(arg_int("fp_sets", 4), arg_int("fp_tags", 2 * Cfg.ways),
                  arg_int("tag_base", 4000));
  io_footprint_from_cores();
  for (int c = 0; c < Cores; c++) begin
    l1[c].op_pct = arg_int("op", 30);
    l1[c].drop_pml = arg_int("drop", 20);
    l1[c].unique_pct = arg_int("unique", 10);
  end
  io_master.op_pct = arg_int("io_op", 15);
  io_master.write_pct = arg_int("io_write", 50);
  io_master.max_len = arg_int("max_len", 15);
  wait_cycles(arg_int("cycles", 20000));
  io_master.op_pct = 0;
  io_wait_idle();
  report_case("io_read_lines", int'(model.get_stat("io_read_lines")), 1);
  report_case("io_writes", int'(model.get_stat("io_full_line_writes") +
                                model.get_stat("io_partial_line_writes")), 1);
endtask

// reset in the middle of io traffic, then an io read in the first cycle after reset
task automatic test_io_reset();
  int resets = arg_int("resets", 3);
  int hits = 0;
  build_footprint(arg_int("fp_sets", 4), arg_int("fp_tags", 2 * Cfg.ways), 4200);
  io_footprint_from_cores();
  for (int r = 0; r < resets && !abort; r++) begin
    svl2_tb_io_burst first;
    int hold;
    for (int c = 0; c < Cores; c++) begin
      l1[c].op_pct = arg_int("op", 30);
      l1[c].drop_pml = arg_int("drop", 20);
    end
    io_master.op_pct = arg_int("io_op", 20);
    wait_cycles($urandom_range(3000, 1000));
    if (io_master.idle()) model.fail("io_reset: no io burst in flight at the reset");
    @(negedge clk);
    #0.4;
    rst_n = 1'b0;
    hold = $urandom_range(20, 3);
    repeat (hold) @(posedge clk);
    rst_n <= 1'b1;
    stop_traffic();
    // after the models' reset at this edge, so ARVALID is high in the first cycle after reset
    #0.1;
    first = io_master.read_line(l1[0].footprint[r], io_id_t'(r));
    io_master.drive(1);
    io_drive();
    @(negedge clk);
    expect_true(s_axi_arvalid === 1'b1, "io_reset: ARVALID low in the first cycle after reset");
    io_wait(first);
    if (!abort && first.addr_at - io_master.reset_end < Cfg.sets + 1) begin
      model.fail($sformatf("io_reset: AR taken %0d cycles after reset, within the walk",
                           first.addr_at - io_master.reset_end));
    end
    if (!abort) hits++;
  end
  for (int c = 0; c < Cores; c++) begin
    l1[c].op_pct = arg_int("op", 30);
    l1[c].drop_pml = arg_int("drop", 20);
  end
  io_master.op_pct = arg_int("io_op", 20);
  wait_cycles(2000);
  io_master.op_pct = 0;
  io_wait_idle();
  report_case("io_reset_in_traffic_then_first_cycle_read", hits, resets);
endtask

// io lines per cycle on resident lines; the requirements give no io target
task automatic test_io_throughput();
  int window = arg_int("window", 4000);
  int lines = arg_int("lines", 64);
  line_addr_t resident[$];
  longint bytes_before;
  longint reads;
  real read_rate;
  real write_rate;
  int next;
  if (lines > Cfg.banks * Cfg.sets * Cfg.ways / 2) lines = Cfg.banks * Cfg.sets * Cfg.ways / 2;
  for (int i = 0; i < lines; i++) begin
    int set = (i / Cfg.banks) % Cfg.sets;
    resident.push_back(line_at(i % Cfg.banks, set, 4400 + i / (Cfg.banks * Cfg.sets)));
  end
  foreach (resident[i]) begin
    svl2_tb_io_burst b;
    io_issue(b, 0, io_id_t'(i % 16), byte_addr(resident[i], 0), 3, 4);
  end
  io_wait_idle();
  reads = mem.ar_seen.size();
  io_master.max_reads = 16;
  io_master.max_writes = 16;

  // reads of whole lines, as many as the master may keep outstanding
  bytes_before = io_master.read_bytes;
  next = 0;
  for (int k = 0; k < window && !abort; k++) begin
    while (io_master.read_line(resident[next % lines], io_id_t'(next % 16)) != null) next++;
    @(posedge clk);
  end
  read_rate = real'(io_master.read_bytes - bytes_before) / LineBytes / window;
  io_wait_idle();

  // full-line writes of the same lines
  bytes_before = io_master.write_bytes;
  for (int k = 0; k < window && !abort; k++) begin
    while (io_master.write_line(resident[next % lines], io_id_t'(next % 16)) != null) next++;
    @(posedge clk);
  end
  write_rate = real'(io_master.write_bytes - bytes_before) / LineBytes / window;
  io_wait_idle();
  expect_true(mem.ar_seen.size() == reads, "io_throughput: reads of resident lines went to memory");
  $display("METRIC io_read_lines_per_cycle %0.3f no target", read_rate);
  $display("METRIC io_write_lines_per_cycle %0.3f no target", write_rate);
  expect_true(io_master.reads_done > 0 && io_master.writes_done > 0,
              "io_throughput: no io burst completed");
  foreach (resident[i]) add_to_sweep(resident[i]);
endtask

// cores 0 and 1 take line L from each other with ReadUnique while the io slave writes L, so
// the io write meets the line's lock and must still end within the io master's watchdog
task automatic test_io_write_locked();
  int rounds = arg_int("rounds", 12);
  int lead = arg_int("lead", 60);
  int met_busy = 0;
  int turns = 0;
  int longest = 0;
  line_addr_t x = line_at(0, 3, 3100);
  add_to_sweep(x);
  for (int r = 0; r < rounds && !abort; r++) begin
    svl2_tb_io_burst b;
    svl2_tb_io_burst check;
    int waited = 0;
    bit busy_seen = 0;
    int strb = (r % 2 == 0) ? 100 : 50;

    // both cores keep asking for L once they have lost it
    for (int k = 0; k < lead + 20000 && !abort; k++) begin
      for (int c = 0; c < 2; c++) begin
        if (!l1[c].busy(x) && l1[c].state_of(x) != L1_M) begin
          void'(l1[c].store(x, (r + c) % WordsPerLine, random_word()));
          turns++;
        end
      end
      if (k == lead) begin
        b = io_master.issue(1, io_id_t'(r % 4), byte_addr(x, 0), 3, 4, AxiBurstIncr, 0, strb);
        if (b == null) begin
          model.fail("io write of the contested line refused by the io master");
          break;
        end
      end
      if (k >= lead) begin
        busy_seen |= l1[0].busy(x) || l1[1].busy(x);
        waited++;
        if (b.done) break;
      end
      @(posedge clk);
    end
    if (abort) break;
    if (!b.done) begin
      model.fail($sformatf("io write of line 0x%09h not complete while cores 0 and 1 take turns",
                           x));
      dump_state();
      abort = 1;
      break;
    end
    if (busy_seen) met_busy++;
    if (waited > longest) longest = waited;

    // the io read checks the line against the reference model once the cores are quiet
    wait_quiet(20000);
    io_issue(check, 0, io_id_t'((r + 1) % 4), byte_addr(x, 0), 3, 4);
    io_wait(check);
  end
  $display("METRIC io_write_locked_longest_cycles %0d no target", longest);
  report_case("io_write_while_cores_take_turns", met_busy, rounds);
  report_case("core_read_unique_turns", turns, 1);
endtask

task automatic run_io_test(string name, output bit found);
  found = 1;
  case (name)
    "io_owned_read": test_io_owned_read();
    "io_write_race": test_io_write_race();
    "io_order": test_io_order();
    "io_bursts": test_io_bursts();
    "io_wrap_cross": test_io_wrap_cross();
    "io_poison": test_io_poison();
    "io_exclusive": test_io_exclusive();
    "io_random": test_io_random();
    "io_reset": test_io_reset();
    "io_throughput": test_io_throughput();
    "io_write_locked": test_io_write_locked();
    default: found = 0;
  endcase
endtask
