// maintenance operations, io bursts and core traffic on one footprint

// cycles of the write-back B responses answered SLVERR or DECERR, for the ERROR bit
longint mix_wb_errors[$];

always @(posedge clk) begin
  if (rst_n && m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00) begin
    mix_wb_errors.push_back(cycle);
  end
end

int mix_commands[3][3];
int mix_error_commands;

function automatic void mix_start_traffic();
  for (int c = 0; c < Cores; c++) begin
    l1[c].op_pct = arg_int("op", 30);
    l1[c].store_pct = arg_int("store", 50);
    l1[c].drop_pml = arg_int("drop", 30);
    l1[c].silent_pct = arg_int("silent", 40);
    l1[c].unique_pct = arg_int("unique", 10);
  end
  io_master.op_pct = arg_int("io_op", 15);
  io_master.write_pct = arg_int("io_write", 60);
  io_master.full_line_pct = arg_int("io_full", 40);
  io_master.max_len = arg_int("max_len", 15);
endfunction

function automatic void mix_stop_traffic();
  stop_traffic();
  io_master.op_pct = 0;
endfunction

// polls CMO_STATUS until BUSY falls. ERROR may be set only when a write-back was answered with
// an error within a few cycles of the command's start and end, because the polls bound those
// cycles only to an APB access. A failed write-back while BUSY need not set it, because only a
// write-back that a step caused does, and the AXI port does not show the cause.
task automatic mix_cmo_wait(input int limit, input int min_cycles, input string what,
                            output bit error);
  logic [31:0] status;
  longint start = cmo_written;
  longint done_at;
  bit may;
  error  = 0;
  status = CmoBusy;
  while (!abort) begin
    apb_read(RegCmoStatus, status);
    if (!status[0]) break;
    if (cycle - start > limit) begin
      model.fail($sformatf(
                 "%s still BUSY %0d cycles after CMO_CTRL was written", what, cycle - start));
      dump_state();
      abort = 1;
    end
  end
  if (abort) return;
  done_at = cycle;
  may = 0;
  foreach (mix_wb_errors[i]) begin
    if (mix_wb_errors[i] >= start - 4 && mix_wb_errors[i] <= done_at + 2) may = 1;
  end
  error = status[2];
  if (status[1:0] != 2'b10 || status[31:3] != '0) begin
    model.fail($sformatf("%s: CMO_STATUS reads %08h when BUSY falls, expected DONE", what, status));
  end
  if (!may && status[2]) begin
    model.fail($sformatf(
               "%s: ERROR set, but no write-back error came between cycles %0d and %0d",
               what,
               start,
               done_at
               ));
  end
  if (done_at - start < min_cycles) begin
    model.fail($sformatf(
               "%s done %0d cycles after CMO_CTRL, below %0d", what, done_at - start, min_cycles));
  end
  if (status[2]) begin
    logic [31:0] error_status;
    apb_read(RegErrStatus, error_status);
    expect_true(error_status[8] && error_status[16+int'(ERR_CMO)], $sformatf(
                "%s: ERROR set in CMO_STATUS, ERR_STATUS reads %08h without CMO", what, error_status
                ));
    clear_error_status();
  end
  apb_write(RegCmoStatus, CmoDone | CmoError);
  apb_read(RegCmoStatus, status);
  expect_true(status == 0, $sformatf("%s: CMO_STATUS reads %08h after clearing", what, status));
  while (mix_wb_errors.size() != 0 && mix_wb_errors[0] < done_at - 8)
    void'(mix_wb_errors.pop_front());
endtask

function automatic int mix_all_limit();
  return 40 * cmo_all_min_cycles + 100000;
endfunction

