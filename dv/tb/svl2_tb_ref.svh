typedef class svl2_tb_cmo;
typedef class svl2_tb_io_ref;

class svl2_tb_memory;
  line_data_t image[line_addr_t];

  function line_data_t read(line_addr_t line);
    if (image.exists(line)) return image[line];
    return initial_line(line);
  endfunction

  function void write(line_addr_t line, line_data_t data);
    image[line] = data;
  endfunction
endclass

class svl2_tb_line;
  line_addr_t line;
  line_data_t data;
  line_poison_t poison;
  bit unknown;
  bit lost_failure;
  l1_state_e state[MaxCores];
  presence_e presence[MaxCores];
  longint absent_since[MaxCores];
  bit exclusive[MaxCores];
  bit pending[MaxCores];
  bit pending_sent[MaxCores];
  bit filled_for[MaxCores];
  req_op_e pending_op[MaxCores];
  part_id_t pending_part[MaxCores];
  longint pending_last_sent[MaxCores];

  function new(line_addr_t line_addr, line_data_t init_data);
    line = line_addr;
    data = init_data;
    poison = '0;
    for (int c = 0; c < MaxCores; c++) begin
      state[c] = L1_I;
      presence[c] = PRES_ABSENT;
      absent_since[c] = -1;
      exclusive[c] = 0;
      pending[c] = 0;
      pending_sent[c] = 0;
      filled_for[c] = 0;
    end
  endfunction
endclass

