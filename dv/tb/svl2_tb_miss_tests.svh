// misses of one core in one bank, each snooped by a second core as its fill starts or as the
// first core's grant arrives, with the ACKs of the first core held back
task automatic test_grant_snoop();
  int iterations = arg_int("iterations", 8);
  int misses = arg_int("misses", 2 * Cfg.grant_entries + 1);
  int held = 0;
  int low = mem.rd_lat_min;
  int high = mem.rd_lat_max;
  mem.rd_lat_min = arg_int("fill_min", 30);
  mem.rd_lat_max = arg_int("fill_max", 60);
  for (int c = 0; c < 3; c++) begin
    l1[c].max_txns = 2 * misses;
    l1[c].max_ops = 2 * misses;
    l1[c].capacity = 4 * misses;
  end
  l1[0].ack_delay_min = arg_int("ack_min", 10);
  l1[0].ack_delay_max = arg_int("ack_max", 60);
  for (int i = 0; i < iterations && !abort; i++) begin
    int bank = i % Cfg.banks;
    bit at_fill = (i % 2 == 0);
    line_addr_t lines[$];
    logic [63:0] values[$];
    int first[$];
    int second[$];
    int left = misses;
    int waited = 0;

    // core 0 misses, loads and stores in turn
    for (int k = 0; k < misses; k++) begin
      line_addr_t line = line_at(bank, (k + i) % Cfg.sets, 4000 + misses * i + k);
      lines.push_back(line);
      values.push_back(random_word());
      first.push_back((k % 2) ? l1[0].store(line, 0, values[k]) : l1[0].load(line, 0));
      second.push_back(-1);
      l1[0].footprint.push_back(line);
    end

    // core 1 asks for each line unique
    while (left > 0 && waited < 20000 && !abort) begin
      foreach (lines[k]) begin
        bit ready;
        if (second[k] >= 0) continue;
        if (at_fill) ready = count_lines(mem.ar_seen, lines[k]) != 0;
        else ready = l1[0].line_rec(lines[k]).unacked || l1[0].done(first[k]);
        if (ready) begin
          second[k] = l1[1].store(lines[k], 1, random_word());
          left--;
        end
      end
      @(posedge clk);
      waited++;
    end
    expect_true(left == 0, $sformatf("grant_snoop: %0d lines never reached their fill", left));
    foreach (first[k]) wait_op(0, first[k]);
    foreach (second[k]) if (second[k] >= 0) wait_op(1, second[k]);

    // a snoop that core 1's request caused after core 0's ACK was due
    foreach (lines[k]) begin
      line_addr_t line = lines[k];
      if (l1[0].snooped_at.exists(line) && l1[0].acked_at.exists(line) &&
          l1[1].sent_at.exists(line) && l1[1].sent_at[line] < l1[0].acked_at[line]) begin
        held++;
      end
    end

    // core 0's stores must survive core 1's ownership
    foreach (lines[k]) begin
      int t = l1[2].load(lines[k], 0);
      wait_op(2, t);
      if (k % 2) expect_load(2, t, values[k], 0, "grant_snoop: core 0's store read after core 1's");
    end
    wait_quiet(20000);
  end
  mem.rd_lat_min = low;
  mem.rd_lat_max = high;
  l1[0].ack_delay_min = 0;
  l1[0].ack_delay_max = arg_int("ack_delay", 0);
  for (int c = 0; c < 3; c++) begin
    l1[c].max_txns = arg_int("max_txns", 8);
    l1[c].max_ops = arg_int("max_ops", 8);
    l1[c].capacity = arg_int("l1_lines", 8);
  end
  report_case("snoop_sent_while_grant_unacknowledged", held, iterations * misses);
endtask

function automatic bit retry_pending(int bank, part_id_t part);
  for (int c = 0; c < Cores; c++) begin
    foreach (l1[c].retried_q[i]) begin
      if (l1[c].bank_of(l1[c].retried_q[i].line) == bank && l1[c].retried_q[i].retry_part == part) begin
        return 1;
      end
    end
  end
  return 0;
endfunction

