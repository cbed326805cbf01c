// injected data RAM errors: correction, counting, scrub, poison and error status
localparam int InjectSingle = 0;
localparam int InjectDouble = 1;

task automatic test_ecc_inject();
  int cases = 0;
  int scrubbed = 0;
  int poisoned = 0;
  apb_write(RegIrqEnable, 32'h1);
  irq_expected_low = 0;
  for (int i = 0; i < 4 * Cfg.banks && !abort; i++) begin
    int bank = i / 4;
    bit two_bits = i[0];
    bit check = i[1];
    int word = $urandom_range(WordsPerLine - 1, 0);
    int bit_index = $urandom_range(63, 0);
    line_addr_t a = line_at(bank, (3 * i + 1) % Cfg.sets, 1300 + i);
    logic [31:0] inject = ecc_inject_value(bank, two_bits, check, word, bit_index);
    logic [31:0] value;
    apb_write(RegEccCorrCount, 32'h0);
    clear_error_status();
    wait_cycles(2);
    fill_with_flip(0, a, inject, word);
    if (two_bits) begin
      // the stored word no longer decodes, so every read returns it poisoned
      svl2_tb_line rec = model.get(a);
      rec.poison[word] = 1'b1;
      for (int k = 1; k <= 2 && !abort; k++) begin
        read_line_back(k, a, word, 1, "read of a word with an injected double-bit error");
        read_line_back(k, a, (word + 1) % WordsPerLine, 0, "read of the next word of that line");
        wait_cycles(4);
        check_error_status(1, int'(ERR_ECC_UNCORR), a);
        expect_true(irq, "ecc_inject: irq_o low after an uncorrectable error with IRQ_ENABLE set");
        expect_register(RegEccCorrCount, 32'h0, "ECC_CORR_COUNT after a double-bit error");
        clear_error_status();
        wait_cycles(4);
        expect_true(!irq, "ecc_inject: irq_o high after ERR_STATUS was cleared");
      end

      // a store of the whole word and its WriteBack clear the poison
      begin
        int t = l1[3].store(a, word, random_word());
        wait_op(3, t);
        expect_true(l1[3].drop(a, 3), "ecc_inject: WriteBack not started");
        wait_line_free(3, a);
      end
      clear_error_status();
      read_line_back(1, a, word, 0, "read after the poisoned word was rewritten");
      check_error_status(0, 0, '0);
      poisoned++;
    end else begin
      read_line_back(1, a, word, 0, "read of a word with an injected single-bit error");
      wait_cycles(20);
      expect_register(RegEccCorrCount, 32'h1, "ECC_CORR_COUNT after a corrected error");
      check_error_status(0, 0, '0);
      expect_true(!irq, "ecc_inject: irq_o high after a corrected error");

      // the scrub rewrote the line, so the next read finds nothing to correct
      read_line_back(2, a, word, 0, "read after the scrub");
      wait_cycles(20);
      expect_register(RegEccCorrCount, 32'h1, "ECC_CORR_COUNT after the scrub");
      expect_register(RegScrubDropCount, 32'h0, "SCRUB_DROP_COUNT");
      scrubbed++;
    end
    cases++;
  end
  apb_write(RegIrqEnable, 32'h0);
  clear_error_status();
  wait_cycles(2);
  irq_expected_low = 1;
  report_case("single_bit_error_scrubbed", scrubbed, 2 * Cfg.banks);
  report_case("double_bit_error_poisoned", poisoned, 2 * Cfg.banks);
endtask

// Software cannot preset ECC_CORR_COUNT, because a write clears it, and 2^32 corrections take
// longer than a simulation runs. The test presets the counter through the hierarchy and then
// corrects injected errors through the ports.
task automatic test_ecc_count_saturation();
  line_addr_t a = line_at(0, 1, 1400);
  line_addr_t b = line_at(0, 2, 1401);
  apb_write(RegEccCorrCount, 32'h0);
  fill_with_flip(0, a, ecc_inject_value(0, 0, 0, 2, 17), 2);
  fill_with_flip(0, b, ecc_inject_value(0, 0, 1, 5, 3), 5);
  @(negedge clk);
  force dut.u_csr.corr_count_q = 32'hffff_fffe;
  @(negedge clk);
  release dut.u_csr.corr_count_q;
  read_line_back(1, a, 2, 0, "read of a corrected word below saturation");
  wait_cycles(20);
  expect_register(RegEccCorrCount, 32'hffff_ffff, "ECC_CORR_COUNT one below saturation");
  read_line_back(1, b, 5, 0, "read of a corrected word at saturation");
  wait_cycles(20);
  expect_register(RegEccCorrCount, 32'hffff_ffff, "ECC_CORR_COUNT at saturation");
  apb_write(RegEccCorrCount, 32'h0);
  expect_register(RegEccCorrCount, 32'h0, "ECC_CORR_COUNT after a write");
  report_case("corrected_error_count_saturates", 1, 1);
endtask

// Every MSHR of bank 0 waits on a slow fill, and then software raises the minimum of a
// partition that holds none. Its next miss passes the quota as a partition below its
// minimum, finds no free MSHR and is answered RETRY, and the CREDIT follows the first fill.
task automatic test_mshr_full_retry();
  int fillers[$];
  int filler_cores[$];
  line_addr_t lines[$];
  line_addr_t late = line_at(0, Cfg.sets - 1, 1500);
  int extra = 2;
  int t;
  logic [31:0] value;
  int low = mem.rd_lat_min;
  int high = mem.rd_lat_max;
  for (int c = 0; c < 3; c++) setup_port_part(c, c + 1);
  setup_port_part(3, 4);
  wait_cycles(4);
  mem.rd_lat_min = 1200;
  mem.rd_lat_max = 1200;
  for (int k = 0; k < Cfg.mshrs + extra; k++) begin
    line_addr_t line = line_at(0, k % (Cfg.sets - 1), 1510 + k);
    int core = k % 3;
    lines.push_back(line);
    filler_cores.push_back(core);
    fillers.push_back(l1[core].load(line, 0));
  end

  // the fills are outstanding once every MSHR has sent its read
  begin
    int waited = 0;
    int reads = 0;
    while (reads < Cfg.mshrs && waited < 1000 && !abort) begin
      @(posedge clk);
      waited++;
      reads = 0;
      foreach (lines[k]) reads += (count_lines(mem.ar_seen, lines[k]) != 0);
    end
    expect_true(reads == Cfg.mshrs, $sformatf("mshr_full_retry: %0d of %0d MSHRs read memory",
                                              reads, Cfg.mshrs));
  end
  mem.rd_lat_min = low;
  mem.rd_lat_max = high;
  setup_part_mshr(4, 1, Cfg.mshrs);
  apb_read(RegPartRetry + 12'h10, value);
  expect_true(value == 0, $sformatf("mshr_full_retry: PART_RETRY[4] reads %0d before its miss",
                                    value));
  t = l1[3].load(late, 0);
  wait_cycles(200);
  apb_read(RegPartRetry + 12'h10, value);
  expect_true(value == 1, $sformatf("mshr_full_retry: PART_RETRY[4] reads %0d, expected 1", value));
  expect_true(!l1[3].done(t), "mshr_full_retry: the miss was granted with every MSHR busy");
  wait_op(3, t, 5000);
  expect_load(3, t, model.get(late).data[63:0], 0, "credited miss");
  foreach (fillers[k]) wait_op(filler_cores[k], fillers[k], 5000);
  setup_part_mshr(4, 0, Cfg.mshrs);
  for (int c = 0; c < Cores; c++) setup_port_part(c, 0);
  report_case("retry_for_want_of_a_free_mshr", (value == 1) ? 1 : 0, 1);
endtask

// FIXED bursts and beats wider than the bus, which the slave takes as INCR and as 16-byte beats.
// Each burst is built as the INCR burst of 16-byte or narrow beats that it stands for, so the
// reference model expects that burst, and only the AWBURST, ARBURST and size fields sent differ.
localparam logic [1:0] AxiBurstFixed = 2'b00;

function automatic void io_resend_as(svl2_tb_io_burst b, logic [1:0] kind, int size);
  b.kind = kind;
  b.size = 3'(size);
endfunction

task automatic test_io_fixed_oversize();
  int iterations = arg_int("iterations", 64);
  int fixed = 0;
  int oversize = 0;
  int narrow_fixed = 0;
  for (int i = 0; i < iterations && !abort; i++) begin
    line_addr_t base = line_at(i % Cfg.banks, (5 * i) % Cfg.sets, 3600 + (i % 12));
    int form = i % 4;
    int size = (form == 3) ? $urandom_range(3, 0) : 4;
    int sent_size = (form == 1 || form == 2) ? $urandom_range(7, 5) : size;
    logic [1:0] sent_kind = (form == 1) ? AxiBurstIncr : AxiBurstFixed;
    int len = $urandom_range(arg_int("max_len", 12), 0);
    logic [39:0] addr = byte_addr(base, $urandom_range(LineBytes - 1, 0));
    svl2_tb_io_burst w;
    svl2_tb_io_burst r;
    while (len > 0 && (addr & 40'hfff) - (addr % (1 << size)) + ((len + 1) << size) > 4096) len--;
    io_issue(w, 1, io_id_t'(i % 8), addr, len, size, AxiBurstIncr, 0, i % 2 ? 100 : 60);
    if (w == null) break;
    io_resend_as(w, sent_kind, sent_size);
    foreach (w.lines[k]) add_to_sweep(w.lines[k]);
    io_wait(w);
    io_issue(r, 0, io_id_t'((i + 5) % 8), addr, len, size, AxiBurstIncr);
    if (r == null) break;
    io_resend_as(r, sent_kind, sent_size);
    io_wait(r);
    if (abort) break;
    fixed += int'(sent_kind == AxiBurstFixed && size == 4);
    oversize += int'(sent_size > 4);
    narrow_fixed += int'(form == 3);
  end
  io_footprint_from_cores();
  report_case("fixed_burst_taken_as_incr", fixed, iterations);
  report_case("wide_beat_taken_as_16_bytes", oversize, iterations);
  report_case("narrow_fixed_burst_taken_as_incr", narrow_fixed, iterations);
endtask

task automatic run_cover_test(string name, output bit found);
  found = 1;
  case (name)
    "ecc_inject": test_ecc_inject();
    "ecc_count_saturation": test_ecc_count_saturation();
    "mshr_full_retry": test_mshr_full_retry();
    "io_fixed_oversize": test_io_fixed_oversize();
    default: found = 0;
  endcase
endtask
