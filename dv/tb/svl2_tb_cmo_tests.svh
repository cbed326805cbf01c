// maintenance operations at the top level

// line states that the directed tests set up before a command
localparam int CaseInvalid = 0;
localparam int CaseClean = 1;
localparam int CaseDirty = 2;
localparam int CaseShared = 3;
localparam int CaseExclusive = 4;
localparam int CaseModified = 5;
localparam int CaseCount = 6;

localparam logic [31:0] CmoBusy = 32'h1;
localparam logic [31:0] CmoDone = 32'h2;
localparam logic [31:0] CmoError = 32'h4;

longint cmo_written;
logic [31:0] cmo_addr_lo = '0;
logic [31:0] cmo_addr_hi = '0;
line_addr_t no_lines[$];
int cmo_steps_per_bank = Cfg.sets * Cfg.ways;

// one step per bank in eight cycles at most, so an ALL command spans at least this
int cmo_all_min_cycles = 8 * (Cfg.sets * Cfg.ways - 1) + 1;

function automatic string case_name(int kind);
  case (kind)
    CaseInvalid: return "invalid";
    CaseClean: return "clean";
    CaseDirty: return "dirty in the L2";
    CaseShared: return "shared by several cores";
    CaseExclusive: return "exclusive in one core";
    default: return "modified in one core";
  endcase
endfunction

function automatic string pick(bit condition, string when_true, string when_false);
  return condition ? when_true : when_false;
endfunction

function automatic string op_name(cmo_op_e op);
  case (op)
    CMO_CLEAN: return "CLEAN";
    CMO_INV:   return "INV";
    default:   return "CLEAN_INV";
  endcase
endfunction

function automatic logic [31:0] cmo_ctrl_value(cmo_op_e op, cmo_by_e by, int part);
  return {25'h0, 3'(part), 2'(by), 2'(op)};
endfunction

function automatic logic [31:0] set_way_value(int bank, int set, int way);
  return {7'h0, 1'(bank), 8'(way), 16'(set)};
endfunction

task automatic cmo_write_addr(logic [31:0] low, logic [31:0] high);
  apb_write(RegCmoAddrLo, low);
  apb_write(RegCmoAddrHi, high);
  cmo_addr_lo = low;
  cmo_addr_hi = high;
endtask

// the command is read back, which an ignored command written while BUSY is not
task automatic cmo_write_ctrl(cmo_op_e op, cmo_by_e by, int part);
  logic [31:0] value;
  cmo.retry_unmodelled[part] = 1;
  apb_write(RegCmoCtrl, cmo_ctrl_value(op, by, part));
  cmo_written = cycle;
  apb_read(RegCmoCtrl, value);
  expect_true(value == cmo_ctrl_value(op, by, part), $sformatf(
              "CMO_CTRL reads %08h after writing %08h", value, cmo_ctrl_value(op, by, part)));
endtask

