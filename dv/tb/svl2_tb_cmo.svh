// the maintenance operation that software has started and not yet seen finish
class svl2_tb_cmo;
  svl2_tb_ref model;
  svl2_tb_memory memory;
  int banks;
  int sets;
  bit active;
  cmo_op_e op;
  bit racing;
  bit every_line;
  bit by_set;
  int target_bank;
  int target_set;
  bit targets[line_addr_t];

  // data each target line held since the start, oldest first, kept only for stored lines
  line_data_t versions[line_addr_t][$];
  bit stored[line_addr_t];

  // lines whose dirty data an INV may have dropped; their next fill brings memory's copy
  bit discard[line_addr_t];

  // such lines that a later CLEAN found gone from the L2, for a test that reads them back
  bit adopt_enable;
  line_addr_t adopted[$];

  int snoops;
  int writes;

  // partitions charged by a command, whose PART_RETRY also counts refused steps that the links
  // do not show, so the model's count is only a lower bound
  bit retry_unmodelled[NumParts];

  function new(svl2_tb_ref ref_model, svl2_tb_memory mem, int num_banks, int num_sets);
    model  = ref_model;
    memory = mem;
    banks  = num_banks;
    sets   = num_sets;
    reset();
  endfunction

  function void reset();
    active = 0;
    racing = 0;
    every_line = 0;
    by_set = 0;
    targets.delete();
    versions.delete();
    stored.delete();
    discard.delete();
    adopted.delete();
    snoops = 0;
    writes = 0;
  endfunction

  function int bank_of(line_addr_t line);
    return (banks > 1) ? int'(line[0]) : 0;
  endfunction

  function int set_of(line_addr_t line);
    return int'((line >> ((banks > 1) ? 1 : 0)) % line_addr_t'(sets));
  endfunction

  function void begin_op(cmo_op_e kind, bit race);
    if (active) model.fail("maintenance model: a command started while one is open");
    active = 1;
    op = kind;
    racing = race;
    every_line = 0;
    by_set = 0;
    targets.delete();
    versions.delete();
    stored.delete();
    snoops = 0;
    writes = 0;
  endfunction

  function void start_lines(cmo_op_e kind, line_addr_t lines[$], bit race);
    begin_op(kind, race);
    foreach (lines[i]) targets[lines[i]] = 1;
  endfunction

  // a step on a set and way acts on whatever line the way holds at the time of the step
  function void start_set(cmo_op_e kind, int bank, int set, bit race);
    begin_op(kind, race);
    by_set = 1;
    target_bank = bank;
    target_set = set;
  endfunction

  function void start_all(cmo_op_e kind, bit race);
    begin_op(kind, race);
    every_line = 1;
  endfunction

  function bit targeted(line_addr_t line);
    if (!active) return 0;
    if (every_line) return 1;
    if (by_set) return bank_of(line) == target_bank && set_of(line) == target_set;
    return targets.exists(line);
  endfunction

  // hooks called by the reference model
  // a snoop that no core request needs
  function bit explains_snoop(int core, svl2_snp_t snp);
    bit expected;
    if (!targeted(snp.line)) return 0;
    expected = (op == CMO_CLEAN) ? (snp.op == SNP_SHARED) : (snp.op == SNP_INV);
    if (expected) count_snoop(core, snp.line);
    return expected;
  endfunction

  // maintenance snoops have id.victim low, so without core traffic no victim snoop reaches a
  // targeted line
  function void on_victim_snoop(int core, svl2_snp_t snp);
    if (!targeted(snp.line) || racing) return;
    model.fail($sformatf(
               "%s of line 0x%09h sends core %0d a victim snoop", op.name(), snp.line, core));
  endfunction

  function void count_snoop(int core, line_addr_t line);
    svl2_tb_line rec = model.get(line);
    snoops++;
    model.count("maintenance_snoops");
    if (rec.presence[core] == PRES_LEAVING) model.count("maintenance_snoop_met_write");
    for (int c = 0; c < model.cores; c++) begin
      if (rec.pending_sent[c] && rec.pending_op[c] == REQ_CLEAN_UNIQUE) begin
        model.count("maintenance_snoop_met_clean_unique");
      end
    end
  endfunction

  // a write outside a racing INV of the line shows that the L2 holds the line
  function void on_store(line_addr_t line, line_data_t old_data, line_data_t new_data);
    if (adopt_enable && !(active && op == CMO_INV && targeted(line))) discard.delete(line);
    if (!targeted(line)) return;
    if (!versions.exists(line)) versions[line].push_back(old_data);
    versions[line].push_back(new_data);
    stored[line] = 1;
  endfunction

  // CLEAN writes a line that the cores may keep in S, and under racing traffic a core may
  // take the line back and write it before the write-back reaches memory
  function bit holder_allowed(line_addr_t line, l1_state_e state);
    if (!targeted(line) || op != CMO_CLEAN) return 0;
    return racing || state == L1_S;
  endfunction

  function bit older_version(line_addr_t line, line_data_t data, line_poison_t poison);
    if (!targeted(line) || op == CMO_INV || !versions.exists(line)) return 0;
    for (int i = 0; i < versions[line].size(); i++) begin
      bit same = 1;
      for (int w = 0; w < WordsPerLine; w++) begin
        if (!poison[w] && data[w*64+:64] !== versions[line][i][w*64+:64]) same = 0;
      end
      if (same) begin
        for (int k = 0; k < i; k++) void'(versions[line].pop_front());
        return 1;
      end
    end
    return 0;
  endfunction

  // a CLEAN write-back leaves the line valid in the L2, so a failed write poisons only a later
  // fill, through the failed-write table
  function bit line_stays(line_addr_t line);
    return targeted(line) && op == CMO_CLEAN;
  endfunction

  function void on_write(line_addr_t line);
    if (!targeted(line)) return;
    writes++;
    model.count("maintenance_writes");
  endfunction

  function bit may_discard(line_addr_t line);
    if (active && op == CMO_INV && targeted(line)) return 1;
    return discard.exists(line);
  endfunction

  function void fill_seen(line_addr_t line);
    if (!(active && op == CMO_INV && targeted(line))) discard.delete(line);
  endfunction

  function bit memory_current(svl2_tb_line rec);
    line_data_t image;
    if (rec.unknown || rec.lost_failure || model.failed_table.exists(rec.line)) return 1;
    image = memory.read(rec.line);
    for (int w = 0; w < WordsPerLine; w++) begin
      if (!rec.poison[w] && image[w*64+:64] !== rec.data[w*64+:64]) return 0;
    end
    return 1;
  endfunction

  // checks once CMO_STATUS has shown DONE; a racing operation is finished after the traffic
  // has drained, so that every write-back of the period has reached memory
  function void finish();
    svl2_tb_line checked[$];
    if (!active) begin
      model.fail("maintenance model: finish without an open command");
      return;
    end
    foreach (targets[line]) void'(model.get(line));
    foreach (model.lines[line]) if (targeted(line)) checked.push_back(model.lines[line]);
    foreach (checked[i]) begin
      if (racing) finish_racing(checked[i]);
      else finish_quiet(checked[i]);
    end
    if (every_line || by_set || targets.size() > 0) model.count("maintenance_commands");
    active = 0;
    targets.delete();
    versions.delete();
    stored.delete();
  endfunction

  // A line that an INV under traffic may have dropped, with no fill since, is either still in
  // the L2 or gone. A CLEAN that leaves memory stale on it shows that it is gone, since a dirty
  // copy in the L2 would have been written, so memory's copy is taken. The test reads the line
  // back, which fails if the L2 still returns the dirty data.
  function bit adopt_dropped(svl2_tb_line rec);
    if (!adopt_enable || !discard.exists(rec.line) || stored.exists(rec.line)) return 0;
    model.trace(rec.line, "CLEAN leaves memory stale after an INV, so the line was dropped");
    drop_dirty(rec);
    adopted.push_back(rec.line);
    model.count("maintenance_dropped_lines_adopted");
    return 1;
  endfunction

  function void finish_quiet(svl2_tb_line rec);
    string what = $sformatf("%s of line 0x%09h", op.name(), rec.line);
    if (op != CMO_INV && !memory_current(rec) && !adopt_dropped(rec)) begin
      model.fail($sformatf("%s: memory does not hold the newest data of the line", what));
    end
    for (int c = 0; c < model.cores; c++) begin
      if (op == CMO_CLEAN) begin
        if (rec.state[c] == L1_E || rec.state[c] == L1_M || rec.exclusive[c]) begin
          model.fail(
              $sformatf(
              "%s: core %0d is still the exclusive owner (%s)", what, c, state_name(rec.state[c])));
        end
      end else begin
        if (rec.state[c] != L1_I) begin
          model.fail($sformatf(
                     "%s: core %0d still holds the line in %s", what, c, state_name(rec.state[c])));
        end
        if (rec.presence[c] != PRES_ABSENT) begin
          model.fail($sformatf("%s: core %0d was present and never snooped", what, c));
        end
      end
    end
    if (op == CMO_INV) drop_dirty(rec);
  endfunction

  // under traffic the line in a set and way is not known, so a SET_WAY command checks no line
  function void finish_racing(svl2_tb_line rec);
    if (op == CMO_INV) begin
      discard[rec.line] = 1;
      return;
    end
    if (by_set) return;
    if (!stored.exists(rec.line) && !memory_current(rec) && !adopt_dropped(rec)) begin
      model.fail($sformatf(
                 "%s under traffic: memory does not hold line 0x%09h, which was not written during the operation",
                 op.name(),
                 rec.line
                 ));
    end
  endfunction

  // the L2 copy is gone, so the next fill returns what memory holds
  function void drop_dirty(svl2_tb_line rec);
    if (rec.unknown) return;
    rec.data   = memory.read(rec.line);
    rec.poison = '0;
    discard.delete(rec.line);
  endfunction
endclass
