class svl2_tb_l1;
  int core;
  int banks;
  svl2_tb_ref model;
  int rd_slots;
  int wr_slots;
  int snprsp_slots;
  int ack_slots;
  int walk_cycles;

  // knobs
  int rsp_depth = 2;
  int snp_depth = 2;
  int rsp_take_pct = 100;
  int snp_take_pct = 100;
  int req_gap_pct = 0;
  int beat_gap_pct = 0;
  int ack_delay_min = 0;
  int ack_delay_max = 0;
  int keep_shared_pct = 70;
  bit rsp_credit_hold;
  bit snp_hold;
  int max_txns = 8;
  int capacity = 16;
  int op_pct = 0;
  int store_pct = 40;
  int unique_pct = 10;
  int drop_pml = 0;
  int silent_pct = 50;
  int max_ops = 8;
  bit drop_after_load;
  int drop_after_load_kind = 1;
  bit part_override;
  part_id_t part;
  int random_part_pct = 0;
  part_id_t part_pool[$];
  bit sequential;
  int stream_pos;
  int stream_left = -1;
  bit send_hold;
  bit resend_first;
  bit sample_hits;
  int req_timeout = 20000;
  int snp_timeout = 4000;
  line_addr_t footprint[$];

  // link inputs, sampled at the clock edge
  logic in_rd_credit;
  logic in_wr_credit;
  logic in_rsp_valid;
  svl2_rsp_t in_rsp;
  logic in_snp_valid;
  svl2_snp_t in_snp;
  logic in_snprsp_credit;
  logic in_ack_credit;

  // link outputs, applied after the clock edge
  logic out_req_valid;
  svl2_req_t out_req;
  logic out_rsp_credit;
  logic out_snp_credit;
  logic out_snprsp_valid;
  svl2_snprsp_t out_snprsp;
  logic out_ack_valid;
  svl2_ack_t out_ack;

  // cache and transactions
  svl2_tb_l1_line lines[line_addr_t];
  svl2_tb_txn txns[int];
  bit id_used[64];
  svl2_tb_txn read_q[$];
  svl2_tb_txn write_q[$];
  svl2_tb_txn retried_q[$];
  svl2_tb_txn wb_beat1;
  line_addr_t held_q[$];
  line_addr_t stalled_q[$];

  // link state
  int rd_credits;
  int wr_credits;
  int snprsp_credits;
  int ack_credits;
  int rsp_owed;
  int snp_owed;
  int rsp_room;
  int snp_room;
  svl2_tb_rsp_msg rsp_open;
  svl2_tb_rsp_msg rsp_buf[$];
  svl2_tb_snoop snp_buf[$];
  svl2_tb_snprsp snprsp_q[$];
  svl2_tb_snprsp snprsp_open;
  svl2_tb_ack ack_q[$];
  bit ack_landing;
  line_addr_t ack_landing_line;
  line_addr_t snprsp_landing[$];
  bit snoop_ids[int];

  // processor side
  int ops_outstanding;
  int next_ticket;
  svl2_tb_cpu_op tracked[int];

  // measurement
  longint now;
  longint reset_end;
  longint first_credit;
  longint first_request;
  longint data_grants;
  longint latency_max;
  longint latency_sum;
  longint latency_count;
  longint last_latency;
  longint hit_samples[$];
  longint miss_grants;
  longint resend_wait_sum;
  longint resend_wait_count;
  longint resend_wait_max;
  bit sample_misses;
  longint miss_samples[$];
  longint miss_samples_first[$];
  longint write_latency_max;
  longint last_write_latency;
  longint sent_at[line_addr_t];
  longint acked_at[line_addr_t];
  longint snooped_at[line_addr_t];

  function new(int core_index, svl2_cfg_t cfg, svl2_tb_ref ref_model);
    core = core_index;
    banks = cfg.banks;
    rd_slots = cfg.rd_req_slots;
    wr_slots = cfg.wr_req_slots;
    snprsp_slots = cfg.snprsp_slots;
    ack_slots = cfg.ack_slots;
    walk_cycles = cfg.sets;
    model = ref_model;
    reset();
  endfunction

  function bit credits_home();
    return rd_credits == rd_slots && wr_credits == wr_slots && snprsp_credits == snprsp_slots &&
        ack_credits == ack_slots;
  endfunction

  function void fail(string msg);
    model.fail($sformatf("core %0d: %s", core, msg));
  endfunction

  function int bank_of(line_addr_t line);
    return (banks > 1) ? int'(line[0]) : 0;
  endfunction

  function svl2_tb_l1_line line_rec(line_addr_t line);
    if (!lines.exists(line)) begin
      lines[line] = new();
      lines[line].state = L1_I;
      lines[line].poison = '0;
    end
    return lines[line];
  endfunction

  function void reset();
    lines.delete();
    txns.delete();
    foreach (id_used[i]) id_used[i] = 0;
    read_q.delete();
    write_q.delete();
    retried_q.delete();
    wb_beat1 = null;
    held_q.delete();
    stalled_q.delete();
    rd_credits = 0;
    wr_credits = 0;
    snprsp_credits = 0;
    ack_credits = 0;
    rsp_owed = rsp_depth;
    snp_owed = snp_depth;
    rsp_room = 0;
    snp_room = 0;
    rsp_open = null;
    rsp_buf.delete();
    snp_buf.delete();
    snprsp_q.delete();
    snprsp_open = null;
    ack_q.delete();
    ack_landing = 0;
    snprsp_landing.delete();
    snoop_ids.delete();
    sent_at.delete();
    acked_at.delete();
    snooped_at.delete();
    ops_outstanding = 0;
    tracked.delete();
    first_credit = -1;
    first_request = -1;
    reset_end = now;
    drive_idle();
  endfunction

  function void drive_idle();
    out_req_valid = 0;
    out_req = '0;
    out_rsp_credit = 0;
    out_snp_credit = 0;
    out_snprsp_valid = 0;
    out_snprsp = '0;
    out_ack_valid = 0;
    out_ack = '0;
  endfunction

  function bit idle();
    return txns.size() == 0 && rsp_buf.size() == 0 && rsp_open == null && snp_buf.size() == 0 &&
        snprsp_q.size() == 0 && snprsp_open == null && ack_q.size() == 0 &&
        ops_outstanding == 0;
  endfunction

  function string describe();
    string text;
    text = $sformatf("core %0d: %0d transactions, %0d ops, rsp %0d/%0d, snp %0d, snprsp %0d, ack %0d, credits rd %0d wr %0d snprsp %0d ack %0d",
                     core, txns.size(), ops_outstanding, rsp_buf.size(), rsp_open != null,
                     snp_buf.size(), snprsp_q.size(), ack_q.size(), rd_credits, wr_credits,
                     snprsp_credits, ack_credits);
    foreach (txns[i]) begin
      text = {text, $sformatf("\n    txn %0d %s line 0x%09h sent %0b retried %0b credited %0b age %0d",
                              i, txns[i].op.name(), txns[i].line, txns[i].sent,
                              txns[i].retried, txns[i].credited, now - txns[i].created)};
    end
    return text;
  endfunction

  // processor interface
  function int load(line_addr_t line, int word = 0);
    return issue(0, line, word, 8'h00, '0, 1);
  endfunction

  function int store(line_addr_t line, int word, logic [63:0] value, logic [7:0] mask = 8'hff);
    return issue(1, line, word, mask, value, 1);
  endfunction

  function bit done(int ticket);
    return tracked.exists(ticket) && tracked[ticket].done;
  endfunction

  function svl2_tb_cpu_op op_of(int ticket);
    return tracked[ticket];
  endfunction

  function l1_state_e state_of(line_addr_t line);
    return line_rec(line).state;
  endfunction

  function bit busy(line_addr_t line);
    svl2_tb_l1_line l = line_rec(line);
    return l.txn != null || l.waiters.size() != 0;
  endfunction

  function int issue(bit is_store, line_addr_t line, int word, logic [7:0] mask,
                     logic [63:0] value, bit track);
    svl2_tb_cpu_op op = new();
    svl2_tb_l1_line l = line_rec(line);
    op.ticket = next_ticket++;
    op.store = is_store;
    op.line = line;
    op.word = word;
    op.mask = mask;
    op.value = value;
    op.issued = now;
    if (track) tracked[op.ticket] = op;
    l.waiters.push_back(op);
    ops_outstanding++;
    service(line);
    return op.ticket;
  endfunction

  function void perform(svl2_tb_l1_line l, svl2_tb_cpu_op op);
    if (op.store) begin
      model.on_store(core, op.line, op.word, op.mask, op.value);
      l.data[op.word*64+:64] = merge_word(l.data[op.word*64+:64], op.value, op.mask);
      if (op.mask == FullWordMask) l.poison[op.word] = 1'b0;
      l.state = L1_M;
    end else begin
      op.load_data = l.data[op.word*64+:64];
      op.load_poison = l.poison[op.word];
      model.check_load(core, op.line, op.word, op.load_data, op.load_poison);
    end
    op.done = 1;
    ops_outstanding--;
  endfunction

  function void service(line_addr_t line);
    svl2_tb_l1_line l = line_rec(line);
    svl2_tb_cpu_op op;
    while (l.waiters.size() != 0) begin
      if (l.txn != null) return;
      op = l.waiters[0];
      if (!op.store && l.state != L1_I) begin
        void'(l.waiters.pop_front());
        perform(l, op);
        if (!op.store && drop_after_load && l.waiters.size() == 0 &&
            (l.state == L1_S || l.state == L1_E)) begin
          void'(drop(line, drop_after_load_kind));
        end
        continue;
      end
      if (op.store && (l.state == L1_E || l.state == L1_M)) begin
        void'(l.waiters.pop_front());
        perform(l, op);
        continue;
      end
      if (txns.size() >= max_txns) begin
        stalled_q.push_back(line);
        return;
      end
      if (l.state == L1_I && held_q.size() >= capacity) make_room(line);
      if (op.store) void'(start_txn(l.state == L1_S ? REQ_CLEAN_UNIQUE : REQ_READ_UNIQUE, line));
      else void'(start_txn(chance(unique_pct) ? REQ_READ_UNIQUE : REQ_READ_SHARED, line));
      return;
    end
  endfunction

  function int alloc_id();
    for (int i = 0; i < 64; i++) begin
      if (!id_used[i]) begin
        id_used[i] = 1;
        return i;
      end
    end
    return -1;
  endfunction

  function svl2_tb_txn start_txn(req_op_e op, line_addr_t line);
    svl2_tb_txn t;
    svl2_tb_l1_line l = line_rec(line);
    int id = alloc_id();
    if (id < 0) begin
      stalled_q.push_back(line);
      return null;
    end
    t = new();
    t.id = id;
    t.op = op;
    t.line = line;
    t.created = now;
    t.part_valid = part_override;
    t.part = part;
    if (part_pool.size() != 0 && chance(random_part_pct)) begin
      t.part_valid = 1;
      t.part = part_pool[$urandom_range(part_pool.size() - 1, 0)];
    end
    l.txn = t;
    txns[id] = t;
    if (is_read_class(op)) begin
      read_q.push_back(t);
      model.on_request_start(core, line, op, t.part_valid, t.part);
    end else begin
      if (op == REQ_WRITE_BACK) begin
        t.wb_data = l.data;
        t.wb_poison = l.poison;
      end
      l.state = L1_I;
      forget_held(line);
      model.on_write_request(core, line);
      write_q.push_back(t);
    end
    return t;
  endfunction

  function void retire(svl2_tb_txn t);
    svl2_tb_l1_line l = line_rec(t.line);
    l.txn = null;
    txns.delete(t.id);
    id_used[t.id] = 0;
    service(t.line);
  endfunction

  function void forget_held(line_addr_t line);
    foreach (held_q[i]) begin
      if (held_q[i] == line) begin
        held_q.delete(i);
        return;
      end
    end
  endfunction

  // kind: 0 any, 1 silent, 2 Evict, 3 WriteBack
  function bit drop(line_addr_t line, int kind);
    svl2_tb_l1_line l = line_rec(line);
    if (l.txn != null || l.waiters.size() != 0 || l.state == L1_I) return 0;
    if (l.state == L1_M) begin
      if (kind == 1 || kind == 2) return 0;
      return start_txn(REQ_WRITE_BACK, line) != null;
    end
    if (kind == 3) return 0;
    if (kind == 1 || (kind == 0 && chance(silent_pct))) begin
      l.state = L1_I;
      forget_held(line);
      model.set_state(core, line, L1_I);
      model.count("silent_drops");
      return 1;
    end
    return start_txn(REQ_EVICT, line) != null;
  endfunction

  function void make_room(line_addr_t keep);
    int n = held_q.size();
    int start;
    if (n == 0) return;
    start = $urandom_range(n - 1, 0);
    for (int i = 0; i < n; i++) begin
      line_addr_t victim = held_q[(start + i) % n];
      if (victim != keep && drop(victim, 0)) return;
    end
  endfunction

  // link receive side
  function void receive_credits();
    if (in_rd_credit) rd_credits++;
    if (in_wr_credit) wr_credits++;
    if (in_snprsp_credit) snprsp_credits++;
    if (in_ack_credit) ack_credits++;
    if (rd_credits > rd_slots || wr_credits > wr_slots || snprsp_credits > snprsp_slots ||
        ack_credits > ack_slots) begin
      fail($sformatf("credits above the link's slots: rd %0d wr %0d snprsp %0d ack %0d",
                     rd_credits, wr_credits, snprsp_credits, ack_credits));
    end
    if (first_credit < 0 && (in_rd_credit || in_wr_credit || in_snprsp_credit || in_ack_credit))
    begin
      first_credit = now;
      // the walk takes one cycle per set, and the first credits follow within four cycles
      if (now - reset_end < walk_cycles + 1 || now - reset_end > walk_cycles + 4) begin
        fail($sformatf("first credit %0d cycles after reset, expected %0d to %0d",
                       now - reset_end, walk_cycles + 1, walk_cycles + 4));
      end
    end
  endfunction

  function void receive_rsp();
    svl2_tb_rsp_msg m;
    if (!in_rsp_valid) return;
    if (rsp_open == null) begin
      if (rsp_room <= 0) fail($sformatf("%s response without an RSP credit", in_rsp.op.name()));
      else rsp_room--;
      if (in_rsp.beat != 1'b0) fail($sformatf("%s response starts with beat 1", in_rsp.op.name()));
      m = new();
      m.op = in_rsp.op;
      m.txn = in_rsp.txn;
      m.grant = in_rsp.grant;
      m.part = in_rsp.part;
      m.bank = in_rsp.bank;
      m.data = '0;
      m.poison = '0;
      m.data[BeatBits-1:0] = in_rsp.data;
      m.poison[WordsPerBeat-1:0] = in_rsp.poison;
      m.first_beat = now;
      if (m.op == RSP_GRANT_S || m.op == RSP_GRANT_E || m.op == RSP_GRANT_E_DATALESS) begin
        if (!txns.exists(int'(m.txn))) begin
          fail($sformatf("%s for transaction %0d, which is not outstanding", m.op.name(), m.txn));
        end else begin
          svl2_tb_txn t = txns[int'(m.txn)];
          if (line_rec(t.line).snoops_open != 0) begin
            fail($sformatf("%s line 0x%09h while a snoop of the line is unanswered", m.op.name(),
                           t.line));
          end
          line_rec(t.line).unacked = 1;
          t.first_beat = now;
        end
      end
      if (m.op != RSP_CREDIT && txns.exists(int'(m.txn)) && banks > 1 &&
          m.bank != txns[int'(m.txn)].line[0]) begin
        fail($sformatf("%s from bank %0d for line 0x%09h", m.op.name(), m.bank,
                       txns[int'(m.txn)].line));
      end
      if (rsp_has_data(m.op)) begin
        if (in_rsp.last) fail($sformatf("%s has one beat", m.op.name()));
        rsp_open = m;
      end else begin
        if (!in_rsp.last) fail($sformatf("%s flit without last", m.op.name()));
        rsp_buf.push_back(m);
      end
    end else begin
      m = rsp_open;
      if (in_rsp.beat != 1'b1 || !in_rsp.last) fail("second RSP beat without beat and last set");
      if (in_rsp.op != m.op || in_rsp.txn != m.txn || in_rsp.grant != m.grant) begin
        fail($sformatf("RSP beat 1 header %s txn %0d differs from beat 0 %s txn %0d",
                       in_rsp.op.name(), in_rsp.txn, m.op.name(), m.txn));
      end
      m.data[LineBits-1:BeatBits] = in_rsp.data;
      m.poison[WordsPerLine-1:WordsPerBeat] = in_rsp.poison;
      rsp_open = null;
      rsp_buf.push_back(m);
    end
  endfunction

  function void receive_snp();
    svl2_tb_snoop s;
    svl2_tb_l1_line l;
    int key;
    if (!in_snp_valid) return;
    if (snp_room <= 0) fail("snoop without an SNP credit");
    else snp_room--;
    l = line_rec(in_snp.line);
    if (l.snoops_open != 0) fail($sformatf("second snoop of line 0x%09h outstanding", in_snp.line));
    l.snoops_open++;
    if (l.unacked) begin
      fail($sformatf("%s line 0x%09h reached the core before the ACK of its grant",
                     in_snp.op.name(), in_snp.line));
    end
    key = int'({in_snp.id.bank, in_snp.id.mshr, in_snp.id.victim});
    if (snoop_ids.exists(key)) fail($sformatf("snoop id %0h reused before its response", key));
    snoop_ids[key] = 1;
    model.on_snoop_arrive(core, in_snp);
    snooped_at[in_snp.line] = now;
    s = new();
    s.snp = in_snp;
    s.arrived = now;
    snp_buf.push_back(s);
  endfunction

  function void process_rsp();
    svl2_tb_rsp_msg m;
    if (rsp_buf.size() == 0 || !chance(rsp_take_pct)) return;
    m = rsp_buf.pop_front();
    rsp_owed++;
    case (m.op)
      RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_E_DATALESS: handle_grant(m);
      RSP_COMP: handle_comp(m);
      RSP_RETRY: handle_retry(m);
      RSP_CREDIT: handle_credit(m);
      default: fail($sformatf("unexpected %s response", m.op.name()));
    endcase
  endfunction

  function void handle_grant(svl2_tb_rsp_msg m);
    svl2_tb_txn t;
    svl2_tb_l1_line l;
    svl2_tb_ack a;
    longint latency;
    if (!txns.exists(int'(m.txn))) return;
    t = txns[int'(m.txn)];
    l = line_rec(t.line);
    if (!is_read_class(t.op)) begin
      fail($sformatf("%s for %s line 0x%09h", m.op.name(), t.op.name(), t.line));
      return;
    end
    if (!t.sent) fail($sformatf("%s before its request was sent", m.op.name()));
    if (banks > 1 && m.grant.bank != t.line[0]) begin
      fail($sformatf("%s line 0x%09h carries grant bank %0d", m.op.name(), t.line, m.grant.bank));
    end
    model.on_grant(core, t, m.op, m.data, m.poison);
    if (m.op != RSP_GRANT_E_DATALESS) begin
      l.data = m.data;
      l.poison = m.poison;
      data_grants++;
    end
    if (l.state == L1_I) held_q.push_back(t.line);
    l.state = (m.op == RSP_GRANT_S) ? L1_S : L1_E;
    latency = t.first_beat - t.last_sent - 1;
    // a grant whose line was not read from memory for this request is a hit
    if (sample_hits) begin
      if (!model.get(t.line).filled_for[core] && !t.retried) hit_samples.push_back(latency);
      else miss_grants++;
    end
    if (sample_misses && (model.get(t.line).filled_for[core] || t.retried)) begin
      miss_samples.push_back(latency);
      miss_samples_first.push_back(t.first_beat - t.first_sent - 1);
    end
    latency_sum += latency;
    latency_count++;
    last_latency = latency;
    if (latency > latency_max) latency_max = latency;
    a = new();
    a.grant = m.grant;
    a.line = t.line;
    a.created = now;
    a.ready = now + ((ack_delay_max > ack_delay_min) ? $urandom_range(ack_delay_max, ack_delay_min)
                                                    : ack_delay_min);
    ack_q.push_back(a);
    retire(t);
  endfunction

  function void handle_comp(svl2_tb_rsp_msg m);
    svl2_tb_txn t;
    if (!txns.exists(int'(m.txn))) begin
      fail($sformatf("COMP for transaction %0d, which is not outstanding", m.txn));
      return;
    end
    t = txns[int'(m.txn)];
    if (t.op != REQ_WRITE_BACK && t.op != REQ_EVICT) begin
      fail($sformatf("COMP for %s line 0x%09h", t.op.name(), t.line));
      return;
    end
    if (!t.sent) fail("COMP before its request was sent");
    last_write_latency = now - t.created;
    if (last_write_latency > write_latency_max) write_latency_max = last_write_latency;
    model.on_write_done(core, t.line);
    retire(t);
  endfunction

  function void handle_retry(svl2_tb_rsp_msg m);
    svl2_tb_txn t;
    if (!txns.exists(int'(m.txn))) begin
      fail($sformatf("RETRY for transaction %0d, which is not outstanding", m.txn));
      return;
    end
    t = txns[int'(m.txn)];
    if (!is_read_class(t.op)) fail($sformatf("RETRY of %s line 0x%09h", t.op.name(), t.line));
    if (t.credited) fail($sformatf("RETRY of a credited %s line 0x%09h", t.op.name(), t.line));
    if (t.retried && !t.resend_queued) fail("second RETRY of one request");
    if (banks > 1 && m.bank != t.line[0]) fail($sformatf("RETRY names bank %0d", m.bank));
    if (m.part != t.sent_part) begin
      fail($sformatf("RETRY of %s line 0x%09h names partition %0d, the request belongs to %0d",
                     t.op.name(), t.line, m.part, t.sent_part));
    end
    t.retry_at = now;
    t.retried = 1;
    t.resend_queued = 0;
    t.retry_part = m.part;
    t.retries++;
    retried_q.push_back(t);
    model.on_retry(core, t.line, m.part);
  endfunction

  function void handle_credit(svl2_tb_rsp_msg m);
    svl2_tb_txn t;
    model.count("credits");
    foreach (retried_q[i]) begin
      t = retried_q[i];
      if (int'(m.bank) == bank_of(t.line) && t.retry_part == m.part) begin
        retried_q.delete(i);
        model.on_credit(core, int'(m.bank), m.part, now - t.retry_at);
        t.resend_queued = 1;
        t.credited_at = now;
        t.credited = 1;
        t.part_valid = 1;
        t.part = t.retry_part;
        // a resend holds a reservation in the bank, so an L1 may send it ahead of new requests
        if (resend_first) read_q.push_front(t);
        else read_q.push_back(t);
        return;
      end
    end
    fail($sformatf("CREDIT for bank %0d partition %0d without a matching RETRY", m.bank, m.part));
  endfunction

  // snoops are answered from the state at hand, a WriteBack in flight included
  function void process_snp();
    svl2_tb_snoop s;
    svl2_tb_snprsp r;
    svl2_tb_l1_line l;
    if (snp_hold || snp_buf.size() == 0 || !chance(snp_take_pct)) return;
    s = snp_buf.pop_front();
    snp_owed++;
    l = line_rec(s.snp.line);
    r = new();
    r.id = s.snp.id;
    r.line = s.snp.line;
    r.created = now;
    r.dirty = 0;
    r.final_state = FINAL_I;
    r.data = '0;
    r.poison = '0;
    if (l.txn != null && l.txn.op == REQ_WRITE_BACK) begin
      r.dirty = 1;
      r.data = l.txn.wb_data;
      r.poison = l.txn.wb_poison;
      l.txn.snooped = 1;
      // a WriteBack still queued in the core is not yet in flight
      if (l.txn.sent) model.count(s.snp.id.victim ? "victim_snoop_hit_writeback" :
                                                    "snoop_hit_writeback");
      else model.count("snoop_hit_queued_writeback");
    end else begin
      case (l.state)
        L1_M: begin
          r.dirty = 1;
          r.data = l.data;
          r.poison = l.poison;
          if (s.snp.op == SNP_SHARED && chance(keep_shared_pct)) r.final_state = FINAL_S;
        end
        L1_E: begin
          if (s.snp.op == SNP_SHARED && chance(keep_shared_pct)) r.final_state = FINAL_S;
        end
        L1_S: begin
          if (s.snp.op == SNP_SHARED) begin
            fail($sformatf("SnpShared line 0x%09h in state S", s.snp.line));
            r.final_state = FINAL_S;
          end
        end
        default: ;
      endcase
      if (r.final_state == FINAL_I && l.state != L1_I) begin
        forget_held(s.snp.line);
        if (l.txn != null && l.txn.op == REQ_CLEAN_UNIQUE) begin
          l.txn.cu_lost = 1;
          model.count("cu_lost");
        end
      end
      l.state = (r.final_state == FINAL_S) ? L1_S : L1_I;
    end
    model.on_snoop_answer(core, s.snp.line, r.final_state);
    snprsp_q.push_back(r);
  endfunction

  // link send side
  function void drive_req();
    svl2_tb_txn t;
    bit can_read;
    bit can_write;
    out_req_valid = 0;
    out_req = '0;
    if (wb_beat1 != null) begin
      if (chance(beat_gap_pct)) return;
      t = wb_beat1;
      out_req_valid = 1;
      out_req.op = t.op;
      out_req.txn = txn_id_t'(t.id);
      out_req.line = t.line;
      out_req.part_valid = t.part_valid;
      out_req.part = t.part;
      out_req.last = 1;
      out_req.data = t.wb_data[LineBits-1:BeatBits];
      out_req.poison = t.wb_poison[WordsPerLine-1:WordsPerBeat];
      wb_beat1 = null;
      return;
    end
    if (send_hold || chance(req_gap_pct)) return;
    can_read = read_q.size() != 0 && rd_credits > 0;
    can_write = write_q.size() != 0 && wr_credits > 0;
    if (!can_read && !can_write) return;
    if (can_write && (!can_read || chance(50))) begin
      t = write_q.pop_front();
      wr_credits--;
    end else begin
      t = read_q.pop_front();
      rd_credits--;
    end
    out_req_valid = 1;
    out_req.op = t.op;
    out_req.txn = txn_id_t'(t.id);
    out_req.line = t.line;
    out_req.part_valid = t.part_valid;
    out_req.part = t.part;
    out_req.credited = t.credited;
    out_req.last = 1;
    if (t.op == REQ_WRITE_BACK) begin
      out_req.last = 0;
      out_req.data = t.wb_data[BeatBits-1:0];
      out_req.poison = t.wb_poison[WordsPerBeat-1:0];
      wb_beat1 = t;
    end
    if (!t.sent) t.first_sent = now;
    if (t.credited) begin
      resend_wait_sum += now - t.credited_at;
      resend_wait_count++;
      if (now - t.credited_at > resend_wait_max) resend_wait_max = now - t.credited_at;
    end
    t.sent_part = t.part_valid ? t.part : model.port_part[core];
    t.sent = 1;
    t.last_sent = now;
    if (is_read_class(t.op)) sent_at[t.line] = now;
    if (first_request < 0) first_request = now;
    model.on_request_sent(core, t.line, t.op, t.part_valid, t.part);
  endfunction

  function void drive_snprsp();
    svl2_tb_snprsp r;
    out_snprsp_valid = 0;
    out_snprsp = '0;
    if (snprsp_open != null) begin
      if (chance(beat_gap_pct)) return;
      r = snprsp_open;
      out_snprsp_valid = 1;
      out_snprsp.id = r.id;
      out_snprsp.final_state = r.final_state;
      out_snprsp.dirty = 1;
      out_snprsp.last = 1;
      out_snprsp.data = r.data[LineBits-1:BeatBits];
      out_snprsp.poison = r.poison[WordsPerLine-1:WordsPerBeat];
      snprsp_open = null;
      snoop_ids.delete(int'({r.id.bank, r.id.mshr, r.id.victim}));
      snprsp_landing.push_back(r.line);
      return;
    end
    if (snprsp_q.size() == 0 || snprsp_credits == 0 || chance(beat_gap_pct)) return;
    r = snprsp_q.pop_front();
    snprsp_credits--;
    out_snprsp_valid = 1;
    out_snprsp.id = r.id;
    out_snprsp.final_state = r.final_state;
    out_snprsp.dirty = r.dirty;
    out_snprsp.last = !r.dirty;
    out_snprsp.data = r.data[BeatBits-1:0];
    out_snprsp.poison = r.poison[WordsPerBeat-1:0];
    if (r.dirty) begin
      snprsp_open = r;
    end else begin
      snoop_ids.delete(int'({r.id.bank, r.id.mshr, r.id.victim}));
      snprsp_landing.push_back(r.line);
    end
  endfunction

  function void drive_ack();
    svl2_tb_ack a;
    if (ack_landing) begin
      line_rec(ack_landing_line).unacked = 0;
      ack_landing = 0;
    end
    out_ack_valid = 0;
    out_ack = '0;
    if (ack_q.size() == 0 || ack_credits == 0 || ack_q[0].ready > now) return;
    a = ack_q.pop_front();
    ack_credits--;
    out_ack_valid = 1;
    out_ack.grant = a.grant;
    ack_landing = 1;
    ack_landing_line = a.line;
    acked_at[a.line] = now;
  endfunction

  function void drive_credits();
    out_rsp_credit = 0;
    out_snp_credit = 0;
    if (rsp_owed > 0 && !rsp_credit_hold) begin
      out_rsp_credit = 1;
      rsp_owed--;
      rsp_room++;
    end
    if (snp_owed > 0) begin
      out_snp_credit = 1;
      snp_owed--;
      snp_room++;
    end
  endfunction

  // random processor traffic
  function void generate_ops();
    line_addr_t line;
    int word;
    int size;
    logic [7:0] mask;
    if (op_pct == 0 || footprint.size() == 0 || ops_outstanding >= max_ops) return;
    if (stream_left == 0 || !chance(op_pct)) return;
    if (sequential) begin
      line = footprint[stream_pos];
      stream_pos = (stream_pos + 1) % footprint.size();
      if (stream_left > 0) stream_left--;
    end else begin
      line = footprint[$urandom_range(footprint.size() - 1, 0)];
    end
    word = $urandom_range(WordsPerLine - 1, 0);
    if (chance(store_pct)) begin
      size = 1 << $urandom_range(3, 0);
      mask = 8'((1 << size) - 1) << (size * $urandom_range(8 / size - 1, 0));
      void'(issue(1, line, word, mask, random_word(), 0));
    end else begin
      void'(issue(0, line, word, 8'h00, '0, 0));
    end
  endfunction

  function void random_drops();
    if (drop_pml == 0 || held_q.size() == 0 || !chance_pml(drop_pml)) return;
    void'(drop(held_q[$urandom_range(held_q.size() - 1, 0)], 0));
  endfunction

  function void restart_stalled();
    int n = stalled_q.size();
    for (int i = 0; i < n && txns.size() < max_txns; i++) service(stalled_q.pop_front());
  endfunction

  function void watchdogs();
    if (now[5:0] != 0) return;
    foreach (txns[i]) begin
      if (!txns[i].timed_out && now - txns[i].created > req_timeout) begin
        txns[i].timed_out = 1;
        fail($sformatf("%s txn %0d line 0x%09h has no final response after %0d cycles",
                       txns[i].op.name(), i, txns[i].line, now - txns[i].created));
      end
    end
    if (snprsp_q.size() != 0 && now - snprsp_q[0].created > snp_timeout) begin
      fail($sformatf("snoop response waits %0d cycles for an SNPRSP credit",
                     now - snprsp_q[0].created));
      snprsp_q[0].created = now;
    end
    if (ack_q.size() != 0 && now - ack_q[0].ready > snp_timeout) begin
      fail($sformatf("ACK waits %0d cycles for an ACK credit", now - ack_q[0].ready));
      ack_q[0].ready = now;
    end
  endfunction

  function void tick(longint cycle);
    now = cycle;
    receive_credits();
    receive_rsp();
    receive_snp();
    // a response driven last cycle is taken by the L2 at this edge
    while (snprsp_landing.size() != 0) begin
      svl2_tb_l1_line landed = line_rec(snprsp_landing.pop_front());
      landed.snoops_open--;
    end
    process_rsp();
    process_snp();
    restart_stalled();
    generate_ops();
    random_drops();
    drive_req();
    drive_snprsp();
    drive_ack();
    drive_credits();
    watchdogs();
  endfunction
endclass