task automatic cmo_by_line(cmo_op_e op, line_addr_t line, bit racing, int part = 0);
  logic [39:0] addr = 40'(line) << LineOffsetBits;
  line_addr_t lines[$];
  lines.push_back(line);
  void'(model.get(line));
  cmo_write_addr(addr[31:0], {24'h0, addr[39:32]});
  cmo.start_lines(op, lines, racing);
  cmo_write_ctrl(op, CMO_BY_ADDR, part);
endtask

// a quiet step names the line that the test placed in the way, if any
task automatic cmo_by_way(cmo_op_e op, int bank, int set, int way, line_addr_t lines[$], bit racing,
                          int part = 0);
  cmo_write_addr(set_way_value(bank, set, way), cmo_addr_hi);
  if (racing) cmo.start_set(op, bank, set, 1);
  else cmo.start_lines(op, lines, 0);
  cmo_write_ctrl(op, CMO_BY_SET_WAY, part);
endtask

task automatic cmo_by_all(cmo_op_e op, bit racing, int part = 0);
  cmo.start_all(op, racing);
  cmo_write_ctrl(op, CMO_BY_ALL, part);
endtask

// polls CMO_STATUS until BUSY falls, checks DONE and ERROR and clears them
task automatic cmo_wait(input int limit, input bit expect_error, input int min_cycles,
                        output longint took);
  logic [31:0] status;
  logic [31:0] error_bit;
  longint start = cmo_written;
  string message;
  took = -1;
  status = CmoBusy;
  error_bit = expect_error ? CmoError : 32'h0;
  while (!abort) begin
    apb_read(RegCmoStatus, status);
    if (!status[0]) break;
    if (cycle - start > limit) begin
      message = $sformatf("still BUSY %0d cycles after CMO_CTRL was written", cycle - start);
      model.fail({"maintenance command ", message});
      dump_state();
      abort = 1;
    end
  end
  if (abort) return;
  took = cycle - start;
  if (status != (CmoDone | error_bit)) begin
    message = pick(expect_error, "DONE and ERROR", "DONE alone");
    model.fail($sformatf("CMO_STATUS reads %08h when BUSY falls, expected %s", status, message));
  end
  if (took < min_cycles) begin
    message = $sformatf("done %0d cycles after CMO_CTRL, below %0d", took, min_cycles);
    model.fail({"maintenance command at one step in eight per bank ", message});
  end
  apb_write(RegCmoStatus, CmoDone | CmoError);
  apb_read(RegCmoStatus, status);
  message = $sformatf("CMO_STATUS reads %08h after DONE and ERROR were cleared", status);
  expect_true(status == 0, message);
endtask

task automatic cmo_run_quiet(cmo_op_e op, cmo_by_e by, line_addr_t line, int bank, int set, int way,
                             line_addr_t in_way[$]);
  longint took;
  case (by)
    CMO_BY_ADDR: cmo_by_line(op, line, 0);
    CMO_BY_SET_WAY: cmo_by_way(op, bank, set, way, in_way, 0);
    default: cmo_by_all(op, 0);
  endcase
  cmo_wait(20 * cmo_all_min_cycles + 20000, 0, (by == CMO_BY_ALL) ? cmo_all_min_cycles : 0, took);
  if (!abort) cmo.finish();
endtask

// the error address of a maintenance error is the line address in CMO_ADDR_LO and CMO_ADDR_HI
task automatic expect_error_address(logic [39:0] address, string what);
  logic [31:0] low;
  logic [31:0] high;
  apb_read(RegErrAddrLo, low);
  apb_read(RegErrAddrHi, high);
  expect_true({high[7:0], low} == {address[39:6], 6'h0}, $sformatf(
              "%s: ERR_ADDR reads %02h_%08h, expected %010h", what, high[7:0], low, address));
endtask

task automatic expect_cmo_error(string what);
  logic [31:0] status;
  apb_read(RegErrStatus, status);
  expect_true(status[8] && status[2:0] == 3'(ERR_CMO) && status[16+int'(ERR_CMO)], $sformatf(
              "%s: ERR_STATUS reads %08h, expected the first error to be CMO", what, status));
  expect_error_address({cmo_addr_hi[7:0], cmo_addr_lo}, what);
  clear_error_status();
endtask

task automatic expect_part_occ(int part, int lines, string what);
  logic [31:0] value;
  apb_read(RegPartOcc + 12'(4 * part), value);
  expect_true(value == 32'(lines), $sformatf(
              "%s: PART_OCC[%0d] reads %0d, expected %0d", what, part, value, lines));
endtask

function automatic int first_core_in(line_addr_t line, l1_state_e state);
  for (int c = 0; c < Cores; c++) if (l1[c].state_of(line) == state) return c;
  return -1;
endfunction

// the directed cases: six lines in six sets, and fillers that share their sets
line_addr_t case_line[CaseCount];
int case_bank[CaseCount];
int case_set[CaseCount];
int case_way[CaseCount];
bit case_valid[CaseCount];
bit case_dirty[CaseCount];
line_addr_t case_fillers[$];

function automatic void plan_cases(int tag_base);
  for (int k = 0; k < CaseCount; k++) begin
    case_bank[k]  = k % Cfg.banks;
    case_set[k]   = (k / Cfg.banks) % Cfg.sets;
    case_line[k]  = line_at(case_bank[k], case_set[k], tag_base + k);
    case_valid[k] = (k != CaseInvalid);
    case_dirty[k] = (k == CaseDirty || k == CaseShared || k == CaseModified);
  end
  case_fillers.delete();
endfunction

// after reset a set fills from way 0 upwards, so the way of each line is known
task automatic load_and_evict(int core, line_addr_t line);
  int t = l1[core].load(line, 0);
  wait_op(core, t);
  expect_true(l1[core].drop(line, 2), $sformatf("setup: Evict of line 0x%09h not started", line));
  wait_line_free(core, line);
endtask

task automatic setup_cases(int tag_base);
  int t;
  int keep = l1[0].keep_shared_pct;
  plan_cases(tag_base);

  // a filler in way 0 puts the invalid and exclusive cases in way 1
  for (int k = CaseInvalid; k <= CaseExclusive; k += CaseExclusive - CaseInvalid) begin
    case_fillers.push_back(line_at(case_bank[k], case_set[k], tag_base + 100 + k));
  end
  foreach (case_fillers[i]) load_and_evict(3, case_fillers[i]);
  case_way[CaseInvalid]   = 1;
  case_way[CaseExclusive] = 1;

  load_and_evict(0, case_line[CaseClean]);
  case_way[CaseClean] = 0;

  t = l1[0].store(case_line[CaseDirty], 1, random_word());
  wait_op(0, t);
  expect_true(l1[0].drop(case_line[CaseDirty], 3), "setup: WriteBack not started");
  wait_line_free(0, case_line[CaseDirty]);
  case_way[CaseDirty] = 0;

  // the owner keeps S, so the L2 holds the dirty data and four cores hold S
  l1[0].keep_shared_pct = 100;
  t = l1[0].store(case_line[CaseShared], 2, random_word());
  wait_op(0, t);
  for (int c = 1; c < Cores; c++) begin
    t = l1[c].load(case_line[CaseShared], 2);
    wait_op(c, t);
  end
  l1[0].keep_shared_pct = keep;
  case_way[CaseShared]  = 0;
  for (int c = 0; c < Cores; c++) begin
    expect_true(l1[c].state_of(case_line[CaseShared]) == L1_S, $sformatf(
                "setup: core %0d does not hold the shared line in S", c));
  end

  t = l1[1].load(case_line[CaseExclusive], 3);
  wait_op(1, t);
  expect_true(l1[1].state_of(case_line[CaseExclusive]) == L1_E,
              "setup: the exclusive line is not granted E");

  t = l1[2].store(case_line[CaseModified], 4, random_word());
  wait_op(2, t);
  case_way[CaseModified] = 0;
  wait_quiet(5000);
endtask

function automatic int valid_case_lines();
  int n = case_fillers.size();
  for (int k = 0; k < CaseCount; k++) n += case_valid[k];
  return n;
endfunction

// state of every case line and filler before a command
int snap_aw[line_addr_t];
int snap_ar[line_addr_t];
l1_state_e snap_state[line_addr_t][Cores];

function automatic void snapshot_line(line_addr_t line);
  snap_aw[line] = count_lines(mem.aw_seen, line);
  snap_ar[line] = count_lines(mem.ar_seen, line);
  for (int c = 0; c < Cores; c++) snap_state[line][c] = l1[c].state_of(line);
endfunction

function automatic void snapshot_cases();
  snap_aw.delete();
  snap_ar.delete();
  snap_state.delete();
  for (int k = 0; k < CaseCount; k++) snapshot_line(case_line[k]);
  foreach (case_fillers[i]) snapshot_line(case_fillers[i]);
endfunction

task automatic expect_untouched(line_addr_t line, string what);
  bit quiet = count_lines(mem.aw_seen, line) == snap_aw[line];
  string where = $sformatf("%s: line 0x%09h, not targeted,", what, line);
  quiet &= count_lines(mem.ar_seen, line) == snap_ar[line];
  expect_true(quiet, {where, " was read or written in memory"});
  for (int c = 0; c < Cores; c++) begin
    l1_state_e was = snap_state[line][c];
    l1_state_e now = l1[c].state_of(line);
    string change = $sformatf(
        "went from %s to %s in core %0d", state_name(was), state_name(now), c
    );
    expect_true(now == was, {where, " ", change});
  end
endtask

task automatic expect_writes(line_addr_t line, int writes, string what);
  int seen = count_lines(mem.aw_seen, line) - snap_aw[line];
  string message = $sformatf("line 0x%09h written %0d times, expected %0d", line, seen, writes);
  expect_true(seen == writes, {what, ": ", message});
endtask

// a read of the line from a core without a copy; it misses exactly when the line left the L2
task automatic read_back(line_addr_t line, bit expect_miss, string what);
  int core = first_core_in(line, L1_I);
  int reads = count_lines(mem.ar_seen, line);
  int t;
  bit missed;
  string outcome;
  if (core < 0) begin
    expect_true(!expect_miss, $sformatf("%s: every core holds line 0x%09h", what, line));
    return;
  end
  t = l1[core].load(line, 5);
  wait_op(core, t);
  missed = count_lines(mem.ar_seen, line) != reads;
  outcome = pick(
      expect_miss,
      "hit, but the line should have left the L2",
      "missed, but the line should have stayed in the L2"
  );
  expect_true(missed == expect_miss, $sformatf("%s: read of line 0x%09h %s", what, line, outcome));
endtask

// one op with one selector on each of the six cases, or on all of them at once
task automatic run_cases(cmo_op_e op, cmo_by_e by, int tag_base);
  int occupancy;
  string what;
  setup_cases(tag_base);
  occupancy = valid_case_lines();
  expect_part_occ(0, occupancy, "before the commands");

  if (by == CMO_BY_ALL) begin
    snapshot_cases();
    what = $sformatf("%s ALL", op_name(op));
    cmo_run_quiet(op, by, '0, 0, 0, 0, no_lines);
    if (abort) return;
    for (int k = 0; k < CaseCount; k++) begin
      expect_writes(case_line[k], (op != CMO_INV && case_dirty[k]) ? 1 : 0, {
                    what, " on a line ", case_name(k)});
    end
    foreach (case_fillers[i]) expect_writes(case_fillers[i], 0, what);
    expect_part_occ(0, (op == CMO_CLEAN) ? occupancy : 0, what);
    for (int k = 0; k < CaseCount; k++) begin
      read_back(case_line[k], op != CMO_CLEAN || !case_valid[k], {what, " on a line ", case_name(k)
                });
    end
    foreach (case_fillers[i]) read_back(case_fillers[i], op != CMO_CLEAN, what);

    // a second CLEAN finds every line clean
    if (op == CMO_CLEAN) begin
      snapshot_cases();
      cmo_run_quiet(op, by, '0, 0, 0, 0, no_lines);
      for (int k = 0; k < CaseCount; k++) expect_writes(case_line[k], 0, "second CLEAN ALL");
    end
    return;
  end

  for (int k = 0; k < CaseCount && !abort; k++) begin
    line_addr_t target = case_line[k];
    line_addr_t in_way[$];
    what = pick(by == CMO_BY_ADDR, "ADDR", "SET_WAY");
    what = {op_name(op), " by ", what, " on a line ", case_name(k)};
    if (case_valid[k]) in_way.push_back(target);
    snapshot_cases();
    cmo_run_quiet(op, by, target, case_bank[k], case_set[k], case_way[k], in_way);
    if (abort) return;
    expect_writes(target, (op != CMO_INV && case_dirty[k]) ? 1 : 0, what);
    for (int j = 0; j < CaseCount; j++) if (j != k) expect_untouched(case_line[j], what);
    foreach (case_fillers[i]) expect_untouched(case_fillers[i], what);
    if (op != CMO_CLEAN && case_valid[k]) occupancy--;
    expect_part_occ(0, occupancy, what);

    // the line stays clean in the L2 after CLEAN, so a second CLEAN writes nothing
    read_back(target, op != CMO_CLEAN || !case_valid[k], what);
    if (op != CMO_CLEAN || !case_valid[k]) occupancy++;
    if (op == CMO_CLEAN && case_dirty[k]) begin
      snapshot_cases();
      cmo_run_quiet(op, by, target, case_bank[k], case_set[k], case_way[k], in_way);
      expect_writes(target, 0, {"second ", what});
    end
    wait_quiet(5000);
  end
endtask

// every op with every selector; a reset between selectors empties the cache again
task automatic test_cmo_cases();
  cmo_op_e op = cmo_op_e'(arg_int("cmo_op", 0));
  int first = arg_int("cmo_by_first", 0);
  int last = arg_int("cmo_by_last", 2);
  for (int by = first; by <= last && !abort; by++) begin
    if (by != first) begin
      wait_quiet(5000);
      apply_reset(8);
      reset_register_shadow();
    end
    run_cases(op, cmo_by_e'(by), 4000 + 200 * by);
  end
  report_case({"every_selector_on_every_line_state_", op_name(op)}, abort ? 0 : 1, 1);
endtask

// commands refused while BUSY or out of range, and a write-back error during a command
task automatic test_cmo_errors();
  line_addr_t owned = line_at(0, 0, 4600);
  logic [31:0] status;
  longint took;
  int t;
  int busy_seen = 0;
  logic [31:0] value;

  // an M line in set 0 way 0 of bank 0, which a truncated set or way would reach
  t = l1[0].store(owned, 0, random_word());
  wait_op(0, t);
  wait_quiet(2000);

  // a command while BUSY is ignored, so core 0 is never sent SnpInv for the line; the
  // address is written before the first command, since writes to it while BUSY are not defined
  begin
    logic [39:0] addr = 40'(owned) << LineOffsetBits;
    cmo_write_addr(addr[31:0], {24'h0, addr[39:32]});
  end
  cmo_by_all(CMO_CLEAN, 0);
  apb_read(RegCmoStatus, status);
  if (status[0]) busy_seen++;
  apb_write(RegIrqEnable, 32'h1);
  irq_expected_low = 0;
  apb_write(RegCmoCtrl, cmo_ctrl_value(CMO_INV, CMO_BY_ADDR, 0));
  apb_read(RegCmoStatus, status);
  if (status[0]) busy_seen++;
  apb_read(RegCmoCtrl, value);
  expect_true(value == cmo_ctrl_value(CMO_CLEAN, CMO_BY_ALL, 0), $sformatf(
              "CMO_CTRL reads %08h after a command written while BUSY", value));
  cmo_wait(20 * cmo_all_min_cycles + 20000, 1, cmo_all_min_cycles, took);
  if (abort) return;
  cmo.finish();
  expect_true(irq, "command written while BUSY: irq_o low with IRQ_ENABLE set and STICKY CMO set");
  expect_cmo_error("command written while BUSY");
  wait_cycles(2);
  expect_true(!irq, "command written while BUSY: irq_o high after the sticky bits were cleared");
  apb_write(RegIrqEnable, 32'h0);
  irq_expected_low = 1;
  read_back(owned, 0, "command written while BUSY");
  report_case("command_written_while_busy", (busy_seen == 2) ? 1 : 0, 1);

  // OP or BY equal to 3 is refused and changes nothing
  for (int k = 0; k < 2 && !abort; k++) begin
    logic [31:0] refused = (k == 0) ? 32'h3 : 32'hc;
    apb_write(RegCmoCtrl, refused, 1);
    apb_read(RegCmoCtrl, value);
    apb_read(RegCmoStatus, status);
    expect_true(
        value == cmo_ctrl_value(CMO_CLEAN, CMO_BY_ALL, 0) && status == 0, $sformatf(
        "refused CMO_CTRL %08h: CMO_CTRL reads %08h, CMO_STATUS %08h", refused, value, status));
  end

  // set and way out of range, and truncated values that would alias set 0 and way 0
  t = l1[0].store(owned, 1, random_word());
  wait_op(0, t);
  wait_quiet(2000);
  for (int k = 0; k < 4 && !abort; k++) begin
    int set = (k == 0) ? Cfg.sets : (k == 1) ? 16'hffff : 0;
    int way = (k == 2) ? Cfg.ways : (k == 3) ? 8'hff : 0;
    line_addr_t none[$];
    snapshot_line(owned);
    cmo_write_addr(set_way_value(0, set, way), cmo_addr_hi);
    cmo.start_lines(CMO_INV, none, 0);
    apb_write(RegCmoCtrl, cmo_ctrl_value(CMO_INV, CMO_BY_SET_WAY, 0));
    cmo_written = cycle;
    cmo_wait(20000, 1, 0, took);
    if (abort) return;
    cmo.finish();
    expect_cmo_error($sformatf("INV by SET_WAY with set %0d way %0d", set, way));
    expect_untouched(owned, $sformatf("INV by SET_WAY with set %0d way %0d", set, way));
  end
  expect_true(l1[0].state_of(owned) == L1_M, "out-of-range commands: core 0 lost its M copy");

  // write-back errors during CLEAN by address and during CLEAN_INV ALL
  for (int k = 0; k < 2 && !abort; k++) begin
    logic [31:0] error_status;
    bit reported;
    string what;
    line_addr_t dirty = line_at(Cfg.banks - 1, 1 + k, 4601 + k);
    t = l1[1].store(dirty, k, random_word());
    wait_op(1, t);
    wait_quiet(2000);
    snapshot_line(dirty);
    mem.force_wr_resp[dirty] = (k == 0) ? 2'b10 : 2'b11;
    if (k == 0) begin
      cmo_by_line(CMO_CLEAN, dirty, 0);
      cmo_wait(20000, 1, 0, took);
    end else begin
      cmo_by_all(CMO_CLEAN_INV, 0);
      cmo_wait(20 * cmo_all_min_cycles + 20000, 1, cmo_all_min_cycles, took);
    end
    if (abort) return;
    expect_writes(dirty, 1, "write-back error");
    cmo.finish();

    // the write-back and the command both report, and either may be the first error
    apb_read(RegErrStatus, error_status);
    reported = error_status[8] && error_status[16+int'(ERR_WB_RESP)];
    reported &= error_status[16+int'(ERR_CMO)];
    reported &= error_status[2:0] == 3'(ERR_WB_RESP) || error_status[2:0] == 3'(ERR_CMO);
    what = pick(k == 0, "CLEAN", "CLEAN_INV ALL");
    expect_true(reported, $sformatf(
                "write-back error during %s: ERR_STATUS reads %08h", what, error_status));
    if (error_status[2:0] == 3'(ERR_WB_RESP)) begin
      expect_error_address(40'(dirty) << LineOffsetBits, {"write-back error during ", what});
    end else begin
      expect_error_address({cmo_addr_hi[7:0], cmo_addr_lo}, {"write-back error during ", what});
    end
    clear_error_status();

    // still valid in the L2 with good data, then invalidated, then filled poisoned
    if (k == 0) begin
      read_back(dirty, 0, "after a failed CLEAN write-back");
      cmo_run_quiet(CMO_CLEAN_INV, CMO_BY_ADDR, dirty, 0, 0, 0, no_lines);
      t = l1[2].load(dirty, 0);
      wait_op(2, t);
      expect_load(2, t, '0, 1, "fill of a line whose CLEAN write-back failed");
    end else begin
      t = l1[2].load(dirty, 0);
      wait_op(2, t);
      expect_load(2, t, '0, 1, "fill of a line whose CLEAN_INV write-back failed");
    end
  end
  apb_write(RegFailedWrClear, 32'h1);
  model.clear_failed_tables();
  report_case("write_back_error_during_maintenance", int'(model.get_stat("write_errors")), 2);
endtask

// a command written during the invalidation walk starts when the walk ends, and the cores
// start their traffic in the first cycle after the reset
task automatic test_cmo_walk();
  longint released;
  longint took;
  logic [31:0] status;
  int written_in_walk = 0;
  string message;
  build_footprint(arg_int("fp_sets", 4), arg_int("fp_tags", Cfg.ways), 4700);
  for (int r = 0; r < arg_int("resets", 2) && !abort; r++) begin
    for (int c = 0; c < Cores; c++) begin
      l1[c].op_pct   = arg_int("op", 30);
      l1[c].drop_pml = arg_int("drop", 20);
    end
    wait_cycles($urandom_range(2000, 500));
    @(negedge clk);
    #0.4;
    rst_n = 1'b0;
    repeat ($urandom_range(12, 3)) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    released = cycle;
    cmo_by_all(cmo_op_e'(r % 3), 1);
    if (cmo_written <= released + Cfg.sets) written_in_walk++;
    apb_read(RegCmoStatus, status);
    expect_true(status[0], $sformatf(
                "CMO_STATUS reads %08h right after a command in the walk", status));
    cmo_wait(40 * cmo_all_min_cycles + 40000, 0, 0, took);
    if (abort) return;
    message =
        $sformatf("done %0d cycles after reset, before the walk and its steps", cycle - released);
    expect_true(cycle - released >= Cfg.sets + cmo_all_min_cycles - 2, {
                "command in the walk ", message});
    stop_traffic();
    wait_quiet(20000);
    cmo.finish();
  end
  report_case("command_written_during_walk", written_in_walk, arg_int("resets", 2));
endtask

// reset in the middle of a command, an access in the first cycle after it, then a new command
task automatic test_cmo_reset();
  int hits = 0;
  longint took;
  build_footprint(arg_int("fp_sets", 4), arg_int("fp_tags", Cfg.ways), 4800);
  for (int r = 0; r < arg_int("resets", 3) && !abort; r++) begin
    logic [31:0] status;
    int tickets[Cores];
    for (int c = 0; c < Cores; c++) begin
      l1[c].op_pct = arg_int("op", 30);
      l1[c].drop_pml = arg_int("drop", 20);
      l1[c].store_pct = 60;
    end
    wait_cycles($urandom_range(2000, 800));
    cmo_by_all(cmo_op_e'(r % 3), 1);
    wait_cycles($urandom_range(cmo_all_min_cycles / 2, 10));
    apb_read(RegCmoStatus, status);
    if (status[0]) hits++;
    @(negedge clk);
    #0.4;
    rst_n = 1'b0;
    repeat ($urandom_range(12, 3)) @(posedge clk);
    rst_n <= 1'b1;
    stop_traffic();
    fork
      begin
        apb_read(RegCmoStatus, status);
        expect_true(status == 0, $sformatf(
                    "CMO_STATUS reads %08h in the first cycle after reset", status));
      end
      begin
        @(posedge clk);
        for (int c = 0; c < Cores; c++) tickets[c] = l1[c].load(l1[c].footprint[c], c);
      end
    join
    for (int c = 0; c < Cores; c++) wait_op(c, tickets[c]);

    // nothing of the cut command resumes; its snoops would find no open command in the model
    wait_cycles(cmo_all_min_cycles + 200);
    apb_read(RegCmoStatus, status);
    expect_true(status == 0, $sformatf(
                "CMO_STATUS reads %08h after a reset that cut a command", status));
    for (int c = 0; c < Cores; c++) begin
      l1[c].op_pct   = arg_int("op", 30);
      l1[c].drop_pml = arg_int("drop", 20);
    end
    wait_cycles(1000);
    cmo_by_all(CMO_CLEAN_INV, 1);
    cmo_wait(40 * cmo_all_min_cycles + 40000, 0, cmo_all_min_cycles, took);
    if (abort) return;
    stop_traffic();
    wait_quiet(20000);
    cmo.finish();
  end
  report_case("reset_during_maintenance", hits, arg_int("resets", 3));
endtask

// steps meet core stores, WriteBacks and CleanUniques on the same few lines
task automatic test_cmo_race();
  int rounds = arg_int("rounds", 24);
  int all_pct = arg_int("all_pct", 20);
  int ops_mask = arg_int("ops", 7);
  longint took;
  build_footprint(arg_int("fp_sets", 2), arg_int("fp_tags", Cfg.ways + 2), 4900);
  for (int r = 0; r < rounds && !abort; r++) begin
    cmo_op_e op;
    int kind = $urandom_range(99, 0);
    line_addr_t line = l1[0].footprint[$urandom_range(l1[0].footprint.size()-1, 0)];
    do op = cmo_op_e'($urandom_range(2, 0)); while (!ops_mask[int'(op)]);
    for (int c = 0; c < Cores; c++) begin
      l1[c].op_pct = arg_int("op", 40);
      l1[c].store_pct = arg_int("store", 60);
      l1[c].drop_pml = arg_int("drop", 40);
      l1[c].unique_pct = arg_int("unique", 10);
    end
    wait_cycles($urandom_range(400, 50));
    if (kind < all_pct) begin
      cmo_by_all(op, 1);
    end else if (kind < all_pct + (100 - all_pct) / 2) begin
      cmo_by_line(op, line, 1);
    end else begin
      cmo_by_way(op, cmo.bank_of(line), cmo.set_of(line), $urandom_range(Cfg.ways - 1, 0), no_lines,
                 1);
    end
    cmo_wait(40 * cmo_all_min_cycles + 40000, 0, (kind < all_pct) ? cmo_all_min_cycles : 0, took);
    if (abort) return;
    wait_cycles($urandom_range(100, 0));
    stop_traffic();
    wait_quiet(20000);
    cmo.finish();
  end
  for (int c = 0; c < Cores; c++) begin
    l1[c].op_pct   = arg_int("op", 40);
    l1[c].drop_pml = arg_int("drop", 40);
  end
  wait_cycles(1000);
  report_case("maintenance_snoop_met_core_traffic", int'(model.get_stat("maintenance_snoops")),
              rounds);
  if (ops_mask[int'(CMO_CLEAN)] || ops_mask[int'(CMO_CLEAN_INV)]) begin
    report_case("maintenance_write_back", int'(model.get_stat("maintenance_writes")), rounds);
  end
endtask

// CLEAN ALL under full core traffic with tight MSHR quotas and tokens, so that the steps must
// win credits against the cores
task automatic test_cmo_quota();
  int part = arg_int("cmo_part", 5);
  int commands = arg_int("commands", 3);
  int min = (Cfg.mshrs >= 8) ? 3 : 1;
  int max = (Cfg.mshrs >= 8) ? 6 : 2;
  longint took;
  logic [31:0] value;
  reset_register_shadow();
  for (int c = 0; c < Cores; c++) begin
    setup_port_part(c, c);
    setup_part_mshr(c, (c == Cores - 1 && Cfg.mshrs < 8) ? 0 : min, max);
    setup_part_bw(c, arg_int("tokens", 48), 8);
  end
  setup_part_mshr(part, 0, 1);
  build_footprint(arg_int("fp_sets", 4), arg_int("fp_tags", 2 * Cfg.ways), 5000);
  for (int k = 0; k < commands && !abort; k++) begin
    for (int c = 0; c < Cores; c++) begin
      l1[c].op_pct = 100;
      l1[c].max_txns = 8;
      l1[c].max_ops = 8;
      l1[c].store_pct = 50;
      l1[c].unique_pct = 20;
      l1[c].drop_pml = 40;
    end
    wait_cycles(2000);
    cmo_by_all((k % 2 == 0) ? CMO_CLEAN : CMO_CLEAN_INV, 1, part);
    cmo_wait(arg_int("cmo_limit", 40 * cmo_all_min_cycles + 100000), 0, cmo_all_min_cycles, took);
    if (abort) return;
    $display("STAT cmo_command_%0d_cycles %0d", k, took);
    stop_traffic();
    wait_quiet(30000);
    cmo.finish();
  end
  apb_read(RegPartRetry + 12'(4 * part), value);
  report_case("maintenance_step_retried", int'(value), commands);
  report_case("core_retries_beside_maintenance", int'(model.get_stat("retries")), commands);
endtask

// A partition whose balance is below one token at a zero rate can never take a token again.
// The maintenance steps charged to it are refused for its MSHR ceiling while the cores fill
// the other partitions; their credits need no token, so the command ends and its data checks.
task automatic test_cmo_token();
  int part = arg_int("cmo_part", 5);
  int min = (Cfg.mshrs >= 8) ? 3 : 1;
  int max = (Cfg.mshrs >= 8) ? 6 : 2;
  int ticket;
  longint took;
  logic [31:0] retries;
  logic [31:0] stall;
  reset_register_shadow();
  for (int c = 0; c < Cores; c++) begin
    setup_port_part(c, c);
    setup_part_mshr(c, (c == Cores - 1 && Cfg.mshrs < 8) ? 0 : min, max);
    setup_part_bw(c, 48, 8);
  end
  setup_part_mshr(part, 0, 1);
  build_footprint(arg_int("fp_sets", 4), arg_int("fp_tags", 2 * Cfg.ways), 5000);

  // one miss of the partition takes its last token, and a zero rate never refills it
  setup_part_bw(part, 0, 1);
  setup_port_part(0, part);
  ticket = l1[0].load(line_at(1, 0, 7000), 0);
  wait_op(0, ticket);
  setup_port_part(0, 0);
  if (abort) return;

  for (int c = 0; c < Cores; c++) begin
    l1[c].op_pct = 100;
    l1[c].max_txns = 8;
    l1[c].max_ops = 8;
    l1[c].store_pct = 50;
    l1[c].unique_pct = 20;
    l1[c].drop_pml = 40;
  end
  wait_cycles(2000);
  cmo_by_all(CMO_CLEAN_INV, 1, part);
  cmo_wait(arg_int("cmo_limit", 40 * cmo_all_min_cycles + 100000), 0, cmo_all_min_cycles, took);
  if (abort) return;
  $display("STAT cmo_token_command_cycles %0d", took);
  stop_traffic();
  wait_quiet(30000);
  cmo.finish();
  apb_read(RegPartRetry + 12'(4 * part), retries);
  apb_read(RegPartBwStall + 12'(4 * part), stall);
  report_case("maintenance_step_retried", int'(retries), 1);
  report_case("retry_pending_without_token", int'(stall), 1);
endtask

// the steps take at most one pipe slot in eight per bank: an ALL command on an empty cache
// needs eight cycles per way and set, and core traffic to one bank keeps at least seven
// slots in eight
task automatic test_cmo_rate();
  longint took;
  real per_step;
  cmo_by_all(CMO_CLEAN, 0);
  cmo_wait(40 * cmo_all_min_cycles + 20000, 0, cmo_all_min_cycles, took);
  if (abort) return;
  cmo.finish();
  per_step = real'(took - 1) / real'(cmo_steps_per_bank - 1);
  metric("cmo_cycles_per_step_empty", per_step, 8.0, 0);
  if (arg_int("throughput", 0) != 0) cmo_rate_under_hits();
endtask

int bank_requests;

task automatic count_requests(int window);
  bank_requests = 0;
  repeat (window) begin
    @(posedge clk);
    for (int c = 0; c < Cores; c++) bank_requests += core_req_rd_credit[c] + core_req_wr_credit[c];
  end
endtask

task automatic cmo_rate_under_hits();
  int window = arg_int("window", 8000);
  int sets = (Cfg.sets < 128) ? Cfg.sets : 128;
  int solo;
  int shared;
  int reads;
  longint took;
  real loss;

  // private lines in bank 0, evicted after each load, so that the steps find no owner
  for (int c = 0; c < Cores; c++) begin
    l1[c].footprint.delete();
    for (int s = 0; s < sets; s++) l1[c].footprint.push_back(line_at(0, s, 5100 + c));
    l1[c].drop_after_load = 1;
    l1[c].drop_after_load_kind = 2;
    l1[c].store_pct = 0;
    l1[c].unique_pct = 0;
    l1[c].drop_pml = 0;
    l1[c].max_txns = 16;
    l1[c].max_ops = 16;
  end
  for (int c = 0; c < Cores; c++) begin
    foreach (l1[c].footprint[i]) void'(l1[c].load(l1[c].footprint[i], 0));
  end
  wait_quiet(40000);
  reads = mem.ar_seen.size();
  for (int c = 0; c < Cores; c++) l1[c].op_pct = 100;
  wait_cycles(500);
  count_requests(window);
  solo = bank_requests;
  cmo_by_all(CMO_CLEAN, 1);
  wait_cycles(200);
  count_requests(window);
  shared = bank_requests;
  expect_true(cycle - cmo_written < cmo_all_min_cycles,
              "the measurement window outlasts the maintenance command");
  cmo_wait(40 * cmo_all_min_cycles + 40000, 0, cmo_all_min_cycles, took);
  stop_traffic();
  wait_quiet(40000);
  if (!abort) cmo.finish();
  expect_true(mem.ar_seen.size() == reads, "rate: hits went to memory");
  $display("STAT bank0_requests_per_cycle solo %0.3f with_cmo %0.3f", real'(solo) / window,
           real'(shared) / window);
  loss = real'(solo - shared) / real'(window);
  metric("cmo_bank_slots_lost_per_cycle", loss, 0.125, 1);
endtask

// An operation that meets a dirty line whose eviction still waits for a write-back buffer, by
// address, by set and way or over everything. Bank 0's pending-write table is kept full by
// write-backs held at B, and the fill of the evicting miss is held so that the way stays empty.
// The held write responses are released only after the last step, with AW held, so that DONE
// before the victim's write-back meets stale memory in the model's check.
task automatic test_cmo_evicting();
  cmo_by_e by = cmo_by_e'(arg_int("cmo_by", 0));
  cmo_op_e op = cmo_op_e'(arg_int("cmo_op", 0));
  int set = 1;
  int other = 2;
  int pend = 2 * Cfg.wbufs;
  line_addr_t target = line_at(0, set, 6000);
  line_addr_t miss = line_at(0, set, 6001);
  line_addr_t dirty[$];
  line_addr_t in_way[$];
  int written = 0;
  int reached = 0;
  int t;
  int t_miss;
  logic [31:0] status;
  longint start;
  longint took;
  string what = $sformatf("%s by %s of an evicting line", op_name(op), by.name());

  for (int c = 0; c < Cores; c++) l1[c].keep_shared_pct = 100;

  // core 1 allocates only in way 0, so its miss evicts the target from there
  setup_port_part(1, 1);
  apb_write(RegPartWays + 12'h4, 32'h1);
  t = l1[1].store(target, 1, random_word());
  wait_op(1, t);
  wait_quiet(2000);

  // fill the table, then let lines shared by cores 2 and 3 take the set
  mem.hold_b = 1;
  for (int k = 0; k < pend; k++) begin
    dirty.push_back(line_at(0, other, 6100 + k));
    t = l1[2].store(dirty[k], 2, random_word());
    wait_op(2, t);
  end
  for (int k = 0; k < 8 * Cfg.ways && written < pend && !abort; k++) begin
    line_addr_t shared = line_at(0, other, 6200 + k);
    t = l1[2].load(shared, 0);
    wait_op(2, t);
    t = l1[3].load(shared, 0);
    wait_op(3, t);
    expect_true(l1[2].state_of(shared) == L1_S && l1[3].state_of(shared) == L1_S, $sformatf(
                "%s: setup line 0x%09h is not shared by cores 2 and 3", what, shared));
    wait_cycles(20);
    written = 0;
    foreach (dirty[j]) written += count_lines(mem.aw_seen, dirty[j]);
  end

  // the target's victim snoop and write-back wait for a buffer, which needs a free entry
  mem.hold_rd_line[miss] = 1;
  t_miss = l1[1].load(miss, 0);
  wait_cycles(500);
  if (l1[1].state_of(target) == L1_M && written == pend && count_lines(mem.aw_seen, target) == 0 &&
      !l1[1].done(t_miss)) begin
    reached = 1;
  end
  expect_true(reached == 1, $sformatf(
              "%s: setup has %0d of %0d write-backs held and the target in %s with %0d writes",
              what, written, pend, state_name(l1[1].state_of(target)),
              count_lines(mem.aw_seen, target)));

  // The steps end while the table is full, and the held responses are released after that.
  // The target's victim snoop comes during the operation, so the model takes it as racing,
  // which still checks memory for every line that no core wrote meanwhile.
  mem.hold_aw = 1;
  case (by)
    CMO_BY_ADDR: cmo_by_line(op, target, 1);
    CMO_BY_SET_WAY: begin
      in_way.push_back(target);
      cmo_write_addr(set_way_value(0, set, 0), cmo_addr_hi);
      cmo.start_lines(op, in_way, 1);
      cmo_write_ctrl(op, CMO_BY_SET_WAY, 0);
    end
    default: cmo_by_all(op, 1);
  endcase
  wait_cycles((by == CMO_BY_ALL) ? cmo_all_min_cycles + 1000 : 1000);
  apb_read(RegCmoStatus, status);
  expect_true(status[0], $sformatf(
              "%s: CMO_STATUS reads %08h while the write-backs pending at the end are held", what,
              status));
  mem.hold_b = 0;

  // DONE now has to wait for the target's write-back, which AW holds
  start = cycle;
  while (status[0] && cycle - start < 2000 && !abort) apb_read(RegCmoStatus, status);
  expect_true(status[0], $sformatf(
              "%s: CMO_STATUS reads %08h while the target's write-back is held at AW", what,
              status));
  if (!status[0]) begin
    cmo_wait(100, 0, 0, took);
    if (!abort) cmo.finish();
  end
  mem.hold_aw = 0;
  if (status[0]) begin
    cmo_wait(20000, 0, 0, took);
    if (!abort) cmo.finish();
  end
  expect_true(count_lines(mem.aw_seen, target) == 1, $sformatf(
              "%s: target written %0d times, expected once", what,
              count_lines(mem.aw_seen, target)));

  mem.hold_rd_line.delete(miss);
  wait_op(1, t_miss);
  wait_quiet(20000);
  report_case("maintenance_met_evicting_dirty_line", reached, 1);
endtask

// A CLEAN_INV by ADDR step waits on the MSHR of core 0's ReadUnique, and core 3's ReadShared
// waits behind it. After core 0's grant the step takes the entry over, and core 3 must still
// be answered, with core 0's data.
task automatic test_cmo_takeover();
  line_addr_t line = line_at(0, 3, 6300);
  logic [63:0] value = random_word();
  int reached = 0;
  int t;
  int t_owner;
  int t_reader;
  int reads;
  longint took;

  for (int c = 0; c < Cores; c++) l1[c].keep_shared_pct = 100;
  for (int c = 1; c <= 2; c++) begin
    t = l1[c].load(line, 4);
    wait_op(c, t);
  end
  expect_true(l1[1].state_of(line) == L1_S && l1[2].state_of(line) == L1_S,
              "takeover: setup line is not shared by cores 1 and 2");
  wait_quiet(2000);

  // the snoops of the ReadUnique are held, so the step and the read queue behind its entry
  l1[1].snp_hold = 1;
  l1[2].snp_hold = 1;
  t_owner = l1[0].store(line, 4, value);
  wait_cycles(100);
  cmo_by_line(CMO_CLEAN_INV, line, 1);
  wait_cycles(100);
  t_reader = l1[3].load(line, 4);
  wait_cycles(100);
  if (!l1[0].done(t_owner) && !l1[3].done(t_reader) && l1[1].snp_buf.size() > 0 &&
      l1[2].snp_buf.size() > 0) begin
    reached = 1;
  end
  expect_true(reached == 1, "takeover: the ReadUnique's snoops are not held with the step and the read queued");
  l1[1].snp_hold = 0;
  l1[2].snp_hold = 0;

  wait_op(0, t_owner);
  wait_op(3, t_reader);
  expect_load(3, t_reader, value, 0, "takeover: core 3 read behind the maintenance step");
  cmo_wait(20000, 0, 0, took);
  if (!abort) cmo.finish();
  wait_quiet(20000);
  report_case("maintenance_takeover_with_line_waiters", reached, 1);
endtask

// A core write-back answered SLVERR while an operation is BUSY leaves ERROR clear, and a
// maintenance write-back answered DECERR sets it
task automatic test_cmo_wb_cause();
  line_addr_t evicted = line_at(0, 3, 6400);
  line_addr_t evicting = line_at(0, 3, 6401);
  line_addr_t absent = line_at(0, 0, 6402);
  line_addr_t cleaned = line_at(Cfg.banks - 1, 1, 6403);
  logic [31:0] status;
  logic [31:0] error_status;
  longint took;
  int reached = 0;
  int t;

  // core 2 allocates only in way 1, so its second store evicts the first line
  setup_port_part(2, 2);
  apb_write(RegPartWays + 12'h8, 32'h2);
  t = l1[2].store(evicted, 0, random_word());
  wait_op(2, t);
  wait_quiet(2000);
  snapshot_line(evicted);

  mem.force_wr_resp[evicted] = 2'b10;
  mem.hold_b = 1;
  t = l1[2].store(evicting, 0, random_word());
  wait_op(2, t);
  wait_cycles(100);
  expect_writes(evicted, 1, "core write-back during an operation");

  // the operation ends after the held write-back, which is pending when its only step ends
  cmo_by_line(CMO_CLEAN, absent, 0);
  wait_cycles(500);
  apb_read(RegCmoStatus, status);
  if (status[0]) reached = 1;
  expect_true(reached == 1, $sformatf(
              "core write-back during an operation: CMO_STATUS reads %08h before B", status));
  mem.hold_b = 0;
  cmo_wait(20000, 0, 0, took);
  if (abort) return;
  cmo.finish();
  apb_read(RegErrStatus, error_status);
  expect_true(error_status[8] && error_status[2:0] == 3'(ERR_WB_RESP) &&
              error_status[16+int'(ERR_WB_RESP)] && !error_status[16+int'(ERR_CMO)], $sformatf(
              "core write-back error during an operation: ERR_STATUS reads %08h", error_status));
  expect_error_address(40'(evicted) << LineOffsetBits, "core write-back error during an operation");
  clear_error_status();

  // a maintenance write-back error still sets ERROR
  t = l1[1].store(cleaned, 1, random_word());
  wait_op(1, t);
  wait_quiet(2000);
  snapshot_line(cleaned);
  mem.force_wr_resp[cleaned] = 2'b11;
  cmo_by_line(CMO_CLEAN, cleaned, 0);
  cmo_wait(20000, 1, 0, took);
  if (abort) return;
  expect_writes(cleaned, 1, "maintenance write-back error");
  cmo.finish();
  apb_read(RegErrStatus, error_status);
  expect_true(error_status[8] && error_status[16+int'(ERR_WB_RESP)] &&
              error_status[16+int'(ERR_CMO)], $sformatf(
              "maintenance write-back error: ERR_STATUS reads %08h", error_status));
  clear_error_status();

  apb_write(RegFailedWrClear, 32'h1);
  model.clear_failed_tables();
  wait_quiet(20000);
  report_case("core_write_back_error_during_maintenance", reached, 1);
endtask

function automatic bit snoop_held(int core, line_addr_t line);
  foreach (l1[core].snp_buf[i]) if (l1[core].snp_buf[i].snp.line == line) return 1;
  return 0;
endfunction

function automatic bit request_sent(int core, line_addr_t line);
  svl2_tb_txn t = l1[core].line_rec(line).txn;
  return t != null && t.sent;
endfunction

task automatic wait_sent(int core, line_addr_t line, int limit);
  int waited = 0;
  while (!request_sent(core, line) && waited < limit && !abort) begin
    @(posedge clk);
    waited++;
  end
endtask

// Core 1's ReadUnique of line A waits for core 0's answer to its SnpInv, so its MSHR pins way
// 0, the only way of partition 1. Core 2's miss of partition 1 waits for that MSHR, and a
// maintenance step by address on A meets A's line lock while the miss waits.
task automatic test_cmo_pinned();
  cmo_op_e op = cmo_op_e'(arg_int("cmo_op", 0));
  int gap = arg_int("pinned_gap", 12);
  int set = 1;
  line_addr_t line_a = line_at(0, set, 'h12000);
  line_addr_t line_b = line_at(0, set, 'h12001);
  line_addr_t lines[$];
  logic [31:0] status;
  longint took;
  int reached = 0;
  int waited = 0;
  int t;
  int t_owner;
  int t_pinned;
  string what = $sformatf("%s by ADDR beside a pinned miss", op_name(op));

  // partition 1 allocates only in way 0, and lines of partition 0 fill the rest of the set
  apb_write(RegPartWays + 12'h4, 32'h1);
  for (int k = 0; k < Cfg.ways - 1; k++) begin
    lines.push_back(line_at(0, set, 'h12010 + k));
    load_and_evict(3, lines[k]);
  end
  wait_quiet(2000);

  // core 0 takes A in E as partition 1 and makes it M
  set_part(0, 1);
  t = l1[0].load(line_a, 0);
  set_part(0, -1);
  wait_op(0, t);
  expect_true(l1[0].state_of(line_a) == L1_E, {what, ": line A is not granted E"});
  t = l1[0].store(line_a, 1, random_word());
  wait_op(0, t);

  l1[0].snp_hold = 1;
  t_owner = l1[1].store(line_a, 2, random_word());
  while (!snoop_held(0, line_a) && waited < 2000 && !abort) begin
    @(posedge clk);
    waited++;
  end

  set_part(2, 1);
  t_pinned = l1[2].load(line_b, 0);
  set_part(2, -1);
  wait_sent(2, line_b, 2000);
  wait_cycles(gap);

  cmo_by_line(op, line_a, 1, 2);
  if (snoop_held(0, line_a) && !l1[1].done(t_owner) && !l1[2].done(t_pinned) &&
      !l1[2].line_rec(line_b).txn.retried && count_lines(mem.ar_seen, line_b) == 0) begin
    reached = 1;
  end
  expect_true(reached == 1, $sformatf(
              "%s: core 0 %s the snoop of A, core 1 %s, B is %s with %0d reads", what,
              pick(snoop_held(0, line_a), "holds", "has answered"),
              pick(l1[1].done(t_owner), "has its grant", "waits"),
              pick(l1[2].done(t_pinned), "granted", "waiting"), count_lines(mem.ar_seen, line_b)));

  // the step and B both wait for the transaction on A
  wait_cycles(100);
  apb_read(RegCmoStatus, status);
  expect_true(status[0], $sformatf(
              "%s: CMO_STATUS reads %08h while the transaction on A waits for core 0", what,
              status));
  expect_true(!l1[2].done(t_pinned) && count_lines(mem.ar_seen, line_b) == 0, {
              what, ": B read before the transaction that pins its way ended"});
  l1[0].snp_hold = 0;

  wait_op(1, t_owner);
  wait_op(2, t_pinned);
  cmo_wait(20000, 0, 0, took);
  if (abort) return;
  wait_quiet(20000);
  if (op != CMO_INV) begin
    expect_true(cmo.memory_current(model.get(line_a)), {
                what, ": memory does not hold the newest data of A"});
  end
  cmo.finish();

  // B took way 0 from A, and the end checks read every line of the set
  read_back(line_a, 1, what);
  lines.push_back(line_a);
  lines.push_back(line_b);
  l1[0].footprint = lines;
  report_case("maintenance_step_beside_pinned_miss", reached, 1);
endtask

// the way masks, the ways where misses of one-way partitions placed lines of the set, and the
// last memory read of each line of the set
logic [15:0] pinned_masks[NumParts];
int pinned_way_of[line_addr_t];
longint pinned_last_read[line_addr_t];
bit pinned_in_set[line_addr_t];
int pinned_reads_seen;
bit pinned_running;
bit snoop_delays;

function automatic int single_way(logic [15:0] mask);
  return ($countones(mask) == 1) ? $clog2(mask) : -1;
endfunction

// a fill in any way of the mask may have displaced a line whose way was known
function automatic void forget_ways(logic [15:0] mask);
  line_addr_t known[$];
  foreach (pinned_way_of[line]) if (mask[pinned_way_of[line]]) known.push_back(line);
  foreach (known[i]) pinned_way_of.delete(known[i]);
endfunction

// the fill goes into a way allowed to one of the requests sent for the line
function automatic void note_reads();
  while (pinned_reads_seen < mem.ar_seen.size()) begin
    line_addr_t line = mem.ar_seen[pinned_reads_seen];
    svl2_tb_line rec;
    logic [15:0] mask = '0;
    pinned_reads_seen++;
    if (!pinned_in_set.exists(line)) continue;
    rec = model.get(line);
    pinned_last_read[line] = cycle;
    pinned_way_of.delete(line);
    for (int c = 0; c < Cores; c++) begin
      if (rec.pending_sent[c]) mask |= pinned_masks[rec.pending_part[c]];
    end
    if (mask == '0) mask = '1;
    forget_ways(mask);
    if (single_way(mask) >= 0) pinned_way_of[line] = single_way(mask);
  end
endfunction

task automatic track_reads();
  while (pinned_running) begin
    @(posedge clk);
    note_reads();
  end
endtask

// any other use of the line shows that a miss of it may not be what holds the request
function automatic bit line_in_use(int requester, line_addr_t line);
  for (int c = 0; c < Cores; c++) begin
    if (snoop_held(c, line) || l1[c].state_of(line) != L1_I) return 1;
    if (c != requester && l1[c].busy(line)) return 1;
  end
  return 0;
endfunction

function automatic bit under_transaction(line_addr_t line);
  for (int c = 0; c < Cores; c++) begin
    svl2_tb_txn t = l1[c].line_rec(line).txn;
    foreach (l1[c].snp_buf[i]) begin
      if (l1[c].snp_buf[i].snp.line == line && !l1[c].snp_buf[i].snp.id.victim) return 1;
    end
    if (t != null && is_read_class(t.op) && t.sent && cycle - t.last_sent >= 8 &&
        !(t.retried && t.retry_at >= t.last_sent)) begin
      return 1;
    end
  end
  return 0;
endfunction

// a read of a one-way partition, not answered and not sent to memory, while another
// transaction works on the line known to be in its way
function automatic bit pinned_wait_seen(output line_addr_t holder, output int way);
  holder = '0;
  way = -1;
  for (int c = 0; c < Cores; c++) begin
    foreach (l1[c].txns[id]) begin
      svl2_tb_txn t = l1[c].txns[id];
      int w;
      if (!is_read_class(t.op) || !t.sent || !pinned_in_set.exists(t.line)) continue;
      w = single_way(pinned_masks[t.sent_part]);
      if (w < 0 || cycle - t.last_sent < 16 || (t.retried && t.retry_at >= t.last_sent)) continue;
      if (pinned_last_read.exists(t.line) && pinned_last_read[t.line] >= t.last_sent) continue;
      if (pinned_way_of.exists(t.line) || line_in_use(c, t.line)) continue;
      foreach (pinned_way_of[line]) begin
        if (pinned_way_of[line] == w && under_transaction(line)) begin
          holder = line;
          way = w;
          return 1;
        end
      end
    end
  end
  return 0;
endfunction

task automatic delay_snoops(int core, int pct, int longest);
  while (pinned_running && !abort) begin
    if (snoop_delays && chance(pct)) begin
      l1[core].snp_hold = 1;
      wait_cycles($urandom_range(longest, 1));
      l1[core].snp_hold = 0;
    end
    wait_cycles($urandom_range(32, 1));
  end
  l1[core].snp_hold = 0;
endtask

// Four cores on a few lines of one set, with one- and two-way partitions and snoop answers
// held at random. Maintenance operations by address or by set and way on the set follow one
// another, each started when a miss of a one-way partition is seen waiting beside a
// transaction in its way, or after a while without one.
task automatic test_cmo_pinned_random();
  int cycles = arg_int("cycles", 20000);
  int look = arg_int("look", 800);
  int ops_mask = arg_int("ops", 7);
  int bank = $urandom_range(Cfg.banks - 1, 0);
  int set = $urandom_range(Cfg.sets - 1, 0);
  int count = $urandom_range(arg_int("max_lines", 20), arg_int("min_lines", 8));
  int span = (Cfg.ways < 4) ? Cfg.ways : 4;
  int two_way = arg_int("two_way", 20);
  int rounds = 0;
  int beside = 0;
  int on_way = 0;
  longint start;
  line_addr_t lines[$];

  for (int k = 0; k < count; k++) begin
    lines.push_back(line_at(bank, set, 'h13000 + k));
    pinned_in_set[lines[k]] = 1;
  end

  // partitions 1 to 4 take one way each and 5 to 7 one or two, and the requests name them;
  // partition 0 keeps every way for the end checks
  pinned_masks[0] = 16'((1 << Cfg.ways) - 1);
  for (int p = 1; p < NumParts; p++) begin
    int first = (p <= span) ? p - 1 : $urandom_range(span - 1, 0);
    int second = (p <= span || !chance(two_way)) ? first : (first + 1) % span;
    pinned_masks[p] = 16'((1 << first) | (1 << second));
    apb_write(RegPartWays + 12'(4 * p), 32'(pinned_masks[p]));
  end
  $display("cmo_pinned_random: bank %0d set %0d, %0d lines, ways %p", bank, set, count,
           pinned_masks);
  for (int c = 0; c < Cores; c++) begin
    l1[c].footprint = lines;
    l1[c].part_pool.delete();
    for (int p = 1; p < NumParts; p++) l1[c].part_pool.push_back(part_id_t'(p));
    l1[c].random_part_pct = arg_int("part_pct", 100);
  end

  pinned_running = 1;
  pinned_reads_seen = mem.ar_seen.size();
  fork
    track_reads();
  join_none
  for (int c = 0; c < Cores; c++) begin
    fork
      automatic int core = c;
      delay_snoops(core, arg_int("hold_pct", 30), arg_int("hold_max", 200));
    join_none
  end

  start = cycle;
  while (cycle - start < cycles && !abort) begin
    cmo_op_e op;
    bit by_way = chance(50);
    int part = $urandom_range(NumParts - 1, 0);
    int waited = 0;
    int way;
    int way_now;
    bit found;
    line_addr_t holder;
    line_addr_t holder_now;
    line_addr_t targets[$];
    longint took;
    do op = cmo_op_e'($urandom_range(2, 0)); while (!ops_mask[int'(op)]);
    for (int c = 0; c < Cores; c++) begin
      l1[c].op_pct = arg_int("op", 40);
      l1[c].store_pct = arg_int("store", 50);
      l1[c].unique_pct = arg_int("unique", 20);
      l1[c].drop_pml = arg_int("drop", 40);
    end
    snoop_delays = 1;
    wait_cycles($urandom_range(200, 20));

    found = pinned_wait_seen(holder, way);
    while (!found && waited < look && !abort) begin
      @(posedge clk);
      waited++;
      found = pinned_wait_seen(holder, way);
    end
    if (!found || chance(25)) begin
      holder = lines[$urandom_range(count - 1, 0)];
      way = chance(80) ? $urandom_range(span - 1, 0) : $urandom_range(Cfg.ways - 1, 0);
    end

    // an INV or CLEAN_INV may leave a way empty
    if (by_way) begin
      cmo_write_addr(set_way_value(bank, set, way), cmo_addr_hi);
      cmo.start_set(op, bank, set, 1);
      if (op != CMO_CLEAN) forget_ways(16'(1 << way));
    end else begin
      logic [39:0] addr = 40'(holder) << LineOffsetBits;
      cmo_write_addr(addr[31:0], {24'h0, addr[39:32]});
      targets.push_back(holder);
      cmo.start_lines(op, targets, 1);
      if (op != CMO_CLEAN) pinned_way_of.delete(holder);
    end
    if (pinned_wait_seen(holder_now, way_now)) begin
      beside++;
      if (by_way ? way_now == way : holder_now == holder) on_way++;
    end
    cmo_write_ctrl(op, by_way ? CMO_BY_SET_WAY : CMO_BY_ADDR, part);
    rounds++;
    cmo_wait(40000, 0, 0, took);
    if (abort) return;

    // The model checks memory after a CLEAN or CLEAN_INV by address, so the traffic drains
    // first and every write-back of the period reaches memory. The model checks no data after
    // the other operations, which are closed at once while the traffic goes on.
    if (!by_way && op != CMO_INV) begin
      wait_cycles($urandom_range(100, 0));
      stop_traffic();
      snoop_delays = 0;
      wait_quiet(30000);
    end
    cmo.finish();
  end
  stop_traffic();
  snoop_delays = 0;
  wait_quiet(30000);
  pinned_running = 0;
  for (int c = 0; c < Cores; c++) l1[c].random_part_pct = 0;
  report_case("maintenance_beside_pinned_miss", beside, rounds);
  report_case("maintenance_step_on_pinned_way", on_way, rounds);
endtask

// Core 0's ReadUnique of line A takes m0 and snoops cores 1 and 2, a CLEAN_INV step and core 3's
// ReadShared of A queue on m0, and the step takes m0 over. Core 1's miss of partition 1, whose
// only way is A's way, then waits for m0. Core 3's read needs a transaction of its own when m0
// replays it, so it must queue behind core 1's miss, whose read goes to memory first.
task automatic test_cmo_pinned_takeover();
  line_addr_t line_a = line_at(0, 3, 'h6500);
  line_addr_t line_b = line_at(0, 3, 'h6501);
  int reached = 0;
  int t;
  int t_owner;
  int t_reader;
  int t_pinned;
  int first_read;
  int index_a;
  int index_b;
  longint took;

  apb_write(RegPartWays + 12'h4, 32'h1);
  for (int c = 0; c < Cores; c++) l1[c].keep_shared_pct = 100;
  for (int c = 1; c <= 2; c++) begin
    t = l1[c].load(line_a, 4);
    wait_op(c, t);
  end
  wait_quiet(2000);

  l1[1].snp_hold = 1;
  l1[2].snp_hold = 1;
  t_owner = l1[0].store(line_a, 4, random_word());
  wait_cycles(100);
  cmo_by_line(CMO_CLEAN_INV, line_a, 1);
  wait_cycles(100);
  t_reader = l1[3].load(line_a, 4);
  wait_cycles(100);

  // the step takes m0 over after core 0's grant, and core 0 holds the step's SnpInv
  l1[0].snp_hold = 1;
  l1[1].snp_hold = 0;
  l1[2].snp_hold = 0;
  wait_op(0, t_owner);
  t = 0;
  while (!snoop_held(0, line_a) && t < 2000 && !abort) begin
    @(posedge clk);
    t++;
  end
  first_read = mem.ar_seen.size();
  set_part(1, 1);
  t_pinned = l1[1].load(line_b, 0);
  set_part(1, -1);
  wait_sent(1, line_b, 2000);
  wait_cycles(100);
  if (snoop_held(0, line_a) && !l1[3].done(t_reader) && !l1[1].done(t_pinned) &&
      count_lines(mem.ar_seen, line_b) == 0) begin
    reached = 1;
  end
  expect_true(reached == 1, "pinned takeover: the step's snoop, core 3's read and the pinned miss are not all waiting");
  l1[0].snp_hold = 0;

  wait_op(3, t_reader);
  wait_op(1, t_pinned);
  index_a = -1;
  index_b = -1;
  for (int k = first_read; k < mem.ar_seen.size(); k++) begin
    if (mem.ar_seen[k] == line_a && index_a < 0) index_a = k;
    if (mem.ar_seen[k] == line_b && index_b < 0) index_b = k;
  end
  $display("pinned takeover: read of B at %0d, read of A at %0d", index_b, index_a);
  expect_true(index_b >= 0 && index_a >= 0 && index_b < index_a,
              "pinned takeover: core 3's read of A went to memory before the pinned miss of B");
  cmo_wait(20000, 0, 0, took);
  if (!abort) cmo.finish();
  wait_quiet(20000);
  report_case("maintenance_entry_with_pinned_waiter", reached, 1);
endtask

task automatic run_cmo_test(input string name, output bit found);
  found = 1;
  case (name)
    "cmo_cases": test_cmo_cases();
    "cmo_errors": test_cmo_errors();
    "cmo_walk": test_cmo_walk();
    "cmo_reset": test_cmo_reset();
    "cmo_race": test_cmo_race();
    "cmo_quota": test_cmo_quota();
    "cmo_token": test_cmo_token();
    "cmo_rate": test_cmo_rate();
    "cmo_evicting": test_cmo_evicting();
    "cmo_takeover": test_cmo_takeover();
    "cmo_wb_cause": test_cmo_wb_cause();
    "cmo_pinned": test_cmo_pinned();
    "cmo_pinned_random": test_cmo_pinned_random();
    "cmo_pinned_takeover": test_cmo_pinned_takeover();
    default: found = 0;
  endcase
endtask