// two cores stream misses into a partition with a tight ceiling, so that most misses are
// retried, while two more cores ask for the lines being filled and take their MSHRs over
task automatic test_credit_takeover();
  int ceiling = arg_int("ceiling", 2);
  int cycles = arg_int("cycles", 20000);
  int waiter_pct = arg_int("waiter_pct", 50);
  int waiters = 0;
  int beside_retry = 0;
  int seen;
  bit streamed[line_addr_t];
  longint retries;
  longint credits;
  longint retries_before;
  longint credits_before;
  longint grants_before;
  reset_register_shadow();
  setup_port_part(0, 1);
  setup_port_part(1, 1);
  setup_port_part(2, 1);
  setup_port_part(3, 3);
  setup_part_mshr(1, 0, ceiling);
  build_stream(0, line_at(0, 0, 5000), 4096, 1);
  build_stream(1, line_at(0, 0, 9000), 4096, 1);
  for (int c = 0; c < 2; c++) begin
    foreach (l1[c].footprint[i]) streamed[l1[c].footprint[i]] = 1;
    stream_loads(c, arg_int("stream_txns", 8));
  end
  retries_before = model.get_stat("retries");
  credits_before = model.get_stat("credits");
  seen = mem.ar_seen.size();

  // a waiter joins a line as soon as its memory read is out
  for (int n = 0; n < cycles && !abort; n++) begin
    while (seen < mem.ar_seen.size()) begin
      line_addr_t line = mem.ar_seen[seen];
      int core = chance(50) ? 2 : 3;
      seen++;
      if (!streamed.exists(line) || !chance(waiter_pct)) continue;
      if (l1[core].busy(line) || l1[core].ops_outstanding >= 6) continue;
      if (retry_pending(int'(model.bank_of(line)), part_id_t'(1))) beside_retry++;
      if (chance(50)) void'(l1[core].store(line, core, random_word()));
      else void'(l1[core].load(line, core));
      waiters++;
    end
    @(posedge clk);
  end
  stop_traffic();
  wait_quiet(40000);

  // every RETRY has its CREDIT, and no credited resend was refused (the L1 models check that)
  retries = model.get_stat("retries") - retries_before;
  credits = model.get_stat("credits") - credits_before;
  for (int c = 0; c < Cores; c++) begin
    expect_true(l1[c].retried_q.size() == 0,
                $sformatf("credit_takeover: core %0d has %0d retries without a CREDIT", c,
                          l1[c].retried_q.size()));
  end
  for (int p = 0; p < NumParts; p++) begin
    expect_true(model.retry_count[p] == model.credit_count[p],
                $sformatf("credit_takeover: partition %0d has %0d retries and %0d credits", p,
                          model.retry_count[p], model.credit_count[p]));
  end
  $display("credit_takeover: %0d retries, %0d credits, %0d waiters, %0d beside a pending retry",
           retries, credits, waiters, beside_retry);
  expect_true(retries > 0, "credit_takeover: no RETRY at the partition ceiling");
  trim_sweep(256);
  for (int c = 0; c < Cores; c++) setup_port_part(c, 0);
  setup_part_mshr(1, 0, Cfg.mshrs);
  report_case("waiter_on_filling_line_with_retry_pending", beside_retry, waiters);
endtask