// one command of the given op and selector while the traffic runs
task automatic mix_command(cmo_op_e op, cmo_by_e by, line_addr_t line, int part, bit racing);
  bit error;
  string what;
  string selector = (by == CMO_BY_ADDR) ? "ADDR" : (by == CMO_BY_SET_WAY) ? "SET_WAY" : "ALL";
  what = {op_name(op), " by ", selector};
  case (by)
    CMO_BY_ADDR: cmo_by_line(op, line, racing, part);
    CMO_BY_SET_WAY:
    cmo_by_way(op, cmo.bank_of(line), cmo.set_of(line), $urandom_range(Cfg.ways - 1, 0), no_lines,
               racing, part);
    default: cmo_by_all(op, racing, part);
  endcase
  mix_cmo_wait(mix_all_limit(), (by == CMO_BY_ALL) ? cmo_all_min_cycles : 0, what, error);
  if (abort) return;
  mix_commands[int'(op)][int'(by)]++;
  if (error) mix_error_commands++;
endtask

task automatic mix_drain_and_finish();
  mix_stop_traffic();
  io_wait_idle(40000);
  wait_quiet(40000);
  if (abort) return;
  cmo.finish();
  foreach (cmo.adopted[i]) add_to_sweep(cmo.adopted[i]);
  cmo.adopted.delete();
endtask

// the closing CLEAN of everything, with no traffic, after which memory must hold the newest
// data of every line that the model knows
task automatic mix_final_clean();
  bit error;
  mix_stop_traffic();
  io_wait_idle(40000);
  wait_quiet(40000);
  if (abort) return;
  cmo_by_all(CMO_CLEAN, 0, 0);
  mix_cmo_wait(mix_all_limit(), cmo_all_min_cycles, "closing CLEAN ALL", error);
  if (abort) return;
  wait_quiet(40000);
  cmo.finish();
  foreach (cmo.adopted[i]) add_to_sweep(cmo.adopted[i]);
  $display("STAT lines_dropped_by_inv_read_back %0d", cmo.adopted.size());
  cmo.adopted.delete();
endtask

