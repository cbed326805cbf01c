// knobs shared by every test
task automatic configure_models();
  int bp = arg_int("bp", 0);
  for (int c = 0; c < Cores; c++) begin
    l1[c].rsp_depth = arg_int("rsp_depth", 2);
    l1[c].snp_depth = arg_int("snp_depth", 2);
    l1[c].rsp_take_pct = 100 - bp / 2;
    l1[c].snp_take_pct = 100 - bp / 2;
    l1[c].req_gap_pct = bp / 4;
    l1[c].beat_gap_pct = bp / 4;
    l1[c].ack_delay_max = arg_int("ack_delay", 0);
    l1[c].max_txns = arg_int("max_txns", 8);
    l1[c].max_ops = arg_int("max_ops", 8);
    l1[c].capacity = arg_int("l1_lines", 8);
    l1[c].store_pct = arg_int("store", 40);
    l1[c].unique_pct = 0;
    l1[c].drop_pml = 0;
    l1[c].silent_pct = arg_int("silent", 50);
    l1[c].req_timeout = arg_int("req_timeout", 20000);
  end
  mem.ar_ready_pct = 100 - bp;
  mem.aw_ready_pct = 100 - bp;
  mem.w_ready_pct = 100 - bp;
  mem.r_valid_pct = 100 - bp;
  mem.b_valid_pct = 100 - bp;
  mem.rd_lat_min = arg_int("rd_lat_min", 20);
  mem.rd_lat_max = arg_int("rd_lat_max", 60);
  mem.wr_lat_min = arg_int("wr_lat_min", 4);
  mem.wr_lat_max = arg_int("wr_lat_max", 30);
  mem.rd_err_pml = arg_int("rd_err", 0);
  mem.rd_err_one_pml = arg_int("rd_err_one", 0);
  mem.rd_err_beat = arg_int("rd_err_beat", -1);
  mem.wr_err_pml = arg_int("wr_err", 0);
endtask

function automatic void set_part(int core, int part);
  l1[core].part_override = (part >= 0);
  l1[core].part = part_id_t'((part >= 0) ? part : 0);
endfunction

function automatic void stop_traffic();
  for (int c = 0; c < Cores; c++) begin
    l1[c].op_pct = 0;
    l1[c].drop_pml = 0;
  end
endfunction

function automatic int count_lines(line_addr_t seen[$], line_addr_t line);
  int n = 0;
  foreach (seen[i]) if (seen[i] == line) n++;
  return n;
endfunction

// lines over the first sets of each bank, more tags than ways so that lines are evicted
function automatic void build_footprint(int sets, int tags, int tag_base);
  line_addr_t lines[$];
  int stride;
  if (sets > Cfg.sets) sets = Cfg.sets;
  stride = Cfg.sets / sets;
  for (int b = 0; b < Cfg.banks; b++) begin
    for (int s = 0; s < sets; s++) begin
      for (int t = 0; t < tags; t++) lines.push_back(line_at(b, s * stride, tag_base + t));
    end
  end
  for (int c = 0; c < Cores; c++) l1[c].footprint = lines;
endfunction

task automatic wait_ar(line_addr_t line, int limit);
  int waited = 0;
  while (count_lines(mem.ar_seen, line) == 0 && waited < limit && !abort) begin
    @(posedge clk);
    waited++;
  end
endtask

// waits without failing, for steps whose timing the specification leaves to the design
task automatic wait_soft(int core, int ticket, int limit);
  int waited = 0;
  while (!l1[core].done(ticket) && waited < limit && !abort) begin
    @(posedge clk);
    waited++;
  end
endtask

task automatic expect_load(int core, int ticket, logic [63:0] value, bit poison, string what);
  svl2_tb_cpu_op op;
  if (!l1[core].done(ticket)) return;
  op = l1[core].op_of(ticket);
  if (op.load_poison !== poison) begin
    model.fail($sformatf("%s: core %0d load poison %0b, expected %0b", what, core, op.load_poison,
                         poison));
  end else if (!poison && op.load_data !== value) begin
    model.fail($sformatf("%s: core %0d load %016h, expected %016h", what, core, op.load_data,
                         value));
  end
endtask

task automatic report_case(string name, int hits, int tries);
  $display("CASE %s reached %0d of %0d", name, hits, tries);
  if (hits == 0) model.fail($sformatf("case %s was never reached", name));
endtask

function automatic void metric(string name, real value, real limit, bit lower_is_better);
  bit pass = lower_is_better ? (value <= limit) : (value >= limit);
  $display("METRIC %s %0.3f %0.3f %s", name, value, limit, pass ? "PASS" : "FAIL");
  if (!pass) model.fail($sformatf("%s %0.3f misses its limit %0.3f", name, value, limit));
endfunction