// core 0 takes a missing line unique, stores and writes it back at once, while cores 1 and 2
// spin on the line from the cycle its memory read goes out and core 3 from core 0's store
task automatic test_spinlock();
  int iterations = arg_int("iterations", 16);
  int bound = arg_int("wb_bound", 300);
  int contended = 0;
  longint worst = 0;
  for (int c = 1; c < Cores; c++) l1[c].unique_pct = 50;
  for (int i = 0; i < iterations && !abort; i++) begin
    line_addr_t x = line_at(i % Cfg.banks, (3 * i) % Cfg.sets, 5200 + i);
    int t;
    l1[0].footprint.push_back(x);
    t = l1[0].store(x, 0, random_word());
    wait_ar(x, 4000);
    spin_enable = 1;
    for (int c = 1; c < Cores; c++) begin
      fork
        automatic int core = c;
        automatic int owner_ticket = t;
        begin
          // Core 3 starts when core 0's store is done, so that a spinner sends while the
          // WriteBack is in flight. Spinners that start at the memory read all wait on the fill,
          // and the WriteBack can have its COMP before the first of them is granted.
          while (core == Cores - 1 && !l1[0].done(owner_ticket) && spin_enable && !abort) begin
            @(posedge clk);
          end
          while (spin_enable && !abort) begin
            int ticket = chance(25) ? l1[core].store(x, core, random_word()) : l1[core].load(x, core);
            wait_op(core, ticket, 20000);
            void'(l1[core].drop(x, 0));
            wait_cycles($urandom_range(3, 0));
          end
        end
      join_none
    end
    wait_op(0, t);

    // the snoop of a spinning core may take the line first, and then there is nothing to write
    if (l1[0].drop(x, 3)) begin
      wait_line_free(0, x, 20000);
      if (l1[0].last_write_latency > worst) worst = l1[0].last_write_latency;
      if (l1[0].last_write_latency > bound) begin
        model.fail($sformatf("spinlock: WriteBack of line 0x%09h took %0d cycles, bound %0d", x,
                             l1[0].last_write_latency, bound));
      end
      for (int c = 1; c < Cores; c++) begin
        if (l1[c].sent_at.exists(x) && l1[c].sent_at[x] >= cycle - l1[0].last_write_latency) begin
          contended++;
          break;
        end
      end
    end
    wait_cycles(200);
    spin_enable = 0;
    wait_quiet(20000);
  end
  for (int c = 1; c < Cores; c++) l1[c].unique_pct = 0;
  $display("spinlock: slowest WriteBack %0d cycles from the core's queue to COMP, bound %0d", worst,
           bound);
  report_case("writeback_of_filled_line_among_spinners", contended, iterations);
endtask

