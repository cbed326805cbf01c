// the bytes that one write burst puts into one line
class svl2_tb_io_write;
  int burst;
  line_addr_t line;
  logic [LineBytes-1:0] mask;
  line_data_t data;
  bit grants_seen;
  bit droppable;
  bit after_b;
  logic [LineBytes-1:0] stored;
  logic [LineBytes-1:0] pinned[MaxCores];
endclass

class svl2_tb_io_version;
  line_data_t data;
  line_poison_t poison;
  bit unknown;
endclass

// what one read burst returned for one line, and the golden values the line had meanwhile
class svl2_tb_io_read_line;
  int burst;
  line_addr_t line;
  svl2_tb_io_version versions[$];
  logic [LineBytes-1:0] beat_masks[$];
  logic [1:0] beat_resps[$];
  logic [LineBytes-1:0] seen;
  line_data_t data;
endclass

// Each line visit of an io write takes effect at one point between its AW handshake and its B
// response. The model applies it at the first grant, memory write or io read of the line that
// shows the written bytes, or at the B response, whichever comes first. Visits of one line from
// one ID are applied in AW and beat order. Each line visit of an io read may return any value
// that the line held between its AR handshake and the beat that returns the visit's last byte.
//
// A core store to a line with a pending write pins the stored bytes for that write until the
// core's copy is invalidated or written back. While they are pinned the write cannot land after
// the store, since it would have to recall the line from that core first, so when it is applied
// the store keeps those bytes. This matters where the write's bytes fell into poisoned words,
// which no grant can show. Bytes that a core stored and then gave up may have been written
// before or after the store, so at the B response they stay pending, and the next grant or memory
// write of the line shows which.
class svl2_tb_io_ref;
  svl2_tb_ref model;
  part_id_t part;
  svl2_tb_io_write writes[line_addr_t][$];
  svl2_tb_io_read_line watched[$];
  int reads_open[line_addr_t];

  function new(svl2_tb_ref ref_model);
    model = ref_model;
    part = '0;
  endfunction

  function void reset();
    writes.delete();
    watched.delete();
    reads_open.delete();
    part = '0;
  endfunction

  function svl2_tb_io_version snapshot(line_addr_t line);
    svl2_tb_line rec = model.get(line);
    svl2_tb_io_version v = new();
    v.data = rec.data;
    v.poison = rec.poison;
    v.unknown = rec.unknown;
    return v;
  endfunction

  function bit same_version(svl2_tb_io_version a, svl2_tb_io_version b);
    return a.data === b.data && a.poison === b.poison && a.unknown == b.unknown;
  endfunction

  // data of poisoned words carries no meaning
  function bit line_matches(line_data_t data, line_poison_t poison, line_data_t want_data,
                            line_poison_t want_poison, bit poison_known);
    if (poison_known && poison !== want_poison) return 0;
    for (int w = 0; w < WordsPerLine; w++) begin
      if (!want_poison[w] && data[w*64+:64] !== want_data[w*64+:64]) return 0;
    end
    return 1;
  endfunction

  function void apply(svl2_tb_io_write w, ref line_data_t data, ref line_poison_t poison);
    logic [LineBytes-1:0] pinned = '0;
    for (int c = 0; c < MaxCores; c++) pinned |= w.pinned[c];
    for (int b = 0; b < LineBytes; b++) begin
      if (w.mask[b] && !pinned[b]) data[b*8+:8] = w.data[b*8+:8];
    end
    for (int k = 0; k < WordsPerLine; k++) begin
      if (w.mask[k*8+:8] == 8'hff) poison[k] = 1'b0;
    end
  endfunction

  // writes

  function svl2_tb_io_write write_start(int burst, line_addr_t line, logic [LineBytes-1:0] mask,
                                        line_data_t data);
    svl2_tb_io_write w = new();
    w.burst = burst;
    w.line = line;
    w.mask = mask;
    w.data = data;
    w.stored = '0;
    for (int c = 0; c < MaxCores; c++) w.pinned[c] = '0;
    writes[line].push_back(w);
    for (int c = 0; c < model.cores; c++) begin
      if (model.get(line).state[c] == L1_M) model.count("io_write_meets_modified");
      if (model.get(line).presence[c] == PRES_LEAVING) model.count("io_write_meets_writeback");
    end
    model.trace(line, $sformatf("io write %0d accepted, strobes %016h", burst, mask));
    return w;
  endfunction

  // A fill during an INV of the line may follow an io write that landed and was dropped, or
  // come before the write lands, so the line is left for its next grant to show.
  function void may_drop(line_addr_t line);
    if (!write_pending(line)) return;
    foreach (writes[line][i]) writes[line][i].droppable = 1;
    model.trace(line, "fill during an INV, pending io writes may have been dropped");
  endfunction

  function void core_store(int core, line_addr_t line, logic [LineBytes-1:0] bytes);
    if (!write_pending(line)) return;
    foreach (writes[line][i]) begin
      writes[line][i].pinned[core] |= bytes & writes[line][i].mask;
      writes[line][i].stored |= bytes & writes[line][i].mask;
    end
  endfunction

  function void core_leaves(int core, line_addr_t line);
    if (!write_pending(line)) return;
    foreach (writes[line][i]) writes[line][i].pinned[core] = '0;
  endfunction

  function bit write_pending(line_addr_t line);
    return writes.exists(line) && writes[line].size() != 0;
  endfunction

  function bit partial_pending(line_addr_t line);
    if (!write_pending(line)) return 0;
    foreach (writes[line][i]) if (writes[line][i].mask != '1) return 1;
    return 0;
  endfunction

  // Apply the oldest n pending writes of the line. An io write that lands while a maintenance
  // operation is open is a new version of the line, as a core store is, so a CLEAN write-back
  // may still carry the data from before it.
  function void commit(line_addr_t line, int n, string how);
    svl2_tb_line rec = model.get(line);
    line_data_t old_data;
    svl2_tb_io_write kept[$];
    for (int i = 0; i < n; i++) begin
      svl2_tb_io_write w = writes[line].pop_front();
      if (w.after_b && how == "B") begin
        kept.push_back(w);
        continue;
      end
      if (how == "B") keep_open_bytes(w, kept);
      if (!w.grants_seen) begin
        for (int c = 0; c < model.cores; c++) begin
          if (rec.state[c] != L1_I) begin
            model.fail($sformatf("io write %0d of line 0x%09h completed while core %0d holds %s",
                                 w.burst, line, c, state_name(rec.state[c])));
          end
        end
      end
      old_data = rec.data;
      apply(w, rec.data, rec.poison);
      foreach (kept[k]) if (kept[k].after_b && kept[k].burst != w.burst) kept[k].mask &= ~w.mask;
      if (model.cmo != null) model.cmo.on_store(line, old_data, rec.data);
      if (w.mask == '1) rec.unknown = 0;
      if (w.droppable) begin
        rec.unknown = 1;
        model.count("io_writes_an_inv_may_have_dropped");
      end
      model.count(w.mask == '1 ? "io_full_line_writes" : "io_partial_line_writes");
      model.trace(line, $sformatf("io write %0d applied at %s, poison %02h", w.burst, how,
                                  rec.poison));
    end
    // open bytes that a later write has covered are settled
    for (int i = kept.size() - 1; i >= 0; i--) begin
      if (kept[i].mask != '0) writes[line].push_front(kept[i]);
      else drop_overwritten(kept[i]);
    end
    if (writes[line].size() == 0) writes.delete(line);

    // a grant may apply writes and then take a store in the same cycle, so open reads see both
    poll();
  endfunction

  // bytes stored by a core that has since given up the line stay pending past the B response
  function void keep_open_bytes(svl2_tb_io_write w, ref svl2_tb_io_write kept[$]);
    svl2_tb_io_write rest;
    logic [LineBytes-1:0] pinned = '0;
    logic [LineBytes-1:0] open;
    for (int c = 0; c < MaxCores; c++) pinned |= w.pinned[c];
    open = w.mask & w.stored & ~pinned;
    if (open == '0) return;
    rest = new();
    rest.burst = w.burst;
    rest.line = w.line;
    rest.mask = open;
    rest.data = w.data;
    rest.grants_seen = 1;
    rest.after_b = 1;
    rest.stored = '0;
    for (int c = 0; c < MaxCores; c++) rest.pinned[c] = '0;
    kept.push_back(rest);
    w.pinned[0] |= open;
    model.trace(w.line, $sformatf("io write %0d keeps bytes %016h open past its B response",
                                  w.burst, open));
  endfunction

  function void write_done(svl2_tb_io_write w);
    int n = 0;
    if (!write_pending(w.line)) return;
    foreach (writes[w.line][i]) begin
      if (writes[w.line][i] == w) n = i + 1;
    end
    if (n != 0) commit(w.line, n, "B");
  endfunction

  // a grant or memory write of a line with io writes pending shows whether they took effect;
  // W carries no poison, so a memory write is compared on the words that the model holds good
  function void resolve(line_addr_t line, line_data_t data, line_poison_t poison, bit grant);
    svl2_tb_line rec;
    line_data_t want_data[$];
    if (!write_pending(line)) return;
    rec = model.get(line);
    if (grant) foreach (writes[line][i]) writes[line][i].grants_seen = 1;

    // a line whose failed write-back was not recorded is adopted from the grant or the memory
    // write, so pending writes whose bytes it already shows have landed and are dropped unapplied
    if (rec.unknown) begin
      absorb(line, data, poison);
      return;
    end

    // Writes that a fill during an INV may have dropped can also have landed and gone with the
    // line, so the oldest of them may be missing from what the line shows.
    for (int first = 0; first < writes[line].size(); first++) begin
      if (first > 0 && !(writes[line][first-1].droppable || writes[line][first-1].after_b)) break;
      if (shows_from(line, first, data, poison, grant, want_data)) return;
    end
    want_data = {rec.data};
    foreach (writes[line][i]) begin
      line_data_t next_data = want_data[want_data.size()-1];
      line_poison_t next_poison = rec.poison;
      apply(writes[line][i], next_data, next_poison);
      want_data.push_back(next_data);
    end
    if (line_matches(data, poison, rec.data, rec.poison, grant)) begin
      model.trace(line, $sformatf("%s shows none of %0d pending io writes",
                                  grant ? "grant" : "memory write", writes[line].size()));
      while (write_pending(line) && writes[line][0].after_b) begin
        drop_overwritten(writes[line].pop_front());
      end
      if (!write_pending(line)) writes.delete(line);
      for (int w = 0; w < WordsPerLine; w++) begin
        model.trace(line, $sformatf("word %0d seen %016h, golden %016h, with io writes %016h", w,
                                    data[w*64+:64], rec.data[w*64+:64],
                                    want_data[want_data.size()-1][w*64+:64]));
      end
      return;
    end
    for (int w = 0; w < WordsPerLine; w++) begin
      model.trace(line, $sformatf("word %0d seen %016h, golden %016h, with io writes %016h", w,
                                  data[w*64+:64], rec.data[w*64+:64],
                                  want_data[want_data.size()-1][w*64+:64]));
    end
  endfunction

  // A write is taken in only where the line shows it. A word that the write covers whole would
  // be clean, and a write whose bytes all fall into poisoned words is left pending.
  // The most writes first, so that a line poisoned before the writes cannot hide them. A
  // trailing write that changes nothing the line shows, such as one with no strobes in the line
  // or one whose bytes all fall into poisoned words, is left pending, because nothing shows
  // whether the bridge has sent it, and until then it may still snoop or fill the line.
  function bit shows_from(line_addr_t line, int first, line_data_t data, line_poison_t poison,
                          bit grant, ref line_data_t want_data[$]);
    svl2_tb_line rec = model.get(line);
    line_poison_t want_poison[$];
    want_data.delete();
    want_data.push_back(rec.data);
    want_poison.push_back(rec.poison);
    for (int i = first; i < writes[line].size(); i++) begin
      line_data_t next_data = want_data[want_data.size()-1];
      line_poison_t next_poison = want_poison[want_poison.size()-1];
      apply(writes[line][i], next_data, next_poison);
      want_data.push_back(next_data);
      want_poison.push_back(next_poison);
    end
    for (int n = writes[line].size(); n > first; n--) begin
      if (line_matches(data, poison, want_data[n-first], want_poison[n-first], grant) &&
          shows_writes(want_data[n-first], want_poison[n-first], rec, grant)) begin
        int shown = n;
        while (shown > first && line_matches(want_data[shown-first], want_poison[shown-first],
                                             want_data[shown-first-1],
                                             want_poison[shown-first-1], 1)) begin
          shown--;
        end
        if (shown == first) return 0;
        for (int i = 0; i < first; i++) begin
          svl2_tb_io_write w = writes[line].pop_front();
          drop_overwritten(w);
        end
        commit(line, shown - first, grant ? "a grant" : "a memory write");
        return 1;
      end
    end
    return 0;
  endfunction

  function void drop_overwritten(svl2_tb_io_write w);
    if (w.after_b) begin
      model.count("io_write_bytes_overwritten_by_stores");
      model.trace(w.line, $sformatf("io write %0d landed before the stores to its open bytes",
                                    w.burst));
    end else begin
      model.count("io_writes_dropped_by_inv");
      model.trace(w.line, $sformatf("io write %0d landed and was dropped by an INV", w.burst));
    end
  endfunction

  function void absorb(line_addr_t line, line_data_t data, line_poison_t poison);
    while (write_pending(line)) begin
      svl2_tb_io_write w = writes[line][0];
      bit shown = 0;
      for (int k = 0; k < WordsPerLine; k++) begin
        if (w.mask[k*8+:8] == 8'hff && poison[k]) return;
        if (w.mask[k*8+:8] != '0 && !poison[k]) shown = 1;
      end
      if (!shown) return;
      for (int b = 0; b < LineBytes; b++) begin
        if (w.mask[b] && !poison[b/8] && data[b*8+:8] !== w.data[b*8+:8]) return;
      end

      // a write of all eight bytes of a word clears its poison, so a word the grant shows
      // poisoned means the write has not landed yet and may still snoop the line
      for (int k = 0; k < WordsPerLine; k++) begin
        if (w.mask[k*8+:8] == 8'hff && poison[k]) return;
      end
      void'(writes[line].pop_front());
      if (model.cmo != null) model.cmo.on_store(line, data, data);
      model.trace(line, $sformatf("io write %0d taken in with the adopted line", w.burst));
    end
    writes.delete(line);
  endfunction

  // whether a line with the writes applied can be told apart from the line without them
  function bit shows_writes(line_data_t want_data, line_poison_t want_poison, svl2_tb_line rec,
                            bit poison_known);
    if (poison_known && want_poison !== rec.poison) return 1;
    for (int w = 0; w < WordsPerLine; w++) begin
      if (!want_poison[w] && (rec.poison[w] || want_data[w*64+:64] !== rec.data[w*64+:64])) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // reads

  function svl2_tb_io_read_line read_start(int burst, line_addr_t line);
    svl2_tb_io_read_line r = new();
    r.burst = burst;
    r.line = line;
    r.seen = '0;
    r.data = '0;
    r.versions.push_back(snapshot(line));
    watched.push_back(r);
    if (reads_open.exists(line)) reads_open[line]++;
    else reads_open[line] = 1;
    return r;
  endfunction

  function void read_beat(svl2_tb_io_read_line r, logic [LineBytes-1:0] mask, line_data_t data,
                          logic [1:0] resp);
    for (int b = 0; b < LineBytes; b++) begin
      if (mask[b]) r.data[b*8+:8] = data[b*8+:8];
    end
    r.seen |= mask;
    r.beat_masks.push_back(mask);
    r.beat_resps.push_back(resp);
  endfunction

  function bit read_fits(svl2_tb_io_read_line r, svl2_tb_io_version v);
    logic [LineBytes-1:0] poisoned;
    if (v.unknown) return 1;
    for (int k = 0; k < WordsPerLine; k++) poisoned[k*8+:8] = {8{v.poison[k]}};
    foreach (r.beat_masks[i]) begin
      bit error = (r.beat_masks[i] & poisoned) != '0;
      if (r.beat_resps[i] != (error ? 2'b10 : 2'b00)) return 0;
    end
    for (int b = 0; b < LineBytes; b++) begin
      if (r.seen[b] && !poisoned[b] && r.data[b*8+:8] !== v.data[b*8+:8]) return 0;
    end
    return 1;
  endfunction

  // An io write can take effect before its B response, so a read that returns the bytes of
  // the oldest pending writes of its line applies them at that point.
  function bit read_shows_writes(svl2_tb_io_read_line r);
    svl2_tb_io_version v;
    if (!write_pending(r.line)) return 0;
    v = snapshot(r.line);
    if (v.unknown) return 0;
    for (int n = 1; n <= writes[r.line].size(); n++) begin
      apply(writes[r.line][n-1], v.data, v.poison);
      if (read_fits(r, v)) begin
        commit(r.line, n, "an io read");
        return 1;
      end
    end
    return 0;
  endfunction

  function void read_done(svl2_tb_io_read_line r);
    bit fits = 0;
    bit reported = 0;
    svl2_tb_io_version last;
    logic [LineBytes-1:0] poisoned;
    foreach (r.versions[i]) if (read_fits(r, r.versions[i])) fits = 1;
    if (!fits) fits = read_shows_writes(r);
    model.count("io_read_lines");
    if (!fits) begin
      last = r.versions[r.versions.size()-1];
      for (int k = 0; k < WordsPerLine; k++) poisoned[k*8+:8] = {8{last.poison[k]}};
      for (int i = 0; i < r.beat_masks.size() && !reported; i++) begin
        bit error = (r.beat_masks[i] & poisoned) != '0;
        if (r.beat_resps[i] != (error ? 2'b10 : 2'b00)) begin
          model.fail($sformatf("io read %0d line 0x%09h beat %0d: RRESP %0d, %s %0d %s %02h",
                               r.burst, r.line, i, r.beat_resps[i], "expected", error ? 2 : 0,
                               "for poison", last.poison));
          reported = 1;
        end
      end
      for (int b = 0; b < LineBytes && !reported; b++) begin
        if (r.seen[b] && !poisoned[b] && r.data[b*8+:8] !== last.data[b*8+:8]) begin
          model.fail($sformatf("io read %0d line 0x%09h byte %0d: %02h, expected %02h %s %0d",
                               r.burst, r.line, b, r.data[b*8+:8], last.data[b*8+:8],
                               "of golden values", r.versions.size()));
          reported = 1;
        end
      end
      if (!reported) begin
        model.fail($sformatf("io read %0d line 0x%09h fits none of its %0d golden values",
                             r.burst, r.line, r.versions.size()));
      end
    end
    foreach (watched[i]) begin
      if (watched[i] == r) begin
        watched.delete(i);
        break;
      end
    end
    if (reads_open.exists(r.line)) begin
      reads_open[r.line]--;
      if (reads_open[r.line] == 0) reads_open.delete(r.line);
    end
  endfunction

  // record every golden value a watched line takes
  function void poll();
    foreach (watched[i]) begin
      svl2_tb_io_read_line r = watched[i];
      svl2_tb_io_version v = snapshot(r.line);
      if (!same_version(v, r.versions[r.versions.size()-1])) r.versions.push_back(v);
    end
  endfunction

  // hooks of the core reference model

  function bit snoop_reason(line_addr_t line, snp_op_e op);
    if (op == SNP_SHARED) return reads_open.exists(line);
    return write_pending(line);
  endfunction

  function bit fill_reason(line_addr_t line);
    return reads_open.exists(line) || partial_pending(line);
  endfunction
endclass
