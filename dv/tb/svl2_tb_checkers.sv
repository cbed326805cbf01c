module svl2_tb_bank_checker
  import svl2_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgDefault,
    parameter int unsigned Bank = 0,
    parameter type snp_t = svl2_snp_t,
    parameter int unsigned WaitBound = 20000,
    localparam int unsigned BankBits = bank_bits(Cfg.banks),
    localparam int unsigned SetBits = idx_bits(Cfg.sets),
    localparam int unsigned TagBits = tag_bits(Cfg.pa_bits, Cfg.banks, Cfg.sets),
    localparam int unsigned GrantBits = idx_bits(Cfg.grant_entries),
    localparam int unsigned MshrBits = idx_bits(Cfg.mshrs),
    localparam int unsigned RowBits = Cfg.ways * (TagBits + 3 + Cfg.cores + PartIdBits)
        + Cfg.ways - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // port side of the bank
    input logic                                  port_op_valid_i,
    input svl2_port_op_t                         port_op_i,
    input logic                                  port_op_ready_i,
    input logic             [Cfg.cores-1:0]      rsp_valid_i,
    input svl2_rsp_msg_t    [Cfg.cores-1:0]      rsp_i,
    input logic             [Cfg.cores-1:0]      rsp_pop_i,
    input logic             [Cfg.cores-1:0]      snp_valid_i,
    input snp_t             [Cfg.cores-1:0]      snp_i,
    input logic             [Cfg.cores-1:0]      snp_pop_i,
    input logic                                  snprsp_valid_i,
    input svl2_snprsp_msg_t                      snprsp_i,
    input logic                                  wr_outcome_valid_i,
    input wr_outcome_e                           wr_outcome_i,
    input logic             [          1:0]      wr_outcome_core_i,
    input logic             [ NumParts-1:0][7:0] part_mshr_max_i,

    // inside the bank
    input logic                                grant_wr_valid_i,
    input logic           [          1:0]      grant_wr_core_i,
    input logic           [GrantBits-1:0]      grant_wr_entry_i,
    input line_addr_t                          grant_wr_line_i,
    input logic                                dir_wr_en_i,
    input logic           [  SetBits-1:0]      dir_wr_set_i,
    input logic           [  RowBits-1:0]      dir_wr_row_i,
    input logic           [Cfg.mshrs-1:0][2:0] mshr_phase_i,
    input svl2_bank_req_t [Cfg.mshrs-1:0]      mshr_req_i,
    input logic           [Cfg.mshrs-1:0]      vic_lock_i,
    input line_addr_t     [Cfg.mshrs-1:0]      vic_line_i,
    // maintenance entries, whose request line is their victim record
    input logic           [Cfg.mshrs-1:0]      mshr_cmo_i
);

  // l1 states as the bank's messages imply them; e stands for e or m
  localparam logic [1:0] StI = 2'd0;
  localparam logic [1:0] StS = 2'd1;
  localparam logic [1:0] StE = 2'd2;

  // write states
  localparam logic [1:0] WrInBank = 2'd1;
  localparam logic [1:0] WrParked = 2'd2;
  localparam logic [1:0] WrDone = 2'd3;

  typedef logic [MaxLineAddrBits+1:0] core_line_t;
  typedef logic [TxnIdBits+1:0] core_txn_t;
  typedef logic [PartIdBits+1:0] core_part_t;

  typedef struct packed {
    logic [TagBits-1:0]   tag;
    logic                 valid;
    logic                 dirty;
    logic                 excl;
    logic [Cfg.cores-1:0] pres;
    part_id_t             part;
  } way_entry_t;

  typedef struct packed {
    way_entry_t [Cfg.ways-1:0] ways;
    logic [Cfg.ways-2:0]       plru;
  } tag_row_t;

  function automatic line_addr_t make_line(logic [TagBits-1:0] tag, logic [SetBits-1:0] set);
    line_addr_t line;
    line = '0;
    line[BankBits+:SetBits] = set;
    line[BankBits+SetBits+:TagBits] = tag;
    if (BankBits > 0) line = line | line_addr_t'(Bank);
    return line;
  endfunction

  function automatic logic [SetBits-1:0] set_of(line_addr_t line);
    return SetBits'(line >> BankBits);
  endfunction

  function automatic logic [TagBits-1:0] tag_of(line_addr_t line);
    return TagBits'(line >> (BankBits + SetBits));
  endfunction

  function automatic int unsigned snoop_slot(snoop_id_t id);
    return int'(id.victim) * Cfg.mshrs + int'(MshrBits'(id.mshr));
  endfunction

  function automatic logic is_read(req_op_e op);
    return op == REQ_READ_SHARED || op == REQ_READ_UNIQUE || op == REQ_CLEAN_UNIQUE;
  endfunction

  function automatic logic is_grant(rsp_op_e op);
    return op == RSP_GRANT_S || op == RSP_GRANT_E || op == RSP_GRANT_E_DATALESS;
  endfunction

  // shadow state, kept only for entries that are not idle
  tag_row_t dir_q[Cfg.sets];
  logic [1:0] l1_q[core_line_t];
  line_addr_t grant_line_q[Cfg.cores][Cfg.grant_entries];
  line_addr_t snoop_line_q[Cfg.cores][2*Cfg.mshrs];
  longint unsigned read_q[core_txn_t];
  logic [1:0] write_q[core_txn_t];
  core_txn_t write_in_bank_q[Cfg.cores];
  longint unsigned retry_q[core_part_t][$];
  int unsigned credit_q[core_part_t];
  logic trace;
  core_line_t gone_q[$];
  longint unsigned wait_bound;
  logic [Cfg.mshrs-1:0] vic_lock_q;
  line_addr_t [Cfg.mshrs-1:0] vic_line_q;
  longint unsigned cycle_q;
  longint unsigned max_wait_q;

  // violations, each raised for one cycle
  logic writer_bad_q;
  logic inclusion_bad_q;
  logic txn_bad_q;
  logic answer_bad_q;
  logic ceiling_bad_q;
  logic bound_bad_q;

  function automatic logic [1:0] l1_state(int unsigned core, line_addr_t line);
    core_line_t key;
    key = {2'(core), line};
    return l1_q.exists(key) ? l1_q[key] : StI;
  endfunction

  // a core's copy is covered by its presence bit or by a victim record of the line
  function automatic logic covered(int unsigned core, line_addr_t line);
    tag_row_t row;
    row = dir_q[set_of(line)];
    for (int unsigned w = 0; w < Cfg.ways; w++) begin
      if (row.ways[w].valid && row.ways[w].tag == tag_of(line) && row.ways[w].pres[core]) begin
        return 1'b1;
      end
    end
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      if (vic_lock_i[m] && vic_line_i[m] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // mshrs in use per partition
  logic [NumParts-1:0][7:0] part_use;
  logic [NumParts-1:0][7:0] part_use_q;
  logic [NumParts-1:0][1:0][7:0] max_hist_q;
  // A ceiling lowered in mid-traffic can be passed by credited resends whose MSHRs were reserved
  // under the old one, which counts as use but is not visible here, so such a partition is no
  // longer checked.
  logic [NumParts-1:0] lowered_q;
  always_comb begin
    part_use = '0;
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      if (mshr_phase_i[m] != '0) part_use[mshr_req_i[m].part] += 8'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_q.delete();
      gone_q.delete();
      read_q.delete();
      write_q.delete();
      retry_q.delete();
      credit_q.delete();
      cycle_q <= 0;
      part_use_q <= '0;
      lowered_q <= '0;
      vic_lock_q <= '0;
      writer_bad_q <= 1'b0;
      inclusion_bad_q <= 1'b0;
      txn_bad_q <= 1'b0;
      answer_bad_q <= 1'b0;
      ceiling_bad_q <= 1'b0;
      bound_bad_q <= 1'b0;
    end else begin
      logic writer_bad;
      logic inclusion_bad;
      logic txn_bad;
      logic answer_bad;
      logic ceiling_bad;
      logic bound_bad;
      writer_bad = 1'b0;
      inclusion_bad = 1'b0;
      txn_bad = 1'b0;
      answer_bad = 1'b0;
      ceiling_bad = 1'b0;
      bound_bad = 1'b0;
      cycle_q <= cycle_q + 1;
      part_use_q <= part_use;
      vic_lock_q <= vic_lock_i;
      vic_line_q <= vic_line_i;
      for (int unsigned p = 0; p < NumParts; p++) begin
        max_hist_q[p] <= {max_hist_q[p][0], part_mshr_max_i[p]};
        if (part_mshr_max_i[p] < max_hist_q[p][0]) begin
          lowered_q[p] <= 1'b1;
        end
      end

      // grants and snoops as they leave the bank
      if (grant_wr_valid_i) grant_line_q[grant_wr_core_i][grant_wr_entry_i] = grant_wr_line_i;
      for (int unsigned c = 0; c < Cfg.cores; c++) begin
        if (snp_valid_i[c] && snp_pop_i[c]) begin
          snoop_line_q[c][snoop_slot(snp_i[c].id)] = snp_i[c].line;
        end
      end

      // event trace on request
      if (trace) begin
        for (int unsigned c = 0; c < Cfg.cores; c++) begin
          if (rsp_valid_i[c] && rsp_pop_i[c]) begin
            $display("[%0d] CHECKER bank %0d: rsp core %0d %s txn %0d grant %0d", cycle_q, Bank, c,
                     rsp_i[c].op.name(), rsp_i[c].txn, rsp_i[c].grant.entry);
          end
          if (snp_valid_i[c] && snp_pop_i[c]) begin
            $display("[%0d] CHECKER bank %0d: snp core %0d %s line 0x%0h", cycle_q, Bank, c,
                     snp_i[c].op.name(), snp_i[c].line);
          end
        end
        if (snprsp_valid_i) begin
          $display("[%0d] CHECKER bank %0d: snprsp core %0d final %s", cycle_q, Bank,
                   snprsp_i.core, snprsp_i.final_state.name());
        end
        if (port_op_valid_i && port_op_ready_i) begin
          $display("[%0d] CHECKER bank %0d: op src %0d %s txn %0d line 0x%0h", cycle_q, Bank,
                   port_op_i.req.src, port_op_i.req.op.name(), port_op_i.req.txn,
                   port_op_i.req.line);
        end
      end

      // requests taken by the bank
      if (port_op_valid_i && port_op_ready_i && int'(port_op_i.req.src) < Cfg.cores) begin
        int unsigned c;
        core_txn_t   key;
        c   = int'(port_op_i.req.src);
        key = {2'(c), port_op_i.req.txn};
        if (is_read(port_op_i.req.op)) begin
          if (read_q.exists(key)) begin
            answer_bad = 1'b1;
            $display("[%0d] CHECKER bank %0d: core %0d read txn %0d taken twice", cycle_q, Bank, c,
                     port_op_i.req.txn);
          end
          read_q[key] = cycle_q;
          if (port_op_i.req.credited) begin
            core_part_t pkey;
            pkey = {2'(c), port_op_i.req.part};
            if (!credit_q.exists(pkey) || credit_q[pkey] == 0) begin
              answer_bad = 1'b1;
              $display("[%0d] CHECKER bank %0d: core %0d credited read without a credit", cycle_q,
                       Bank, c);
            end else begin
              credit_q[pkey] = credit_q[pkey] - 1;
            end
          end
        end else if (port_op_i.req.op == REQ_WRITE_BACK || port_op_i.req.op == REQ_EVICT) begin
          if (write_q.exists(key) && write_q[key] != WrParked) begin
            answer_bad = 1'b1;
            $display("[%0d] CHECKER bank %0d: core %0d write txn %0d taken twice", cycle_q, Bank,
                     c, port_op_i.req.txn);
          end
          write_q[key] = WrInBank;
          write_in_bank_q[c] = key;
          l1_q.delete({2'(c), port_op_i.req.line});
        end
      end

      // write outcomes
      if (wr_outcome_valid_i && int'(wr_outcome_core_i) < Cfg.cores) begin
        core_txn_t key;
        key = write_in_bank_q[wr_outcome_core_i];
        if (!write_q.exists(key) || write_q[key] != WrInBank) begin
          answer_bad = 1'b1;
          $display("[%0d] CHECKER bank %0d: write outcome for core %0d with no write in the bank",
                   cycle_q, Bank, wr_outcome_core_i);
        end else begin
          write_q[key] = (wr_outcome_i == WR_DONE) ? WrDone : WrParked;
        end
      end

      // snoop answers
      if (snprsp_valid_i && int'(snprsp_i.core) < Cfg.cores) begin
        core_line_t key;
        line_addr_t line;
        line = snoop_line_q[snprsp_i.core][snoop_slot(snprsp_i.id)];
        key  = {snprsp_i.core, line};
        if (snprsp_i.final_state == FINAL_S && l1_q.exists(key)) l1_q[key] = StS;
        else l1_q.delete(key);
      end

      // responses as the port takes them
      for (int unsigned c = 0; c < Cfg.cores; c++) begin
        if (rsp_valid_i[c] && rsp_pop_i[c]) begin
          core_txn_t  key;
          core_part_t pkey;
          key  = {2'(c), rsp_i[c].txn};
          pkey = {2'(c), rsp_i[c].part};
          if (is_grant(rsp_i[c].op) || rsp_i[c].op == RSP_RETRY) begin
            if (!read_q.exists(key)) begin
              answer_bad = 1'b1;
              $display("[%0d] CHECKER bank %0d: core %0d %s for txn %0d that is not open", cycle_q,
                       Bank, c, rsp_i[c].op.name(), rsp_i[c].txn);
            end else begin
              if (cycle_q - read_q[key] > max_wait_q) max_wait_q = cycle_q - read_q[key];
              read_q.delete(key);
            end
          end
          if (rsp_i[c].op == RSP_RETRY) retry_q[pkey].push_back(cycle_q);
          if (rsp_i[c].op == RSP_CREDIT) begin
            if (!retry_q.exists(pkey) || retry_q[pkey].size() == 0) begin
              answer_bad = 1'b1;
              $display("[%0d] CHECKER bank %0d: core %0d CREDIT for partition %0d with no RETRY",
                       cycle_q, Bank, c, rsp_i[c].part);
            end else begin
              void'(retry_q[pkey].pop_front());
              credit_q[pkey] = credit_q.exists(pkey) ? credit_q[pkey] + 1 : 1;
            end
          end
          if (rsp_i[c].op == RSP_COMP) begin
            if (!write_q.exists(key) || write_q[key] != WrDone) begin
              answer_bad = 1'b1;
              $display("[%0d] CHECKER bank %0d: core %0d COMP for txn %0d that is not done",
                       cycle_q, Bank, c, rsp_i[c].txn);
            end
            write_q.delete(key);
          end

          // single writer and inclusion at the grant
          if (is_grant(rsp_i[c].op)) begin
            line_addr_t line;
            line = grant_line_q[c][GrantBits'(rsp_i[c].grant.entry)];
            for (int unsigned o = 0; o < Cfg.cores; o++) begin
              if (o != c && (l1_state(
                      o, line
                  ) == StE || (rsp_i[c].op != RSP_GRANT_S && l1_state(
                      o, line
                  ) != StI))) begin
                writer_bad = 1'b1;
                $display(
                    "[%0d] CHECKER bank %0d: %s of line 0x%0h to core %0d while core %0d holds it",
                    cycle_q, Bank, rsp_i[c].op.name(), line, c, o);
              end
            end
            l1_q[{2'(c), line}] = (rsp_i[c].op == RSP_GRANT_S) ? StS : StE;
            if (!covered(c, line)) begin
              inclusion_bad = 1'b1;
              $display("[%0d] CHECKER bank %0d: line 0x%0h granted to core %0d without presence",
                       cycle_q, Bank, line, c);
            end
          end
        end
      end

      // Inclusion when a presence bit goes or a victim lock releases. A miss clears its victim's
      // way in the cycle that it allocates the mshr, whose victim record shows a cycle later, so a
      // lost presence bit is checked in the next cycle.
      foreach (gone_q[i]) begin
        if (l1_state(
                gone_q[i][MaxLineAddrBits+:2], gone_q[i][MaxLineAddrBits-1:0]
            ) != StI && !covered(
                gone_q[i][MaxLineAddrBits+:2], gone_q[i][MaxLineAddrBits-1:0]
            )) begin
          inclusion_bad = 1'b1;
          $display("[%0d] CHECKER bank %0d: core %0d holds line 0x%0h after its presence went",
                   cycle_q, Bank, gone_q[i][MaxLineAddrBits+:2], gone_q[i][MaxLineAddrBits-1:0]);
        end
      end
      gone_q.delete();
      if (dir_wr_en_i) begin
        tag_row_t old_row;
        tag_row_t new_row;
        old_row = dir_q[dir_wr_set_i];
        new_row = tag_row_t'(dir_wr_row_i);
        dir_q[dir_wr_set_i] = new_row;
        for (int unsigned w = 0; w < Cfg.ways; w++) begin
          for (int unsigned c = 0; c < Cfg.cores; c++) begin
            line_addr_t line;
            line = make_line(old_row.ways[w].tag, dir_wr_set_i);
            if (old_row.ways[w].valid && old_row.ways[w].pres[c] && !covered(c, line)) begin
              gone_q.push_back({2'(c), line});
            end
          end
        end
      end
      for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
        if (vic_lock_q[m] && !vic_lock_i[m]) begin
          for (int unsigned c = 0; c < Cfg.cores; c++) begin
            if (l1_state(c, vic_line_q[m]) != StI && !covered(c, vic_line_q[m])) begin
              inclusion_bad = 1'b1;
              $display(
                  "[%0d] CHECKER bank %0d: core %0d holds victim 0x%0h after its lock released",
                  cycle_q, Bank, c, vic_line_q[m]);
            end
          end
        end
      end

      // one transaction per line
      for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
        for (int unsigned k = 0; k < Cfg.mshrs; k++) begin
          if ((m != k && mshr_phase_i[m] != '0 && mshr_phase_i[k] != '0 && !mshr_cmo_i[m]
               && !mshr_cmo_i[k] && mshr_req_i[m].line == mshr_req_i[k].line)
              || (mshr_phase_i[m] != '0 && !mshr_cmo_i[m] && vic_lock_i[k]
                  && mshr_req_i[m].line == vic_line_i[k])
              || (m != k && vic_lock_i[m] && vic_lock_i[k] && vic_line_i[m] == vic_line_i[k]))
          begin
            txn_bad = 1'b1;
            $display("[%0d] CHECKER bank %0d: mshrs %0d and %0d lock one line", cycle_q, Bank, m,
                     k);
          end
        end
      end

      // a partition's use rises only up to a ceiling that has held for two cycles
      for (int unsigned p = 0; p < NumParts; p++) begin
        if (!lowered_q[p] && part_use[p] > part_use_q[p] && max_hist_q[p] == {2{part_mshr_max_i[p]}}
            && part_use[p] > part_mshr_max_i[p]) begin
          ceiling_bad = 1'b1;
          $display("[%0d] CHECKER bank %0d: partition %0d uses %0d mshrs over its ceiling %0d",
                   cycle_q, Bank, p, part_use[p], part_mshr_max_i[p]);
        end
      end

      // every open read, retry and write is answered within the wait bound
      foreach (read_q[key]) begin
        if (cycle_q - read_q[key] > wait_bound) begin
          bound_bad = 1'b1;
          $display("[%0d] CHECKER bank %0d: read txn %0h open for over %0d cycles", cycle_q, Bank,
                   key, wait_bound);
        end
      end
      foreach (retry_q[key]) begin
        if (retry_q[key].size() != 0 && cycle_q - retry_q[key][0] > wait_bound) begin
          bound_bad = 1'b1;
          $display("[%0d] CHECKER bank %0d: retry %0h without a credit for over %0d cycles",
                   cycle_q, Bank, key, wait_bound);
        end
      end

      writer_bad_q <= writer_bad;
      inclusion_bad_q <= inclusion_bad;
      txn_bad_q <= txn_bad;
      answer_bad_q <= answer_bad;
      ceiling_bad_q <= ceiling_bad;
      bound_bad_q <= bound_bad;
    end
  end

  // a test that holds memory on purpose raises the wait bound with a plusarg
  initial begin
    trace = $test$plusargs("checker_trace");
    if (!$value$plusargs("checker_wait_bound=%d", wait_bound)) wait_bound = WaitBound;
  end

  final begin
    $display("CHECKER bank %0d: longest read wait %0d cycles", Bank, max_wait_q);
  end

  single_writer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !writer_bad_q);
  inclusion_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !inclusion_bad_q);
  one_transaction_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !txn_bad_q);
  answered_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !answer_bad_q);
  mshr_ceiling_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ceiling_bad_q);
  answered_in_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bound_bad_q);

endmodule

bind svl2_bank svl2_tb_bank_checker #(
    .Cfg  (Cfg),
    .Bank (Bank),
    .snp_t(snp_t)
) u_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .port_op_valid_i   (port_op_valid_i),
    .port_op_i         (port_op_i),
    .port_op_ready_i   (port_op_ready_o),
    .rsp_valid_i       (rsp_valid_o),
    .rsp_i             (rsp_o),
    .rsp_pop_i         (rsp_pop_i),
    .snp_valid_i       (snp_valid_o),
    .snp_i             (snp_o),
    .snp_pop_i         (snp_pop_i),
    .snprsp_valid_i    (snprsp_valid_i),
    .snprsp_i          (snprsp_i),
    .wr_outcome_valid_i(wr_outcome_valid_o),
    .wr_outcome_i      (wr_outcome_o),
    .wr_outcome_core_i (wr_outcome_core_o),
    .part_mshr_max_i   (part_mshr_max_i),
    .grant_wr_valid_i  (grant_wr_valid),
    .grant_wr_core_i   (grant_wr_core),
    .grant_wr_entry_i  (grant_wr_entry),
    .grant_wr_line_i   (grant_wr_line),
    .dir_wr_en_i       (u_tagpipe.u_tag_ram.gen_model.pin_wr_en),
    .dir_wr_set_i      (u_tagpipe.u_tag_ram.gen_model.pin_wr_addr),
    .dir_wr_row_i      (u_tagpipe.u_tag_ram.gen_model.pin_wr_data),
    .mshr_phase_i      (u_mshr.phase_q),
    .mshr_req_i        (u_mshr.req_q),
    .vic_lock_i        (u_mshr.vic_lock_q),
    .vic_line_i        (u_mshr.vic_line_q),
    .mshr_cmo_i        (u_mshr.cmo_q)
);
