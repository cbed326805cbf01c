  // grant on its way to each core, from s4 to the response slot, for the line of its open read
  logic [Cores-1:0] grant_flying;
  rsp_op_e [Cores-1:0] grant_flying_op;

  always_comb begin
    for (int unsigned c = 0; c < Cores; c++) begin
      grant_flying[c] = 1'b0;
      grant_flying_op[c] = RSP_GRANT_E;
      if (stage_valid[3] && u_bank.u_tagpipe.s4_dec_q.grant
          && u_bank.u_tagpipe.s4_op_q.req.src == requester_t'(c)) begin
        grant_flying[c] = 1'b1;
        grant_flying_op[c] = u_bank.u_tagpipe.s4_dec_q.rsp_op;
      end
      for (int unsigned k = 0; k < 3; k++) begin
        if (rsp_is(rsp_here[c][k], rsp_here_op[c][k], 2'd0) && rsp_here_op[c][k] != RSP_RETRY) begin
          grant_flying[c] = 1'b1;
          grant_flying_op[c] = rsp_here_op[c][k];
        end
      end
    end
  end

  // line states once the grants in flight are taken
  logic [Cores-1:0][Lines-1:0][1:0] line_state;

  always_comb begin
    line_state = st_q;
    for (int unsigned c = 0; c < Cores; c++) begin
      for (int unsigned l = 0; l < Lines; l++) begin
        if (grant_flying[c] && rd_line_q[c] == 3'(l)) begin
          line_state[c][l] = (grant_flying_op[c] == RSP_GRANT_S) ? StS : StE;
        end
      end
    end
  end

  // directory with the write of s4 applied, as the ram holds it in the next cycle
  row_t [1:0] next_row;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      next_row[s] = (tag_wr_pin_en && tag_wr_pin_addr == 1'(s)) ? tag_wr_pin_row : row[s];
    end
  end

  // victim snoop due to a core, from an mshr or from the victim that s4 takes
  function automatic logic victim_due(logic [2:0] line, int unsigned core);
    logic found;
    found = stage_valid[3] && u_bank.u_tagpipe.s4_dec_q.victim_valid
        && s4_victim_line == line_addr_t'(line) && u_bank.u_tagpipe.s4_entry_q.pres[core];
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (u_bank.u_mshr.vic_lock_q[m] && u_bank.u_mshr.vic_line_q[m] == line_addr_t'(line)
          && u_bank.u_snoop.vic_pend_q[m][core]) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic next_present(logic [2:0] line, int unsigned core);
    logic found;
    found = 1'b0;
    for (int unsigned w = 0; w < 2; w++) begin
      if (next_row[line[0]].ways[w].valid && next_row[line[0]].ways[w].tag == 9'(line[2:1])
          && next_row[line[0]].ways[w].pres[core]) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic next_owned(logic [2:0] line, int unsigned core);
    logic found;
    found = 1'b0;
    for (int unsigned w = 0; w < 2; w++) begin
      if (next_row[line[0]].ways[w].valid && next_row[line[0]].ways[w].tag == 9'(line[2:1])
          && next_row[line[0]].ways[w].excl
          && next_row[line[0]].ways[w].pres == (2'b01 << core)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // request snoops answered while the directory still shows the old presence: from the snoop
  // command until the snoop completion pass reaches s4
  logic [Mshrs-1:0] snoop_open;

  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      snoop_open[m] = u_bank.u_mshr.need_snoop_q[m]
          && u_bank.u_mshr.phase_q[m] inside {PhWait, PhComplete};
      for (int unsigned s = 0; s < 3; s++) begin
        if (u_bank.u_mshr.need_snoop_q[m] && u_bank.u_mshr.phase_q[m] == PhPass && stage_valid[s]
            && stage_kind[s] == OP_SNPDONE && stage_mshr[s] == 1'(m)) begin
          snoop_open[m] = 1'b1;
        end
      end
    end
  end

  // inclusion, ownership and the single writer with the grants in flight
  logic line_bad;

  always_comb begin
    line_bad = 1'b0;
    for (int unsigned l = 0; l < Lines; l++) begin
      for (int unsigned c = 0; c < Cores; c++) begin
        if (line_state[c][l] != StI && !next_present(3'(l), c) && !victim_due(3'(l), c)) begin
          line_bad = 1'b1;
        end
        if (line_state[c][l] >= StE && !next_owned(3'(l), c) && !victim_due(3'(l), c)) begin
          line_bad = 1'b1;
        end
        if (line_state[c][l] >= StE && line_state[1-c][l] != StI) line_bad = 1'b1;
      end
    end
  end
  lemma_line_states_a :
  assert property (@(posedge clk_i) !(rst_ni && ram_ready_q) || !line_bad);

  // a victim held by both cores was shared
  logic victim_shared_bad;

  always_comb begin
    victim_shared_bad = 1'b0;
    for (int unsigned l = 0; l < Lines; l++) begin
      if (victim_due(3'(l), 0) && victim_due(3'(l), 1)
          && (line_state[0][l] >= StE || line_state[1][l] >= StE)) begin
        victim_shared_bad = 1'b1;
      end
    end
  end
  lemma_victim_shared_a :
  assert property (@(posedge clk_i) !(rst_ni && ram_ready_q) || !victim_shared_bad);

  // an answered snoop leaves the line invalid, or shared when kept
  function automatic logic above(logic [1:0] state, logic keep);
    return keep ? state >= StE : state != StI;
  endfunction

  logic answer_bad;

  always_comb begin
    answer_bad = 1'b0;
    for (int unsigned c = 0; c < Cores; c++) begin
      for (int unsigned a = 0; a < 2; a++) begin
        logic [0:0] m;
        line_addr_t line;
        m = ans_q[c][a][3];
        line = ans_q[c][a][2] ? u_bank.u_snoop.vic_line_q[m] : u_bank.u_snoop.req_line_q[m];
        for (int unsigned l = 0; l < Lines; l++) begin
          if (ans_valid_q[c][a] && line == line_addr_t'(l)
              && above(line_state[c][l], ans_q[c][a][1] && !ans_q[c][a][2])) begin
            answer_bad = 1'b1;
          end
        end
      end
    end
    for (int unsigned m = 0; m < Mshrs; m++) begin
      for (int unsigned c = 0; c < Cores; c++) begin
        for (int unsigned l = 0; l < Lines; l++) begin
          if (snoop_open[m] && u_bank.u_mshr.req_q[m].line == line_addr_t'(l)
              && u_bank.u_mshr.req_q[m].src != requester_t'(c)
              && !u_bank.u_snoop.req_pend_q[m][c]
              && above(line_state[c][l], u_bank.u_snoop.req_keep_q[m][c])) begin
            answer_bad = 1'b1;
          end
        end
      end
    end
  end
  lemma_snoop_answers_a :
  assert property (@(posedge clk_i) !(rst_ni && ram_ready_q) || !answer_bad);

  // keep bits of an open snoop set, in the snoop unit, the mshr and the completion pass
  logic keep_bad;

  always_comb begin
    keep_bad = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (snoop_open[m] && ((u_bank.u_snoop.req_keep_q[m] & u_bank.u_snoop.req_pend_q[m]) != '0
          || u_bank.u_snoop.req_keep_q[m][u_bank.u_mshr.req_q[m].src[0]]
          || (u_bank.u_snoop.req_keep_q[m] != '0 && u_bank.u_snoop.req_op_q[m] != SNP_SHARED)
          || (u_bank.u_mshr.snoop_done_q[m]
              && u_bank.u_mshr.keep_q[m] != u_bank.u_snoop.req_keep_q[m]))) begin
        keep_bad = 1'b1;
      end
    end
    for (int unsigned c = 0; c < Cores; c++) begin
      for (int unsigned a = 0; a < 2; a++) begin
        if (ans_valid_q[c][a] && ans_q[c][a][1] && (ans_q[c][a][2]
            || u_bank.u_snoop.req_op_q[ans_q[c][a][3]] != SNP_SHARED)) begin
          keep_bad = 1'b1;
        end
      end
    end
    if (stage_valid[0] && stage_kind[0] == OP_SNPDONE
        && u_bank.u_tagpipe.s1_op_q.snp_keep != u_bank.u_mshr.keep_q[stage_mshr[0]]) begin
      keep_bad = 1'b1;
    end
    if (stage_valid[1] && stage_kind[1] == OP_SNPDONE
        && u_bank.u_tagpipe.s2_op_q.snp_keep != u_bank.u_mshr.keep_q[stage_mshr[1]]) begin
      keep_bad = 1'b1;
    end
    if (stage_valid[2] && stage_kind[2] == OP_SNPDONE
        && u_bank.u_tagpipe.s3_op_q.snp_keep != u_bank.u_mshr.keep_q[stage_mshr[2]]) begin
      keep_bad = 1'b1;
    end
  end
  lemma_snoop_keep_a :
  assert property (@(posedge clk_i) !rst_ni || !keep_bad);

  // A CleanUnique line stays S until a snoop takes it, and the directory drops the core's
  // presence only when that snoop set completes, so until then the line is locked.
  logic clean_unique_bad;

  always_comb begin
    clean_unique_bad = 1'b0;
    for (int unsigned c = 0; c < Cores; c++) begin
      logic locked;
      locked = 1'b0;
      for (int unsigned m = 0; m < Mshrs; m++) begin
        logic kept;
        kept = u_bank.u_snoop.req_keep_q[m][c];
        for (int unsigned a = 0; a < 2; a++) begin
          if (ans_valid_q[c][a] && ans_q[c][a][3] == 1'(m) && !ans_q[c][a][2]
              && ans_q[c][a][1]) begin
            kept = 1'b1;
          end
        end
        if (snoop_open[m] && u_bank.u_mshr.req_q[m].line == line_addr_t'(rd_line_q[c])
            && u_bank.u_mshr.req_q[m].src != requester_t'(c) && !kept) begin
          locked = 1'b1;
        end
      end
      if (rd_state_q[c] != RdIdle && rd_op_q[c] == REQ_CLEAN_UNIQUE
          && st_q[c][rd_line_q[c]] == StI && next_present(rd_line_q[c], c) && !locked
          && !grant_flying[c]) begin
        clean_unique_bad = 1'b1;
      end
      if (grant_flying[c] && grant_flying_op[c] == RSP_GRANT_E_DATALESS
          && (rd_op_q[c] != REQ_CLEAN_UNIQUE || st_q[c][rd_line_q[c]] != StS)) begin
        clean_unique_bad = 1'b1;
      end
    end
  end
  lemma_clean_unique_a :
  assert property (@(posedge clk_i) !(rst_ni && ram_ready_q) || !clean_unique_bad);

  // snoop sets of the mshrs: a hit snoops the other holders and a miss fills, the snoop op
  // follows the request, and the completion pass waits for every answer
  logic snoop_set_bad;

  always_comb begin
    snoop_set_bad = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      logic [0:0] src;
      src = u_bank.u_mshr.req_q[m].src[0];
      if (busy[m] && (u_bank.u_mshr.need_snoop_q[m] == u_bank.u_mshr.need_fill_q[m]
          || u_bank.u_snoop.req_pend_q[m][src])) begin
        snoop_set_bad = 1'b1;
      end
      if (busy[m] && u_bank.u_mshr.need_snoop_q[m] && ((!u_bank.u_mshr.snoop_done_q[m]
          && u_bank.u_mshr.phase_q[m] != PhWait) || (u_bank.u_mshr.snoop_done_q[m]
          && u_bank.u_snoop.req_pend_q[m] != '0))) begin
        snoop_set_bad = 1'b1;
      end
      if (busy[m] && (u_bank.u_mshr.keep_q[m] != '0)
          && (u_bank.u_mshr.req_q[m].op != REQ_READ_SHARED || !u_bank.u_mshr.need_snoop_q[m]
              || !u_bank.u_mshr.snoop_done_q[m] || u_bank.u_mshr.keep_q[m][src])) begin
        snoop_set_bad = 1'b1;
      end
      if (snoop_open[m] && u_bank.u_snoop.req_op_q[m]
          != ((u_bank.u_mshr.req_q[m].op == REQ_READ_SHARED) ? SNP_SHARED : SNP_INV)) begin
        snoop_set_bad = 1'b1;
      end
    end
  end
  lemma_snoop_sets_a :
  assert property (@(posedge clk_i) !rst_ni || !snoop_set_bad);

  // After the completion pass the directory shows no holder but the kept ones and the
  // requester, and no exclusive owner, until the deferred grant reaches s4.
  logic deferred_bad;

  always_comb begin
    deferred_bad = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      logic deferred;
      logic [1:0] others;
      logic [1:0] kept;
      logic excl;
      line_addr_t line;
      line = u_bank.u_mshr.req_q[m].line;
      deferred = u_bank.u_mshr.phase_q[m] == PhGrant;
      for (int unsigned s = 0; s < 3; s++) begin
        if (u_bank.u_mshr.phase_q[m] == PhPass && stage_valid[s] && stage_kind[s] == OP_GRANT
            && stage_mshr[s] == 1'(m)) begin
          deferred = 1'b1;
        end
      end
      others = '0;
      excl = 1'b0;
      for (int unsigned w = 0; w < 2; w++) begin
        if (next_row[line[0]].ways[w].valid && next_row[line[0]].ways[w].tag == 9'(line >> 1)) begin
          others = next_row[line[0]].ways[w].pres;
          excl = next_row[line[0]].ways[w].excl;
        end
      end
      others[u_bank.u_mshr.req_q[m].src[0]] = 1'b0;
      kept = u_bank.u_mshr.need_snoop_q[m] ? u_bank.u_mshr.keep_q[m] : 2'b00;
      if (deferred && (excl || (others & ~kept) != '0)) deferred_bad = 1'b1;
    end
  end
  lemma_deferred_grant_a :
  assert property (@(posedge clk_i) !(rst_ni && ram_ready_q) || !deferred_bad);

  // the grant table entry of a grant on its way holds the line of the open read
  logic grant_entry_bad;

  always_comb begin
    grant_entry_bad = 1'b0;
    for (int unsigned c = 0; c < Cores; c++) begin
      for (int unsigned k = 0; k < 3; k++) begin
        if (rsp_is(rsp_here[c][k], rsp_here_op[c][k], 2'd0) && rsp_here_op[c][k] != RSP_RETRY
            && !(u_bank.u_snoop.grant_valid_q[c]
                 && u_bank.u_snoop.grant_line_q[c] == line_addr_t'(rd_line_q[c]))) begin
          grant_entry_bad = 1'b1;
        end
      end
    end
  end
  lemma_grant_entry_a :
  assert property (@(posedge clk_i) !rst_ni || !grant_entry_bad);