// random cores, io and maintenance on a small shared footprint
task automatic test_io_mix();
  int cycles = arg_int("cycles", 20000);
  int all_every = arg_int("all_every", (Cfg.sets * Cfg.ways <= 64) ? 3 : 0);
  int gap = arg_int("cmo_gap", 300);
  int parts = arg_int("cmo_parts", 8);
  longint end_at;
  int rounds = 0;
  int single = 0;
  int whole = 0;
  int tag_base = arg_int("tag_base", 5300);
  build_footprint(arg_int("fp_sets", 2), arg_int("fp_tags", Cfg.ways + 2), tag_base);
  io_footprint_from_cores();
  mix_error_commands = 0;
  end_at = cycle + cycles;
  while (cycle < end_at && !abort) begin
    cmo_op_e op;
    cmo_by_e by;
    line_addr_t line = l1[0].footprint[$urandom_range(l1[0].footprint.size()-1, 0)];

    // every op with every selector in turn, ALL on every all_every-th round
    if (all_every != 0 && rounds % all_every == all_every - 1) begin
      by = CMO_BY_ALL;
      op = cmo_op_e'(whole % 3);
      whole++;
    end else begin
      by = (single % 2 == 0) ? CMO_BY_ADDR : CMO_BY_SET_WAY;
      op = cmo_op_e'((single / 2) % 3);
      single++;
    end
    mix_start_traffic();
    wait_cycles($urandom_range(gap, 20));
    mix_command(op, by, line, $urandom_range(parts - 1, 0), 1);
    if (abort) return;

    // some commands end with the traffic still running into the next one's start
    wait_cycles($urandom_range(100, 0));
    mix_drain_and_finish();
    rounds++;
  end
  mix_final_clean();
  for (int op = 0; op < 3; op++) begin
    for (int by = 0; by < 3; by++) begin
      if (by == int'(CMO_BY_ALL) && (all_every == 0 || all_every > 3)) continue;
      report_case($sformatf("mix_%s_by_%0d", op_name(cmo_op_e'(op)), by), mix_commands[op][by],
                  rounds);
    end
  end
  if (all_every > 3) report_case("mix_ALL", whole, 1);
  report_case("maintenance_snoop_met_traffic", int'(model.get_stat("maintenance_snoops")), rounds);
  report_case("io_read_lines", int'(model.get_stat("io_read_lines")), 1);
  report_case("io_full_line_writes", int'(model.get_stat("io_full_line_writes")), 1);
  report_case("io_partial_line_writes", int'(model.get_stat("io_partial_line_writes")), 1);
  report_case("core_stores", int'(model.get_stat("stores")), 1);
  if (arg_int("wr_err", 0) != 0) report_case("command_with_error", mix_error_commands, rounds);
  if (arg_int("rd_err", 0) != 0)
    report_case("poisoned_grants", int'(model.get_stat("poisoned_grants")), 1);
endtask

// reset while a command is BUSY and io bursts are open; in the first cycle after it an io read
// is offered, CMO_STATUS is read and the cores send loads, then a new command runs
task automatic test_io_cmo_reset();
  int resets = arg_int("resets", 3);
  int busy_hits = 0;
  int io_hits = 0;
  build_footprint(arg_int("fp_sets", 4), arg_int("fp_tags", 2 * Cfg.ways), 5400);
  io_footprint_from_cores();
  for (int r = 0; r < resets && !abort; r++) begin
    logic [31:0] status;
    int tickets[Cores];
    int hold;
    svl2_tb_io_burst first;
    int window = (cmo_all_min_cycles / 2 < 2000) ? cmo_all_min_cycles / 2 : 2000;
    mix_start_traffic();
    io_master.op_pct = arg_int("io_op", 30);
    wait_cycles($urandom_range(1500, 500));
    cmo_by_all(cmo_op_e'(r % 3), 1, r % NumParts);
    wait_cycles($urandom_range(window, 10));
    apb_read(RegCmoStatus, status);
    if (status[0]) busy_hits++;
    if (!io_master.idle()) io_hits++;
    @(negedge clk);
    #0.4;
    rst_n = 1'b0;
    hold  = $urandom_range(12, 3);
    repeat (hold) @(posedge clk);
    rst_n <= 1'b1;
    mix_stop_traffic();
    // after the models' reset at this edge, so ARVALID is high in the first cycle after reset
    #0.1;
    first = io_master.read_line(l1[0].footprint[r], io_id_t'(r));
    io_master.drive(1);
    io_drive();
    fork
      begin
        apb_read(RegCmoStatus, status);
        expect_true(status == 0, $sformatf(
                    "CMO_STATUS reads %08h in the first cycle after reset", status));
      end
      begin
        @(posedge clk);
        for (int c = 0; c < Cores; c++) tickets[c] = l1[c].load(l1[c].footprint[c+1], c);
      end
      begin
        @(negedge clk);
        expect_true(s_axi_arvalid === 1'b1, "ARVALID low in the first cycle after reset");
      end
    join
    io_wait(first);
    if (!abort && first.addr_at - io_master.reset_end < Cfg.sets + 1) begin
      model.fail(
          $sformatf(
          "io AR taken %0d cycles after reset, within the walk", first.addr_at - io_master.reset_end
          ));
    end
    for (int c = 0; c < Cores; c++) wait_op(c, tickets[c]);

    // nothing of the cut command resumes
    wait_cycles(((cmo_all_min_cycles < 4000) ? cmo_all_min_cycles : 4000) + 200);
    apb_read(RegCmoStatus, status);
    expect_true(status == 0, $sformatf(
                "CMO_STATUS reads %08h after a reset that cut a command", status));
    mix_start_traffic();
    wait_cycles(1000);
    mix_command(CMO_CLEAN_INV, CMO_BY_ALL, '0, 0, 1);
    if (abort) return;
    mix_drain_and_finish();
  end
  mix_final_clean();
  report_case("reset_while_maintenance_busy", busy_hits, resets);
  report_case("reset_with_io_bursts_open", io_hits, resets);
endtask

// a maintenance step meets the transaction of a partial io write that recalls or fills the line
// and merges into it; the io write is issued at a different offset from CMO_CTRL each time
task automatic test_io_cmo_merge();
  int iterations = arg_int("iterations", 36);
  int overlapped = 0;
  int met_owner = 0;
  for (int i = 0; i < iterations && !abort; i++) begin
    cmo_op_e op = cmo_op_e'(i % 3);
    int setup = (i / 3) % 3;
    line_addr_t x = line_at(i % Cfg.banks, (i / Cfg.banks) % Cfg.sets, 5500 + i);
    logic [39:0] addr = 40'(x) << LineOffsetBits;
    int lead = (i / 9) * 4;
    int t;
    int offset = 8 * $urandom_range(WordsPerLine - 2, 0) + 4 * $urandom_range(1, 0);
    svl2_tb_io_burst w;
    svl2_tb_io_burst check;
    line_addr_t lines[$];
    bit error;
    add_to_sweep(x);

    // the line modified in core 1, dirty in the L2 alone, or not held at all
    if (setup != 2) begin
      t = l1[1].store(x, 0, random_word());
      wait_op(1, t);
      if (setup == 1) begin
        expect_true(l1[1].drop(x, 3), "merge setup: WriteBack not started");
        wait_line_free(1, x);
      end
    end
    wait_quiet(5000);
    if (l1[1].state_of(x) == L1_M) met_owner++;

    // CMO_CTRL is written lead cycles after the io write, so the two meet at several points
    cmo_write_addr(addr[31:0], {24'h0, addr[39:32]});
    lines.push_back(x);
    io_issue(w, 1, io_id_t'(i % 4), addr + 40'(offset), 0, 2, AxiBurstIncr, 0, 100);
    wait_cycles(lead);
    cmo.start_lines(op, lines, 1);
    cmo_write_ctrl(op, CMO_BY_ADDR, 0);
    mix_cmo_wait(20000, 0, $sformatf("%s by ADDR beside a partial io write", op_name(op)), error);
    io_wait(w);
    if (abort) return;
    if (cmo_written <= w.finished) overlapped++;
    wait_quiet(5000);
    cmo.finish();

    // the io read back checks the merge against the model, which lets an INV drop it
    io_issue(check, 0, io_id_t'((i + 1) % 4), addr, 3, 4);
    io_wait(check);
  end
  io_footprint_from_cores();
  mix_final_clean();
  report_case("maintenance_beside_partial_io_write", overlapped, iterations);
  report_case("partial_io_write_recalls_modified_line", met_owner, iterations);
endtask

// CLEAN_INV of everything while every core and the io bridge stream at tight quotas
task automatic test_io_cmo_quota();
  int part = arg_int("cmo_part", 5);
  int commands = arg_int("commands", 2);
  int min = (Cfg.mshrs >= 8) ? 2 : 0;
  int max = (Cfg.mshrs >= 8) ? 5 : 2;
  logic [31:0] value;
  reset_register_shadow();
  for (int c = 0; c < Cores; c++) begin
    setup_port_part(c, c);
    setup_part_mshr(c, min, max);
    setup_part_bw(c, arg_int("tokens", 48), 8);
  end
  apb_write(RegPortPart + 12'(4 * Cores), 32'(4));
  io_model.part = part_id_t'(4);
  setup_part_mshr(4, 0, max);
  setup_part_bw(4, arg_int("tokens", 48), 8);
  setup_part_mshr(part, 0, 1);
  build_footprint(arg_int("fp_sets", 4), arg_int("fp_tags", 2 * Cfg.ways), 5600);
  io_footprint_from_cores();
  for (int k = 0; k < commands && !abort; k++) begin
    for (int c = 0; c < Cores; c++) begin
      l1[c].op_pct = 100;
      l1[c].max_txns = 8;
      l1[c].max_ops = 8;
      l1[c].store_pct = 50;
      l1[c].unique_pct = 20;
      l1[c].drop_pml = 40;
    end
    io_master.op_pct = arg_int("io_op", 40);
    io_master.write_pct = 50;
    io_master.full_line_pct = 50;
    wait_cycles(2000);
    mix_command(CMO_CLEAN_INV, CMO_BY_ALL, '0, part, 1);
    if (abort) return;
    mix_drain_and_finish();
  end
  mix_final_clean();
  apb_read(RegPartRetry + 12'(4 * part), value);
  report_case("maintenance_step_retried", int'(value), commands);
  report_case("core_retries_beside_maintenance", int'(model.get_stat("retries")), commands);
  report_case("io_lines_beside_maintenance", int'(model.get_stat("io_read_lines") + model.get_stat(
              "io_full_line_writes") + model.get_stat("io_partial_line_writes")), commands);
endtask

// an io write installs a line dirty in a way known after reset, and a SET_WAY command on that
// way follows its B: INV drops the io data, CLEAN and CLEAN_INV write it to memory
task automatic test_io_set_way();
  int iterations = arg_int("iterations", 12);
  int dropped = 0;
  for (int i = 0; i < iterations && !abort; i++) begin
    cmo_op_e op = (i % 2 == 0) ? CMO_INV : cmo_op_e'((i / 2) % 2 == 0 ? CMO_CLEAN : CMO_CLEAN_INV);
    bit full = (i % 4) < 2;
    int bank = i % Cfg.banks;
    int set = (i / Cfg.banks) % Cfg.sets;
    line_addr_t x = line_at(bank, set, 5700 + i);
    logic [39:0] addr = 40'(x) << LineOffsetBits;
    line_addr_t in_way[$];
    svl2_tb_io_burst w;
    svl2_tb_io_burst check;
    longint took;
    int reads;
    string what;

    // an empty cache fills every set from way 0
    if (i != 0) begin
      apply_reset(8);
      reset_register_shadow();
    end
    wait_cycles(Cfg.sets + 8);
    what = $sformatf(
        "%s by SET_WAY of a line that a %s io write installed",
        op_name(
            op
        ),
        full ? "whole-line" : "partial"
    );
    if (full) io_issue(w, 1, io_id_t'(i % 4), addr, 3, 4);
    else io_issue(w, 1, io_id_t'(i % 4), addr + 40'(16), 0, 3);
    io_wait(w);
    if (abort) return;
    snapshot_line(x);
    in_way.push_back(x);
    cmo_by_way(op, bank, set, 0, in_way, 0);
    cmo_wait(20000, 0, 0, took);
    if (abort) return;
    cmo.finish();
    expect_writes(x, (op == CMO_INV) ? 0 : 1, what);

    // INV and CLEAN_INV empty the way, so the read misses; INV's read returns memory's copy
    reads = count_lines(mem.ar_seen, x);
    io_issue(check, 0, io_id_t'(i % 4), addr, 3, 4);
    io_wait(check);
    if (abort) return;
    expect_true((count_lines(mem.ar_seen, x) != reads) == (op != CMO_CLEAN), $sformatf(
                "%s: the read back %s", what, (op == CMO_CLEAN) ? "missed" : "hit"));
    if (op == CMO_INV && check.rdata[1] === memory.read(
            x
        ) [255:128] && check.rdata[0] === memory.read(
            x
        ) [127:0])
      dropped++;
    add_to_sweep(x);
  end
  report_case("inv_dropped_io_data", dropped, iterations / 2);
endtask

task automatic run_mix_test(input string name, output bit found);
  found = 1;
  cmo.adopt_enable = 1;
  case (name)
    "io_mix": test_io_mix();
    "io_cmo_reset": test_io_cmo_reset();
    "io_cmo_merge": test_io_cmo_merge();
    "io_cmo_quota": test_io_cmo_quota();
    "io_set_way": test_io_set_way();
    default: found = 0;
  endcase
endtask