class svl2_tb_ref;
  int cores;
  int banks;
  int failed_entries;
  longint now;
  int errors;
  int max_errors = 20;
  bit verbose;
  bit quiet_maintenance;
  svl2_tb_memory memory;
  svl2_tb_line lines[line_addr_t];
  svl2_tb_cmo cmo;
  svl2_tb_io_ref io;

  // partition accounting
  part_id_t port_part[MaxCores];
  longint miss_count[NumParts];
  longint miss_unattributed;
  longint retry_count[NumParts];
  longint credit_count[NumParts];
  longint credit_wait_max[NumParts];

  // the partition whose miss allocated each line, and how lines were seen to leave
  part_id_t alloc_part[line_addr_t];
  longint evictions[NumParts];
  longint refills[NumParts];

  // misses in flight per bank and partition, from AR to the last R beat, against PART_MSHR.MAX
  int mshrs;
  part_id_t read_part[line_addr_t];
  int reads_out[MaxBanks][NumParts];
  int reads_peak[MaxBanks][NumParts];
  int ceiling[NumParts];
  int ceiling_before[NumParts];
  longint ceiling_since[NumParts];
  int ceiling_grace = 4000;
  bit error_seen[8];
  int first_error_types[$];

  // failed-write tables, per bank
  bit failed_table[line_addr_t];
  int failed_count[MaxBanks];
  bit failed_overflow;

  // event counters that directed tests read back
  longint stat[string];

  function new(int num_cores, int num_banks, int num_failed, svl2_tb_memory mem);
    cores = num_cores;
    banks = num_banks;
    failed_entries = num_failed;
    memory = mem;
    for (int c = 0; c < MaxCores; c++) port_part[c] = '0;
    mshrs = 1 << MaxMshrIdBits;
    for (int p = 0; p < NumParts; p++) begin
      ceiling[p] = mshrs;
      ceiling_before[p] = mshrs;
      ceiling_since[p] = 0;
    end
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= max_errors) $display("[%0d] ERROR %s", now, msg);
  endfunction

  function void note(string msg);
    if (verbose) $display("[%0d] %s", now, msg);
  endfunction

  // +trace_line=<hex line address> prints every event of that line
  bit trace_on;
  line_addr_t trace_line;

  function void trace(line_addr_t line, string msg);
    if (trace_on && line == trace_line) $display("[%0d] TRACE line 0x%09h %s", now, line, msg);
  endfunction

  function void count(string name);
    if (stat.exists(name)) stat[name]++;
    else stat[name] = 1;
  endfunction

  function longint get_stat(string name);
    if (stat.exists(name)) return stat[name];
    return 0;
  endfunction

  function int bank_of(line_addr_t line);
    return (banks > 1) ? int'(line[0]) : 0;
  endfunction

  function svl2_tb_line get(line_addr_t line);
    if (!lines.exists(line)) lines[line] = new(line, memory.read(line));
    return lines[line];
  endfunction

  // reset drops every copy and transaction; memory keeps what was written
  function void reset();
    lines.delete();
    if (cmo != null) cmo.reset();
    failed_table.delete();
    for (int b = 0; b < MaxBanks; b++) failed_count[b] = 0;
    failed_overflow = 0;
    for (int p = 0; p < NumParts; p++) begin
      miss_count[p] = 0;
      retry_count[p] = 0;
      credit_count[p] = 0;
      credit_wait_max[p] = 0;
      evictions[p] = 0;
      refills[p] = 0;
      ceiling[p] = mshrs;
      ceiling_before[p] = mshrs;
      for (int b = 0; b < MaxBanks; b++) begin
        reads_out[b][p] = 0;
        reads_peak[b][p] = 0;
      end
    end
    for (int c = 0; c < MaxCores; c++) port_part[c] = '0;
    alloc_part.delete();
    read_part.delete();
    miss_unattributed = 0;
    for (int t = 0; t < 8; t++) error_seen[t] = 0;
  endfunction

  function void set_mshrs(int n);
    mshrs = n;
    for (int p = 0; p < NumParts; p++) begin
      ceiling[p] = n;
      ceiling_before[p] = n;
    end
  endfunction

  // a lowered ceiling binds new misses only, so MSHRs taken before the write may still be
  // issued for a while; the old ceiling stays in force for ceiling_grace cycles
  function void set_ceiling(int part, int max, bit drained = 0);
    ceiling_before[part] = (now - ceiling_since[part] < ceiling_grace &&
                            ceiling_before[part] > ceiling[part]) ? ceiling_before[part] :
        ceiling[part];
    if (drained) ceiling_before[part] = max;
    ceiling[part] = max;
    ceiling_since[part] = now;
  endfunction

  function int ceiling_now(int part);
    if (now - ceiling_since[part] < ceiling_grace && ceiling_before[part] > ceiling[part])
      return ceiling_before[part];
    return ceiling[part];
  endfunction

  function void reset_peaks();
    for (int b = 0; b < MaxBanks; b++) begin
      for (int p = 0; p < NumParts; p++) reads_peak[b][p] = reads_out[b][p];
    end
  endfunction

  function void error_event(err_type_e kind);
    error_seen[int'(kind)] = 1;
  endfunction

  function string where(int core, line_addr_t line);
    return $sformatf("core %0d line 0x%09h", core, line);
  endfunction

  // golden comparison of one grant or load
  function void check_data(int core, line_addr_t line, line_data_t data, line_poison_t poison,
                           string what);
    svl2_tb_line rec = get(line);
    if (io != null) io.resolve(line, data, poison, 1);
    if (rec.unknown) begin
      // the failed-write entry was lost, so either outcome is allowed once
      rec.unknown = 0;
      rec.data = data;
      rec.poison = poison;
      count("unknown_adopted");
      return;
    end
    if (poison !== rec.poison) begin
      fail($sformatf("%s %s: poison %02h, expected %02h", what, where(core, line), poison,
                     rec.poison));
      return;
    end
    for (int w = 0; w < WordsPerLine; w++) begin
      if (!rec.poison[w] && data[w*64+:64] !== rec.data[w*64+:64]) begin
        fail($sformatf("%s %s word %0d: data %016h, expected %016h", what, where(core, line), w,
                       data[w*64+:64], rec.data[w*64+:64]));
        return;
      end
    end
  endfunction

  function void check_load(int core, line_addr_t line, int word, logic [63:0] data,
                           bit poison);
    svl2_tb_line rec = get(line);
    count("loads");
    if (rec.state[core] == L1_I) fail($sformatf("load %s from state I", where(core, line)));
    if (rec.unknown) return;
    if (poison !== rec.poison[word]) begin
      fail($sformatf("load %s word %0d: poison %0b, expected %0b", where(core, line), word,
                     poison, rec.poison[word]));
    end else if (!poison && data !== rec.data[word*64+:64]) begin
      fail($sformatf("load %s word %0d: %016h, expected %016h", where(core, line), word, data,
                     rec.data[word*64+:64]));
    end
    if (poison) count("poisoned_loads");
  endfunction

  function void on_store(int core, line_addr_t line, int word, logic [7:0] mask,
                         logic [63:0] value);
    svl2_tb_line rec = get(line);
    line_data_t old_data = rec.data;
    count("stores");
    trace(line, $sformatf("core %0d stores word %0d mask %02h", core, word, mask));
    if (rec.state[core] != L1_E && rec.state[core] != L1_M) begin
      fail($sformatf("store %s in state %s", where(core, line), state_name(rec.state[core])));
    end
    for (int c = 0; c < cores; c++) begin
      if (c != core && rec.state[c] != L1_I) begin
        fail($sformatf("single writer: store %s while core %0d holds %s", where(core, line), c,
                       state_name(rec.state[c])));
      end
    end
    rec.state[core] = L1_M;
    rec.data[word*64+:64] = merge_word(rec.data[word*64+:64], value, mask);
    if (mask == FullWordMask) rec.poison[word] = 1'b0;
    if (cmo != null) cmo.on_store(line, old_data, rec.data);
    if (io != null) io.core_store(core, line, LineBytes'(mask) << (word * 8));
  endfunction

  function void set_state(int core, line_addr_t line, l1_state_e state);
    svl2_tb_line rec = get(line);
    rec.state[core] = state;
  endfunction

  function void on_request_start(int core, line_addr_t line, req_op_e op, bit part_valid,
                                 part_id_t part);
    svl2_tb_line rec = get(line);
    if (!is_read_class(op)) return;
    rec.pending[core] = 1;
    rec.pending_sent[core] = 0;
    rec.filled_for[core] = 0;
    rec.pending_op[core] = op;
    rec.pending_part[core] = part_valid ? part : port_part[core];
  endfunction

  function void on_request_sent(int core, line_addr_t line, req_op_e op, bit part_valid,
                                part_id_t part);
    svl2_tb_line rec = get(line);
    if (!is_read_class(op)) return;
    rec.pending_sent[core] = 1;
    rec.pending_last_sent[core] = now;
    rec.pending_part[core] = part_valid ? part : port_part[core];
  endfunction

  // grant type per request and directory state, single writer, presence
  function void on_grant(int core, svl2_tb_txn txn, rsp_op_e op, line_data_t data,
                         line_poison_t poison);
    svl2_tb_line rec = get(txn.line);
    bit others_present;
    bit others_long_absent;
    string what;
    others_present = 0;
    others_long_absent = 1;
    for (int c = 0; c < cores; c++) begin
      if (c == core) continue;
      if (rec.presence[c] == PRES_PRESENT) others_present = 1;
      // another requester may have been granted first, its grant still on its way
      if (rec.presence[c] != PRES_ABSENT || rec.absent_since[c] >= rec.pending_last_sent[core] ||
          rec.pending_sent[c])
        others_long_absent = 0;
    end
    what = $sformatf("%s grant for %s", op.name(), txn.op.name());
    count("grants");
    trace(txn.line, $sformatf("core %0d %s poison %02h", core, what, poison));

    case (txn.op)
      REQ_READ_SHARED: begin
        if (op == RSP_GRANT_E && others_present) begin
          fail($sformatf("%s %s while another core is present", what, where(core, txn.line)));
        end
        if (op == RSP_GRANT_S && others_long_absent) begin
          fail($sformatf("%s %s where no other core is present (E expected)", what,
                         where(core, txn.line)));
        end
        if (op == RSP_GRANT_E_DATALESS) fail($sformatf("%s %s", what, where(core, txn.line)));
      end
      REQ_READ_UNIQUE: begin
        if (op != RSP_GRANT_E) fail($sformatf("%s %s", what, where(core, txn.line)));
      end
      REQ_CLEAN_UNIQUE: begin
        if (txn.cu_lost && op != RSP_GRANT_E) begin
          fail($sformatf("%s %s after the requester lost its copy (data E expected)", what,
                         where(core, txn.line)));
        end
        if (!txn.cu_lost && op != RSP_GRANT_E_DATALESS) begin
          fail($sformatf("%s %s while the requester is present (dataless E expected)", what,
                         where(core, txn.line)));
        end
        if (txn.cu_lost) count("cu_lost_grants");
      end
      default: fail($sformatf("%s %s", what, where(core, txn.line)));
    endcase

    // single writer
    for (int c = 0; c < cores; c++) begin
      if (c == core) continue;
      if (op != RSP_GRANT_S && rec.state[c] != L1_I) begin
        fail($sformatf("single writer: %s %s while core %0d holds %s", what,
                       where(core, txn.line), c, state_name(rec.state[c])));
      end
      if (op == RSP_GRANT_S && (rec.state[c] == L1_E || rec.state[c] == L1_M)) begin
        fail($sformatf("single writer: %s %s while core %0d holds %s", what,
                       where(core, txn.line), c, state_name(rec.state[c])));
      end
    end

    if (rsp_has_data(op)) check_data(core, txn.line, data, poison, what);
    if (rsp_has_data(op) && poison != '0) count("poisoned_grants");
    rec.state[core] = (op == RSP_GRANT_S) ? L1_S : L1_E;
    rec.presence[core] = PRES_PRESENT;
    rec.exclusive[core] = (op != RSP_GRANT_S);
    rec.pending[core] = 0;
    rec.pending_sent[core] = 0;
  endfunction

  function void on_retry(int core, line_addr_t line, part_id_t part);
    count("retries");
    retry_count[part]++;
  endfunction

  function void on_credit(int core, int bank, part_id_t part, longint waited);
    credit_count[part]++;
    if (waited > credit_wait_max[part]) credit_wait_max[part] = waited;
  endfunction

  // a snoop must target a core the directory can hold, for a reason the links show
  function void on_snoop_arrive(int core, svl2_snp_t snp);
    svl2_tb_line rec = get(snp.line);
    bit reason;
    string what;
    what = $sformatf("%s (mshr %0d%s)", snp.op.name(), snp.id.mshr, snp.id.victim ? " victim" : "");
    count(snp.id.victim ? "victim_snoops" : "request_snoops");
    // a back-invalidation shows the line leaving the L2
    if (snp.id.victim && alloc_part.exists(snp.line)) begin
      evictions[alloc_part[snp.line]]++;
      alloc_part.delete(snp.line);
    end
    trace(snp.line, $sformatf("core %0d receives %s", core, what));
    if (banks > 1 && snp.id.bank != snp.line[0]) begin
      fail($sformatf("%s %s carries bank %0d", what, where(core, snp.line), snp.id.bank));
    end
    if (rec.presence[core] == PRES_ABSENT) begin
      fail($sformatf("%s %s, a core without a copy or grant since %0d", what,
                     where(core, snp.line), rec.absent_since[core]));
    end
    if (snp.id.victim) begin
      if (snp.op != SNP_INV) fail($sformatf("%s %s: victim snoops invalidate", what,
                                            where(core, snp.line)));
      if (cmo != null) cmo.on_victim_snoop(core, snp);
      return;
    end
    if (snp.op == SNP_SHARED && !rec.exclusive[core] && rec.presence[core] == PRES_PRESENT) begin
      fail($sformatf("%s %s, which is not the exclusive owner", what, where(core, snp.line)));
    end
    if (quiet_maintenance) return;
    reason = 0;
    for (int c = 0; c < cores; c++) begin
      if (c == core || !rec.pending_sent[c]) continue;
      if (snp.op == SNP_SHARED && rec.pending_op[c] == REQ_READ_SHARED) reason = 1;
      if (snp.op == SNP_INV && rec.pending_op[c] != REQ_READ_SHARED) reason = 1;
    end
    if (!reason && cmo != null) reason = cmo.explains_snoop(core, snp);
    if (io != null && io.snoop_reason(snp.line, snp.op)) reason = 1;
    if (!reason) fail($sformatf("%s %s without a request from another core that needs it", what,
                                where(core, snp.line)));
  endfunction

  function void on_snoop_answer(int core, line_addr_t line, snp_final_e final_state);
    svl2_tb_line rec = get(line);
    trace(line, $sformatf("core %0d answers %s", core, final_state.name()));
    rec.exclusive[core] = 0;
    if (final_state == FINAL_I) begin
      if (io != null) io.core_leaves(core, line);
      rec.state[core] = L1_I;
      if (rec.presence[core] != PRES_LEAVING) begin
        rec.presence[core] = PRES_ABSENT;
        rec.absent_since[core] = now;
      end
    end else begin
      rec.state[core] = L1_S;
    end
  endfunction

  function void on_write_request(int core, line_addr_t line);
    svl2_tb_line rec = get(line);
    trace(line, $sformatf("core %0d writes back or evicts, poison %02h", core, rec.poison));
    if (io != null) io.core_leaves(core, line);
    rec.state[core] = L1_I;
    if (rec.presence[core] == PRES_ABSENT) begin
      fail($sformatf("write request %s without a copy", where(core, line)));
    end
    rec.presence[core] = PRES_LEAVING;
  endfunction

  function void on_write_done(int core, line_addr_t line);
    svl2_tb_line rec = get(line);
    trace(line, $sformatf("core %0d write completed", core));
    rec.presence[core] = PRES_ABSENT;
    rec.absent_since[core] = now;
    rec.exclusive[core] = 0;
  endfunction

  // memory side
  function void on_mem_read(line_addr_t line);
    svl2_tb_line rec = get(line);
    line_data_t image;
    part_id_t part;
    int found;
    bit mixed;
    count("mem_reads");
    image = memory.read(line);
    if (cmo != null && cmo.may_discard(line) && !rec.unknown) begin
      rec.data = image;
      rec.poison = '0;
      count("maintenance_discard_fills");
      if (io != null) io.may_drop(line);
    end
    if (cmo != null) cmo.fill_seen(line);
    trace(line, $sformatf("memory read, failed-write entry %0b, unknown %0b", failed_table.exists(line), rec.unknown));

    // words poisoned by an unrecorded failure come back from memory
    if (rec.lost_failure) begin
      for (int w = 0; w < WordsPerLine; w++) begin
        if (rec.poison[w]) rec.data[w*64+:64] = image[w*64+:64];
      end
    end

    // a fill is issued only for a line that no cache holds, so memory must be current; poison
    // left by a failed fill and dropped clean, or by a cleared failed-write entry, is gone
    if (!rec.unknown && !failed_table.exists(line) && !rec.lost_failure) begin
      for (int w = 0; w < WordsPerLine; w++) begin
        if (rec.poison[w]) rec.data[w*64+:64] = image[w*64+:64];
      end
      rec.poison = '0;
      for (int w = 0; w < WordsPerLine; w++) begin
        if (!rec.poison[w] && image[w*64+:64] !== rec.data[w*64+:64]) begin
          fail($sformatf("memory read of line 0x%09h while memory is stale (word %0d %016h, expected %016h)",
                         line, w, image[w*64+:64], rec.data[w*64+:64]));
          break;
        end
      end
    end
    for (int c = 0; c < cores; c++) begin
      if (rec.state[c] != L1_I) begin
        fail($sformatf("memory read of line 0x%09h while core %0d holds %s", line, c,
                       state_name(rec.state[c])));
      end
    end

    // the miss is charged to the partition of the request that caused it
    found = 0;
    mixed = 0;
    for (int c = 0; c < cores; c++) begin
      if (!rec.pending_sent[c]) continue;
      if (found > 0 && rec.pending_part[c] != part) mixed = 1;
      part = rec.pending_part[c];
      rec.filled_for[c] = 1;
      found++;
    end
    if (io != null && io.fill_reason(line)) begin
      if (found > 0 && io.part != part) mixed = 1;
      part = io.part;
      found++;
    end

    // a line read again left the L2 without a back-invalidation
    if (alloc_part.exists(line)) begin
      refills[alloc_part[line]]++;
      alloc_part.delete(line);
    end
    if (found == 0) begin
      if (!quiet_maintenance) fail($sformatf("memory read of line 0x%09h without a request", line));
      miss_unattributed++;
    end else if (mixed) begin
      miss_unattributed++;
    end else begin
      int bank = bank_of(line);
      miss_count[part]++;
      alloc_part[line] = part;
      read_part[line] = part;
      reads_out[bank][part]++;
      if (reads_out[bank][part] > reads_peak[bank][part]) reads_peak[bank][part] = reads_out[bank][part];
      if (reads_out[bank][part] > ceiling_now(part)) begin
        fail($sformatf("partition %0d has %0d misses in flight in bank %0d, above its ceiling %0d (line 0x%09h)",
                       part, reads_out[bank][part], bank, ceiling_now(part), line));
      end
    end
  endfunction

  function void on_fill_done(line_addr_t line, logic [1:0] resp);
    svl2_tb_line rec = get(line);
    trace(line, $sformatf("fill done, resp %0d", resp));
    if (read_part.exists(line)) begin
      reads_out[bank_of(line)][read_part[line]]--;
      read_part.delete(line);
    end
    if (resp != 2'b00) begin
      rec.poison = '1;
      rec.unknown = 0;
      count("fill_errors");
      error_event(resp == 2'b10 ? ERR_FILL_SLVERR : ERR_FILL_DECERR);
      return;
    end
    // a line in the failed-write table is installed poisoned
    if (failed_table.exists(line)) begin
      rec.poison = '1;
      count("failed_line_fills");
    end else if (rec.lost_failure) begin
      // an unrecorded failure is filled from memory without poison, only its data is unknown
      rec.unknown = 1;
      rec.poison = '0;
      rec.lost_failure = 0;
    end
  endfunction

  function void on_mem_write(line_addr_t line, line_data_t data, logic [1:0] resp);
    svl2_tb_line rec = get(line);
    bit failed;
    bit stays;
    count("mem_writes");
    if (io != null) io.resolve(line, data, '0, 0);
    trace(line, $sformatf("memory write, resp %0d, golden poison %02h", resp, rec.poison));
    stays = cmo != null && cmo.line_stays(line);
    if (cmo != null) cmo.on_write(line);
    for (int c = 0; c < cores; c++) begin
      if (rec.state[c] != L1_I && !(cmo != null && cmo.holder_allowed(line, rec.state[c]))) begin
        fail($sformatf("memory write of line 0x%09h while core %0d holds %s", line, c,
                       state_name(rec.state[c])));
      end
    end
    failed = (resp != 2'b00) || (rec.poison != '0);
    if (!rec.unknown && !(cmo != null && cmo.older_version(line, data, rec.poison))) begin
      for (int w = 0; w < WordsPerLine; w++) begin
        if (!rec.poison[w] && data[w*64+:64] !== rec.data[w*64+:64]) begin
          fail($sformatf("memory write of line 0x%09h word %0d: %016h, expected %016h", line, w,
                         data[w*64+:64], rec.data[w*64+:64]));
          break;
        end
      end
    end
    if (failed) begin
      count(resp != 2'b00 ? "write_errors" : "poisoned_writes");
      if (resp != 2'b00) error_event(ERR_WB_RESP);
      if (rec.poison != '0) error_event(ERR_WB_POISON);
      if (!stays) rec.poison = '1;
      if (!failed_table.exists(line)) begin
        if (failed_count[bank_of(line)] < failed_entries) begin
          failed_table[line] = 1;
          failed_count[bank_of(line)]++;
        end else begin
          failed_overflow = 1;
          rec.lost_failure = 1;
          error_event(ERR_FAILED_WR_OVF);
          count("failed_table_overflows");
        end
      end
    end else begin
      // A line whose failure went unrecorded shows its L2 copy here for the first time. A CLEAN
      // under traffic may write an older copy, so there it is taken only in the tests that
      // read such lines back.
      if (rec.unknown && (stays ? cmo.adopt_enable : 1'b1)) begin
        rec.data = data;
        rec.poison = '0;
        count("unknown_adopted_from_write");
      end
      rec.lost_failure = 0;
      rec.unknown = 0;
      if (failed_table.exists(line)) begin
        failed_table.delete(line);
        failed_count[bank_of(line)]--;
      end
    end
  endfunction

  function void clear_failed_tables();
    failed_table.delete();
    for (int b = 0; b < MaxBanks; b++) failed_count[b] = 0;
  endfunction
endclass