// reset between the beats of a fill or between its last beat and its install, then a request
// of every core in the first cycle its link allows
task automatic test_reset_fill();
  int resets = arg_int("resets", 8);
  int between_beats = 0;
  int before_grant = 0;
  for (int r = 0; r < resets && !abort; r++) begin
    int offset = r % 4;
    line_addr_t lines[$];
    int owners[$];
    int reads[$];
    int tickets[$];
    int waited = 0;
    bit found = 0;
    logic [255:0] beat;
    bit last;
    logic [31:0] value;
    longint last_zero;

    // every core misses once in each bank
    for (int c = 0; c < Cores; c++) begin
      for (int b = 0; b < Cfg.banks; b++) begin
        line_addr_t line = line_at(b, (r + c) % Cfg.sets, 5400 + 8 * r + 2 * c + b);
        lines.push_back(line);
        owners.push_back(c);
        if (chance(50)) void'(l1[c].store(line, c, random_word()));
        else void'(l1[c].load(line, c));
      end
    end

    // offset 0 cuts the burst after its first beat, offsets 1 to 3 come after its last beat
    while (!found && waited < 5000 && !abort) begin
      @(posedge clk);
      waited++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast == (offset != 0)) begin
        found = 1;
        beat = m_axi_rdata;
        last = m_axi_rlast;
      end
    end
    if (!found) begin
      model.fail("reset_fill: no fill beat to cut");
      break;
    end
    for (int d = 1; d < offset; d++) @(posedge clk);
    @(negedge clk);
    foreach (lines[k]) begin
      line_data_t data = memory.read(lines[k]);
      if (data[int'(last)*256+:256] == beat) begin
        if (!last) between_beats++;
        if (l1[owners[k]].line_rec(lines[k]).txn != null) before_grant++;
      end
    end
    rst_n = 1'b0;
    repeat ($urandom_range(10, 2)) @(posedge clk);
    rst_n <= 1'b1;
    foreach (lines[k]) reads.push_back(count_lines(mem.ar_seen, lines[k]));

    // the register file answers at once while the first requests wait for the walk
    fork
      begin
        apb_read(RegId, value);
        expect_true(value == IdValue, $sformatf("reset_fill: ID reads %08h right after reset", value));
      end
      begin
        @(posedge clk);
        foreach (lines[k]) tickets.push_back(l1[owners[k]].load(lines[k], k % WordsPerLine));
      end
    join
    last_zero = -1;
    for (int k = 0; k < 200 && !abort; k++) begin
      apb_read(RegStatus, value);
      if (!value[0]) last_zero = cycle;
      else break;
    end
    foreach (tickets[k]) wait_op(owners[k], tickets[k]);
    for (int c = 0; c < Cores; c++) begin
      if (l1[c].first_request != l1[c].first_credit) begin
        model.fail($sformatf("reset_fill: core %0d first request at %0d, first credit at %0d", c,
                             l1[c].first_request, l1[c].first_credit));
      end
      if (last_zero >= 0 && l1[c].first_credit < last_zero - 2) begin
        model.fail($sformatf("reset_fill: core %0d got a credit at %0d while INIT_DONE read 0 at %0d",
                             c, l1[c].first_credit, last_zero));
      end
    end

    // nothing of the cut fills survives, so every line is read from memory once more
    foreach (lines[k]) begin
      int now_reads = count_lines(mem.ar_seen, lines[k]);
      expect_true(now_reads == reads[k] + 1,
                  $sformatf("reset_fill: line 0x%09h read %0d times after reset, expected once",
                            lines[k], now_reads - reads[k]));
    end
    wait_quiet(20000);
    check_reset_registers();
    foreach (lines[k]) l1[0].footprint.push_back(lines[k]);
  end
  report_case("reset_between_fill_beats", between_beats, (resets + 3) / 4);
  report_case("reset_before_grant_of_filled_line", before_grant, resets);
endtask

// partial io writes of lines that cores hold modified, and core reads of those lines, while two
// other cores keep the memory port busy with misses
task automatic test_io_merge_stream();
  int rounds = arg_int("rounds", 8);
  int batch = arg_int("batch", 8);
  int latency = arg_int("mem_lat", 50);
  int partial = 0;
  int total = 0;
  int snooped = 0;
  longint reads_before;
  longint start;
  line_addr_t swept[$];
  mem.rd_lat_min = latency;
  mem.rd_lat_max = latency;
  build_stream(2, line_at(0, 0, 20000), 16384, 1);
  build_stream(3, line_at(0, 0, 40000), 16384, 1);
  stream_loads(2, arg_int("stream_txns", 8));
  stream_loads(3, arg_int("stream_txns", 8));
  wait_cycles(500);
  reads_before = mem.ar_seen.size();
  start = cycle;
  for (int r = 0; r < rounds && !abort; r++) begin
    line_addr_t lines[$];
    int tickets[$];
    int owners[$];
    int readers[$];
    svl2_tb_io_burst writes[$];
    svl2_tb_io_burst reads[$];

    // cores 0 and 1 hold the lines modified
    for (int k = 0; k < batch; k++) begin
      line_addr_t line = line_at(k % Cfg.banks, (k / Cfg.banks + r) % Cfg.sets, 7000 + batch * r + k);
      lines.push_back(line);
      swept.push_back(line);
      owners.push_back(k % 2);
      tickets.push_back(l1[k % 2].store(line, k % WordsPerLine, random_word()));
    end
    foreach (tickets[k]) wait_op(owners[k], tickets[k]);
    tickets.delete();

    // partial io writes of every line at once, and the other core reads half of them
    foreach (lines[k]) begin
      svl2_tb_io_burst w;
      int offset = 16 * (k % 4);
      if (l1[owners[k]].state_of(lines[k]) == L1_M) partial++;
      io_issue(w, 1, io_id_t'(k % 8), byte_addr(lines[k], offset), (offset < 48) ? 1 : 0, 4,
               AxiBurstIncr, 0, 60);
      writes.push_back(w);
      if (k % 2 == 0) begin
        readers.push_back(1 - owners[k]);
        tickets.push_back(l1[1 - owners[k]].load(lines[k], (k + 3) % WordsPerLine));
        snooped++;
      end
    end
    foreach (writes[k]) io_wait(writes[k]);
    foreach (tickets[k]) wait_op(readers[k], tickets[k]);
    total += lines.size();

    // read back through the io port and through a core
    foreach (lines[k]) begin
      svl2_tb_io_burst b;
      io_issue(b, 0, io_id_t'(k % 8), byte_addr(lines[k], 0), 3, 4);
      reads.push_back(b);
    end
    foreach (reads[k]) io_wait(reads[k]);
    foreach (lines[k]) begin
      int t = l1[k % 2].load(lines[k], k % WordsPerLine);
      wait_op(k % 2, t);
    end
  end
  $display("io_merge_stream: %0d memory reads in %0d cycles at %0d cycles of latency",
           mem.ar_seen.size() - reads_before, cycle - start, latency);
  stop_traffic();
  wait_quiet(40000);
  l1[0].footprint = swept;
  io_footprint_from_cores();
  report_case("partial_io_write_of_modified_line_under_fills", partial, total);
  report_case("dirty_snoop_beside_io_merge_under_fills", snooped, total);
  report_case("fill_stream_running", (mem.ar_seen.size() > reads_before + 100) ? 1 : 0, 1);
endtask

// a corrected line, whose scrub is queued, is merged by a partial io write around the same time;
// the correcting read is a core load or an io read, which leaves no presence to recall
task automatic test_ecc_merge();
  int iterations = arg_int("iterations", 48);
  int corrected = 0;
  logic [31:0] value;
  logic [31:0] drops;
  for (int i = 0; i < iterations && !abort; i++) begin
    int mode = i % 4;
    int bank = (i / 4) % Cfg.banks;
    int delay = (i / 4) % 12;
    int word = (i / 2) % WordsPerLine;
    line_addr_t a = line_at(bank, (5 * i + 2) % Cfg.sets, 7600 + i);
    logic [39:0] at = byte_addr(a, 16 * (word / 2));
    svl2_tb_io_burst w;
    svl2_tb_io_burst r;
    int t = -1;
    l1[0].footprint.push_back(a);
    apb_write(RegEccCorrCount, 32'h0);
    fill_with_flip(0, a, ecc_inject_value(bank, 0, 0, word, $urandom_range(63, 0)), word);

    case (mode)
      0: begin
        t = l1[1].load(a, word);
        wait_cycles(delay);
        io_issue(w, 1, io_id_t'(i % 8), at, 0, 4, AxiBurstIncr, 0, 50);
      end
      1: begin
        io_issue(w, 1, io_id_t'(i % 8), at, 0, 4, AxiBurstIncr, 0, 50);
        wait_cycles(delay);
        t = l1[1].load(a, word);
      end
      default: begin
        io_issue(r, 0, io_id_t'((i + 3) % 8), byte_addr(a, 0), 3, 4);
        wait_cycles(delay);
        io_issue(w, 1, io_id_t'(i % 8), at, 0, 4, AxiBurstIncr, 0, 50);
      end
    endcase
    if (t >= 0) wait_op(1, t);
    if (r != null) io_wait(r);
    io_wait(w);
    wait_cycles(20);
    apb_read(RegEccCorrCount, value);
    if (value != 0) corrected++;

    // the io bytes must be in the line, whatever the scrub did
    io_issue(r, 0, io_id_t'((i + 1) % 8), byte_addr(a, 0), 3, 4);
    io_wait(r);
    t = l1[2].load(a, word);
    wait_op(2, t);
    expect_load(2, t, model.get(a).data[word*64+:64], 0, "ecc_merge: core read after the io merge");
    expect_true(l1[2].drop(a, 2), "ecc_merge: Evict not started");
    wait_line_free(2, a);

    // the io write rewrote the whole line, so no later read finds the flip
    apb_write(RegEccCorrCount, 32'h0);
    read_line_back(3, a, word, 0, "ecc_merge: read after the merge");
    wait_cycles(20);
    expect_register(RegEccCorrCount, 32'h0,
                    "ecc_merge: ECC_CORR_COUNT after the merged line is read");
  end
  apb_read(RegScrubDropCount, drops);
  $display("ecc_merge: %0d of %0d lines corrected before the merge, %0d scrubs dropped", corrected,
           iterations, drops);
  io_footprint_from_cores();
  report_case("corrected_line_merged_by_io_write", corrected, iterations);
endtask

task automatic run_miss_test(string name, output bit found);
  found = 1;
  case (name)
    "grant_snoop": test_grant_snoop();
    "credit_takeover": test_credit_takeover();
    "spinlock": test_spinlock();
    "reset_fill": test_reset_fill();
    "io_merge_stream": test_io_merge_stream();
    "ecc_merge": test_ecc_merge();
    default: found = 0;
  endcase
endtask