task automatic check_error_status(bit expect_valid, int expect_type, line_addr_t expect_line);
  logic [31:0] status;
  logic [31:0] lo;
  logic [31:0] hi;
  apb_read(RegErrStatus, status);
  if (status[8] !== expect_valid) begin
    model.fail($sformatf("ERR_STATUS %08h: VALID %0b, expected %0b", status, status[8],
                         expect_valid));
  end
  if (!expect_valid) return;
  if (status[2:0] != 3'(expect_type)) begin
    model.fail($sformatf("ERR_STATUS %08h: TYPE %0d, expected %0d", status, status[2:0],
                         expect_type));
  end
  if (!status[16+expect_type]) model.fail($sformatf("ERR_STATUS %08h: STICKY %0d clear", status,
                                                    expect_type));
  apb_read(RegErrAddrLo, lo);
  apb_read(RegErrAddrHi, hi);
  if ({hi[7:0], lo} != 40'(expect_line) << LineOffsetBits) begin
    model.fail($sformatf("ERR_ADDR %02h_%08h, expected line 0x%09h", hi[7:0], lo, expect_line));
  end
endtask

task automatic clear_error_status();
  apb_write(RegErrStatus, 32'h00ff_0100);
endtask

function automatic logic [31:0] ecc_inject_value(int bank, bit two_bits, bit check, int word,
                                                 int bit_index);
  return {18'h0, 6'(bit_index), 1'b0, 3'(word), 1'(bank), check, two_bits, 1'b1};
endfunction

task automatic expect_register(logic [11:0] addr, logic [31:0] value, string what);
  logic [31:0] data;
  apb_read(addr, data);
  expect_true(data == value, $sformatf("%s: register 0x%03h reads %08h, expected %08h", what, addr,
                                       data, value));
endtask

// a miss of the line is the next data write of its bank, so the fill takes the flip
task automatic fill_with_flip(int core, line_addr_t line, logic [31:0] inject, int word);
  int t;
  apb_write(RegEccInject, inject);
  expect_register(RegEccInject, inject, "ECC_INJECT armed");
  t = l1[core].load(line, word);
  wait_op(core, t);
  expect_load(core, t, model.get(line).data[word*64+:64], 0, "fill that took the flip");
  expect_register(RegEccInject, inject & ~32'h1, "ECC_INJECT after the flip was written");
  expect_true(l1[core].drop(line, 2), "ecc_inject: Evict not started");
  wait_line_free(core, line);
endtask

// reads the line from the L2 at a core that does not hold it
task automatic read_line_back(int core, line_addr_t line, int word, bit poison, string what);
  int t = l1[core].load(line, word);
  wait_op(core, t);
  expect_load(core, t, model.get(line).data[word*64+:64], poison, what);
  expect_true(l1[core].drop(line, 2), $sformatf("%s: Evict not started", what));
  wait_line_free(core, line);
endtask

// expected values come from the register map
task automatic check_id_registers();
  logic [31:0] value;
  apb_read(RegId, value);
  expect_true(value == IdValue, $sformatf("ID reads %08h", value));
  apb_read(RegConfig, value);
  expect_true(value[3:0] == 4'(Cfg.cores) && value[7:4] == 4'(Cfg.banks) &&
              value[15:8] == 8'(Cfg.ways) && value[23:16] == 8'(Cfg.mshrs) &&
              value[27:24] == 4'($clog2(Cfg.sets)) && value[28] == Cfg.io_enable[0],
              $sformatf("CONFIG reads %08h", value));
endtask

// ordinary sharing, ownership transfer and write-back through each core
task automatic test_smoke();
  line_addr_t a = line_at(0, 1, 3);
  line_addr_t b = line_at(Cfg.banks - 1, 2, 5);
  int t;
  check_id_registers();
  t = l1[0].load(a, 0);
  wait_op(0, t);
  expect_load(0, t, initial_line(a)[63:0], 0, "smoke first load");
  expect_true(l1[0].state_of(a) == L1_E, "smoke: a first load is granted E");
  t = l1[0].store(a, 1, 64'h1111_2222_3333_4444);
  wait_op(0, t);
  t = l1[1].load(a, 1);
  wait_op(1, t);
  expect_load(1, t, 64'h1111_2222_3333_4444, 0, "smoke shared read of a dirty line");
  t = l1[2].store(a, 2, 64'h5555_6666_7777_8888);
  wait_op(2, t);
  t = l1[3].load(a, 2);
  wait_op(3, t);
  expect_load(3, t, 64'h5555_6666_7777_8888, 0, "smoke read after an ownership change");
  t = l1[0].load(a, 1);
  wait_op(0, t);
  expect_load(0, t, 64'h1111_2222_3333_4444, 0, "smoke read of an older store");
  t = l1[0].store(b, 7, 64'h0123_4567_89ab_cdef);
  wait_op(0, t);
  expect_true(l1[0].drop(b, 3), "smoke: WriteBack not started");
  wait_line_free(0, b);
  t = l1[1].load(b, 7);
  wait_op(1, t);
  expect_load(1, t, 64'h0123_4567_89ab_cdef, 0, "smoke read after WriteBack");
  build_footprint(2, 2 * Cfg.ways, 16);
  for (int c = 0; c < Cores; c++) l1[c].op_pct = 10;
  wait_cycles(arg_int("cycles", 3000));
endtask

task automatic test_random();
  build_footprint(arg_int("fp_sets", 4), arg_int("fp_tags", 2 * Cfg.ways), arg_int("tag_base", 64));
  for (int c = 0; c < Cores; c++) begin
    l1[c].op_pct = arg_int("op", 30);
    l1[c].drop_pml = arg_int("drop", 20);
    l1[c].unique_pct = arg_int("unique", 10);
  end
  wait_cycles(arg_int("cycles", 20000));
endtask

// a snoop meets a WriteBack in flight, for a request lock and for a victim lock
task automatic test_wb_race();
  int iterations = arg_int("iterations", 32);
  int bank = Cfg.banks - 1;
  int t;
  int t1;
  longint request_hits;
  longint victim_hits;
  apb_write(RegPartWays + 12'h4, 32'h1);

  request_hits = model.get_stat("snoop_hit_writeback");
  for (int i = 0; i < iterations && !abort; i++) begin
    line_addr_t x = line_at(i % Cfg.banks, (i / 2) % Cfg.sets, 200 + i);
    t = l1[0].store(x, 0, random_word());
    wait_op(0, t);
    t1 = l1[1].store(x, 1, random_word());
    wait_cycles(i % 16);
    void'(l1[0].drop(x, 3));
    wait_op(1, t1);
    wait_line_free(0, x);
    t = l1[2].load(x, 0);
    wait_op(2, t);
  end
  request_hits = model.get_stat("snoop_hit_writeback") - request_hits;

  // partition 1 allocates in way 0 only, so its next miss picks the line just written there
  victim_hits = model.get_stat("victim_snoop_hit_writeback");
  for (int i = 0; i < iterations && !abort; i++) begin
    line_addr_t v = line_at(bank, 1, 300 + i);
    line_addr_t y = line_at(bank, 1, 400 + i);
    set_part(0, 1);
    t = l1[0].store(v, 0, random_word());
    set_part(0, -1);
    wait_op(0, t);
    set_part(3, 1);
    t1 = l1[3].load(y, 0);
    set_part(3, -1);
    wait_cycles(i % 16);
    void'(l1[0].drop(v, 3));
    wait_op(3, t1);
    wait_line_free(0, v);
    t = l1[2].load(v, 0);
    wait_op(2, t);
  end
  victim_hits = model.get_stat("victim_snoop_hit_writeback") - victim_hits;
  report_case("request_snoop_meets_writeback", int'(request_hits), iterations);
  report_case("victim_snoop_meets_writeback", int'(victim_hits), iterations);
endtask

// both sharers upgrade at once; the loser is served as ReadUnique
task automatic test_cu_race();
  int iterations = arg_int("iterations", 24);
  int races = 0;
  longint lost_before;
  for (int c = 0; c < Cores; c++) l1[c].keep_shared_pct = 100;
  for (int i = 0; i < iterations && !abort; i++) begin
    line_addr_t x = line_at(i % Cfg.banks, (i / 2) % Cfg.sets, 500 + i);
    logic [63:0] v0 = random_word();
    logic [63:0] v1 = random_word();
    int t0;
    int t1;
    int first = i % 2;
    t0 = l1[0].load(x, 0);
    wait_op(0, t0);
    t1 = l1[1].load(x, 0);
    wait_op(1, t1);
    if (l1[0].state_of(x) != L1_S || l1[1].state_of(x) != L1_S) begin
      model.fail($sformatf("cu_race: line 0x%09h not shared by cores 0 and 1 (%s %s)", x,
                           state_name(l1[0].state_of(x)), state_name(l1[1].state_of(x))));
      continue;
    end
    lost_before = model.get_stat("cu_lost_grants");
    wait_cycles(i % 3);
    t0 = l1[first].store(x, 1, v0);
    t1 = l1[1-first].store(x, 2, v1);
    wait_op(first, t0);
    wait_op(1 - first, t1);
    if (model.get_stat("cu_lost_grants") - lost_before != 1) begin
      model.fail($sformatf("cu_race: %0d CleanUnique losers on line 0x%09h, expected 1",
                           model.get_stat("cu_lost_grants") - lost_before, x));
    end else begin
      races++;
    end
    t0 = l1[2].load(x, 1);
    wait_op(2, t0);
    expect_load(2, t0, v0, 0, "cu_race first store");
    t0 = l1[2].load(x, 2);
    wait_op(2, t0);
    expect_load(2, t0, v1, 0, "cu_race second store");
  end
  for (int c = 0; c < Cores; c++) l1[c].keep_shared_pct = 70;
  report_case("clean_unique_loser_becomes_read_unique", races, iterations);
endtask

function automatic bit victim_snoop_held(int core, line_addr_t line);
  foreach (l1[core].snp_buf[i]) begin
    if (l1[core].snp_buf[i].snp.line == line && l1[core].snp_buf[i].snp.id.victim) return 1;
  end
  return 0;
endfunction

// the fill returns while its victim's back-invalidate is unanswered, with a waiter on the new line
task automatic test_victim_fill();
  int iterations = arg_int("iterations", 8);
  int hits = 0;
  int bank = 0;
  apb_write(RegPartWays + 12'h4, 32'h1);
  for (int i = 0; i < iterations && !abort; i++) begin
    line_addr_t v = line_at(bank, 2, 600 + i);
    line_addr_t a = line_at(bank, 2, 700 + i);
    logic [63:0] value = random_word();
    int t;
    int t0;
    int t2;
    set_part(1, 1);
    t = l1[1].store(v, 3, value);
    set_part(1, -1);
    wait_op(1, t);
    l1[1].snp_hold = 1;
    set_part(0, 1);
    t0 = l1[0].load(a, 0);
    set_part(0, -1);
    wait_ar(a, 2000);
    t2 = l1[2].load(a, 1);
    wait_soft(0, t0, 1500);
    if (l1[0].done(t0) && victim_snoop_held(1, v)) hits++;
    wait_cycles(200);
    // the waiter needs a snoop of core 0, a transaction of its own, so it waits for the victim
    if (victim_snoop_held(1, v) && l1[2].done(t2)) begin
      model.fail($sformatf("victim_fill: waiter on line 0x%09h served before the victim finished", a));
    end
    l1[1].snp_hold = 0;
    wait_op(2, t2);
    wait_quiet(5000);
    t = l1[3].load(v, 3);
    wait_op(3, t);
    expect_load(3, t, value, 0, "victim data after the back-invalidate");
  end
  report_case("fill_returns_with_victim_snoop_pending_and_waiter", hits, iterations);
endtask

// SLVERR or DECERR on a fill while secondary misses wait behind it
task automatic test_fill_error();
  int iterations = arg_int("iterations", 4);
  int hits = 0;
  int low = mem.rd_lat_min;
  int high = mem.rd_lat_max;
  apb_write(RegIrqEnable, 32'h1);
  irq_expected_low = 0;
  for (int i = 0; i < iterations && !abort; i++) begin
    line_addr_t a = line_at(i % Cfg.banks, 1, 800 + i);
    logic [1:0] resp = (i % 2 == 0) ? 2'b10 : 2'b11;
    int tickets[Cores];
    int reads;
    mem.rd_lat_min = 150;
    mem.rd_lat_max = 150;
    mem.force_rd_resp[a] = resp;
    tickets[0] = l1[0].load(a, 0);
    wait_ar(a, 2000);
    for (int c = 1; c < Cores; c++) tickets[c] = l1[c].load(a, c);
    for (int c = 0; c < Cores; c++) wait_op(c, tickets[c]);
    for (int c = 0; c < Cores; c++) expect_load(c, tickets[c], '0, 1, "load behind a failed fill");
    reads = count_lines(mem.ar_seen, a);
    expect_true(reads == 1, $sformatf("fill_error: line 0x%09h read %0d times", a, reads));
    if (reads == 1) hits++;
    wait_cycles(4);
    expect_true(irq, "fill_error: irq_o low after a fill error with IRQ_ENABLE set");
    check_error_status(1, (resp == 2'b10) ? 2 : 3, a);
    clear_error_status();
    wait_cycles(4);
    expect_true(!irq, "fill_error: irq_o high after ERR_STATUS was cleared");

    // whole-word stores clear the poison word by word
    mem.rd_lat_min = low;
    mem.rd_lat_max = high;
    for (int w = 0; w < WordsPerLine; w += 2) begin
      int t = l1[0].store(a, w, random_word());
      wait_op(0, t);
    end
    for (int w = 0; w < 2; w++) begin
      int t = l1[1].load(a, w);
      wait_op(1, t);
      expect_load(1, t, model.get(a).data[w*64+:64], w % 2, "poison after whole-word stores");
    end
  end
  apb_write(RegIrqEnable, 32'h0);
  wait_cycles(2);
  irq_expected_low = 1;
  report_case("failed_fill_with_waiters", hits, iterations);
endtask

// a grant held in the bank by missing RSP credits, or by a late ACK, blocks the snoop behind it
task automatic test_grant_order();
  int hits = 0;
  line_addr_t x = line_at(0, 2, 900);
  line_addr_t x2 = line_at(Cfg.banks - 1, 3, 901);
  int t0;
  int t1;
  int fillers[$];
  bit filled;
  // let the initial RSP credits out first, then hold the ones the core would return
  wait_cycles(l1[0].rsp_depth + 2);
  l1[0].rsp_credit_hold = 1;
  // use up the RSP credits that the bank holds for core 0
  for (int k = 0; k < 8 && l1[0].rsp_room > 0 && !abort; k++) begin
    fillers.push_back(l1[0].load(line_at(Cfg.banks - 1, 1, 910 + k), 0));
    wait_soft(0, fillers[k], 500);
  end
  t0 = l1[0].load(x, 0);
  wait_ar(x, 2000);
  filled = count_lines(mem.ar_seen, x) != 0;
  wait_cycles(mem.rd_lat_max + 60);
  t1 = l1[1].store(x, 1, random_word());
  wait_cycles(400);
  // with the fill done, the grant to core 0 waits in the bank for an RSP credit
  if (filled) begin
    if (!l1[0].done(t0) && !l1[1].done(t1)) hits++;
    else model.fail("grant_order: the competing store finished while the first grant was held");
  end
  l1[0].rsp_credit_hold = 0;
  wait_op(0, t0);
  wait_op(1, t1);
  foreach (fillers[k]) wait_op(0, fillers[k]);

  l1[0].ack_delay_min = 300;
  l1[0].ack_delay_max = 300;
  t0 = l1[0].load(x2, 0);
  wait_op(0, t0);
  t1 = l1[1].store(x2, 1, random_word());
  wait_cycles(250);
  if (!l1[1].done(t1) && l1[0].ack_q.size() != 0) hits++;
  else model.fail("grant_order: the competing store finished before the first grant's ACK");
  wait_op(1, t1);
  l1[0].ack_delay_min = 0;
  l1[0].ack_delay_max = 0;
  report_case("snoop_waits_for_held_grant", hits, 2);
endtask

// dirty data taken by a snoop must stay in the L2 when the new owner drops the line silently
task automatic test_dirty_forward();
  int iterations = arg_int("iterations", 16);
  int hits = 0;
  for (int i = 0; i < iterations && !abort; i++) begin
    line_addr_t x = line_at(i % Cfg.banks, i % Cfg.sets, 1000 + i);
    logic [63:0] v = random_word();
    logic [63:0] v2 = random_word();
    int t;
    t = l1[0].store(x, 0, v);
    wait_op(0, t);
    l1[1].unique_pct = 100;
    t = l1[1].load(x, 2);
    l1[1].unique_pct = 0;
    wait_op(1, t);
    if (l1[1].state_of(x) == L1_E && l1[1].drop(x, 1)) hits++;
    t = l1[2].load(x, 0);
    wait_op(2, t);
    expect_load(2, t, v, 0, "read after a silent drop of forwarded dirty data");

    t = l1[3].store(x, 1, v2);
    wait_op(3, t);
    t = l1[0].load(x, 1);
    wait_op(0, t);
    void'(l1[0].drop(x, 1));
    void'(l1[3].drop(x, 1));
    wait_cycles(2);
    t = l1[1].load(x, 1);
    wait_op(1, t);
    expect_load(1, t, v2, 0, "read after SnpShared data and silent drops");
  end
  report_case("forwarded_dirty_line_dropped_silently", hits, iterations);
endtask

// poison travels on RSP, SNPRSP and WriteBack, survives byte merges and reaches memory
task automatic test_poison();
  line_addr_t a = line_at(Cfg.banks - 1, 2, 1100);
  logic [63:0] v1 = random_word();
  logic [63:0] v2 = random_word();
  logic [31:0] status;
  int t;
  apb_write(RegPartWays + 12'h4, 32'h1);
  mem.force_rd_resp[a] = 2'b10;
  set_part(0, 1);
  t = l1[0].load(a, 0);
  set_part(0, -1);
  wait_op(0, t);
  expect_load(0, t, '0, 1, "poisoned fill");
  t = l1[0].store(a, 0, random_word(), 8'h01);
  wait_op(0, t);
  t = l1[0].store(a, 1, v1);
  wait_op(0, t);
  expect_true(l1[0].lines[a].poison == 8'hfd, "poison: byte store cleared a poisoned word");

  t = l1[1].load(a, 1);
  wait_op(1, t);
  expect_load(1, t, v1, 0, "SnpShared data word");
  t = l1[1].load(a, 0);
  wait_op(1, t);
  expect_load(1, t, '0, 1, "SnpShared poisoned word");

  t = l1[2].store(a, 2, v2);
  wait_op(2, t);
  expect_true(l1[2].drop(a, 3), "poison: WriteBack not started");
  wait_line_free(2, a);
  t = l1[3].load(a, 2);
  wait_op(3, t);
  expect_load(3, t, v2, 0, "word written before WriteBack");
  t = l1[3].load(a, 3);
  wait_op(3, t);
  expect_load(3, t, '0, 1, "poisoned word after WriteBack");

  // eviction to memory with poison, then a refill from the failed-write table
  set_part(0, 1);
  t = l1[0].load(line_at(Cfg.banks - 1, 2, 1101), 0);
  set_part(0, -1);
  wait_op(0, t);
  wait_quiet(3000);
  expect_true(count_lines(mem.aw_seen, a) == 1, "poison: the poisoned line was not written back");
  set_part(1, 1);
  t = l1[1].load(a, 2);
  set_part(1, -1);
  wait_op(1, t);
  expect_load(1, t, '0, 1, "refill of a line in the failed-write table");
  apb_read(RegErrStatus, status);
  expect_true(status[16+2] && status[16+5], $sformatf("poison: ERR_STATUS %08h lacks FILL_SLVERR and WB_POISON sticky bits", status));
  clear_error_status();

  // whole-line rewrite clears the entry
  for (int w = 0; w < WordsPerLine; w++) begin
    t = l1[1].store(a, w, random_word());
    wait_op(1, t);
  end
  expect_true(l1[1].drop(a, 3), "poison: second WriteBack not started");
  wait_line_free(1, a);
  set_part(0, 1);
  t = l1[0].load(line_at(Cfg.banks - 1, 2, 1102), 0);
  set_part(0, -1);
  wait_op(0, t);
  wait_quiet(3000);
  t = l1[2].load(a, 5);
  wait_op(2, t);
  expect_load(2, t, model.get(a).data[5*64+:64], 0, "refill after a clean full-line write");
  report_case("poison_round_trip", (model.get_stat("poisoned_writes") > 0) ? 1 : 0, 1);
endtask

// write-back errors, the failed-write table, its overflow and its software clear
task automatic test_wb_error();
  int entries = Cfg.failed_wr_entries;
  int hits = 0;
  logic [31:0] status;
  apb_write(RegPartWays + 12'h4, 32'h1);
  for (int i = 0; i <= entries + 1 && !abort; i++) begin
    line_addr_t v = line_at(0, 1, 1200 + i);
    line_addr_t y = line_at(0, 1, 1300 + i);
    logic [63:0] value = random_word();
    int t;
    bit recorded;
    if (i == entries + 1) begin
      apb_write(RegFailedWrClear, 32'h1);
      model.clear_failed_tables();
    end
    recorded = (i != entries);
    set_part(0, 1);
    t = l1[0].store(v, 0, value);
    set_part(0, -1);
    wait_op(0, t);
    expect_true(l1[0].drop(v, 3), "wb_error: WriteBack not started");
    wait_line_free(0, v);
    mem.force_wr_resp[v] = (i % 2 == 0) ? 2'b10 : 2'b11;
    set_part(3, 1);
    t = l1[3].load(y, 0);
    set_part(3, -1);
    wait_op(3, t);
    wait_quiet(3000);
    if (count_lines(mem.aw_seen, v) != 1) begin
      model.fail($sformatf("wb_error: line 0x%09h written %0d times", v, count_lines(mem.aw_seen, v)));
      continue;
    end
    hits++;
    t = l1[1].load(v, 0);
    wait_op(1, t);
    if (recorded) expect_load(1, t, '0, 1, "refill after a failed write-back");
    else if (l1[1].op_of(t).load_poison) model.fail("wb_error: line poisoned although the failed-write table was full");
  end
  apb_read(RegErrStatus, status);
  expect_true(status[16+4] && status[16+6], $sformatf("wb_error: ERR_STATUS %08h lacks WB_RESP and FAILED_WR_OVF sticky bits", status));
  clear_error_status();
  report_case("failed_write_back_then_refill", hits, entries + 2);
endtask

// a victim is accessed again while its write-back waits for AWREADY
task automatic test_victim_reaccess();
  int iterations = arg_int("iterations", 8);
  int hits = 0;
  int low = mem.rd_lat_min;
  int high = mem.rd_lat_max;
  int bank = Cfg.banks - 1;
  apb_write(RegPartWays + 12'h4, 32'h1);
  for (int i = 0; i < iterations && !abort; i++) begin
    line_addr_t v = line_at(bank, 3, 1400 + i);
    line_addr_t x = line_at(bank, 3, 1500 + i);
    bit slow_fill = (i % 2 == 0);
    int t;
    int t1;
    int t2;
    int t3;
    int waited;
    int reads_before;
    set_part(0, 1);
    t = l1[0].store(v, 0, random_word());
    set_part(0, -1);
    wait_op(0, t);
    expect_true(l1[0].drop(v, 3), "victim_reaccess: WriteBack not started");
    wait_line_free(0, v);

    mem.hold_aw = 1;
    mem.hold_w = 1;
    mem.rd_lat_min = slow_fill ? 200 : 20;
    mem.rd_lat_max = mem.rd_lat_min;
    set_part(3, 1);
    t3 = l1[3].load(x, 0);
    set_part(3, -1);
    waited = 0;
    while (!(mem.in_awvalid && line_addr_t'(mem.in_awaddr >> LineOffsetBits) == v) &&
           waited < 1000 && !abort) begin
      @(posedge clk);
      waited++;
    end
    if (!slow_fill) wait_soft(3, t3, 1000);
    reads_before = count_lines(mem.ar_seen, v);
    t1 = l1[1].store(v, 1, random_word());
    wait_cycles(150);
    if (mem.in_awvalid && count_lines(mem.ar_seen, v) == reads_before) hits++;
    expect_true(count_lines(mem.ar_seen, v) == reads_before,
                "victim_reaccess: line read from memory before its write-back was accepted");
    mem.hold_aw = 0;
    mem.hold_w = 0;
    wait_op(1, t1);
    wait_op(3, t3);
    mem.rd_lat_min = low;
    mem.rd_lat_max = high;
    t2 = l1[2].store(v, 2, random_word());
    wait_op(2, t2);
    wait_quiet(3000);
  end
  report_case("victim_reaccessed_while_write_back_held", hits, iterations);
endtask

// a parked WriteBack completes within a bound while three cores fight for its line
task automatic test_wb_progress();
  int iterations = arg_int("iterations", 8);
  int bound = arg_int("wb_bound", 1000);
  int hits = 0;
  longint worst = 0;
  longint hit_before;
  line_addr_t x = line_at(0, 0, 1600);
  for (int i = 0; i < iterations && !abort; i++) begin
    int t;
    longint start;
    t = l1[0].store(x, 0, random_word());
    wait_op(0, t);
    hit_before = model.get_stat("snoop_hit_writeback");
    spin_enable = 1;
    for (int c = 1; c < Cores; c++) begin
      fork
        automatic int core = c;
        begin
          while (spin_enable && !abort) begin
            int ticket = l1[core].store(x, core, random_word());
            wait_op(core, ticket, 20000);
            wait_cycles(1 + $urandom_range(3, 0));
          end
        end
      join_none
    end
    wait_cycles(i % 6);
    start = cycle;
    if (!l1[0].drop(x, 3)) begin
      spin_enable = 0;
      wait_quiet(20000);
      continue;
    end
    wait_line_free(0, x, 20000);
    if (cycle - start > worst) worst = cycle - start;
    if (cycle - start > bound) begin
      model.fail($sformatf("wb_progress: WriteBack took %0d cycles, bound %0d", cycle - start, bound));
    end
    if (model.get_stat("snoop_hit_writeback") > hit_before) hits++;
    wait_cycles(500);
    spin_enable = 0;
    wait_quiet(20000);
    t = l1[0].store(x, 1, random_word());
    wait_op(0, t, bound);
  end
  $display("wb_progress: slowest WriteBack %0d cycles", worst);
  report_case("parked_writeback_under_contention", hits, iterations);
endtask

// the owner's SnpShared answer is taken in the cycle its WriteBack of the line is in S3, so
// the WriteBack reads the pending snoop and parks on a response that has already been taken
task automatic test_wb_park_race();
  int first = arg_int("delay_min", 0);
  int last = arg_int("delay_max", 24);
  int bound = arg_int("wb_bound", 1000);
  int parked = 0;
  longint window_before;
  window_before = park_window_hits;
  for (int d = first; d <= last && !abort; d++) begin
    line_addr_t x = line_at(0, 3, 1700 + d);
    line_addr_t y = line_at(0, 5, 1700 + d);
    logic [63:0] value = random_word();
    logic [63:0] later = random_word();
    longint parked_before;
    int t;
    int t1;
    int t2;
    t = l1[0].store(x, 2, value);
    wait_op(0, t);
    l1[0].snp_hold = 1;
    t1 = l1[1].load(x, 2);
    for (int w = 0; w < 500 && l1[0].snp_buf.size() == 0; w++) @(posedge clk);
    if (l1[0].snp_buf.size() == 0) model.fail("wb_park_race: no snoop reached core 0");
    if (!l1[0].drop(x, 3)) model.fail($sformatf("wb_park_race: no WriteBack of line 0x%09h", x));
    parked_before = park_window_hits;
    wait_cycles(d);
    l1[0].snp_hold = 0;
    // a later write of core 0 to the same bank queues behind the WriteBack
    t2 = l1[0].store(y, 0, later);
    wait_line_free(0, x, bound);
    wait_op(1, t1, bound);
    expect_load(1, t1, value, 0, "wb_park_race: reader of the written-back line");
    wait_op(0, t2, bound);
    if (park_window_hits > parked_before) parked++;
    void'(l1[0].drop(y, 3));
    void'(l1[1].drop(x, 2));
    wait_quiet(5000);
    wait_line_free(0, y, bound);
    // both lines were written back; a load from a third core reads them from the l2
    t = l1[2].load(x, 2);
    wait_op(2, t, bound);
    expect_load(2, t, value, 0, "wb_park_race: written-back line");
    t = l1[2].load(y, 0);
    wait_op(2, t, bound);
    expect_load(2, t, later, 0, "wb_park_race: later write of the owner");
  end
  report_case("snoop_response_taken_while_writeback_in_s3", parked, last - first + 1);
endtask

// a miss whose only allowed way is pinned by line X, while cores 1 to 3 keep taking X over with
// stores; the miss must wait for X's current transaction and the waiters queued before it only
task automatic test_pinned_chain();
  int iterations = arg_int("iterations", 4);
  int bound = arg_int("pinned_bound", 1500);
  int hits = 0;
  longint worst = 0;
  int worst_grants = 0;
  apb_write(RegPartWays + 12'h4, 32'h1);
  for (int i = 0; i < iterations && !abort; i++) begin
    line_addr_t x = line_at(0, 5 + i, 1800 + i);
    line_addr_t y = line_at(0, 5 + i, 1900 + i);
    int chain_grants = 0;
    int ahead;
    int during;
    int t;
    longint start;
    longint waited;
    set_part(1, 1);
    t = l1[1].store(x, 0, random_word());
    set_part(1, -1);
    wait_op(1, t);
    spin_enable = 1;
    for (int c = 1; c < Cores; c++) begin
      fork
        automatic int core = c;
        begin
          while (spin_enable && !abort) begin
            // a store to a line held in E or M is done in the L1 and sends nothing
            if (!(l1[core].state_of(x) inside {L1_E, L1_M})) begin
              int ticket = l1[core].store(x, core, random_word());
              wait_op(core, ticket, 20000);
              chain_grants++;
            end
            wait_cycles(1 + $urandom_range(3, 0));
          end
        end
      join_none
    end
    wait_cycles(300);
    ahead = chain_grants;
    wait_cycles(100);
    start = cycle;
    ahead = chain_grants - ahead;
    during = chain_grants;
    set_part(0, 1);
    t = l1[0].load(y, 0);
    set_part(0, -1);
    wait_ar(y, bound);
    waited = cycle - start;
    during = chain_grants - during;
    if (spin_enable && ahead >= 3) hits++;
    if (waited > worst) worst = waited;
    if (during > worst_grants) worst_grants = during;
    if (count_lines(mem.ar_seen, y) == 0) begin
      model.fail($sformatf("pinned_chain: miss on 0x%09h not sent to memory after %0d cycles",
                           y, bound));
    end else if (during > Cores) begin
      model.fail($sformatf("pinned_chain: %0d takeovers of line 0x%09h passed the pinned miss",
                           during, x));
    end
    spin_enable = 0;
    wait_op(0, t);
    wait_quiet(20000);
  end
  $display("pinned_chain: slowest pinned miss %0d cycles to its read, at most %0d grants of the chain before it",
           worst, worst_grants);
  report_case("pinned_miss_beside_takeover_chain", hits, iterations);
endtask

// more misses than grant entries, with grants held back by RSP credits
task automatic test_grant_entries();
  int n = arg_int("misses", 8);
  int tickets[$];
  line_addr_t lines[$];
  int peak = 0;
  int low = mem.rd_lat_min;
  int high = mem.rd_lat_max;
  int t;
  mem.rd_lat_min = 80;
  mem.rd_lat_max = 80;
  l1[0].max_txns = 2 * n;
  l1[0].max_ops = 2 * n;
  l1[0].capacity = 2 * n;
  wait_cycles(l1[0].rsp_depth + 2);
  l1[0].rsp_credit_hold = 1;
  for (int k = 0; k < n; k++) begin
    lines.push_back(line_at(0, k % Cfg.sets, 1700 + k));
    tickets.push_back(l1[0].load(lines[k], 0));
  end
  // the window opens at the first read, because no request goes out before the walk ends
  wait_ar(lines[0], 20000);
  for (int w = 0; w < 400 && !abort; w++) begin
    int in_flight = mem.reads.size() + (mem.r_burst != null);
    if (in_flight > peak) peak = in_flight;
    @(posedge clk);
  end
  t = l1[1].store(lines[0], 1, random_word());
  wait_cycles(100);
  l1[0].rsp_credit_hold = 0;
  foreach (tickets[k]) wait_op(0, tickets[k]);
  wait_op(1, t);
  foreach (lines[k]) begin
    expect_true(count_lines(mem.ar_seen, lines[k]) == 1,
                $sformatf("grant_entries: line 0x%09h read %0d times", lines[k],
                          count_lines(mem.ar_seen, lines[k])));
  end
  $display("grant_entries: %0d memory reads in flight at the peak, %0d grant entries", peak,
           Cfg.grant_entries);
  expect_true(peak > Cfg.grant_entries,
              "grant_entries: misses in flight limited to the grant entries");
  mem.rd_lat_min = low;
  mem.rd_lat_max = high;
  l1[0].max_txns = arg_int("max_txns", 8);
  l1[0].max_ops = arg_int("max_ops", 8);
  l1[0].capacity = arg_int("l1_lines", 8);
  report_case("misses_beyond_grant_entries", (peak > Cfg.grant_entries) ? 1 : 0, 1);
endtask

// reset in mid-traffic, then a request in the first cycle the link allows
task automatic test_reset();
  int resets = arg_int("resets", 3);
  int hits = 0;
  build_footprint(arg_int("fp_sets", 4), arg_int("fp_tags", 2 * Cfg.ways), 64);
  for (int r = 0; r < resets && !abort; r++) begin
    int tickets[Cores];
    logic [31:0] value;
    longint last_zero;
    int hold;
    for (int c = 0; c < Cores; c++) begin
      l1[c].op_pct = arg_int("op", 30);
      l1[c].drop_pml = arg_int("drop", 20);
      l1[c].unique_pct = arg_int("unique", 10);
      l1[c].req_gap_pct = arg_int("bp", 0) / 4;
    end
    wait_cycles($urandom_range(3000, 1000));
    @(negedge clk);
    #0.4;
    rst_n = 1'b0;
    hold = $urandom_range(20, 3);
    repeat (hold) @(posedge clk);
    rst_n <= 1'b1;
    stop_traffic();
    for (int c = 0; c < Cores; c++) l1[c].req_gap_pct = 0;
    // the register file is accessed from the first cycle after reset while the cores queue a
    // request each, which must leave with the first read credit
    fork
      begin
        apb_read(RegId, value);
        expect_true(value == IdValue, $sformatf("reset: ID reads %08h right after reset", value));
      end
      begin
        @(posedge clk);
        for (int c = 0; c < Cores; c++) tickets[c] = l1[c].load(l1[c].footprint[c], c);
      end
    join
    last_zero = -1;
    for (int k = 0; k < 200 && !abort; k++) begin
      apb_read(RegStatus, value);
      if (!value[0]) last_zero = cycle;
      else break;
    end
    for (int c = 0; c < Cores; c++) wait_op(c, tickets[c]);
    for (int c = 0; c < Cores; c++) begin
      if (l1[c].first_request != l1[c].first_credit) begin
        model.fail($sformatf("reset: core %0d first request at %0d, first credit at %0d", c,
                             l1[c].first_request, l1[c].first_credit));
      end
      // STATUS is read through a two-cycle APB access
      if (last_zero >= 0 && l1[c].first_credit < last_zero - 2) begin
        model.fail($sformatf("reset: core %0d got a credit at %0d while INIT_DONE read 0 at %0d",
                             c, l1[c].first_credit, last_zero));
      end
    end
    hits++;
  end
  for (int c = 0; c < Cores; c++) begin
    l1[c].op_pct = arg_int("op", 30);
    l1[c].drop_pml = arg_int("drop", 20);
  end
  wait_cycles(2000);
  report_case("reset_in_traffic_then_first_access", hits, resets);
endtask

task automatic test_hit_latency();
  longint worst = 0;
  for (int k = 0; k < 8 && !abort; k++) begin
    line_addr_t line = line_at(k % Cfg.banks, k % Cfg.sets, 1800 + k);
    int reads;
    int t = l1[0].load(line, 0);
    wait_op(0, t);
    void'(l1[0].drop(line, 1));
    wait_quiet(2000);
    wait_cycles(20);
    reads = mem.ar_seen.size();
    t = l1[0].load(line, 1);
    wait_op(0, t);
    expect_true(mem.ar_seen.size() == reads, "hit_latency: the second load was not a hit");
    if (l1[0].last_latency > worst) worst = l1[0].last_latency;
    wait_quiet(2000);
  end
  metric("hit_latency", real'(worst), 12.0, 1);
endtask

task automatic test_throughput();
  int window = arg_int("window", 4000);
  int sets = (Cfg.sets < 32) ? Cfg.sets : 32;
  longint grants_before;
  longint grants_after;
  int reads;
  for (int c = 0; c < Cores; c++) begin
    l1[c].footprint.delete();
    for (int b = 0; b < Cfg.banks; b++) begin
      for (int s = 0; s < sets; s++) l1[c].footprint.push_back(line_at(b, s, 1900 + c));
    end
    l1[c].drop_after_load = 1;
    l1[c].store_pct = 0;
    l1[c].unique_pct = 0;
    l1[c].drop_pml = 0;
    l1[c].max_txns = 16;
    l1[c].max_ops = 16;
  end
  for (int c = 0; c < Cores; c++) begin
    foreach (l1[c].footprint[i]) void'(l1[c].load(l1[c].footprint[i], 0));
  end
  wait_quiet(20000);
  reads = mem.ar_seen.size();
  for (int c = 0; c < Cores; c++) l1[c].op_pct = 100;
  wait_cycles(500);
  grants_before = 0;
  for (int c = 0; c < Cores; c++) grants_before += l1[c].data_grants;
  wait_cycles(window);
  grants_after = 0;
  for (int c = 0; c < Cores; c++) grants_after += l1[c].data_grants;
  stop_traffic();
  wait_quiet(20000);
  expect_true(mem.ar_seen.size() == reads, "throughput: hits went to memory");
  metric("throughput_lines_per_cycle", real'(grants_after - grants_before) / real'(window), 0.9, 0);
endtask

// shrinking a way mask leaves resident lines in place, and they still hit
task automatic test_way_shrink();
  line_addr_t lines[$];
  int bank = Cfg.banks - 1;
  int set = 2;
  int t;
  int reads;
  line_addr_t extra = line_at(bank, set, 2100);
  for (int w = 0; w < Cfg.ways; w++) begin
    lines.push_back(line_at(bank, set, 2000 + w));
    t = l1[0].load(lines[w], 0);
    wait_op(0, t);
    void'(l1[0].drop(lines[w], 1));
  end
  wait_quiet(2000);
  apb_write(RegPartWays, 32'h1);
  reads = mem.ar_seen.size();
  foreach (lines[w]) begin
    t = l1[1].load(lines[w], 1);
    wait_op(1, t);
    void'(l1[1].drop(lines[w], 1));
  end
  expect_true(mem.ar_seen.size() == reads, "way_shrink: resident lines missed after the mask shrank");
  // the set fills from way 0 upwards, so way 0 holds the first line and is the only victim
  t = l1[2].load(extra, 0);
  wait_op(2, t);
  void'(l1[2].drop(extra, 1));
  wait_quiet(2000);
  reads = mem.ar_seen.size();
  for (int w = 1; w < Cfg.ways; w++) begin
    t = l1[3].load(lines[w], 2);
    wait_op(3, t);
    void'(l1[3].drop(lines[w], 1));
  end
  expect_true(mem.ar_seen.size() == reads, "way_shrink: a line outside the allowed way was evicted");
  t = l1[3].load(lines[0], 2);
  wait_op(3, t);
  expect_true(mem.ar_seen.size() == reads + 1, "way_shrink: the line in way 0 was not the victim");
  apb_write(RegPartWays, 32'hffff);
  report_case("way_mask_shrink_with_resident_lines", 1, 1);
endtask

// a retried request keeps the partition named by its RETRY when the port moves partitions
task automatic test_port_part_change();
  int n = 4;
  int tickets[$];
  int peak = 0;
  int low = mem.rd_lat_min;
  int high = mem.rd_lat_max;
  logic [31:0] value;
  apb_write(RegPartMshr + 12'h4, 32'h0000_0100);
  apb_write(RegPortPart, 32'h1);
  model.port_part[0] = 3'd1;
  mem.rd_lat_min = 200;
  mem.rd_lat_max = 200;
  for (int k = 0; k < n; k++) tickets.push_back(l1[0].load(line_at(0, k % Cfg.sets, 2200 + k), 0));
  for (int w = 0; w < 3000 && model.get_stat("retries") == 0 && !abort; w++) @(posedge clk);
  expect_true(model.get_stat("retries") > 0, "port_part_change: no RETRY at a ceiling of one");
  apb_write(RegPortPart, 32'h2);
  model.port_part[0] = 3'd2;
  for (int w = 0; w < 5000 && !abort; w++) begin
    int in_flight = mem.reads.size() + (mem.r_burst != null);
    bit all_done = 1;
    if (in_flight > peak) peak = in_flight;
    foreach (tickets[k]) if (!l1[0].done(tickets[k])) all_done = 0;
    if (all_done) break;
    @(posedge clk);
  end
  foreach (tickets[k]) wait_op(0, tickets[k]);
  expect_true(peak <= 1, $sformatf("port_part_change: %0d misses of partition 1 in flight, ceiling 1", peak));
  apb_read(RegPartMiss + 12'h4, value);
  expect_true(value == 32'(n), $sformatf("port_part_change: PART_MISS[1] reads %0d, expected %0d", value, n));
  apb_read(RegPartMiss + 12'h8, value);
  expect_true(value == 0, $sformatf("port_part_change: PART_MISS[2] reads %0d, expected 0", value));
  mem.rd_lat_min = low;
  mem.rd_lat_max = high;
  apb_write(RegPortPart, 32'h0);
  model.port_part[0] = 3'd0;
  apb_write(RegPartMshr + 12'h4, 32'(Cfg.mshrs) << 8);
  report_case("retry_pending_across_port_part_change", int'(model.get_stat("retries") > 0), 1);
endtask

// PART_MSHR refusals keep one MSHR unreserved, so a partition without a minimum still progresses
task automatic test_mshr_limits();
  logic [31:0] value;
  int t;
  int m = Cfg.mshrs;
  apb_write(RegPartMshr, 32'(m << 8 | (m - 1)));
  apb_write(RegPartMshr + 12'h4, 32'(m << 8 | 1), 1);
  apb_read(RegPartMshr + 12'h4, value);
  expect_true(value[7:0] == 0, $sformatf("mshr_limits: refused write changed PART_MSHR[1] to %08h", value));
  apb_write(RegPartMshr + 12'h8, 32'(1 << 8 | 2), 1);
  apb_write(RegPartMshr + 12'h8, 32'((m + 1) << 8), 1);
  apb_write(RegPartMshr + 12'h8, 32'h0, 1);
  apb_write(RegPartWays + 12'h10, 32'h0, 1);
  apb_write(RegPortPart + 12'h4, 32'h4);
  model.port_part[1] = 3'd4;
  for (int k = 0; k < 4 && !abort; k++) begin
    t = l1[1].load(line_at(k % Cfg.banks, k % Cfg.sets, 2300 + k), 0);
    wait_op(1, t, 3000);
  end
  apb_write(RegPortPart + 12'h4, 32'h0);
  model.port_part[1] = 3'd0;
  apb_write(RegPartMshr, 32'(m << 8));
  report_case("partition_without_minimum_progresses", 1, 1);
endtask

// PART_MSHR values that the register map accepts, kept by the partition tests
int mshr_min[NumParts];
int mshr_max[NumParts];
longint miss_seen[NumParts];
longint retry_seen[NumParts];
longint stall_seen[NumParts];

function automatic void reset_register_shadow();
  for (int p = 0; p < NumParts; p++) begin
    mshr_min[p] = 0;
    mshr_max[p] = Cfg.mshrs;
    miss_seen[p] = 0;
    retry_seen[p] = 0;
    stall_seen[p] = 0;
  end
endfunction

// refusal rules of PART_MSHR in the register map
function automatic bit mshr_setting_ok(int part, int min, int max);
  int sum = min;
  for (int p = 0; p < NumParts; p++) if (p != part) sum += mshr_min[p];
  return min <= max && max <= Cfg.mshrs && max != 0 && sum <= Cfg.mshrs - 1;
endfunction

task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input bit expect_error,
                         output bit cut);
  logic [31:0] unused;
  bit error;
  apb_transfer(1, addr, data, unused, error, cut);
  if (!cut && error != expect_error) begin
    model.fail($sformatf("APB write 0x%08h to 0x%03h: PSLVERR %0b, expected %0b", data, addr,
                         error, expect_error));
  end
endtask

task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, output bit cut);
  bit error;
  apb_transfer(0, addr, '0, data, error, cut);
  if (!cut && error) model.fail($sformatf("APB read of 0x%03h: PSLVERR", addr));
endtask

// a write the register map refuses must leave the value; the model ceiling moves before the
// write so that a raised ceiling is never checked against the old one
task automatic write_part_mshr(int part, int min, int max, output bit accepted,
                               input bit drained = 0);
  logic [11:0] addr = RegPartMshr + 12'(4 * part);
  logic [31:0] value;
  bit cut;
  accepted = mshr_setting_ok(part, min, max);
  if (accepted) model.set_ceiling(part, max, drained);
  reg_write(addr, {16'($urandom()), 8'(max), 8'(min)}, !accepted, cut);
  if (cut) return;
  if (accepted) begin
    mshr_min[part] = min;
    mshr_max[part] = max;
  end
  reg_read(addr, value, cut);
  if (!cut && value != {16'h0, 8'(mshr_max[part]), 8'(mshr_min[part])}) begin
    model.fail($sformatf("PART_MSHR[%0d] reads %08h after writing min %0d max %0d, expected min %0d max %0d",
                         part, value, min, max, mshr_min[part], mshr_max[part]));
  end
endtask

task automatic setup_part_mshr(int part, int min, int max);
  bit accepted;
  write_part_mshr(part, min, max, accepted, 1);
  if (!accepted) model.fail($sformatf("test setting PART_MSHR[%0d] min %0d max %0d breaks the register map", part, min, max));
endtask

task automatic setup_part_bw(int part, int tokens, int burst);
  logic [31:0] value;
  apb_write(RegPartBw + 12'(4 * part), {16'(burst), 16'(tokens)});
  apb_read(RegPartBw + 12'(4 * part), value);
  expect_true(value == {16'(burst), 7'h0, 9'(tokens)},
              $sformatf("PART_BW[%0d] reads %08h after writing tokens %0d burst %0d", part, value,
                        tokens, burst));
endtask

task automatic setup_port_part(int core, int part);
  apb_write(RegPortPart + 12'(4 * core), 32'(part));
  model.port_part[core] = part_id_t'(part);
endtask

// a port changes partition only while none of its requests is on its way to a bank, so that
// the partition of every request follows from the register map
task automatic move_port(int core, int part, output int retries_pending);
  int waited = 0;
  bit cut;
  l1[core].send_hold = 1;
  while ((l1[core].rd_credits != Cfg.rd_req_slots || l1[core].wb_beat1 != null) && waited < 4000 &&
         rst_n && !abort) begin
    @(posedge clk);
    waited++;
  end
  repeat (8) @(posedge clk);
  retries_pending = l1[core].retried_q.size();
  reg_write(RegPortPart + 12'(4 * core), {29'($urandom()), 3'(part)}, 0, cut);
  if (!cut) model.port_part[core] = part_id_t'(part);
  l1[core].send_hold = 0;
endtask

// each core its own lines, more tags per set than ways
function automatic void build_private_footprints(int sets, int tags, int tag_base);
  int stride;
  if (sets > Cfg.sets) sets = Cfg.sets;
  stride = Cfg.sets / sets;
  for (int c = 0; c < Cores; c++) begin
    l1[c].footprint.delete();
    for (int t = 0; t < tags; t++) begin
      for (int s = 0; s < sets; s++) begin
        for (int b = 0; b < Cfg.banks; b++) begin
          l1[c].footprint.push_back(line_at(b, s * stride, tag_base + c * tags + t));
        end
      end
    end
  end
endfunction

// consecutive line addresses, so that a stream walks every set of both banks
function automatic void build_stream(int core, line_addr_t first, int lines, int step);
  l1[core].footprint.delete();
  for (int i = 0; i < lines; i++) l1[core].footprint.push_back(first + line_addr_t'(i * step));
  l1[core].sequential = 1;
  l1[core].stream_pos = 0;
  l1[core].stream_left = -1;
endfunction

function automatic void stream_loads(int core, int outstanding);
  l1[core].resend_first = 1;
  l1[core].store_pct = 0;
  l1[core].unique_pct = 0;
  l1[core].drop_pml = 0;
  l1[core].drop_after_load = 1;
  l1[core].max_txns = outstanding;
  l1[core].max_ops = outstanding;
  l1[core].op_pct = 100;
endfunction

function automatic longint percentile(longint samples[$], int per_mille);
  longint sorted[$];
  int index;
  if (samples.size() == 0) return -1;
  sorted = samples;
  sorted.sort();
  index = (sorted.size() * per_mille + 999) / 1000 - 1;
  if (index < 0) index = 0;
  return sorted[index];
endfunction

// the closing sweep reads back the start of a long stream only
function automatic void trim_sweep(int lines);
  while (l1[0].footprint.size() > lines) void'(l1[0].footprint.pop_back());
endfunction

function automatic int resident_lines(int part);
  int n = 0;
  foreach (model.alloc_part[line]) if (model.alloc_part[line] == part) n++;
  return n;
endfunction

// R2: partition 3 needs MSHRs that only partition 2 frees, while partition 1 holds MSHRs whose
// fills never return and partition 0 keeps its minimum unused
task automatic test_retry_starvation();
  int m = Cfg.mshrs;
  int reserved = (m >= 8) ? m / 4 : 1;
  int stuck = m / 2;
  // at partition 2's ceiling the free MSHRs equal partition 0's unused minimum, so partition 3
  // passes admission only in the cycles after partition 2 frees one
  int contended = m - stuck - reserved;
  int bound = arg_int("credit_bound", 2000);
  int cycles = arg_int("cycles", 20000);
  int tickets[$];
  line_addr_t held[$];
  longint retries_before[NumParts];
  longint credits_before[NumParts];
  longint misses_before[NumParts];
  longint retries[NumParts];
  longint credits[NumParts];
  longint misses[NumParts];
  int sets = (Cfg.sets < 16) ? Cfg.sets : 16;
  reset_register_shadow();
  for (int c = 1; c < Cores; c++) setup_port_part(c, c);
  setup_part_mshr(0, reserved, m);
  setup_part_mshr(2, 0, contended);

  // partition 1 fills half the MSHRs of each bank with reads that memory holds
  l1[1].req_timeout = cycles + 20000;
  l1[1].max_txns = 2 * stuck + 2;
  l1[1].max_ops = 2 * stuck + 2;
  l1[1].capacity = 2 * stuck + 2;
  for (int k = 0; k < stuck; k++) begin
    for (int b = 0; b < Cfg.banks; b++) begin
      line_addr_t line = line_at(b, 0, 3000 + k);
      mem.hold_rd_line[line] = 1;
      held.push_back(line);
      tickets.push_back(l1[1].load(line, 0));
    end
  end
  for (int w = 0; w < 4000 && !abort; w++) begin
    bit all_in = 1;
    for (int b = 0; b < Cfg.banks; b++) if (model.reads_out[b][1] != stuck) all_in = 0;
    if (all_in) break;
    @(posedge clk);
  end
  for (int b = 0; b < Cfg.banks; b++) begin
    expect_true(model.reads_out[b][1] == stuck,
                $sformatf("retry_starvation: partition 1 has %0d of %0d held misses in bank %0d",
                          model.reads_out[b][1], stuck, b));
  end

  // partitions 2 and 3 stream misses in the other sets
  for (int c = 2; c < Cores; c++) begin
    l1[c].footprint.delete();
    for (int t = 0; t < 64; t++) begin
      for (int s = 1; s < sets; s++) begin
        for (int b = 0; b < Cfg.banks; b++) l1[c].footprint.push_back(line_at(b, s, 3100 + 64 * c + t));
      end
    end
    l1[c].sequential = 1;
    l1[c].stream_pos = 0;
  end
  // partition 2 keeps its ceiling full in both banks
  stream_loads(2, 2 * Cfg.banks * contended + 2);
  stream_loads(3, 8);
  for (int p = 0; p < NumParts; p++) begin
    retries_before[p] = model.retry_count[p];
    credits_before[p] = model.credit_count[p];
    misses_before[p] = model.miss_count[p];
  end
  wait_cycles(cycles);
  for (int p = 0; p < NumParts; p++) begin
    retries[p] = model.retry_count[p] - retries_before[p];
    credits[p] = model.credit_count[p] - credits_before[p];
    misses[p] = model.miss_count[p] - misses_before[p];
  end
  for (int b = 0; b < Cfg.banks; b++) begin
    expect_true(model.reads_out[b][1] == stuck,
                $sformatf("retry_starvation: partition 1's held misses in bank %0d fell to %0d",
                          b, model.reads_out[b][1]));
  end
  foreach (l1[3].retried_q[i]) begin
    if (cycle - l1[3].retried_q[i].retry_at > bound) begin
      model.fail($sformatf("retry_starvation: partition 3 retry of line 0x%09h waits %0d cycles for its CREDIT, bound %0d",
                           l1[3].retried_q[i].line, cycle - l1[3].retried_q[i].retry_at, bound));
    end
  end
  for (int p = 2; p < 4; p++) begin
    $display("retry_starvation: partition %0d %0d misses, %0d retries, %0d credits, longest wait %0d cycles",
             p, misses[p], retries[p], credits[p], model.credit_wait_max[p]);
    expect_true(model.credit_wait_max[p] <= bound,
                $sformatf("retry_starvation: partition %0d waited %0d cycles for a CREDIT, bound %0d",
                          p, model.credit_wait_max[p], bound));
  end
  expect_true(retries[3] > 0, "retry_starvation: partition 3 was never refused");
  expect_true(misses[3] >= 10, $sformatf("retry_starvation: partition 3 made %0d misses", misses[3]));

  stop_traffic();
  mem.hold_rd_line.delete();
  foreach (tickets[k]) wait_op(1, tickets[k]);
  l1[1].max_txns = arg_int("max_txns", 8);
  l1[1].max_ops = arg_int("max_ops", 8);
  l1[1].capacity = arg_int("l1_lines", 8);
  l1[1].req_timeout = arg_int("req_timeout", 20000);
  l1[0].footprint = held;
  report_case("partition_credited_from_mshrs_freed_by_another", int'(credits[3]), int'(retries[3]));
endtask

// partition 0 as the requirements' isolation target sets it up
task automatic setup_isolation();
  // core 0 runs the safety partition, and software may give its port a larger arbiter weight
  apb_write(RegPortWeight, 32'(arg_int("port_weight0", 1)));
  apb_write(RegPartWays, 32'h000f);
  for (int p = 1; p < 4; p++) apb_write(RegPartWays + 12'(4 * p), 32'hfff0);
  setup_part_mshr(0, 4, 12);
  for (int p = 0; p < 4; p++) setup_part_bw(p, 64, 16);
  for (int c = 1; c < Cores; c++) setup_port_part(c, c);
endtask

task automatic run_core0_ops(int ops, int outstanding);
  int waited = 0;
  l1[0].stream_left = ops;
  stream_loads(0, outstanding);
  while ((l1[0].stream_left != 0 || l1[0].ops_outstanding != 0) && waited < 200000 && !abort) begin
    @(posedge clk);
    waited++;
  end
endtask

// core 0 runs one fixed sequence over a working set that fits its ways, the first pass with
// several misses in flight and the later passes, whose hits are timed, with +hit_txns requests
// at a time; returns PART_MISS[0] and the model's count
task automatic run_partition0(line_addr_t working_set[$], int passes, bit streams,
                              output longint reg_misses, output longint model_misses);
  logic [31:0] value;
  longint stream_misses;
  longint stream_evictions;
  int shared_lines = 12 * Cfg.sets * Cfg.banks;
  reset_register_shadow();
  setup_isolation();
  if (streams) begin
    int waited = 0;
    // cores 1 to 3 walk a 4 MiB footprint, one line in three each, until they have filled
    // ways 4 to 15 and evict each other's lines
    for (int c = 1; c < Cores; c++) begin
      build_stream(c, line_at(0, 0, 64), 65536 / 3, 3);
      for (int i = 0; i < l1[c].footprint.size(); i++) l1[c].footprint[i] += line_addr_t'(c - 1);
      stream_loads(c, 16);
    end
    while (model.miss_count[1] + model.miss_count[2] + model.miss_count[3] < shared_lines + shared_lines / 4 &&
           waited < 400000 && !abort) begin
      @(posedge clk);
      waited++;
    end
  end
  stream_misses = model.miss_count[1] + model.miss_count[2] + model.miss_count[3];
  stream_evictions = model.evictions[1] + model.evictions[2] + model.evictions[3];
  l1[0].footprint = working_set;
  l1[0].sequential = 1;
  l1[0].stream_pos = 0;
  l1[0].hit_samples.delete();
  l1[0].miss_grants = 0;
  l1[0].sample_hits = 1;
  run_core0_ops(working_set.size(), 8);

  // core 0 pauses while the streams turn over every way of every set once, which would evict
  // each line of partition 0 that its mask did not protect
  if (streams) begin
    longint from = model.miss_count[1] + model.miss_count[2] + model.miss_count[3];
    int waited = 0;
    while (model.miss_count[1] + model.miss_count[2] + model.miss_count[3] - from <
           longint'(Cfg.ways * Cfg.sets * Cfg.banks) && waited < 400000 && !abort) begin
      @(posedge clk);
      waited++;
    end
  end
  clear_stages();
  clear_head_causes();
  clear_s1_uses();
  run_core0_ops((passes - 1) * working_set.size(), arg_int("hit_txns", 1));
  print_stages(streams ? "loaded" : "solo");
  print_head_causes();
  print_s1_uses();
  expect_true(l1[0].stream_left == 0 && l1[0].ops_outstanding == 0,
              "isolation: core 0 did not finish its sequence");
  l1[0].sample_hits = 0;
  l1[0].op_pct = 0;
  stream_misses = model.miss_count[1] + model.miss_count[2] + model.miss_count[3] - stream_misses;
  stream_evictions = model.evictions[1] + model.evictions[2] + model.evictions[3] - stream_evictions;

  // while the streams still run, partition 0 keeps every line it allocated
  apb_read(RegPartOcc, value);
  expect_true(value[15:0] == 16'(resident_lines(0)),
              $sformatf("isolation: PART_OCC[0] reads %0d, partition 0 allocated %0d lines that were not seen to leave",
                        value[15:0], resident_lines(0)));
  stop_traffic();
  wait_quiet(20000);
  apb_read(RegPartMiss, value);
  reg_misses = value;
  model_misses = model.miss_count[0];
  $display("isolation: %s run, PART_MISS[0] %0d, model %0d, %0d hits sampled (p99 %0d, max %0d), %0d miss grants, %0d stream misses and %0d stream lines back-invalidated meanwhile",
           streams ? "loaded" : "solo", reg_misses, model_misses, l1[0].hit_samples.size(),
           percentile(l1[0].hit_samples, 990), percentile(l1[0].hit_samples, 1000),
           l1[0].miss_grants, stream_misses, stream_evictions);
  expect_true(reg_misses == model_misses,
              $sformatf("isolation: PART_MISS[0] reads %0d, the model counts %0d", reg_misses, model_misses));
  expect_true(model.evictions[0] == 0 && model.refills[0] == 0,
              $sformatf("isolation: %0d lines of partition 0 back-invalidated and %0d read again in the %s run",
                        model.evictions[0], model.refills[0], streams ? "loaded" : "solo"));
  // the streams evict their own lines in every set while core 0 runs
  if (streams) expect_true(stream_evictions > Cfg.ways * Cfg.sets * Cfg.banks,
                           $sformatf("isolation: the streams evicted only %0d lines", stream_evictions));
endtask

// requirements' targets: loaded hit latency and isolation of partition 0
task automatic test_isolation();
  int ws_tags = arg_int("ws_tags", 1);
  int ws_sets = arg_int("ws_sets", 512);
  int passes = arg_int("passes", 3);
  line_addr_t working_set[$];
  longint solo_reg;
  longint solo_model;
  longint loaded_reg;
  longint loaded_model;
  longint p99;
  if (ws_tags > 4) ws_tags = 4;
  if (ws_sets > Cfg.sets) ws_sets = Cfg.sets;
  for (int t = 0; t < ws_tags; t++) begin
    for (int s = 0; s < ws_sets; s++) begin
      for (int b = 0; b < Cfg.banks; b++) working_set.push_back(line_at(b, s, 8 + t));
    end
  end
  run_partition0(working_set, passes, 0, solo_reg, solo_model);
  expect_true(solo_model == longint'(working_set.size()),
              $sformatf("isolation: solo run made %0d misses over %0d lines", solo_model, working_set.size()));

  apply_reset(8);
  run_partition0(working_set, passes, 1, loaded_reg, loaded_model);
  expect_true(loaded_reg == solo_reg,
              $sformatf("isolation: PART_MISS[0] %0d loaded, %0d solo", loaded_reg, solo_reg));
  expect_true(loaded_model == solo_model,
              $sformatf("isolation: the model counts %0d misses loaded, %0d solo", loaded_model, solo_model));
  p99 = percentile(l1[0].hit_samples, 990);
  expect_true(l1[0].hit_samples.size() >= (passes - 1) * working_set.size() / 2,
              $sformatf("isolation: only %0d hits sampled", l1[0].hit_samples.size()));
  metric("loaded_hit_latency_p99", real'(p99), 20.0, 1);
  report_case("partition0_hits_beside_streaming_partitions", (l1[0].hit_samples.size() > 0) ? 1 : 0, 1);
endtask

// requirements' fairness target: every core misses, and token rates set the shares
task automatic test_fairness();
  int weight[4];
  int unit = arg_int("token_unit", 12);
  int burst = arg_int("burst", 4);
  int window = arg_int("window", 100000);
  int lifetime = arg_int("lifetime", 80);
  real tolerance = real'(arg_int("tolerance", 5));
  int weight_sum = 0;
  longint first[4];
  longint lines[4];
  longint retries_before[4];
  logic [31:0] stall_before[4];
  logic [31:0] stall_after;
  longint total = 0;
  real worst = 0.0;
  int refused = 0;
  weight[0] = arg_int("w0", 4);
  weight[1] = arg_int("w1", 2);
  weight[2] = arg_int("w2", 1);
  weight[3] = arg_int("w3", 1);
  reset_register_shadow();
  for (int p = 0; p < 4; p++) begin
    int tokens = weight[p] * unit;
    // the ceiling covers the partition's rate per bank times the miss lifetime, twice over
    int ceiling = (2 * tokens * lifetime + 256 * Cfg.banks - 1) / (256 * Cfg.banks);
    if (ceiling > Cfg.mshrs) ceiling = Cfg.mshrs;
    if (ceiling < 1) ceiling = 1;
    weight_sum += weight[p];
    setup_part_bw(p, tokens, burst);
    setup_part_mshr(p, 0, ceiling);
    $display("fairness: partition %0d tokens %0d per 256 cycles, burst %0d, ceiling %0d", p,
             tokens, burst, ceiling);
  end
  for (int c = 0; c < Cores; c++) begin
    setup_port_part(c, c);
    build_stream(c, line_at(0, 0, 64 + 64 * c), 64 * 1024, 1);
    stream_loads(c, arg_int("stream_txns", 16));
  end
  wait_cycles(arg_int("warmup", 4000));
  for (int p = 0; p < 4; p++) begin
    first[p] = model.miss_count[p];
    retries_before[p] = model.retry_count[p];
    apb_read(RegPartBwStall + 12'(4 * p), stall_before[p]);
  end
  clear_credit_causes();
  credit_sample = 1;
  wait_cycles(window);
  credit_sample = 0;
  print_credit_causes();
  for (int p = 0; p < 4; p++) begin
    lines[p] = model.miss_count[p] - first[p];
    total += lines[p];
    if (model.retry_count[p] > retries_before[p]) refused++;
  end
  // every partition runs at its token rate, so each has had retries waiting for a token
  for (int p = 0; p < 4; p++) begin
    apb_read(RegPartBwStall + 12'(4 * p), stall_after);
    expect_true(stall_after > stall_before[p],
                $sformatf("fairness: PART_BW_STALL[%0d] stayed at %0d", p, stall_after));
  end
  stop_traffic();
  for (int p = 0; p < 4; p++) begin
    real share = real'(weight[p]) / real'(weight_sum);
    real got = (total > 0) ? real'(lines[p]) / real'(total) : 0.0;
    real deviation = 100.0 * ((got > share) ? got - share : share - got) / share;
    real allowed = real'(weight[p] * unit) * real'(window) / 256.0;
    $display("fairness: partition %0d %0d lines, %0.2f%% of %0d, share %0.2f%%, deviation %0.2f%%, tokens allow %0.0f",
             p, lines[p], 100.0 * got, total, 100.0 * share, deviation, allowed);
    if (deviation > worst) worst = deviation;
    // a partition sends no more lines than its bucket allows over the window
    expect_true(real'(lines[p]) <= allowed + real'(burst + 2 * Cfg.banks * Cfg.mshrs),
                $sformatf("fairness: partition %0d sent %0d lines, its tokens allow %0.0f", p,
                          lines[p], allowed));
  end
  wait_quiet(20000);
  metric((weight[0] == weight[1] && weight[1] == weight[2] && weight[2] == weight[3]) ?
         "fairness_equal_max_deviation_pct" : "fairness_weighted_max_deviation_pct", worst,
         tolerance, 1);
  trim_sweep(256);
  report_case("every_partition_refused_for_tokens", refused, 4);
endtask

// R11 and R13: memory streams at the latency the sizing assumes, with dirty victims or retries
task automatic test_stream();
  bit dirty = arg_int("dirty", 0) != 0;
  int window = arg_int("window", 20000);
  int latency = arg_int("mem_lat", 50);
  longint reads_before;
  longint writes_before;
  longint retries_before;
  longint credits_before;
  longint reads;
  longint writes;
  longint retries;
  longint latencies[$];
  longint latencies_first[$];
  real rate;
  reset_register_shadow();
  mem.rd_lat_min = latency;
  mem.rd_lat_max = latency;
  mem.wr_lat_min = latency;
  mem.wr_lat_max = latency;
  for (int c = 0; c < Cores; c++) begin
    setup_port_part(c, c);
    if (dirty) begin
      // one way per partition, so that every miss after the first pass evicts a line the
      // core stored to; the core keeps its lines, and the back-invalidation brings the data
      apb_write(RegPartWays + 12'(4 * c), 32'(1) << c);
      l1[c].footprint.delete();
      for (int t = 0; t < 256; t++) begin
        for (int s = 0; s < 64; s++) begin
          for (int b = 0; b < Cfg.banks; b++) l1[c].footprint.push_back(line_at(b, s, 64 + 256 * c + t));
        end
      end
      l1[c].sequential = 1;
      l1[c].stream_pos = 0;
      l1[c].stream_left = -1;
      stream_loads(c, arg_int("stream_txns", 8));
      l1[c].drop_after_load = 0;
      l1[c].store_pct = 100;
      l1[c].capacity = 1 << 20;
    end else begin
      build_stream(c, line_at(0, 0, 64 + 64 * c), 64 * 1024, 1);
      stream_loads(c, arg_int("stream_txns", 32));
    end
  end
  wait_cycles(arg_int("warmup", 3000));
  reads_before = model.get_stat("mem_reads");
  writes_before = model.get_stat("mem_writes");
  retries_before = model.get_stat("retries");
  credits_before = model.get_stat("credits");
  for (int c = 0; c < Cores; c++) begin
    l1[c].miss_samples.delete();
    l1[c].miss_samples_first.delete();
    l1[c].sample_misses = 1;
  end
  wait_cycles(window);
  reads = model.get_stat("mem_reads") - reads_before;
  writes = model.get_stat("mem_writes") - writes_before;
  retries = model.get_stat("retries") - retries_before;
  stop_traffic();

  // miss latency from the granted request, and from its first send across any retries
  for (int c = 0; c < Cores; c++) begin
    l1[c].sample_misses = 0;
    foreach (l1[c].miss_samples[i]) latencies.push_back(l1[c].miss_samples[i]);
    foreach (l1[c].miss_samples_first[i]) latencies_first.push_back(l1[c].miss_samples_first[i]);
  end
  $display("FIGURE miss_latency_p50 %0d p99 %0d cycles from REQ to the first RSP beat, %0d misses",
           percentile(latencies, 500), percentile(latencies, 990), latencies.size());
  $display("FIGURE miss_latency_first_send_p50 %0d p99 %0d cycles", percentile(latencies_first, 500),
           percentile(latencies_first, 990));
  expect_true(latencies.size() != 0, "stream: no miss latency sampled");
  $display("stream: %0d reads, %0d writes, %0d retries, %0d credits in %0d cycles at %0d cycles of memory latency",
           reads, writes, retries, model.get_stat("credits") - credits_before, window, latency);
  if (dirty) begin
    rate = real'((reads < writes) ? reads : writes) / real'(window);
    report_case("misses_with_dirty_victims", (writes > 0) ? 1 : 0, 1);
  end else begin
    rate = real'(reads) / real'(window);
    report_case("streaming_misses_with_retries", (retries > 0) ? 1 : 0, 1);
  end
  for (int c = 0; c < Cores; c++) begin
    l1[c].capacity = arg_int("l1_lines", 8);
    l1[c].max_txns = arg_int("max_txns", 8);
    l1[c].max_ops = arg_int("max_ops", 8);
    l1[c].store_pct = 0;
  end
  wait_quiet(40000);
  // 256 bits per cycle is half a line, the rate of the memory port
  trim_sweep(256);
  metric(dirty ? "dirty_miss_lines_per_cycle" : "retry_stream_lines_per_cycle", rate, 0.5, 0);
endtask

// one random register access in mid-traffic, checked against the register map; every access
// after a cut one is skipped, so that nothing is driven while the block is in reset
task automatic random_register_op(bit allow_port_moves, output bit cut);
  logic [31:0] value;
  logic [31:0] data;
  int p = $urandom_range(NumParts - 1, 0);
  int port = $urandom_range(4, 0);
  int kind = $urandom_range(allow_port_moves ? 9 : 8, 0);
  longint slack = 2 * Cfg.banks * Cfg.mshrs;
  cut = 0;
  case (kind)
    0: begin
      reg_read(RegId, value, cut);
      if (cut) return;
      expect_true(value == IdValue, $sformatf("ID reads %08h in traffic", value));
      // the walk takes one cycle per set
      reg_read(RegStatus, value, cut);
      if (cut) return;
      expect_true(value[31:1] == 0 && (value[0] || cycle - l1[0].reset_end <= Cfg.sets + 8),
                  $sformatf("STATUS reads %08h in traffic, %0d cycles after reset", value,
                            cycle - l1[0].reset_end));
    end
    1: begin
      data = $urandom();
      reg_write(RegPortWeight + 12'(4 * port), data, 0, cut);
      if (cut) return;
      reg_read(RegPortWeight + 12'(4 * port), value, cut);
      if (cut) return;
      expect_true(value == {28'h0, data[3:0]},
                  $sformatf("PORT_WEIGHT[%0d] reads %08h after writing %08h", port, value, data));
    end
    2: begin
      logic [31:0] old;
      logic [15:0] ways = 16'((1 << Cfg.ways) - 1);
      logic [15:0] expect_ways;
      bit refuse;
      reg_read(RegPartWays + 12'(4 * p), old, cut);
      if (cut) return;
      data = $urandom();
      if (chance(20)) data[15:0] = data[15:0] & ~ways;
      refuse = (data[15:0] & ways) == 0;
      reg_write(RegPartWays + 12'(4 * p), data, refuse, cut);
      if (cut) return;
      reg_read(RegPartWays + 12'(4 * p), value, cut);
      if (cut) return;
      expect_ways = refuse ? old[15:0] & ways : data[15:0] & ways;
      expect_true(value[31:16] == 0 && (value[15:0] & ways) == expect_ways,
                  $sformatf("PART_WAYS[%0d] reads %08h after writing %08h (%s)", p, value, data,
                            refuse ? "refused" : "accepted"));
    end
    3: begin
      int tokens = $urandom_range(256, 32);
      int burst = $urandom_range(64, 4);
      data = {16'(burst), 7'($urandom()), 9'(tokens)};
      reg_write(RegPartBw + 12'(4 * p), data, 0, cut);
      if (cut) return;
      reg_read(RegPartBw + 12'(4 * p), value, cut);
      if (cut) return;
      expect_true(value == {16'(burst), 7'h0, 9'(tokens)},
                  $sformatf("PART_BW[%0d] reads %08h after writing %08h", p, value, data));
    end
    4: begin
      bit accepted;
      int min = chance(70) ? $urandom_range(2, 0) : $urandom_range(Cfg.mshrs, 0);
      int max = chance(70) ? $urandom_range(Cfg.mshrs, 1) : $urandom_range(Cfg.mshrs + 2, 0);
      write_part_mshr(p, min, max, accepted);
    end
    5: begin
      // counters only grow, and stay within what is in flight of the model's counts
      reg_read(RegPartMiss + 12'(4 * p), value, cut);
      if (cut) return;
      expect_true(value >= miss_seen[p], $sformatf("PART_MISS[%0d] fell from %0d to %0d", p,
                                                  miss_seen[p], value));
      miss_seen[p] = value;
      if (model.miss_unattributed == 0) begin
        expect_true(longint'(value) <= model.miss_count[p] + slack &&
                    longint'(value) + slack >= model.miss_count[p],
                    $sformatf("PART_MISS[%0d] reads %0d in traffic, the model counts %0d", p,
                              value, model.miss_count[p]));
      end
      reg_read(RegPartRetry + 12'(4 * p), value, cut);
      if (cut) return;
      expect_true(value >= retry_seen[p], $sformatf("PART_RETRY[%0d] fell from %0d to %0d", p,
                                                   retry_seen[p], value));
      retry_seen[p] = value;
      expect_true(longint'(value) <= model.retry_count[p] + slack &&
                  longint'(value) + slack >= model.retry_count[p],
                  $sformatf("PART_RETRY[%0d] reads %0d in traffic, the model counts %0d", p, value,
                            model.retry_count[p]));
      reg_read(RegPartBwStall + 12'(4 * p), value, cut);
      if (cut) return;
      expect_true(value >= stall_seen[p], $sformatf("PART_BW_STALL[%0d] fell from %0d to %0d", p,
                                                   stall_seen[p], value));
      stall_seen[p] = value;
    end
    6: begin
      reg_read(RegPartOcc + 12'(4 * p), value, cut);
      if (cut) return;
      expect_true(value[31:16] == 0 && value <= Cfg.banks * Cfg.sets * Cfg.ways,
                  $sformatf("PART_OCC[%0d] reads %08h", p, value));
    end
    7: begin
      logic [11:0] addr = chance(50) ? RegEccCorrCount : RegScrubDropCount;
      reg_write(addr, $urandom(), 0, cut);
      if (cut) return;
      reg_read(addr, value, cut);
      if (cut) return;
      expect_true(value == 0, $sformatf("counter 0x%03h reads %0d without errors", addr, value));
    end
    8: begin
      // offsets outside the map refuse every access, read-only registers refuse writes
      logic [11:0] addr;
      bit error;
      int pick = $urandom_range(3, 0);
      case (pick)
        0: addr = 12'h00c;
        1: addr = 12'h200 + 12'(4 * $urandom_range(895, 0));
        2: addr = RegId;
        default: addr = RegPartMiss + 12'(4 * p);
      endcase
      apb_transfer(1, addr, $urandom(), value, error, cut);
      if (cut) return;
      expect_true(error, $sformatf("write to 0x%03h completed without PSLVERR", addr));
      apb_transfer(0, addr, '0, value, error, cut);
      if (cut) return;
      expect_true(error == (pick < 2), $sformatf("read of 0x%03h: PSLVERR %0b", addr, error));
      if (pick == 2) expect_true(value == IdValue, "ID changed by a write");
      if (pick == 3 && model.miss_unattributed == 0) begin
        expect_true(value >= miss_seen[p] && longint'(value) + slack >= model.miss_count[p],
                    $sformatf("PART_MISS[%0d] reads %0d after a refused write, the model counts %0d",
                              p, value, model.miss_count[p]));
      end
    end
    default: begin
      int pending;
      int core = $urandom_range(Cores - 1, 0);
      move_port(core, $urandom_range(NumParts - 1, 0), pending);
      if (pending > 0) model.count("port_moves_with_retries");
      model.count("port_moves");
    end
  endcase
endtask

// PART_MSHR ceilings under random traffic, refused writes, and port moves with retries pending
task automatic test_quota();
  int phases = arg_int("phases", 6);
  int cycles = arg_int("cycles", 4000);
  int at_ceiling = 0;
  int refusals = 0;
  int writes = 0;
  int moves = 0;
  int moves_pending = 0;
  reset_register_shadow();
  mem.rd_lat_min = arg_int("rd_lat_min", 60);
  mem.rd_lat_max = arg_int("rd_lat_max", 150);
  build_private_footprints(arg_int("fp_sets", 8), arg_int("fp_tags", 2 * Cfg.ways), 3400);
  for (int phase = 0; phase < phases && !abort; phase++) begin
    part_id_t pool[$];
    bit accepted;
    int n = 0;
    int others = 0;
    int victim_part = $urandom_range(NumParts - 1, 0);

    // refused writes of each kind, then random settings on drained banks
    if (phase == 0) begin
      write_part_mshr(1, 2, 1, accepted, 1);
      write_part_mshr(1, 0, Cfg.mshrs + 1, accepted, 1);
      write_part_mshr(1, 0, 0, accepted, 1);
      refusals += 3;
      writes += 3;
    end
    // the minimums would add up to every MSHR of the bank
    for (int q = 0; q < NumParts; q++) if (q != victim_part) others += mshr_min[q];
    write_part_mshr(victim_part, Cfg.mshrs - others, Cfg.mshrs, accepted, 1);
    if (!accepted) refusals++;
    writes++;
    repeat (12) begin
      int p = $urandom_range(NumParts - 1, 0);
      int min = chance(60) ? $urandom_range(1, 0) : $urandom_range(Cfg.mshrs, 0);
      int max = chance(70) ? $urandom_range(3, 1) : $urandom_range(Cfg.mshrs + 1, 0);
      write_part_mshr(p, min, max, accepted, 1);
      if (!accepted) refusals++;
      writes++;
    end

    // two or three partitions share the traffic, so that their ceilings bind
    repeat ($urandom_range(3, 2)) pool.push_back(part_id_t'($urandom_range(NumParts - 1, 0)));
    model.reset_peaks();
    for (int c = 0; c < Cores; c++) begin
      setup_port_part(c, pool[c % pool.size()]);
      l1[c].part_pool = pool;
      l1[c].random_part_pct = 50;
      l1[c].sequential = 0;
      l1[c].op_pct = arg_int("op", 60);
      l1[c].store_pct = arg_int("store", 30);
      l1[c].unique_pct = 10;
      l1[c].drop_pml = arg_int("drop", 20);
    end
    for (int k = 0; k < 4 && !abort; k++) begin
      int pending;
      int core = $urandom_range(Cores - 1, 0);
      wait_cycles(cycles / 4);
      for (int c = 0; c < Cores; c++) if (l1[c].retried_q.size() > l1[core].retried_q.size()) core = c;
      move_port(core, pool[$urandom_range(pool.size() - 1, 0)], pending);
      moves++;
      if (pending > 0) moves_pending++;
    end
    stop_traffic();
    wait_quiet(40000);
    foreach (pool[i]) begin
      for (int b = 0; b < Cfg.banks; b++) begin
        if (model.reads_peak[b][pool[i]] == mshr_max[pool[i]]) n++;
      end
    end
    if (n > 0) at_ceiling++;
    $display("quota: phase %0d, partitions %p, ceilings %p, minimums %p, %0d bank ceilings reached",
             phase, pool, mshr_max, mshr_min, n);
  end
  for (int c = 0; c < Cores; c++) begin
    l1[c].part_pool.delete();
    l1[c].random_part_pct = 0;
  end
  report_case("partition_at_its_ceiling", at_ceiling, phases);
  report_case("part_mshr_write_refused", refusals, writes);
  report_case("port_part_moved_with_retries_pending", moves_pending, moves);
endtask

// register traffic beside core traffic
task automatic test_reg_traffic();
  int ops = arg_int("reg_ops", 300);
  bit cut;
  reset_register_shadow();
  build_private_footprints(arg_int("fp_sets", 4), arg_int("fp_tags", 2 * Cfg.ways), 3600);
  for (int c = 0; c < Cores; c++) begin
    l1[c].op_pct = arg_int("op", 40);
    l1[c].drop_pml = arg_int("drop", 20);
    l1[c].unique_pct = 10;
    l1[c].part_pool.delete();
    for (int p = 0; p < NumParts; p++) l1[c].part_pool.push_back(part_id_t'(p));
    l1[c].random_part_pct = 30;
  end
  for (int k = 0; k < ops && !abort; k++) begin
    random_register_op(1, cut);
    wait_cycles($urandom_range(20, 0));
  end
  for (int c = 0; c < Cores; c++) l1[c].random_part_pct = 0;
  report_case("port_part_moved_with_retries_pending", int'(model.get_stat("port_moves_with_retries")),
              int'(model.get_stat("port_moves")));
endtask

// reset values of the register map; the counters have counted only the requests made since
// the reset, which the model has seen
task automatic check_reset_registers();
  logic [31:0] value;
  bit cut;
  check_id_registers();
  for (int p = 0; p < NumParts && !abort; p++) begin
    reg_read(RegPartWays + 12'(4 * p), value, cut);
    expect_true((value & ((1 << Cfg.ways) - 1)) == (1 << Cfg.ways) - 1 && value[31:16] == 0,
                $sformatf("reset: PART_WAYS[%0d] reads %08h", p, value));
    reg_read(RegPartMshr + 12'(4 * p), value, cut);
    expect_true(value == 32'(Cfg.mshrs) << 8, $sformatf("reset: PART_MSHR[%0d] reads %08h", p, value));
    reg_read(RegPartBw + 12'(4 * p), value, cut);
    expect_true(value == {16'd64, 16'd256}, $sformatf("reset: PART_BW[%0d] reads %08h", p, value));
    reg_read(RegPartOcc + 12'(4 * p), value, cut);
    expect_true(value == resident_lines(p), $sformatf("reset: PART_OCC[%0d] reads %08h, %0d lines allocated since",
                                                      p, value, resident_lines(p)));
    reg_read(RegPartMiss + 12'(4 * p), value, cut);
    expect_true(value == model.miss_count[p], $sformatf("reset: PART_MISS[%0d] reads %08h, %0d misses since",
                                                        p, value, model.miss_count[p]));
    reg_read(RegPartRetry + 12'(4 * p), value, cut);
    expect_true(value == model.retry_count[p], $sformatf("reset: PART_RETRY[%0d] reads %08h, %0d retries since",
                                                         p, value, model.retry_count[p]));
    // at the reset rate and burst a few misses never wait for a token
    reg_read(RegPartBwStall + 12'(4 * p), value, cut);
    expect_true(value == 0, $sformatf("reset: PART_BW_STALL[%0d] reads %08h", p, value));
  end
  for (int c = 0; c < 5 && !abort; c++) begin
    reg_read(RegPortPart + 12'(4 * c), value, cut);
    expect_true(value == 0, $sformatf("reset: PORT_PART[%0d] reads %08h", c, value));
    reg_read(RegPortWeight + 12'(4 * c), value, cut);
    expect_true(value == 1, $sformatf("reset: PORT_WEIGHT[%0d] reads %08h", c, value));
  end
  reg_read(RegIrqEnable, value, cut);
  expect_true(value == 0, $sformatf("reset: IRQ_ENABLE reads %08h", value));
  reg_read(RegErrStatus, value, cut);
  expect_true(value == 0, $sformatf("reset: ERR_STATUS reads %08h", value));
  reg_read(RegEccCorrCount, value, cut);
  expect_true(value == 0, $sformatf("reset: ECC_CORR_COUNT reads %08h", value));
  reg_read(RegCmoStatus, value, cut);
  expect_true(value == 0, $sformatf("reset: CMO_STATUS reads %08h", value));
endtask

// whole-block reset in mid-traffic while registers are being accessed
task automatic test_reset_regs();
  int resets = arg_int("resets", 3);
  int hits = 0;
  build_private_footprints(arg_int("fp_sets", 4), arg_int("fp_tags", 2 * Cfg.ways), 3800);
  for (int r = 0; r < resets && !abort; r++) begin
    logic [31:0] value;
    logic [15:0] mask;
    bit cut;
    bit stop_regs;
    bit mid_access;
    int tickets[Cores];
    int hold;
    reset_register_shadow();
    for (int c = 0; c < Cores; c++) begin
      l1[c].op_pct = arg_int("op", 40);
      l1[c].drop_pml = arg_int("drop", 20);
      l1[c].unique_pct = 10;
    end
    stop_regs = 0;
    fork
      begin
        while (!stop_regs && rst_n && !abort) begin
          random_register_op(0, cut);
          if (cut) break;
          wait_cycles($urandom_range(3, 0));
        end
      end
    join_none
    wait_cycles($urandom_range(3000, 1000));

    // the reset lands in an APB transfer
    for (int w = 0; w < 200 && !apb_psel; w++) @(posedge clk);
    mid_access = apb_psel;
    @(negedge clk);
    #0.4;
    rst_n = 1'b0;
    hold = $urandom_range(20, 3);
    repeat (hold) @(posedge clk);
    stop_regs = 1;
    rst_n <= 1'b1;
    stop_traffic();
    reset_register_shadow();
    if (mid_access) hits++;

    // an access in the first cycle after reset, written during the walk
    mask = 16'($urandom_range((1 << Cfg.ways) - 1, 1));
    fork
      begin
        reg_write(RegPartWays + 12'h4, {16'h0, mask}, 0, cut);
        reg_read(RegPartWays + 12'h4, value, cut);
        expect_true((value[15:0] & 16'((1 << Cfg.ways) - 1)) == mask,
                    $sformatf("reset: PART_WAYS[1] reads %08h after writing %04h in the walk", value, mask));
        reg_read(RegStatus, value, cut);
        if (Cfg.sets > 16) begin
          expect_true(value == 0, $sformatf("reset: STATUS reads %08h during the walk", value));
        end
        reg_write(RegPartWays + 12'h4, 32'hffff, 0, cut);
      end
      begin
        @(posedge clk);
        for (int c = 0; c < Cores; c++) tickets[c] = l1[c].load(l1[c].footprint[c], c);
      end
    join
    for (int c = 0; c < Cores; c++) wait_op(c, tickets[c]);
    wait_quiet(5000);
    check_reset_registers();
    apb_read(RegStatus, value);
    expect_true(value == 1, $sformatf("reset: STATUS reads %08h after the walk", value));
  end
  for (int c = 0; c < Cores; c++) begin
    l1[c].op_pct = arg_int("op", 40);
    l1[c].drop_pml = arg_int("drop", 20);
  end
  wait_cycles(2000);
  report_case("reset_during_register_access", hits, resets);
endtask

// maintenance bring-up: one operation of each kind on lines whose outcome the golden model
// already knows, and a CLEAN_INV of the whole cache in traffic
task automatic cmo_command(input logic [31:0] ctrl, input logic [31:0] lo, input logic [7:0] hi,
                           output logic [31:0] status, output int cycles);
  int start = cycle;
  apb_write(RegCmoAddrLo, lo);
  apb_write(RegCmoAddrHi, 32'(hi));
  apb_write(RegCmoCtrl, ctrl);
  start = cycle;
  do begin
    apb_read(RegCmoStatus, status);
  end while (status[0] && cycle - start < 400000 && !abort);
  cycles = cycle - start;
  if (status[0]) begin
    model.fail($sformatf("maintenance command %08h still busy after %0d cycles", ctrl, cycles));
    abort = 1;
  end
endtask

function automatic logic [31:0] cmo_ctrl(cmo_op_e op, cmo_by_e by, int part);
  return 32'({3'(part), by, op});
endfunction

function automatic logic [31:0] cmo_lo(line_addr_t line);
  return {line[25:0], 6'b0};
endfunction

task automatic expect_cmo_status(logic [31:0] status, bit error, string what);
  expect_true(status[2:0] == {error, 2'b10}, $sformatf("%s: CMO_STATUS %08h", what, status));
  apb_write(RegCmoStatus, 32'h6);
endtask

// the whole-cache commands charge a partition that no core uses, so that the maintenance retries,
// which the ports do not show, stay out of the cores' PART_RETRY counts
localparam int CmoPart = 7;

task automatic test_cmo();
  line_addr_t a = line_at(0, 1, 3);
  line_addr_t b = line_at(Cfg.banks - 1, 2, 5);
  line_addr_t c = line_at(0, 3, 7);
  logic [31:0] status;
  longint writes;
  longint reads;
  int cycles;
  int t;
  model.quiet_maintenance = 1;
  for (int k = 0; k < Cores; k++) l1[k].keep_shared_pct = 0;

  // CLEAN_INV of a modified line: SnpInv, then the dirty data goes to memory
  t = l1[0].store(a, 1, 64'h1111_2222_3333_4444);
  wait_op(0, t);
  writes = model.get_stat("mem_writes");
  cmo_command(cmo_ctrl(CMO_CLEAN_INV, CMO_BY_ADDR, 0), cmo_lo(a), a[33:26], status, cycles);
  expect_cmo_status(status, 0, "CLEAN_INV by address");
  expect_true(l1[0].state_of(a) == L1_I, "CLEAN_INV leaves the owner in I");
  expect_true(model.get_stat("mem_writes") == writes + 1, "CLEAN_INV writes the line once");
  expect_true(memory.read(a)[127:64] == 64'h1111_2222_3333_4444, "CLEAN_INV: memory holds the store");

  // CLEAN of a modified line: the owner answers I with data, the L2 keeps the line clean
  t = l1[1].store(b, 2, 64'h5555_6666_7777_8888);
  wait_op(1, t);
  writes = model.get_stat("mem_writes");
  cmo_command(cmo_ctrl(CMO_CLEAN, CMO_BY_ADDR, 1), cmo_lo(b), b[33:26], status, cycles);
  expect_cmo_status(status, 0, "CLEAN by address");
  expect_true(model.get_stat("mem_writes") == writes + 1, "CLEAN writes the line once");
  reads = model.get_stat("mem_reads");
  t = l1[2].load(b, 2);
  wait_op(2, t);
  expect_load(2, t, 64'h5555_6666_7777_8888, 0, "load after CLEAN");
  expect_true(model.get_stat("mem_reads") == reads, "the line stays in the L2 after CLEAN");
  cmo_command(cmo_ctrl(CMO_CLEAN, CMO_BY_ADDR, 1), cmo_lo(b), b[33:26], status, cycles);
  expect_cmo_status(status, 0, "CLEAN of a clean line");

  // INV of a line dirty in the L2 alone: the data is dropped, memory's copy comes back
  t = l1[3].store(c, 0, 64'h9999_aaaa_bbbb_cccc);
  wait_op(3, t);
  expect_true(l1[3].drop(c, 3), "INV: WriteBack not started");
  wait_line_free(3, c);
  writes = model.get_stat("mem_writes");
  cmo_command(cmo_ctrl(CMO_INV, CMO_BY_ADDR, 2), cmo_lo(c), c[33:26], status, cycles);
  expect_cmo_status(status, 0, "INV by address");
  expect_true(model.get_stat("mem_writes") == writes, "INV writes nothing");
  model.get(c).data = memory.read(c);
  t = l1[0].load(c, 0);
  wait_op(0, t);
  expect_load(0, t, initial_line(c)[63:0], 0, "load after INV");

  // refused commands
  cmo_command(cmo_ctrl(CMO_INV, CMO_BY_SET_WAY, 0), 32'(Cfg.ways) << 16, 8'h0, status, cycles);
  expect_cmo_status(status, 1, "SET_WAY with a way out of range");
  check_error_status(1, ERR_CMO, line_addr_t'((32'(Cfg.ways) << 16) >> LineOffsetBits));
  clear_error_status();
  apb_write(RegCmoCtrl, 32'h3, 1);

  // CLEAN_INV of everything while the cores run, then the sweep compares every line
  build_footprint(4, 2 * Cfg.ways, 64);
  for (int k = 0; k < Cores; k++) begin
    l1[k].op_pct = 30;
    l1[k].unique_pct = 30;
  end
  wait_cycles(2000);
  writes = model.get_stat("mem_writes");
  cmo_command(cmo_ctrl(CMO_CLEAN_INV, CMO_BY_ALL, CmoPart), 0, 0, status, cycles);
  expect_cmo_status(status, 0, "CLEAN_INV of everything in traffic");
  $display("STAT cmo_clean_inv_all_traffic_cycles %0d", cycles);

  // a command written while busy is ignored and sets ERROR
  stop_traffic();
  wait_quiet(30000);
  apb_write(RegCmoCtrl, cmo_ctrl(CMO_CLEAN, CMO_BY_ALL, CmoPart));
  apb_write(RegCmoCtrl, cmo_ctrl(CMO_INV, CMO_BY_ALL, CmoPart));
  cmo_command(cmo_ctrl(CMO_CLEAN, CMO_BY_ALL, CmoPart), 0, 0, status, cycles);
  expect_true(status[2:0] == 3'b110, $sformatf("command while busy: CMO_STATUS %08h", status));
  apb_write(RegCmoStatus, 32'h6);
  clear_error_status();

  // an idle CLEAN of everything
  cmo_command(cmo_ctrl(CMO_CLEAN, CMO_BY_ALL, CmoPart), 0, 0, status, cycles);
  expect_cmo_status(status, 0, "idle CLEAN of everything");
  $display("STAT cmo_clean_all_idle_cycles %0d", cycles);
  apb_read(RegPartRetry + 12'(4 * CmoPart), status);
  $display("STAT cmo_part_retries %0d", status);
  model.retry_count[CmoPart] = int'(status);
endtask

// one row of the register map: what a read returns after reset, and the bits the map defines
typedef struct {
  string name;
  logic [11:0] addr;
  logic [31:0] value;
  logic [31:0] care;
  bit read_only;
} map_row_t;

localparam int MapPorts = 5;
localparam logic [39:0] MapProbeAddr = 40'ha5_a5a5_a5c0;

map_row_t map_rows[$];

function automatic void map_add(string name, logic [11:0] addr, logic [31:0] value,
                                bit read_only = 0, logic [31:0] care = '1);
  map_row_t row;
  row.name = name;
  row.addr = addr;
  row.value = value;
  row.care = care;
  row.read_only = read_only;
  map_rows.push_back(row);
endfunction

function automatic logic [31:0] map_ways();
  return 32'((1 << Cfg.ways) - 1);
endfunction

// offsets that the map does not list, between and after its rows
function automatic logic [11:0] map_hole(int index);
  case (index)
    0: return 12'h00c;
    1: return 12'h054;
    2: return 12'h05c;
    3: return 12'h074;
    4: return 12'h0fc;
    5: return 12'h160;
    6: return 12'h17c;
    7: return 12'h200;
    default: return 12'hffc;
  endcase
endfunction

function automatic void build_reg_map();
  logic [31:0] config_value = {3'h0, Cfg.io_enable[0], 4'($clog2(Cfg.sets)), 8'(Cfg.mshrs),
                               8'(Cfg.ways), 4'(Cfg.banks), 4'(Cfg.cores)};
  map_rows.delete();
  map_add("ID", RegId, IdValue, 1);
  map_add("CONFIG", RegConfig, config_value, 1);
  map_add("STATUS", RegStatus, 32'h1, 1);
  map_add("IRQ_ENABLE", RegIrqEnable, 0);
  map_add("ERR_STATUS", RegErrStatus, 0);
  map_add("ERR_ADDR_LO", RegErrAddrLo, 0, 1);
  map_add("ERR_ADDR_HI", RegErrAddrHi, 0, 1);
  map_add("ECC_CORR_COUNT", RegEccCorrCount, 0);
  map_add("FAILED_WR_CLEAR", RegFailedWrClear, 0);
  map_add("SCRUB_DROP_COUNT", RegScrubDropCount, 0);
  map_add("ECC_INJECT", RegEccInject, 0);
  map_add("CMO_CTRL", RegCmoCtrl, 0);
  map_add("CMO_ADDR_LO", RegCmoAddrLo, 0);
  map_add("CMO_ADDR_HI", RegCmoAddrHi, 0);
  map_add("CMO_STATUS", RegCmoStatus, 0);
  for (int c = 0; c < MapPorts; c++) begin
    map_add($sformatf("PORT_PART[%0d]", c), RegPortPart + 12'(4 * c), 0);
    map_add($sformatf("PORT_WEIGHT[%0d]", c), RegPortWeight + 12'(4 * c), 32'h1);
  end
  for (int p = 0; p < NumParts; p++) begin
    logic [11:0] offset = 12'(4 * p);
    map_add($sformatf("PART_WAYS[%0d]", p), RegPartWays + offset, map_ways(), 0);
    map_add($sformatf("PART_MSHR[%0d]", p), RegPartMshr + offset, 32'(Cfg.mshrs) << 8);
    map_add($sformatf("PART_BW[%0d]", p), RegPartBw + offset, {16'd64, 16'd256});
    map_add($sformatf("PART_OCC[%0d]", p), RegPartOcc + offset, 0, 1);
    map_add($sformatf("PART_MISS[%0d]", p), RegPartMiss + offset, 0, 1);
    map_add($sformatf("PART_BW_STALL[%0d]", p), RegPartBwStall + offset, 0, 1);
    map_add($sformatf("PART_RETRY[%0d]", p), RegPartRetry + offset, 0, 1);
  end
endfunction

// every listed offset reads its value with PSLVERR low, every hole reads with PSLVERR high
task automatic check_reg_map(string when, bit in_walk);
  logic [31:0] value;
  bit error;
  foreach (map_rows[i]) begin
    map_row_t row = map_rows[i];
    // INIT_DONE is known to be low only while the walk of sets cycles still has a few to run
    if (in_walk && row.addr == RegStatus) begin
      row.value = 0;
      if (cycle - l1[0].reset_end + 4 > Cfg.sets) row.care[0] = 0;
    end
    apb_access(0, row.addr, '0, value, error);
    expect_true(!error && (value & row.care) == (row.value & row.care),
                $sformatf("%s: %s at 0x%03h reads %08h PSLVERR %0b, expected %08h (mask %08h)",
                          when, row.name, row.addr, value, error, row.value, row.care));
  end
  for (int k = 0; k < 9; k++) begin
    apb_access(0, map_hole(k), '0, value, error);
    expect_true(error, $sformatf("%s: read of 0x%03h, outside the map, without PSLVERR", when,
                                 map_hole(k)));
  end
endtask

// a write, then a read of the same offset that must show the map's value
task automatic write_read_back(logic [11:0] addr, logic [31:0] data, bit refused,
                               logic [31:0] expected, logic [31:0] care = '1);
  logic [31:0] value;
  bit error;
  string how = "writing";
  if (refused) how = "the refused write of";
  apb_write(addr, data, refused);
  apb_access(0, addr, '0, value, error);
  expect_true(!error && (value & care) == (expected & care),
              $sformatf("0x%03h reads %08h PSLVERR %0b after %s %08h, expected %08h (mask %08h)",
                        addr, value, error, how, data, expected, care));
endtask

// a CLEAN of a line that no core has touched finds nothing to do and ends with DONE alone
task automatic probe_cmo(logic [31:0] ctrl, logic [31:0] expected);
  line_addr_t lines[$];
  logic [31:0] status;
  longint start = cycle;
  lines.push_back(line_addr_t'(MapProbeAddr >> LineOffsetBits));
  void'(model.get(lines[0]));
  cmo.start_lines(CMO_CLEAN, lines, 0);
  write_read_back(RegCmoCtrl, ctrl, 0, expected);
  do begin
    apb_read(RegCmoStatus, status);
  end while (status[0] && cycle - start < 5000 && !abort);
  expect_true(status == 32'h2,
              $sformatf("CMO_STATUS reads %08h after CMO_CTRL %08h", status, ctrl));
  cmo.finish();
endtask

// the refusal the test intends must also be the one that the shared PART_MSHR rules give
task automatic map_part_mshr(int part, int min, int max, bit refused);
  bit accepted;
  write_part_mshr(part, min, max, accepted, 1);
  expect_true(accepted == !refused, $sformatf("PART_MSHR[%0d] min %0d max %0d: %s by the model",
                                              part, min, max, accepted ? "accepted" : "refused"));
endtask

// every offset of the register map before and after the walk, then writes of each kind
task automatic test_reg_map();
  logic [31:0] ways = map_ways();
  logic [31:0] probe_hi = {24'h0, MapProbeAddr[39:32]};
  logic [31:0] probe_ctrl = cmo_ctrl(CMO_CLEAN, CMO_BY_ADDR, 5);
  logic [31:0] value;
  reset_register_shadow();
  build_reg_map();

  // during the walk, then after it
  check_reg_map("in the walk", 1);
  do begin
    apb_read(RegStatus, value);
  end while (!value[0] && cycle - l1[0].reset_end < Cfg.sets + 16);
  expect_true(value == 1, $sformatf("STATUS reads %08h %0d cycles after reset", value,
                                    cycle - l1[0].reset_end));
  check_reg_map("after the walk", 0);

  // read-only registers and holes refuse writes
  foreach (map_rows[i]) begin
    map_row_t row = map_rows[i];
    if (row.read_only) write_read_back(row.addr, ~row.value, 1, row.value, row.care);
  end
  for (int k = 0; k < 9; k++) apb_write(map_hole(k), 32'hffff_ffff, 1);

  // single registers
  write_read_back(RegIrqEnable, 32'hffff_ffff, 0, 32'h1);
  write_read_back(RegIrqEnable, 32'h0, 0, 32'h0);
  write_read_back(RegErrStatus, 32'hffff_ffff, 0, 32'h0);
  write_read_back(RegEccCorrCount, 32'hffff_ffff, 0, 32'h0);
  write_read_back(RegFailedWrClear, 32'hffff_ffff, 0, 32'h0);
  model.clear_failed_tables();
  write_read_back(RegScrubDropCount, 32'hffff_ffff, 0, 32'h0);
  write_read_back(RegEccInject, 32'hffff_fffe, 0, 32'h0000_3f7e);

  // no data RAM write comes while the block is idle, so ARM stays set until cleared
  write_read_back(RegEccInject, 32'h0000_2a55, 0, 32'h0000_2a55);
  write_read_back(RegEccInject, 32'h0, 0, 32'h0);
  write_read_back(RegCmoStatus, 32'hffff_ffff, 0, 32'h0);

  // maintenance commands and refused ones
  write_read_back(RegCmoAddrLo, MapProbeAddr[31:0], 0, MapProbeAddr[31:0]);
  write_read_back(RegCmoAddrHi, 32'hffff_ff00 | probe_hi, 0, probe_hi);
  probe_cmo(32'hffff_ff80 | probe_ctrl, probe_ctrl);
  write_read_back(RegCmoCtrl, 32'h3, 1, probe_ctrl);
  write_read_back(RegCmoCtrl, 32'hc, 1, probe_ctrl);
  write_read_back(RegCmoCtrl, 32'h7f, 1, probe_ctrl);
  expect_register(RegCmoStatus, 32'h2, "refused CMO_CTRL writes");
  write_read_back(RegCmoStatus, 32'h6, 0, 32'h0);
  probe_cmo(cmo_ctrl(CMO_CLEAN, CMO_BY_ADDR, 0), 32'h0);
  write_read_back(RegCmoStatus, 32'h6, 0, 32'h0);
  write_read_back(RegCmoAddrLo, 32'h0, 0, 32'h0);
  write_read_back(RegCmoAddrHi, 32'h0, 0, 32'h0);

  // ports
  for (int c = 0; c < MapPorts; c++) begin
    write_read_back(RegPortPart + 12'(4 * c), 32'hffff_fff8 | 32'(c + 3), 0, 32'(c + 3));
    write_read_back(RegPortPart + 12'(4 * c), 32'h0, 0, 32'h0);
    write_read_back(RegPortWeight + 12'(4 * c), 32'hffff_fff0 | 32'(c + 9), 0, 32'(c + 9));
    write_read_back(RegPortWeight + 12'(4 * c), 32'h1, 0, 32'h1);
  end

  // partitions
  for (int p = 0; p < NumParts; p++) begin
    logic [11:0] offset = 12'(4 * p);
    logic [31:0] one_way = 32'(1) << (p % Cfg.ways);
    logic [31:0] tokens = 32'(32 * p + 5);
    write_read_back(RegPartWays + offset, 32'hffff_0000 | one_way, 0, one_way);
    write_read_back(RegPartWays + offset, ~ways, 1, one_way);
    write_read_back(RegPartWays + offset, 32'h0, 1, one_way);
    write_read_back(RegPartWays + offset, 32'hffff, 0, ways);

    map_part_mshr(p, 1, Cfg.mshrs - 1, 0);
    map_part_mshr(p, 2, 1, 1);
    map_part_mshr(p, 0, Cfg.mshrs + 1, 1);
    map_part_mshr(p, 0, 0, 1);
    map_part_mshr(p, Cfg.mshrs, Cfg.mshrs, 1);
    map_part_mshr(p, 0, Cfg.mshrs, 0);

    write_read_back(RegPartBw + offset, {16'(p + 1), 7'h7f, 9'(tokens)}, 0,
                    {16'(p + 1), 7'h0, 9'(tokens)});
    write_read_back(RegPartBw + offset, {16'd64, 16'd256}, 0, {16'd64, 16'd256});
    write_read_back(RegPartBw + offset, {16'd64, 16'd257}, 1, {16'd64, 16'd256});
    write_read_back(RegPartBw + offset, {16'd0, 16'd128}, 1, {16'd64, 16'd256});
  end

  // the minimums of two partitions add up past the MSHRs per bank less one
  map_part_mshr(0, Cfg.mshrs - 1, Cfg.mshrs, 0);
  map_part_mshr(1, 1, Cfg.mshrs, 1);
  map_part_mshr(0, 0, Cfg.mshrs, 0);

  check_reg_map("after the writes", 0);
endtask

task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "random": test_random();
    "wb_race": test_wb_race();
    "cu_race": test_cu_race();
    "victim_fill": test_victim_fill();
    "fill_error": test_fill_error();
    "grant_order": test_grant_order();
    "dirty_forward": test_dirty_forward();
    "poison": test_poison();
    "wb_error": test_wb_error();
    "victim_reaccess": test_victim_reaccess();
    "wb_progress": test_wb_progress();
    "wb_park_race": test_wb_park_race();
    "grant_entries": test_grant_entries();
    "pinned_chain": test_pinned_chain();
    "reset": test_reset();
    "hit_latency": test_hit_latency();
    "throughput": test_throughput();
    "way_shrink": test_way_shrink();
    "port_part_change": test_port_part_change();
    "mshr_limits": test_mshr_limits();
    "retry_starvation": test_retry_starvation();
    "isolation": test_isolation();
    "fairness": test_fairness();
    "stream": test_stream();
    "quota": test_quota();
    "reg_traffic": test_reg_traffic();
    "reset_regs": test_reset_regs();
    "cmo": test_cmo();
    "reg_map": test_reg_map();
    default: begin
      bit found;
      run_cmo_test(name, found);
      if (!found) run_io_test(name, found);
      if (!found) run_cover_test(name, found);
      if (!found) run_mix_test(name, found);
      if (!found) run_miss_test(name, found);
      if (!found) model.fail($sformatf("unknown test %s", name));
    end
  endcase
endtask

// drain, read every line of the footprint once more, then compare the counters
task automatic end_checks();
  logic [31:0] value;
  bit sticky_expected;
  stop_traffic();
  wait_quiet(arg_int("drain", 30000));
  if (!abort && arg_int("sweep", 1) != 0) begin
    int tickets[$];
    int cores_of[$];
    foreach (l1[0].footprint[i]) begin
      int c = i % Cores;
      tickets.push_back(l1[c].load(l1[0].footprint[i], i % WordsPerLine));
      cores_of.push_back(c);
    end
    foreach (tickets[i]) wait_op(cores_of[i], tickets[i]);
    wait_quiet(arg_int("drain", 30000));
  end
  if (abort) return;
  for (int c = 0; c < Cores; c++) begin
    if (!l1[c].credits_home()) begin
      model.fail($sformatf("core %0d holds rd %0d wr %0d snprsp %0d ack %0d credits when idle", c,
                           l1[c].rd_credits, l1[c].wr_credits, l1[c].snprsp_credits,
                           l1[c].ack_credits));
    end
  end
  if (arg_int("expect_retries", 0) != 0) begin
    expect_true(model.get_stat("retries") > 0 && model.get_stat("credits") > 0,
                "no RETRY and CREDIT seen where the test expects full pools");
  end

  for (int p = 0; p < NumParts; p++) begin
    apb_read(RegPartMiss + 12'(4 * p), value);
    if (model.miss_unattributed == 0 && value != 32'(model.miss_count[p])) begin
      model.fail($sformatf("PART_MISS[%0d] reads %0d, the model counts %0d", p, value,
                           model.miss_count[p]));
    end
    apb_read(RegPartRetry + 12'(4 * p), value);
    if ((cmo.retry_unmodelled[p] ? value < 32'(model.retry_count[p]) :
                                   value != 32'(model.retry_count[p])) &&
        !io_retries_hidden(p, value)) begin
      model.fail($sformatf("PART_RETRY[%0d] reads %0d, the model counts %0d", p, value,
                           model.retry_count[p]));
    end
  end
  apb_read(RegErrStatus, value);
  for (int k = 2; k <= 6; k++) begin
    if (value[16+k] && !model.error_seen[k] && arg_int("check_sticky", 1) != 0) begin
      model.fail($sformatf("ERR_STATUS %08h: STICKY %0d set without such an error", value, k));
    end
  end
  if (value[16+1] || value[16+7]) model.fail($sformatf("ERR_STATUS %08h: unexpected ECC or CMO error", value));
endtask

task automatic finish_test();
  string keys[$];
  foreach (model.stat[k]) keys.push_back(k);
  foreach (keys[i]) $display("STAT %s %0d", keys[i], model.stat[keys[i]]);
  for (int c = 0; c < Cores; c++) begin
    if (l1[c].latency_count > 0) begin
      $display("STAT core%0d_grant_latency_avg %0d max %0d", c,
               l1[c].latency_sum / l1[c].latency_count, l1[c].latency_max);
    end
    if (l1[c].resend_wait_count > 0) begin
      $display("STAT core%0d_credit_to_resend_avg %0d max %0d", c,
               l1[c].resend_wait_sum / l1[c].resend_wait_count, l1[c].resend_wait_max);
    end
  end
  $display("STAT cycles %0d errors %0d", cycle, model.errors);
  if (model.errors == 0 && !abort) $display("TEST PASSED %s", test_name);
  else $display("TEST FAILED %s errors=%0d", test_name, model.errors);
  $finish;
endtask
