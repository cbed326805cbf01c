  localparam int unsigned WaitEntries = Cfg.wait_entries;
  localparam int unsigned WaitKinds = 3;
  localparam logic [2:0] PhIdle = 3'd0;
  localparam logic [2:0] PhWait = 3'd1;
  localparam logic [2:0] PhComplete = 3'd2;
  localparam logic [2:0] PhGrant = 3'd3;
  localparam logic [2:0] PhPass = 3'd4;
  localparam logic [2:0] PhHold = 3'd5;
  localparam logic [2:0] PhReplay = 3'd6;
  localparam logic [2:0] PhReplayPass = 3'd7;

  // lines in play
  function automatic logic line_ok(line_addr_t line);
    return line < line_addr_t'(Lines);
  endfunction

  function automatic logic req_bad(svl2_bank_req_t req);
    return req.src >= requester_t'(Cores) || req.part >= part_id_t'(Cfg.partitions)
        || !(req.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE})
        || !line_ok(req.line);
  endfunction

  // tag ram lookups
  function automatic logic ram_holds(line_addr_t line, int unsigned way);
    return row[line[0]].ways[way].valid && row[line[0]].ways[way].tag == 9'(line >> 1);
  endfunction

  function automatic logic ram_has(line_addr_t line);
    return ram_holds(line, 0) || ram_holds(line, 1);
  endfunction

  // pipe stages s1 to s4
  logic [3:0] stage_valid;
  logic [3:0] stage_holds;
  pipe_kind_e [3:0] stage_kind;
  logic [3:0][0:0] stage_set;
  line_addr_t [3:0] stage_line;
  logic [3:0][0:0] stage_mshr;
  logic [3:0] stage_replay;
  logic [3:0][0:0] stage_way;
  svl2_bank_req_t [3:0] stage_req;

  always_comb begin
    stage_valid = {u_bank.u_tagpipe.s4_valid_q, u_bank.u_tagpipe.s3_valid_q,
                   u_bank.u_tagpipe.s2_valid_q, u_bank.u_tagpipe.s1_valid_q};
    stage_kind = {u_bank.u_tagpipe.s4_op_q.kind, u_bank.u_tagpipe.s3_op_q.kind,
                  u_bank.u_tagpipe.s2_op_q.kind, u_bank.u_tagpipe.s1_op_q.kind};
    stage_set = {u_bank.u_tagpipe.s4_op_q.set, u_bank.u_tagpipe.s3_op_q.set,
                 u_bank.u_tagpipe.s2_op_q.set, u_bank.u_tagpipe.s1_op_q.set};
    stage_line = {u_bank.u_tagpipe.s4_op_q.req.line, u_bank.u_tagpipe.s3_op_q.req.line,
                  u_bank.u_tagpipe.s2_op_q.req.line, u_bank.u_tagpipe.s1_op_q.req.line};
    stage_mshr = {u_bank.u_tagpipe.s4_op_q.mshr, u_bank.u_tagpipe.s3_op_q.mshr,
                  u_bank.u_tagpipe.s2_op_q.mshr, u_bank.u_tagpipe.s1_op_q.mshr};
    stage_replay = {u_bank.u_tagpipe.s4_op_q.replay, u_bank.u_tagpipe.s3_op_q.replay,
                    u_bank.u_tagpipe.s2_op_q.replay, u_bank.u_tagpipe.s1_op_q.replay};
    stage_way = {u_bank.u_tagpipe.s4_op_q.way, u_bank.u_tagpipe.s3_op_q.way,
                 u_bank.u_tagpipe.s2_op_q.way, u_bank.u_tagpipe.s1_op_q.way};
    stage_req = {u_bank.u_tagpipe.s4_op_q.req, u_bank.u_tagpipe.s3_op_q.req,
                 u_bank.u_tagpipe.s2_op_q.req, u_bank.u_tagpipe.s1_op_q.req};
    for (int unsigned s = 0; s < 4; s++) begin
      stage_holds[s] = stage_valid[s] && stage_kind[s] != OP_CREDIT;
    end
  end

  // idle during the reset walk
  logic walk_bad;
  always_comb begin
    walk_bad = stage_valid != '0 || u_bank.u_mshr.vic_lock_q != '0
        || u_bank.u_mshr.u_wait_pool.entry_valid_q != '0
        || u_bank.u_mshr.u_wait_pool.list_valid_q != '0 || st_q != '0 || ack_owed_q != '0
        || ans_valid_q != '0 || wr_state_q != '0;
    for (int unsigned c = 0; c < Cores; c++) begin
      walk_bad |= rd_state_q[c] inside {RdInBank, RdRetried};
    end
    for (int unsigned m = 0; m < Mshrs; m++) begin
      walk_bad |= u_bank.u_mshr.phase_q[m] != PhIdle;
    end
  end
  lemma_walk_idle_a :
  assert property (@(posedge clk_i) !rst_ni || (ram_ready_q ? init_done : !walk_bad));

  // The walk clears set 0 and then set 1 through the pin flops, so each clear lands a cycle
  // after it is issued and the last one in the first cycle of init_done.
  logic walk_rows_bad;
  always_comb begin
    walk_rows_bad = 1'b0;
    if (!init_done && u_bank.u_tagpipe.walk_set_q == 1'b1
        && !(tag_wr_pin_en && tag_wr_pin_addr == 1'b0 && tag_wr_pin_row == '0)) begin
      walk_rows_bad = 1'b1;
    end
    if (init_done && !ram_ready_q && (row[0] != '0
        || !(tag_wr_pin_en && tag_wr_pin_addr == 1'b1 && tag_wr_pin_row == '0))) begin
      walk_rows_bad = 1'b1;
    end
  end
  lemma_walk_rows_a :
  assert property (@(posedge clk_i) !rst_ni || !walk_rows_bad);

  // no scrub, maintenance or io ops
  logic kinds_bad;
  always_comb begin
    kinds_bad = u_bank.u_data.scrub_live_q != '0 || u_bank.u_mshr.cmo_q != '0;
    for (int unsigned s = 0; s < 4; s++) begin
      kinds_bad |= stage_valid[s] && !(stage_kind[s] inside {OP_REQ, OP_WRITE, OP_FILL,
          OP_SNPDONE, OP_GRANT, OP_VREAD, OP_CREDIT});
    end
  end
  lemma_kinds_a :
  assert property (@(posedge clk_i) !rst_ni || !kinds_bad);

  // one op per set in s1 to s4
  logic stage_bad;
  always_comb begin
    stage_bad = 1'b0;
    for (int unsigned s = 0; s < 4; s++) begin
      if (stage_holds[s] && (!line_ok(stage_line[s]) || stage_set[s] != stage_line[s][0])) begin
        stage_bad = 1'b1;
      end
      for (int unsigned t = s + 1; t < 4; t++) begin
        if (stage_holds[s] && stage_holds[t] && stage_set[s] == stage_set[t]) stage_bad = 1'b1;
      end
    end
  end
  lemma_stage_sets_a :
  assert property (@(posedge clk_i) !rst_ni || !stage_bad);

  // carried rows match the ram
  logic row_bad;
  always_comb begin
    row_bad = 1'b0;
    if (stage_holds[1] && u_bank.u_tagpipe.u_tag_ram.gen_model.rd_data_q != row[stage_set[1]]) begin
      row_bad = 1'b1;
    end
    if (stage_holds[2] && (u_bank.u_tagpipe.s3_row_q != row[stage_set[2]]
        || u_bank.u_tagpipe.s3_entry_q
           != u_bank.u_tagpipe.s3_row_q.ways[u_bank.u_tagpipe.s3_way_q])) begin
      row_bad = 1'b1;
    end
    if (stage_holds[3]
        && u_bank.u_tagpipe.s4_entry_q != row[stage_set[3]].ways[u_bank.u_tagpipe.s4_way_q]) begin
      row_bad = 1'b1;
    end
  end
  lemma_stage_rows_a :
  assert property (@(posedge clk_i) !(rst_ni && ram_ready_q) || !row_bad);

  // tag ram pin flops
  logic pins_bad;
  always_comb begin
    pins_bad = tag_rd_pin_en != u_bank.u_tagpipe.s1_valid_q
        || (u_bank.u_tagpipe.s1_valid_q && tag_rd_pin_addr != u_bank.u_tagpipe.s1_op_q.set);
    if (tag_wr_pin_en != (u_bank.u_tagpipe.s4_valid_q
        && (u_bank.u_tagpipe.s4_dec_q.upd_en || u_bank.u_tagpipe.s4_dec_q.touch))) begin
      pins_bad = 1'b1;
    end
    if (u_bank.u_tagpipe.s4_valid_q && u_bank.u_tagpipe.s4_dec_q.upd_en
        && tag_wr_pin_row.ways[u_bank.u_tagpipe.s4_way_q]
           != u_bank.u_tagpipe.s4_dec_q.upd_entry) begin
      pins_bad = 1'b1;
    end
    if (stage_holds[3] && (tag_wr_pin_addr != stage_set[3]
        || (!u_bank.u_tagpipe.s4_dec_q.upd_en
            && tag_wr_pin_row.ways[u_bank.u_tagpipe.s4_way_q] != u_bank.u_tagpipe.s4_entry_q)
        || tag_wr_pin_row.ways[!u_bank.u_tagpipe.s4_way_q]
           != row[stage_set[3]].ways[!u_bank.u_tagpipe.s4_way_q])) begin
      pins_bad = 1'b1;
    end
  end
  lemma_tag_pins_a :
  assert property (@(posedge clk_i) !(rst_ni && ram_ready_q) || !pins_bad);

  // s3 hit and hit way
  logic hit_bad;
  always_comb begin
    logic [1:0] match;
    for (int unsigned w = 0; w < 2; w++) begin
      match[w] = u_bank.u_tagpipe.s3_row_q.ways[w].valid
          && u_bank.u_tagpipe.s3_row_q.ways[w].tag == 9'(stage_line[2] >> 1);
    end
    hit_bad = stage_holds[2] && (u_bank.u_tagpipe.s3_hit_q != (match != '0)
        || (!(stage_kind[2] inside {OP_FILL, OP_VREAD}) && match != '0
            && !match[u_bank.u_tagpipe.s3_way_q]));
  end
  lemma_s3_hit_a :
  assert property (@(posedge clk_i) !(rst_ni && ram_ready_q) || !hit_bad);

  // tags in play
  logic tag_bad;
  always_comb begin
    tag_bad = 1'b0;
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned w = 0; w < 2; w++) begin
        if (row[s].ways[w].valid && row[s].ways[w].tag > 9'd2) tag_bad = 1'b1;
      end
    end
  end
  lemma_tags_a :
  assert property (@(posedge clk_i) !(rst_ni && ram_ready_q) || !tag_bad);

  // mshr entries
  logic mshr_bad;
  always_comb begin
    mshr_bad = u_bank.u_mshr.free_count_q
        != 2'(u_bank.u_mshr.free_q[0]) + 2'(u_bank.u_mshr.free_q[1])
        || (u_bank.u_mshr.free_count_q != '0
            && !u_bank.u_mshr.free_q[u_bank.u_mshr.alloc_idx_q]);
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (u_bank.u_mshr.free_q[m] && (busy[m] || u_bank.u_mshr.vic_lock_q[m]
          || u_bank.u_mshr.list_valid[m] != '0 || u_bank.u_mshr.done_pend_q[m])) begin
        mshr_bad = 1'b1;
      end
      if (u_bank.u_mshr.vic_lock_q[m] && (u_bank.u_mshr.phase_q[m] inside {PhIdle, PhReplay,
          PhReplayPass} || !line_ok(u_bank.u_mshr.vic_line_q[m])
          || u_bank.u_mshr.vic_line_q[m] == u_bank.u_mshr.req_q[m].line)) begin
        mshr_bad = 1'b1;
      end
      if (busy[m] && !line_ok(u_bank.u_mshr.req_q[m].line)) mshr_bad = 1'b1;
    end
  end
  lemma_mshr_entries_a :
  assert property (@(posedge clk_i) !rst_ni || !mshr_bad);

  // fill outstanding until the fill pass leaves s4
  logic [Mshrs-1:0] fill_pending;
  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      fill_pending[m] = u_bank.u_mshr.need_fill_q[m]
          && u_bank.u_mshr.phase_q[m] inside {PhWait, PhComplete};
      for (int unsigned s = 0; s < 4; s++) begin
        if (stage_valid[s] && stage_kind[s] == OP_FILL && stage_mshr[s] == 1'(m)) begin
          fill_pending[m] = 1'b1;
        end
      end
    end
  end

  logic lock_ram_bad;
  always_comb begin
    lock_ram_bad = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      for (int unsigned w = 0; w < 2; w++) begin
        if (busy[m] && ram_holds(u_bank.u_mshr.req_q[m].line, w)
            && u_bank.u_mshr.way_q[m] != 1'(w)) begin
          lock_ram_bad = 1'b1;
        end
      end
      if (u_bank.u_mshr.vic_lock_q[m] && ram_has(u_bank.u_mshr.vic_line_q[m])) begin
        lock_ram_bad = 1'b1;
      end
      // own way
      if (busy[m] && row[u_bank.u_mshr.req_q[m].line[0]].ways[u_bank.u_mshr.way_q[m]].valid
          && !ram_holds(u_bank.u_mshr.req_q[m].line, u_bank.u_mshr.way_q[m])) begin
        lock_ram_bad = 1'b1;
      end
      if (m == 0 && busy == 2'b11
          && u_bank.u_mshr.req_q[0].line[0] == u_bank.u_mshr.req_q[1].line[0]
          && u_bank.u_mshr.way_q[0] == u_bank.u_mshr.way_q[1]) begin
        lock_ram_bad = 1'b1;
      end
      // installed line
      if (busy[m] && !fill_pending[m]
          && !ram_holds(u_bank.u_mshr.req_q[m].line, u_bank.u_mshr.way_q[m])) begin
        lock_ram_bad = 1'b1;
      end
      // empty way until the fill
      if (busy[m] && fill_pending[m]
          && row[u_bank.u_mshr.req_q[m].line[0]].ways[u_bank.u_mshr.way_q[m]].valid) begin
        lock_ram_bad = 1'b1;
      end
    end
  end
  lemma_lock_ram_a :
  assert property (@(posedge clk_i) !(rst_ni && ram_ready_q) || !lock_ram_bad);

  // victims of s3 and s4 unlocked
  function automatic logic line_locked(line_addr_t line);
    logic found;
    found = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if ((busy[m] && u_bank.u_mshr.req_q[m].line == line)
          || (u_bank.u_mshr.vic_lock_q[m] && u_bank.u_mshr.vic_line_q[m] == line)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  line_addr_t s3_victim_line;
  line_addr_t s4_victim_line;
  assign s3_victim_line = line_addr_t'({u_bank.u_tagpipe.s3_entry_q.tag, stage_set[2]});
  assign s4_victim_line = line_addr_t'({u_bank.u_tagpipe.s4_entry_q.tag, stage_set[3]});

  logic victim_bad;
  always_comb begin
    victim_bad = 1'b0;
    if (stage_holds[2] && stage_kind[2] == OP_REQ && !u_bank.u_tagpipe.s3_hit_q
        && u_bank.u_tagpipe.s3_victim_ok_q && u_bank.u_tagpipe.s3_entry_q.valid
        && line_locked(s3_victim_line)) begin
      victim_bad = 1'b1;
    end
    if (stage_holds[3] && u_bank.u_tagpipe.s4_dec_q.victim_valid
        && line_locked(s4_victim_line)) begin
      victim_bad = 1'b1;
    end
  end
  lemma_victim_unlocked_a :
  assert property (@(posedge clk_i) !(rst_ni && ram_ready_q) || !victim_bad);

  // s4 starts only on unlocked lines
  logic start_bad;
  always_comb begin
    logic [0:0] own;
    own = u_bank.u_tagpipe.s4_dec_q.alloc ? u_bank.u_mshr.alloc_idx_q : stage_mshr[3];
    start_bad = 1'b0;
    if (stage_valid[3] && (u_bank.u_tagpipe.s4_dec_q.alloc
        || u_bank.u_tagpipe.s4_dec_q.takeover)) begin
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (own != 1'(m) && ((busy[m] && u_bank.u_mshr.req_q[m].line == stage_line[3])
            || (u_bank.u_mshr.vic_lock_q[m] && u_bank.u_mshr.vic_line_q[m] == stage_line[3]))) begin
          start_bad = 1'b1;
        end
      end
      if (u_bank.u_tagpipe.s4_dec_q.alloc && !u_bank.u_mshr.free_q[u_bank.u_mshr.alloc_idx_q]) begin
        start_bad = 1'b1;
      end
    end
  end
  lemma_start_unlocked_a :
  assert property (@(posedge clk_i) !rst_ni || !start_bad);

  // wait pool lists
  logic wait_bad;
  always_comb begin
    logic [WaitEntries-1:0][2:0] lists_of;
    wait_bad = u_bank.u_mshr.u_wait_pool.free_count_q
        != 2'(!u_bank.u_mshr.u_wait_pool.entry_valid_q[0])
         + 2'(!u_bank.u_mshr.u_wait_pool.entry_valid_q[1]);
    lists_of = '0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      for (int unsigned k = 0; k < WaitKinds; k++) begin
        logic [0:0] head;
        logic [0:0] tail;
        head = u_bank.u_mshr.u_wait_pool.list_head_q[m][k];
        tail = u_bank.u_mshr.u_wait_pool.list_tail_q[m][k];
        if (u_bank.u_mshr.u_wait_pool.list_valid_q[m][k]) begin
          if (!u_bank.u_mshr.u_wait_pool.entry_valid_q[head]
              || !u_bank.u_mshr.u_wait_pool.entry_valid_q[tail]
              || (head != tail && u_bank.u_mshr.u_wait_pool.entry_next_q[head] != tail)) begin
            wait_bad = 1'b1;
          end
          lists_of[head] = lists_of[head] + 3'd1;
          if (head != tail) lists_of[tail] = lists_of[tail] + 3'd1;
        end
      end
    end
    for (int unsigned e = 0; e < WaitEntries; e++) begin
      if (lists_of[e] != 3'(u_bank.u_mshr.u_wait_pool.entry_valid_q[e])) wait_bad = 1'b1;
    end
  end
  lemma_wait_lists_a :
  assert property (@(posedge clk_i) !rst_ni || !wait_bad);

  // A victim waiter may outlive its victim when a line waiter takes the entry over, so only
  // line and pinned waiters are tied to their holder.
  logic waiter_bad;
  always_comb begin
    waiter_bad = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      for (int unsigned k = 0; k < WaitKinds; k++) begin
        for (int unsigned e = 0; e < WaitEntries; e++) begin
          logic listed;
          line_addr_t line;
          listed = u_bank.u_mshr.u_wait_pool.list_valid_q[m][k]
              && (u_bank.u_mshr.u_wait_pool.list_head_q[m][k] == 1'(e)
                  || u_bank.u_mshr.u_wait_pool.list_tail_q[m][k] == 1'(e));
          line = u_bank.u_mshr.u_wait_pool.entry_req_q[e].line;
          if (listed && (!line_ok(line)
              || (k == 0 && line != u_bank.u_mshr.req_q[m].line)
              || (k == 2 && line[0] != u_bank.u_mshr.req_q[m].line[0]))) begin
            waiter_bad = 1'b1;
          end
        end
      end
    end
  end

  logic fields_bad;
  always_comb begin
    fields_bad = 1'b0;
    for (int unsigned e = 0; e < WaitEntries; e++) begin
      if (u_bank.u_mshr.u_wait_pool.entry_valid_q[e]
          && req_bad(u_bank.u_mshr.u_wait_pool.entry_req_q[e])) begin
        fields_bad = 1'b1;
      end
    end
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (busy[m] && req_bad(u_bank.u_mshr.req_q[m])) fields_bad = 1'b1;
    end
  end

  lemma_waiters_a :
  assert property (@(posedge clk_i) !rst_ni || !waiter_bad);
  lemma_request_fields_a :
  assert property (@(posedge clk_i) !rst_ni || !fields_bad);

  // l1 lines and ops
  logic l1_bad;
  always_comb begin
    l1_bad = 1'b0;
    for (int unsigned c = 0; c < Cores; c++) begin
      if (rd_line_q[c] >= 3'(Lines) || wr_line_q[c] >= 3'(Lines) || wr_state_q[c] > WrDone
          || !(rd_op_q[c] inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE})
          || !(wr_op_q[c] inside {REQ_WRITE_BACK, REQ_EVICT})) begin
        l1_bad = 1'b1;
      end
    end
  end
  lemma_l1_lines_a :
  assert property (@(posedge clk_i) !rst_ni || !l1_bad);

  // op fields in s1 to s4
  logic op_bad;
  always_comb begin
    op_bad = 1'b0;
    for (int unsigned s = 0; s < 4; s++) begin
      requester_t src;
      logic is_core;
      logic is_io;
      logic [1:0] core;
      logic credited;
      logic req_credited;
      svl2_bank_req_t req;
      logic rsv;
      logic rsv_grant;
      logic rsv_rsp;
      unique case (s)
        0: begin
          src = u_bank.u_tagpipe.s1_op_q.req.src;
          is_core = u_bank.u_tagpipe.s1_op_q.is_core;
          is_io = u_bank.u_tagpipe.s1_op_q.is_io;
          core = u_bank.u_tagpipe.s1_op_q.core;
          credited = u_bank.u_tagpipe.s1_op_q.credited;
          req_credited = u_bank.u_tagpipe.s1_op_q.req.credited;
          req = u_bank.u_tagpipe.s1_op_q.req;
          rsv = u_bank.u_tagpipe.s1_op_q.rsv;
          rsv_grant = u_bank.u_tagpipe.s1_op_q.rsv_grant;
          rsv_rsp = u_bank.u_tagpipe.s1_op_q.rsv_rsp;
        end
        1: begin
          src = u_bank.u_tagpipe.s2_op_q.req.src;
          is_core = u_bank.u_tagpipe.s2_op_q.is_core;
          is_io = u_bank.u_tagpipe.s2_op_q.is_io;
          core = u_bank.u_tagpipe.s2_op_q.core;
          credited = u_bank.u_tagpipe.s2_op_q.credited;
          req_credited = u_bank.u_tagpipe.s2_op_q.req.credited;
          req = u_bank.u_tagpipe.s2_op_q.req;
          rsv = u_bank.u_tagpipe.s2_op_q.rsv;
          rsv_grant = u_bank.u_tagpipe.s2_op_q.rsv_grant;
          rsv_rsp = u_bank.u_tagpipe.s2_op_q.rsv_rsp;
        end
        2: begin
          src = u_bank.u_tagpipe.s3_op_q.req.src;
          is_core = u_bank.u_tagpipe.s3_op_q.is_core;
          is_io = u_bank.u_tagpipe.s3_op_q.is_io;
          core = u_bank.u_tagpipe.s3_op_q.core;
          credited = u_bank.u_tagpipe.s3_op_q.credited;
          req_credited = u_bank.u_tagpipe.s3_op_q.req.credited;
          req = u_bank.u_tagpipe.s3_op_q.req;
          rsv = u_bank.u_tagpipe.s3_op_q.rsv;
          rsv_grant = u_bank.u_tagpipe.s3_op_q.rsv_grant;
          rsv_rsp = u_bank.u_tagpipe.s3_op_q.rsv_rsp;
        end
        default: begin
          src = u_bank.u_tagpipe.s4_op_q.req.src;
          is_core = u_bank.u_tagpipe.s4_op_q.is_core;
          is_io = u_bank.u_tagpipe.s4_op_q.is_io;
          core = u_bank.u_tagpipe.s4_op_q.core;
          credited = u_bank.u_tagpipe.s4_op_q.credited;
          req_credited = u_bank.u_tagpipe.s4_op_q.req.credited;
          req = u_bank.u_tagpipe.s4_op_q.req;
          rsv = u_bank.u_tagpipe.s4_op_q.rsv;
          rsv_grant = u_bank.u_tagpipe.s4_op_q.rsv_grant;
          rsv_rsp = u_bank.u_tagpipe.s4_op_q.rsv_rsp;
        end
      endcase
      if (stage_valid[s] && (src >= requester_t'(Cores) || !is_core || is_io
          || core != 2'(src) || (credited && stage_kind[s] != OP_REQ)
          || (stage_kind[s] == OP_REQ && credited != req_credited)
          || (stage_kind[s] inside {OP_REQ, OP_FILL, OP_SNPDONE, OP_GRANT} && req_bad(req))
          || (stage_kind[s] == OP_WRITE && !(req.op inside {REQ_WRITE_BACK, REQ_EVICT}))
          || (stage_kind[s] inside {OP_REQ, OP_FILL, OP_SNPDONE, OP_GRANT}
              && (rsv_grant != rsv || rsv_rsp != rsv))
          || (stage_kind[s] inside {OP_REQ, OP_GRANT, OP_WRITE, OP_CREDIT} && !rsv)
          || (stage_kind[s] inside {OP_WRITE, OP_CREDIT} && (rsv_grant || !rsv_rsp))
          || (stage_kind[s] == OP_VREAD && (rsv || rsv_grant || rsv_rsp)))) begin
        op_bad = 1'b1;
      end
    end
  end
  lemma_stage_ops_a :
  assert property (@(posedge clk_i) !rst_ni || !op_bad);

  // row written by s4
  logic new_row_bad;
  always_comb begin
    row_t new_row;
    new_row = tag_wr_pin_row;
    new_row_bad = 1'b0;
    for (int unsigned w = 0; w < 2; w++) begin
      if (new_row.ways[w].valid && new_row.ways[w].excl
          && !(new_row.ways[w].pres == 2'b01 || new_row.ways[w].pres == 2'b10)) begin
        new_row_bad = 1'b1;
      end
      if (new_row.ways[w].valid && new_row.ways[w].tag > 9'd2) new_row_bad = 1'b1;
    end
    if (new_row.ways[0].valid && new_row.ways[1].valid
        && new_row.ways[0].tag == new_row.ways[1].tag) begin
      new_row_bad = 1'b1;
    end
  end
  lemma_s4_row_a :
  assert property (@(posedge clk_i) !(rst_ni && ram_ready_q) || !stage_holds[3] || !new_row_bad);

  // fifo pointers
  function automatic logic fifo2_bad(logic rd_ptr, logic wr_ptr, logic [1:0] count);
    return count > 2'd2 || wr_ptr != (rd_ptr ^ count[0]);
  endfunction

  logic fifo_bad;
  always_comb begin
    fifo_bad = fifo2_bad(u_bank.u_credit.u_offer.rd_ptr_q, u_bank.u_credit.u_offer.wr_ptr_q,
                         u_bank.u_credit.u_offer.count_q)
        || fifo2_bad(u_bank.u_snoop.gen_core[0].u_queue.rd_ptr_q,
                     u_bank.u_snoop.gen_core[0].u_queue.wr_ptr_q,
                     u_bank.u_snoop.gen_core[0].u_queue.count_q)
        || fifo2_bad(u_bank.u_snoop.gen_core[1].u_queue.rd_ptr_q,
                     u_bank.u_snoop.gen_core[1].u_queue.wr_ptr_q,
                     u_bank.u_snoop.gen_core[1].u_queue.count_q)
        || u_bank.u_data.gen_rsp[0].u_slots.rd_ptr_q != '0
        || u_bank.u_data.gen_rsp[0].u_slots.wr_ptr_q != '0
        || u_bank.u_data.gen_rsp[1].u_slots.rd_ptr_q != '0
        || u_bank.u_data.gen_rsp[1].u_slots.wr_ptr_q != '0;
  end
  lemma_fifo_pointers_a :
  assert property (@(posedge clk_i) !rst_ni || !fifo_bad);

  // credit sources
  logic credit_bad;
  always_comb begin
    credit_bad = 1'b0;
    for (int unsigned p = 0; p < Cfg.partitions; p++) begin
      for (int unsigned r = Cores; r < RequesterCmo + 1; r++) begin
        if (u_bank.u_credit.pend_q[p][r] != '0) credit_bad = 1'b1;
      end
    end
    for (int unsigned e = 0; e < 2; e++) begin
      if (2'(e) < u_bank.u_credit.u_offer.count_q) begin
        logic slot;
        slot = u_bank.u_credit.u_offer.rd_ptr_q ^ 1'(e);
        if (u_bank.u_credit.u_offer.storage_q[slot].src >= requester_t'(Cores)
            || u_bank.u_credit.u_offer.storage_q[slot].part >= part_id_t'(Cfg.partitions)) begin
          credit_bad = 1'b1;
        end
      end
    end
  end
  lemma_credit_sources_a :
  assert property (@(posedge clk_i) !rst_ni || !credit_bad);

  // mshr passes in the pipe
  logic pass_bad;
  always_comb begin
    pass_bad = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      logic [1:0] passes;
      logic [1:0] replays;
      passes = '0;
      replays = '0;
      for (int unsigned s = 0; s < 4; s++) begin
        if (stage_valid[s] && stage_mshr[s] == 1'(m)) begin
          passes += 2'(stage_kind[s] inside {OP_FILL, OP_SNPDONE, OP_GRANT});
          replays += 2'(stage_kind[s] == OP_REQ && stage_replay[s]);
          if ((stage_kind[s] inside {OP_FILL, OP_SNPDONE, OP_GRANT}
               || (stage_kind[s] == OP_REQ && stage_replay[s]))
              && stage_line[s] != u_bank.u_mshr.req_q[m].line) begin
            pass_bad = 1'b1;
          end
          if (stage_kind[s] inside {OP_FILL, OP_SNPDONE, OP_GRANT}
              && stage_req[s] != u_bank.u_mshr.req_q[m]) begin
            pass_bad = 1'b1;
          end
          if (stage_kind[s] inside {OP_FILL, OP_SNPDONE, OP_GRANT, OP_VREAD}
              && stage_way[s] != u_bank.u_mshr.way_q[m]) begin
            pass_bad = 1'b1;
          end
          if ((stage_kind[s] == OP_FILL && !u_bank.u_mshr.need_fill_q[m])
              || (stage_kind[s] == OP_SNPDONE && u_bank.u_mshr.need_fill_q[m])) begin
            pass_bad = 1'b1;
          end
          if (stage_kind[s] == OP_VREAD && (stage_line[s] != u_bank.u_mshr.vic_line_q[m]
              || !u_bank.u_mshr.vic_lock_q[m] || !u_bank.u_mshr.wbuf_held_q[m]
              || !u_bank.u_mshr.l2_dirty_q[m] || !u_bank.u_mshr.vread_issued_q[m]
              || u_bank.u_mshr.u_victim.vread_landed_q[m])) begin
            pass_bad = 1'b1;
          end
        end
      end
      if (passes != 2'(u_bank.u_mshr.phase_q[m] == PhPass)
          || replays != 2'(u_bank.u_mshr.phase_q[m] == PhReplayPass)) begin
        pass_bad = 1'b1;
      end
    end
  end
  lemma_passes_a :
  assert property (@(posedge clk_i) !rst_ni || !pass_bad);

  // A credited request that waits keeps its mshr reservation in the wait pool but not its wait
  // entry reservation, so the two counts differ by the credited waiters.
  logic [3:0] credit_rsp_count;
  logic [3:0] credited_op_count;
  logic [3:0] credited_wait_count;
  logic [3:0] credit_pass_count;
  logic [3:0] credited_l1_count;
  logic reserve_bad;
  always_comb begin
    credit_rsp_count = 4'(u_bank.u_data.d1_rsp_valid_q && u_bank.u_data.d1_rsp_q.op == RSP_CREDIT)
        + 4'(u_bank.u_data.d2_rsp_valid_q && u_bank.u_data.d2_rsp_q.op == RSP_CREDIT);
    credited_op_count = '0;
    credit_pass_count = '0;
    credited_wait_count = '0;
    credited_l1_count = '0;
    for (int unsigned c = 0; c < Cores; c++) begin
      credit_rsp_count += 4'(rsp_valid[c] && rsp[c].op == RSP_CREDIT);
      credited_l1_count += 4'(rd_state_q[c] == RdQueued && rd_credited_q[c]);
    end
    credited_op_count = 4'(stage_valid[0] && stage_kind[0] == OP_REQ
                           && u_bank.u_tagpipe.s1_op_q.credited)
        + 4'(stage_valid[1] && stage_kind[1] == OP_REQ && u_bank.u_tagpipe.s2_op_q.credited)
        + 4'(stage_valid[2] && stage_kind[2] == OP_REQ && u_bank.u_tagpipe.s3_op_q.credited)
        + 4'(stage_valid[3] && stage_kind[3] == OP_REQ && u_bank.u_tagpipe.s4_op_q.credited);
    for (int unsigned s = 0; s < 4; s++) begin
      credit_pass_count += 4'(stage_valid[s] && stage_kind[s] == OP_CREDIT);
    end
    for (int unsigned e = 0; e < WaitEntries; e++) begin
      credited_wait_count += 4'(u_bank.u_mshr.u_wait_pool.entry_valid_q[e]
                                && u_bank.u_mshr.u_wait_pool.entry_req_q[e].credited);
    end
    reserve_bad = 4'(u_bank.u_credit.rsv_wait_q) != 4'(u_bank.u_credit.u_offer.count_q)
        + credit_pass_count + credit_rsp_count + credited_l1_count + credited_op_count
        || 4'(u_bank.u_credit.rsv_mshr_q) != 4'(u_bank.u_credit.u_offer.count_q)
        + credit_pass_count + credit_rsp_count + credited_l1_count + credited_op_count
        + credited_wait_count
        || 4'(u_bank.u_mshr.free_count_q) < 4'(u_bank.u_credit.rsv_mshr_q)
        + 4'(stage_valid[3] && !u_bank.u_tagpipe.s4_op_q.credited
             && u_bank.u_tagpipe.s4_dec_q.alloc)
        || 4'(u_bank.u_mshr.u_wait_pool.free_count_q) < 4'(u_bank.u_credit.rsv_wait_q)
        + 4'(stage_valid[3] && !u_bank.u_tagpipe.s4_op_q.credited
             && u_bank.u_tagpipe.s4_dec_q.wait_valid);
  end
  lemma_reservations_a :
  assert property (@(posedge clk_i) !rst_ni || !reserve_bad);

  // s3 saw the pin holder busy a cycle ago, so no waiter lands on a free entry
  logic holder_bad;
  always_comb begin
    logic [0:0] pin_holder;
    logic [0:0] wait_holder;
    pin_holder = u_bank.u_tagpipe.s3_pin_holder_q;
    wait_holder = u_bank.u_tagpipe.s4_dec_q.wait_holder;
    holder_bad = (stage_valid[2] && u_bank.u_tagpipe.s3_pin_any_q
        && (u_bank.u_mshr.free_q[pin_holder] || (u_bank.u_mshr.phase_q[pin_holder] == PhIdle
            && u_bank.u_mshr.u_free.idle_prev_q[pin_holder])))
        || (stage_valid[2] && u_bank.u_tagpipe.s3_pin_any_q
            && u_bank.u_mshr.req_q[pin_holder].line[0] != stage_set[2])
        || (stage_valid[3] && u_bank.u_tagpipe.s4_dec_q.wait_valid
            && (u_bank.u_mshr.free_q[wait_holder]
                || (u_bank.u_tagpipe.s4_dec_q.wait_kind == WAIT_LINE
                    && u_bank.u_mshr.req_q[wait_holder].line != stage_line[3])
                || (u_bank.u_tagpipe.s4_dec_q.wait_kind == WAIT_VICTIM
                    && u_bank.u_mshr.vic_line_q[wait_holder] != stage_line[3])
                || (u_bank.u_tagpipe.s4_dec_q.wait_kind == WAIT_PINNED
                    && u_bank.u_mshr.req_q[wait_holder].line[0] != stage_set[3])));
  end
  lemma_holder_busy_a :
  assert property (@(posedge clk_i) !rst_ni || !holder_bad);

  // Open transactions per core. A RETRY on its way already has its credit pending, so it
  // counts on both sides.
  function automatic logic rsp_is(logic valid, rsp_op_e op, logic [1:0] kind);
    unique case (kind)
      2'd0: return valid && op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_E_DATALESS, RSP_RETRY};
      2'd1: return valid && op == RSP_CREDIT;
      default: return valid && op == RSP_COMP;
    endcase
  endfunction

  logic [Cores-1:0][3:0] rsp_slot_used;
  logic [Cores-1:0][3:0] grant_slot_used;
  logic [Cores-1:0][7:0] reads_open;
  logic [Cores-1:0][7:0] credits_open;
  logic [Cores-1:0][7:0] writes_open;
  logic [Cores-1:0][7:0] comps_open;
  logic [Cores-1:0][7:0] retries_open;
  logic [Cores-1:0][3:0] stage_own;
  logic [Cores-1:0][3:0] stage_rsv_grant;
  logic [Cores-1:0][3:0] stage_rsv_rsp;
  logic [Cores-1:0][2:0] rsp_here;
  rsp_op_e [Cores-1:0][2:0] rsp_here_op;
  logic txn_bad;

  always_comb begin
    for (int unsigned c = 0; c < Cores; c++) begin
      stage_own[c][0] = stage_valid[0] && u_bank.u_tagpipe.s1_op_q.req.src == requester_t'(c);
      stage_own[c][1] = stage_valid[1] && u_bank.u_tagpipe.s2_op_q.req.src == requester_t'(c);
      stage_own[c][2] = stage_valid[2] && u_bank.u_tagpipe.s3_op_q.req.src == requester_t'(c);
      stage_own[c][3] = stage_valid[3] && u_bank.u_tagpipe.s4_op_q.req.src == requester_t'(c);
      stage_rsv_grant[c] = {u_bank.u_tagpipe.s4_op_q.rsv_grant, u_bank.u_tagpipe.s3_op_q.rsv_grant,
                            u_bank.u_tagpipe.s2_op_q.rsv_grant, u_bank.u_tagpipe.s1_op_q.rsv_grant}
          & stage_own[c];
      stage_rsv_rsp[c] = {u_bank.u_tagpipe.s4_op_q.rsv_rsp, u_bank.u_tagpipe.s3_op_q.rsv_rsp,
                          u_bank.u_tagpipe.s2_op_q.rsv_rsp, u_bank.u_tagpipe.s1_op_q.rsv_rsp}
          & stage_own[c];
      rsp_here[c][0] = u_bank.u_data.d1_rsp_valid_q && u_bank.u_data.d1_core_q == 1'(c);
      rsp_here[c][1] = u_bank.u_data.d2_rsp_valid_q && u_bank.u_data.d2_core_q == 1'(c);
      rsp_here[c][2] = rsp_valid[c];
      rsp_here_op[c] = {rsp[c].op, u_bank.u_data.d2_rsp_q.op, u_bank.u_data.d1_rsp_q.op};
    end
  end

  always_comb begin
    txn_bad = 1'b0;
    for (int unsigned c = 0; c < Cores; c++) begin
      reads_open[c] = '0;
      credits_open[c] = '0;
      writes_open[c] = '0;
      comps_open[c] = '0;
      retries_open[c] = '0;
      rsp_slot_used[c] = '0;
      grant_slot_used[c] = 4'(u_bank.u_snoop.grant_valid_q[c]);
      for (int unsigned s = 0; s < 4; s++) begin
        reads_open[c] += 8'(stage_own[c][s] && stage_kind[s] == OP_REQ);
        writes_open[c] += 8'(stage_own[c][s] && stage_kind[s] == OP_WRITE);
        credits_open[c] += 8'(stage_own[c][s] && stage_kind[s] == OP_CREDIT);
        rsp_slot_used[c] += 4'(stage_rsv_rsp[c][s]);
        grant_slot_used[c] += 4'(stage_rsv_grant[c][s]);
        if (stage_own[c][s] && ((stage_kind[s] == OP_REQ
            && !(stage_rsv_grant[c][s] && stage_rsv_rsp[c][s]))
            || (stage_kind[s] inside {OP_WRITE, OP_CREDIT}
                && (stage_rsv_grant[c][s] || !stage_rsv_rsp[c][s]))
            || (stage_kind[s] == OP_VREAD && (stage_rsv_grant[c][s] || stage_rsv_rsp[c][s]))
            || (stage_rsv_grant[c][s] && !stage_rsv_rsp[c][s]))) begin
          txn_bad = 1'b1;
        end
      end
      for (int unsigned e = 0; e < WaitEntries; e++) begin
        reads_open[c] += 8'(u_bank.u_mshr.u_wait_pool.entry_valid_q[e]
                            && u_bank.u_mshr.u_wait_pool.entry_req_q[e].src == requester_t'(c));
      end
      for (int unsigned m = 0; m < Mshrs; m++) begin
        reads_open[c] += 8'(u_bank.u_mshr.phase_q[m] inside {PhWait, PhComplete, PhGrant, PhPass}
                            && u_bank.u_mshr.req_q[m].src == requester_t'(c));
      end
      for (int unsigned p = 0; p < Cfg.partitions; p++) begin
        credits_open[c] += 8'(u_bank.u_credit.pend_q[p][c]);
        if (u_bank.u_credit.pend_q[p][c] != '0 && rd_part_q[c] != 1'(p)) txn_bad = 1'b1;
      end
      for (int unsigned e = 0; e < 2; e++) begin
        logic slot;
        slot = u_bank.u_credit.u_offer.rd_ptr_q ^ 1'(e);
        if (2'(e) < u_bank.u_credit.u_offer.count_q
            && u_bank.u_credit.u_offer.storage_q[slot].src == requester_t'(c)) begin
          credits_open[c] += 8'd1;
          if (u_bank.u_credit.u_offer.storage_q[slot].part[0] != rd_part_q[c]) txn_bad = 1'b1;
        end
      end
      for (int unsigned k = 0; k < 3; k++) begin
        reads_open[c] += 8'(rsp_is(rsp_here[c][k], rsp_here_op[c][k], 2'd0));
        credits_open[c] += 8'(rsp_is(rsp_here[c][k], rsp_here_op[c][k], 2'd1));
        comps_open[c] += 8'(rsp_is(rsp_here[c][k], rsp_here_op[c][k], 2'd2));
        retries_open[c] += 8'(rsp_here[c][k] && rsp_here_op[c][k] == RSP_RETRY);
        rsp_slot_used[c] += 4'(rsp_here[c][k]);
        if (rsp_here[c][k] && !(rsp_here_op[c][k] inside {RSP_GRANT_S, RSP_GRANT_E,
            RSP_GRANT_E_DATALESS, RSP_RETRY, RSP_CREDIT, RSP_COMP})) begin
          txn_bad = 1'b1;
        end
      end
      if (reads_open[c] != 8'(rd_state_q[c] == RdInBank)
          || credits_open[c] != 8'(rd_state_q[c] == RdRetried) + retries_open[c]
          || writes_open[c] != 8'(wr_state_q[c] == WrInBank)
          || comps_open[c] != 8'(wr_state_q[c] == WrDone)
          || 4'(u_bank.u_tagpipe.u_slots.rsp_cnt_q[c]) + rsp_slot_used[c] != 4'd1
          || 4'(u_bank.u_tagpipe.u_slots.grant_cnt_q[c]) + grant_slot_used[c] != 4'd1) begin
        txn_bad = 1'b1;
      end
    end
  end
  lemma_transactions_a :
  assert property (@(posedge clk_i) !rst_ni || !txn_bad);

  // data ram pin copies against the s4 command
  logic data_pins_bad;
  always_comb begin
    data_pins_bad = u_bank.u_data.cmd_read
        != (u_bank.u_data.cmd_valid_i && u_bank.u_data.cmd_i.kind == DATA_READ)
        || u_bank.u_data.cmd_write != (u_bank.u_data.cmd_valid_i
            && u_bank.u_data.cmd_i.kind inside {DATA_WRITE, DATA_WRITE_FWD});
    if ((u_bank.u_data.cmd_read || u_bank.u_data.cmd_write)
        && (u_bank.u_data.ram_set_q != u_bank.u_data.cmd_i.set[0]
            || u_bank.u_data.ram_way_q != u_bank.u_data.cmd_i.way[0])) begin
      data_pins_bad = 1'b1;
    end
  end
  lemma_data_pins_a :
  assert property (@(posedge clk_i) !rst_ni || !data_pins_bad);

  // victim progress and the one write-back buffer
  logic victim_progress_bad;
  always_comb begin
    logic [1:0] holders;
    logic [1:0] reads_out;
    holders = '0;
    reads_out = 2'(u_bank.u_data.d1_wbuf_valid_q) + 2'(u_bank.u_data.d2_wbuf_valid_q);
    victim_progress_bad = 1'b0;
    for (int unsigned s = 0; s < 4; s++) begin
      reads_out += 2'(stage_valid[s] && stage_kind[s] == OP_VREAD);
    end
    for (int unsigned m = 0; m < Mshrs; m++) begin
      logic held;
      logic [1:0] own_reads;
      held = (u_bank.u_mshr.vic_lock_q[m] && u_bank.u_mshr.wbuf_held_q[m])
          || u_bank.u_mshr.done_pend_q[m];
      holders += 2'(held);
      own_reads = 2'(u_bank.u_mshr.vic_lock_q[m] && u_bank.u_mshr.wbuf_held_q[m]
                     && u_bank.u_mshr.vread_issued_q[m] && !u_bank.u_mshr.u_victim.vread_landed_q[m]);
      if (u_bank.u_mshr.vic_lock_q[m] && ((u_bank.u_mshr.u_victim.vread_landed_q[m]
          && !u_bank.u_mshr.vread_issued_q[m]) || (u_bank.u_mshr.vread_issued_q[m]
          && !(u_bank.u_mshr.wbuf_held_q[m] && u_bank.u_mshr.l2_dirty_q[m]))
          || (u_bank.u_mshr.wbuf_held_q[m] && !u_bank.u_mshr.wbuf_need_q[m])
          || (u_bank.u_mshr.l2_dirty_q[m] && !u_bank.u_mshr.wbuf_need_q[m]))) begin
        victim_progress_bad = 1'b1;
      end
      if (held && u_bank.u_mshr.wbuf_q[m] != '0) victim_progress_bad = 1'b1;
      if (u_bank.u_mshr.done_pend_q[m] && (u_bank.u_mshr.vic_lock_q[m]
          || u_bank.u_mshr.u_victim.done_idx_q[m] != '0)) begin
        victim_progress_bad = 1'b1;
      end
      if (own_reads != '0 && reads_out != 2'd1) victim_progress_bad = 1'b1;
      if (reads_out != '0 && held && u_bank.u_mshr.vic_lock_q[m] && own_reads == '0) begin
        victim_progress_bad = 1'b1;
      end
    end
    if (holders > 2'd1 || (holders != '0) != buf_busy_q
        || (reads_out != '0 && holders == '0)) begin
      victim_progress_bad = 1'b1;
    end
    if (u_bank.u_mshr.u_victim.wb_owner_valid_q && !(u_bank.u_mshr.vic_lock_q[u_bank.u_mshr.u_victim.wb_owner_q]
        && u_bank.u_mshr.wbuf_need_q[u_bank.u_mshr.u_victim.wb_owner_q]
        && !u_bank.u_mshr.wbuf_held_q[u_bank.u_mshr.u_victim.wb_owner_q])) begin
      victim_progress_bad = 1'b1;
    end
  end
  lemma_victim_progress_a :
  assert property (@(posedge clk_i) !rst_ni || !victim_progress_bad);

  // no io responses
  lemma_no_io_response_a :
  assert property (@(posedge clk_i) !rst_ni
      || !((u_bank.u_data.d1_rsp_valid_q && u_bank.u_data.d1_io_q)
           || (u_bank.u_data.d2_rsp_valid_q && u_bank.u_data.d2_io_q)));

  // transaction fields and grant entries
  function automatic logic read_req_bad(svl2_bank_req_t req, int unsigned c);
    return req.line != line_addr_t'(rd_line_q[c]) || req.op != rd_op_q[c]
        || req.txn != txn_of(1'b0, rd_line_q[c]) || req.part != part_id_t'(rd_part_q[c])
        || req.credited != rd_credited_q[c];
  endfunction

  logic fields_match_bad;
  always_comb begin
    fields_match_bad = 1'b0;
    for (int unsigned c = 0; c < Cores; c++) begin
      logic [2:0] grants_out;
      grants_out = 3'(ack_owed_q[c]);
      for (int unsigned s = 0; s < 4; s++) begin
        logic own;
        svl2_bank_req_t req;
        unique case (s)
          0: req = u_bank.u_tagpipe.s1_op_q.req;
          1: req = u_bank.u_tagpipe.s2_op_q.req;
          2: req = u_bank.u_tagpipe.s3_op_q.req;
          default: req = u_bank.u_tagpipe.s4_op_q.req;
        endcase
        own = stage_valid[s] && req.src == requester_t'(c);
        if (own && stage_kind[s] == OP_REQ && read_req_bad(req, c)) fields_match_bad = 1'b1;
        if (own && stage_kind[s] == OP_CREDIT && req.part != part_id_t'(rd_part_q[c])) begin
          fields_match_bad = 1'b1;
        end
        if (own && stage_kind[s] == OP_WRITE && (req.line != line_addr_t'(wr_line_q[c])
            || req.op != wr_op_q[c] || req.txn != txn_of(1'b1, wr_line_q[c]))) begin
          fields_match_bad = 1'b1;
        end
      end
      for (int unsigned e = 0; e < WaitEntries; e++) begin
        if (u_bank.u_mshr.u_wait_pool.entry_valid_q[e]
            && u_bank.u_mshr.u_wait_pool.entry_req_q[e].src == requester_t'(c)
            && read_req_bad(u_bank.u_mshr.u_wait_pool.entry_req_q[e], c)) begin
          fields_match_bad = 1'b1;
        end
      end
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (u_bank.u_mshr.phase_q[m] inside {PhWait, PhComplete, PhGrant, PhPass}
            && u_bank.u_mshr.req_q[m].src == requester_t'(c)
            && read_req_bad(u_bank.u_mshr.req_q[m], c)) begin
          fields_match_bad = 1'b1;
        end
      end
      for (int unsigned k = 0; k < 3; k++) begin
        logic valid;
        svl2_rsp_msg_t msg;
        unique case (k)
          0: begin
            valid = u_bank.u_data.d1_rsp_valid_q && u_bank.u_data.d1_core_q == 1'(c);
            msg = u_bank.u_data.d1_rsp_q;
          end
          1: begin
            valid = u_bank.u_data.d2_rsp_valid_q && u_bank.u_data.d2_core_q == 1'(c);
            msg = u_bank.u_data.d2_rsp_q;
          end
          default: begin
            valid = rsp_valid[c];
            msg = rsp[c];
          end
        endcase
        if (valid && msg.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_E_DATALESS}) begin
          grants_out += 3'd1;
        end
        if (valid && ((msg.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_E_DATALESS, RSP_RETRY}
                       && msg.txn != txn_of(1'b0, rd_line_q[c]))
            || (msg.op == RSP_COMP && msg.txn != txn_of(1'b1, wr_line_q[c]))
            || (msg.op inside {RSP_RETRY, RSP_CREDIT} && msg.part != part_id_t'(rd_part_q[c]))
            || (msg.op == RSP_RETRY && rd_credited_q[c]))) begin
          fields_match_bad = 1'b1;
        end
      end
      if (grants_out != 3'(u_bank.u_snoop.grant_valid_q[c]) || gnt_open_q[c] != grants_out[0]
          || (gnt_open_q[c] && (u_bank.u_snoop.grant_line_q[c] != line_addr_t'(gnt_line_q[c])
              || gnt_line_q[c] >= 3'(Lines)))) begin
        fields_match_bad = 1'b1;
      end
    end
  end
  lemma_transaction_fields_a :
  assert property (@(posedge clk_i) !rst_ni || !fields_match_bad);

  // every way is allowed, so only pins leave s3 without a victim
  lemma_s3_victim_a :
  assert property (@(posedge clk_i) !rst_ni || !stage_valid[2]
      || u_bank.u_tagpipe.s3_victim_ok_q || u_bank.u_tagpipe.s3_pin_any_q);

  // write-back buffer index
  logic wbuf_index_bad;
  always_comb begin
    wbuf_index_bad = (u_bank.u_data.d1_wbuf_valid_q && u_bank.u_data.d1_wbuf_q != '0)
        || (u_bank.u_data.d2_wbuf_valid_q && u_bank.u_data.d2_wbuf_q != '0)
        || (stage_valid[0] && stage_kind[0] == OP_VREAD && u_bank.u_tagpipe.s1_op_q.wbuf != '0)
        || (stage_valid[1] && stage_kind[1] == OP_VREAD && u_bank.u_tagpipe.s2_op_q.wbuf != '0)
        || (stage_valid[2] && stage_kind[2] == OP_VREAD && u_bank.u_tagpipe.s3_op_q.wbuf != '0)
        || (stage_valid[3] && stage_kind[3] == OP_VREAD && u_bank.u_tagpipe.s4_op_q.wbuf != '0);
  end
  lemma_wbuf_index_a :
  assert property (@(posedge clk_i) !rst_ni || !wbuf_index_bad);

  // age order
  lemma_age_order_a :
  assert property (@(posedge clk_i) !rst_ni || (!u_bank.u_mshr.older_q[0][0]
      && !u_bank.u_mshr.older_q[1][1]
      && !(u_bank.u_mshr.older_q[0][1] && u_bank.u_mshr.older_q[1][0])));

  // fill and victim read ways
  lemma_own_way_a :
  assert property (@(posedge clk_i) !rst_ni
      || !((stage_valid[2] && stage_kind[2] inside {OP_FILL, OP_VREAD}
            && u_bank.u_tagpipe.s3_way_q != stage_way[2])
           || (stage_valid[3] && stage_kind[3] inside {OP_FILL, OP_VREAD}
               && u_bank.u_tagpipe.s4_way_q != stage_way[3])));

  // no io entries
  lemma_no_io_entry_a :
  assert property (@(posedge clk_i) !rst_ni
      || (u_bank.u_mshr.io_install_q == '0 && u_bank.u_mshr.io_base_q == '0));

  // memory reads
  logic memory_bad;
  always_comb begin
    memory_bad = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      logic waiting;
      waiting = u_bank.u_mshr.phase_q[m] == PhWait && u_bank.u_mshr.need_fill_q[m]
          && u_bank.u_mshr.rd_issued_q[m] && u_bank.u_mshr.beat_q[m] != 2'b11;
      if (rd_open_q[m] != waiting || (waiting && beat_q[m] != u_bank.u_mshr.beat_q[m])
          || (busy[m] && !u_bank.u_mshr.rd_issued_q[m] && u_bank.u_mshr.beat_q[m] != '0)
          || (busy[m] && u_bank.u_mshr.rd_issued_q[m] && !u_bank.u_mshr.need_fill_q[m])
          || (u_bank.u_mshr.phase_q[m] inside {PhComplete, PhPass, PhGrant}
              && u_bank.u_mshr.need_fill_q[m] && u_bank.u_mshr.beat_q[m] != 2'b11)) begin
        memory_bad = 1'b1;
      end
    end
  end
  lemma_memory_reads_a :
  assert property (@(posedge clk_i) !rst_ni || !memory_bad);

  // pins seen by s3
  logic s3_pin_bad;
  always_comb begin
    s3_pin_bad = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (stage_holds[2] && busy[m] && u_bank.u_mshr.req_q[m].line[0] == stage_set[2]
          && (!u_bank.u_tagpipe.s3_pin_any_q
              || (stage_kind[2] == OP_REQ && !u_bank.u_tagpipe.s3_hit_q
                  && u_bank.u_tagpipe.s3_victim_ok_q
                  && u_bank.u_tagpipe.s3_way_q == u_bank.u_mshr.way_q[m]))) begin
        s3_pin_bad = 1'b1;
      end
    end
  end
  lemma_s3_pins_a :
  assert property (@(posedge clk_i) !rst_ni || !s3_pin_bad);

  // Each pending snoop is in exactly one place: to do, in its core's queue, or answered and
  // waiting in the l1's answer slot.
  logic snoop_bad;
  always_comb begin
    snoop_bad = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (u_bank.u_snoop.req_pend_q[m] != '0 && !(u_bank.u_mshr.phase_q[m] == PhWait
          && u_bank.u_mshr.need_snoop_q[m] && !u_bank.u_mshr.snoop_done_q[m]
          && u_bank.u_snoop.req_line_q[m] == u_bank.u_mshr.req_q[m].line)) begin
        snoop_bad = 1'b1;
      end
      if (u_bank.u_mshr.phase_q[m] == PhWait && u_bank.u_mshr.need_snoop_q[m]
          && !u_bank.u_mshr.snoop_done_q[m] && u_bank.u_snoop.req_pend_q[m] == '0) begin
        snoop_bad = 1'b1;
      end
      if ((u_bank.u_snoop.vic_pend_q[m] != '0) != (u_bank.u_mshr.vic_lock_q[m]
          && u_bank.u_mshr.vic_snoop_q[m])) begin
        snoop_bad = 1'b1;
      end
      if (u_bank.u_snoop.vic_pend_q[m] != '0
          && u_bank.u_snoop.vic_line_q[m] != u_bank.u_mshr.vic_line_q[m]) begin
        snoop_bad = 1'b1;
      end
      for (int unsigned c = 0; c < Cores; c++) begin
        logic [2:0] req_places;
        logic [2:0] vic_places;
        if ((u_bank.u_snoop.req_todo_q[m][c] && !u_bank.u_snoop.req_pend_q[m][c])
            || (u_bank.u_snoop.vic_todo_q[m][c] && !u_bank.u_snoop.vic_pend_q[m][c])) begin
          snoop_bad = 1'b1;
        end
        // snoops held back by grants
        if (u_bank.u_snoop.grant_valid_q[c]
            && ((u_bank.u_snoop.req_pend_q[m][c] && u_bank.u_snoop.grant_line_q[c]
                 == u_bank.u_snoop.req_line_q[m] && !(u_bank.u_snoop.req_todo_q[m][c]
                 && u_bank.u_snoop.req_block_q[m][c]))
                || (u_bank.u_snoop.vic_pend_q[m][c] && u_bank.u_snoop.grant_line_q[c]
                    == u_bank.u_snoop.vic_line_q[m] && !(u_bank.u_snoop.vic_todo_q[m][c]
                    && u_bank.u_snoop.vic_block_q[m][c])))) begin
          snoop_bad = 1'b1;
        end
        if ((u_bank.u_snoop.req_block_q[m][c] && !(u_bank.u_snoop.grant_valid_q[c]
             && u_bank.u_snoop.grant_line_q[c] == u_bank.u_snoop.req_line_q[m]))
            || (u_bank.u_snoop.vic_block_q[m][c] && !(u_bank.u_snoop.grant_valid_q[c]
                && u_bank.u_snoop.grant_line_q[c] == u_bank.u_snoop.vic_line_q[m]))) begin
          snoop_bad = 1'b1;
        end
        req_places = 3'(u_bank.u_snoop.req_todo_q[m][c]);
        vic_places = 3'(u_bank.u_snoop.vic_todo_q[m][c]);
        for (int unsigned e = 0; e < 2; e++) begin
          logic slot;
          svl2_snp_t entry;
          logic live;
          unique case (c)
            0: begin
              slot = u_bank.u_snoop.gen_core[0].u_queue.rd_ptr_q ^ 1'(e);
              entry = u_bank.u_snoop.gen_core[0].u_queue.storage_q[slot];
              live = 2'(e) < u_bank.u_snoop.gen_core[0].u_queue.count_q;
            end
            default: begin
              slot = u_bank.u_snoop.gen_core[1].u_queue.rd_ptr_q ^ 1'(e);
              entry = u_bank.u_snoop.gen_core[1].u_queue.storage_q[slot];
              live = 2'(e) < u_bank.u_snoop.gen_core[1].u_queue.count_q;
            end
          endcase
          if (live && entry.id.mshr == MaxMshrIdBits'(m)) begin
            if (entry.id.victim) begin
              vic_places += 3'd1;
              if (entry.line != u_bank.u_snoop.vic_line_q[m] || entry.op != SNP_INV) begin
                snoop_bad = 1'b1;
              end
            end else begin
              req_places += 3'd1;
              if (entry.line != u_bank.u_snoop.req_line_q[m]
                  || entry.op != u_bank.u_snoop.req_op_q[m]) begin
                snoop_bad = 1'b1;
              end
            end
          end
          if (live && (entry.id.mshr >= MaxMshrIdBits'(Mshrs) || entry.id.bank != 1'b0)) begin
            snoop_bad = 1'b1;
          end
          if (ans_valid_q[c][e] && ans_q[c][e][3] == 1'(m)) begin
            if (ans_q[c][e][2]) vic_places += 3'd1;
            else req_places += 3'd1;
          end
        end
        if (req_places != 3'(u_bank.u_snoop.req_pend_q[m][c])
            || vic_places != 3'(u_bank.u_snoop.vic_pend_q[m][c])) begin
          snoop_bad = 1'b1;
        end
      end
    end
  end
  lemma_snoops_a :
  assert property (@(posedge clk_i) !rst_ni || !snoop_bad);

  // no grant over a pending snoop
  logic grant_snoop_bad;
  always_comb begin
    grant_snoop_bad = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      for (int unsigned c = 0; c < Cores; c++) begin
        if (u_bank.grant_wr_valid && u_bank.grant_wr_core == 2'(c)
            && ((u_bank.u_snoop.req_pend_q[m][c]
                 && u_bank.u_snoop.req_line_q[m] == u_bank.grant_wr_line)
                || (u_bank.u_snoop.vic_pend_q[m][c]
                    && u_bank.u_snoop.vic_line_q[m] == u_bank.grant_wr_line))) begin
          grant_snoop_bad = 1'b1;
        end
      end
    end
  end
  lemma_grant_after_snoop_a :
  assert property (@(posedge clk_i) !rst_ni || !grant_snoop_bad);

  // partition charges and reservations
  logic quota_bad;
  always_comb begin
    quota_bad = 1'b0;
    for (int unsigned p = 0; p < Cfg.partitions; p++) begin
      logic [3:0] held;
      held = '0;
      for (int unsigned m = 0; m < Mshrs; m++) begin
        held += 4'(u_bank.u_quota.charged_q[m] && u_bank.u_quota.part_q[m][0] == 1'(p));
      end
      for (int unsigned e = 0; e < 2; e++) begin
        logic slot;
        slot = u_bank.u_credit.u_offer.rd_ptr_q ^ 1'(e);
        held += 4'(2'(e) < u_bank.u_credit.u_offer.count_q
                   && u_bank.u_credit.u_offer.storage_q[slot].part[0] == 1'(p));
      end
      for (int unsigned s = 0; s < 4; s++) begin
        held += 4'(stage_valid[s] && stage_req[s].part[0] == 1'(p)
                   && (stage_kind[s] == OP_CREDIT || (stage_kind[s] == OP_REQ
                       && stage_req[s].credited)));
      end
      held += 4'(u_bank.u_data.d1_rsp_valid_q && u_bank.u_data.d1_rsp_q.op == RSP_CREDIT
                 && u_bank.u_data.d1_rsp_q.part[0] == 1'(p));
      held += 4'(u_bank.u_data.d2_rsp_valid_q && u_bank.u_data.d2_rsp_q.op == RSP_CREDIT
                 && u_bank.u_data.d2_rsp_q.part[0] == 1'(p));
      for (int unsigned c = 0; c < Cores; c++) begin
        held += 4'(rsp_valid[c] && rsp[c].op == RSP_CREDIT && rsp[c].part[0] == 1'(p));
        held += 4'(rd_state_q[c] == RdQueued && rd_credited_q[c] && rd_part_q[c] == 1'(p));
      end
      for (int unsigned e = 0; e < WaitEntries; e++) begin
        held += 4'(u_bank.u_mshr.u_wait_pool.entry_valid_q[e]
                   && u_bank.u_mshr.u_wait_pool.entry_req_q[e].credited
                   && u_bank.u_mshr.u_wait_pool.entry_req_q[e].part[0] == 1'(p));
      end
      if (held != 4'(u_bank.u_quota.use_q[p]) || u_bank.u_quota.use_q[p] > 2'(part_max_i[p])
          || (u_bank.u_quota.pause_q == '0 && u_bank.u_quota.below_min_q[p] != '0)) begin
        quota_bad = 1'b1;
      end
      for (int unsigned k = 0; k < 3; k++) begin
        if (u_bank.u_quota.pause_q == '0 && u_bank.u_quota.below_max_q[p][k]
            != (3'(u_bank.u_quota.use_q[p]) + 3'(k) < 3'(part_max_i[p]))) begin
          quota_bad = 1'b1;
        end
      end
    end
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (busy[m] && !(u_bank.u_quota.charged_q[m]
          && u_bank.u_quota.part_q[m][0] == u_bank.u_mshr.req_q[m].part[0])) begin
        quota_bad = 1'b1;
      end
      if (u_bank.u_quota.charged_q[m] && u_bank.u_mshr.free_q[m]
          && u_bank.u_quota.entry_free_q[m]) begin
        quota_bad = 1'b1;
      end
    end
  end
  lemma_quota_a :
  assert property (@(posedge clk_i) !rst_ni || !quota_bad);

  // An empty way keeps no presence, since a grant would read the bits it leaves behind.
  logic empty_way_bad;
  always_comb begin
    empty_way_bad = 1'b0;
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned w = 0; w < 2; w++) begin
        if (!row[s].ways[w].valid && (row[s].ways[w].pres != '0 || row[s].ways[w].excl)) begin
          empty_way_bad = 1'b1;
        end
        if (stage_holds[3] && !tag_wr_pin_row.ways[w].valid
            && (tag_wr_pin_row.ways[w].pres != '0
                || tag_wr_pin_row.ways[w].excl)) begin
          empty_way_bad = 1'b1;
        end
      end
    end
  end
  lemma_empty_ways_a :
  assert property (@(posedge clk_i) !(rst_ni && ram_ready_q) || !empty_way_bad);

  // An open read or write leaves its line alone: a ReadShared or ReadUnique line and a written
  // line stay I, a CleanUnique line is S or I, and a read and a write never share a line.
  logic open_read_bad;
  always_comb begin
    open_read_bad = 1'b0;
    for (int unsigned c = 0; c < Cores; c++) begin
      if (rd_state_q[c] != RdIdle && ((rd_op_q[c] == REQ_CLEAN_UNIQUE
          && st_q[c][rd_line_q[c]] >= StE) || (rd_op_q[c] != REQ_CLEAN_UNIQUE
          && st_q[c][rd_line_q[c]] != StI))) begin
        open_read_bad = 1'b1;
      end
      if (wr_state_q[c] != WrIdle && (st_q[c][wr_line_q[c]] != StI
          || (rd_state_q[c] != RdIdle && rd_line_q[c] == wr_line_q[c]))) begin
        open_read_bad = 1'b1;
      end
    end
  end
  lemma_open_reads_a :
  assert property (@(posedge clk_i) !rst_ni || !open_read_bad);
