module svl2_snoop #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgFull,
    parameter int unsigned BankIndex = 0,
    parameter type snp_t = svl2_pkg::svl2_snp_t,
    parameter type snprsp_msg_t = svl2_pkg::svl2_snprsp_msg_t,
    parameter type snoop_cmd_t = svl2_pkg::svl2_snoop_cmd_t,
    localparam int unsigned MshrBits = svl2_pkg::idx_bits(Cfg.mshrs),
    localparam int unsigned WbufBits = svl2_pkg::idx_bits(Cfg.wbufs),
    localparam int unsigned GrantBits = svl2_pkg::idx_bits(Cfg.grant_entries),
    localparam int unsigned AckEntryBits = svl2_pkg::MaxGrantIdBits
) (
    input logic clk_i,
    input logic rst_ni,

    // tag pipe s4 command and grant-table write
    input snoop_cmd_t                           cmd_i,
    input logic                                 grant_wr_valid_i,
    input logic                 [          1:0] grant_wr_core_i,
    input logic                 [GrantBits-1:0] grant_wr_entry_i,
    input svl2_pkg::line_addr_t                 grant_wr_line_i,

    // victim snoops released by the mshr unit once its write-back buffer is held
    input logic [Cfg.mshrs-1:0]               victim_go_i,
    input logic [Cfg.mshrs-1:0][WbufBits-1:0] victim_wbuf_i,

    // snoop heads toward the port
    output logic [Cfg.cores-1:0] snp_valid_o,
    output snp_t [Cfg.cores-1:0] snp_o,
    input  logic [Cfg.cores-1:0] snp_pop_i,

    // snoop responses from the port, always accepted
    input  logic                        snprsp_valid_i,
    input  snprsp_msg_t                 snprsp_i,
    output logic        [Cfg.cores-1:0] snprsp_seen_o,

    // acknowledges from the port, always accepted
    input logic                    ack_valid_i,
    input logic [             1:0] ack_core_i,
    input logic [AckEntryBits-1:0] ack_entry_i,

    // grant tables toward the tag pipe
    output logic [Cfg.cores-1:0]                ack_free_o,
    output logic [Cfg.cores-1:0][GrantBits-1:0] grant_free_idx_o,

    // decided and unanswered snoops, per mshr and core
    output logic [Cfg.mshrs-1:0][Cfg.cores-1:0] snp_pending_o,

    // completions to the mshr unit
    output logic                                 req_done_valid_o,
    output logic                 [ MshrBits-1:0] req_done_mshr_o,
    output logic                 [Cfg.cores-1:0] req_done_keep_o,
    output logic                                 req_done_dirty_o,
    output logic                                 victim_done_valid_o,
    output logic                 [ MshrBits-1:0] victim_done_mshr_o,
    output logic                                 victim_done_l1_dirty_o,
    output logic                                 snp_data_valid_o,
    output logic                 [ MshrBits-1:0] snp_data_mshr_o,
    output svl2_pkg::svl2_line_t                 snp_data_o,

    // victim dirty data to the write-back buffer
    output logic                                wbuf_snp_valid_o,
    output logic                 [WbufBits-1:0] wbuf_snp_idx_o,
    output svl2_pkg::svl2_line_t                wbuf_snp_data_o,

    // maintenance: an INV keeps no buffer, and its victim data is dropped; the victim snoops of
    // a step go out with the victim bit low, because no miss evicts the line
    input logic [Cfg.mshrs-1:0] victim_keep_i,
    input logic [Cfg.mshrs-1:0] victim_cmo_i
);


  import svl2_pkg::*;

  localparam int unsigned SnoopQueueDepth = 2;
  localparam int unsigned Sources = 2 * Cfg.mshrs;
  localparam int unsigned SourceBits = idx_bits(Sources);

  // request and victim snoop sets, per mshr
  snp_op_e [Cfg.mshrs-1:0] req_op_q;
  line_addr_t [Cfg.mshrs-1:0] req_line_q;
  logic [Cfg.mshrs-1:0][Cfg.cores-1:0] req_todo_q;
  logic [Cfg.mshrs-1:0][Cfg.cores-1:0] req_pend_q;
  logic [Cfg.mshrs-1:0][Cfg.cores-1:0] req_keep_q;
  logic [Cfg.mshrs-1:0] req_dirty_q;
  line_addr_t [Cfg.mshrs-1:0] vic_line_q;
  logic [Cfg.mshrs-1:0][Cfg.cores-1:0] vic_todo_q;
  logic [Cfg.mshrs-1:0][Cfg.cores-1:0] vic_pend_q;
  logic [Cfg.mshrs-1:0] vic_dirty_q;

  // grant-table entries that hold back each snoop, taken when the snoop is decided
  // and cleared only by ACK, because no grant of a locked line is written while its snoop waits
  logic [Cfg.mshrs-1:0][Cfg.cores-1:0][Cfg.grant_entries-1:0] req_block_q;
  logic [Cfg.mshrs-1:0][Cfg.cores-1:0][Cfg.grant_entries-1:0] vic_block_q;

  // grant tables
  logic [Cfg.cores-1:0][Cfg.grant_entries-1:0] grant_valid_q;
  line_addr_t [Cfg.cores-1:0][Cfg.grant_entries-1:0] grant_line_q;

  logic [Cfg.mshrs-1:0] cmd_here;
  logic [Cfg.cores-1:0] cmd_req_targets;
  logic [Cfg.cores-1:0] cmd_vic_targets;
  logic [Cfg.cores-1:0][Cfg.grant_entries-1:0] cmd_req_block;
  logic [Cfg.cores-1:0][Cfg.grant_entries-1:0] cmd_vic_block;
  logic [Cfg.cores-1:0][Cfg.grant_entries-1:0] grant_wr_hit;
  logic [Cfg.cores-1:0][Cfg.grant_entries-1:0] ack_hit;

  assign cmd_req_targets = Cfg.cores'(cmd_i.targets);
  assign cmd_vic_targets = cmd_i.victim_valid ? Cfg.cores'(cmd_i.victim_targets) : '0;

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      cmd_here[m] = cmd_i.valid && (MshrBits'(cmd_i.mshr) == MshrBits'(m));
    end
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      for (int unsigned e = 0; e < Cfg.grant_entries; e++) begin
        grant_wr_hit[c][e] = grant_wr_valid_i && grant_wr_core_i == 2'(c)
                             && grant_wr_entry_i == GrantBits'(e);
        ack_hit[c][e] = ack_valid_i && ack_core_i == 2'(c) && ack_entry_i == AckEntryBits'(e);
      end
    end
  end

  // entries holding the new snoop lines, including a grant written this cycle
  always_comb begin
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      for (int unsigned e = 0; e < Cfg.grant_entries; e++) begin
        cmd_req_block[c][e] = ((grant_valid_q[c][e] && grant_line_q[c][e] == cmd_i.line)
                               || (grant_wr_hit[c][e] && grant_wr_line_i == cmd_i.line))
                              && !ack_hit[c][e];
        cmd_vic_block[c][e] = ((grant_valid_q[c][e] && grant_line_q[c][e] == cmd_i.victim_line)
                               || (grant_wr_hit[c][e] && grant_wr_line_i == cmd_i.victim_line))
                              && !ack_hit[c][e];
      end
    end
  end

  // snoop issue, one per core per cycle
  logic [Cfg.cores-1:0][Sources-1:0] issue_req;
  logic [Cfg.cores-1:0][Sources-1:0] issue_grant;
  logic [Cfg.cores-1:0] issue_any;
  logic [Cfg.cores-1:0] queue_full;
  logic [Cfg.cores-1:0] queue_empty;
  logic [Cfg.cores-1:0] queue_push;
  snp_t [Cfg.cores-1:0] queue_in;
  logic [Cfg.cores-1:0][SourceBits-1:0] issue_idx;

  always_comb begin
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
        issue_req[c][m] = req_todo_q[m][c] && req_block_q[m][c] == '0;
        issue_req[c][Cfg.mshrs+m] = vic_todo_q[m][c] && victim_go_i[m] && vic_block_q[m][c] == '0;
      end
    end
  end

  for (genvar c = 0; c < Cfg.cores; c++) begin : gen_core
    svl2_rr_arb #(
        .Width(Sources)
    ) u_issue_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (issue_req[c]),
        .advance_i(queue_push[c]),
        .grant_o  (issue_grant[c]),
        .valid_o  (issue_any[c])
    );

    always_comb begin
      issue_idx[c] = '0;
      for (int unsigned s = 0; s < Sources; s++) begin
        if (issue_grant[c][s]) begin
          issue_idx[c] = SourceBits'(s);
        end
      end
    end

    always_comb begin
      logic victim;
      logic [MshrBits-1:0] mshr;
      victim = issue_idx[c] >= SourceBits'(Cfg.mshrs);
      mshr = MshrBits'(victim ? issue_idx[c] - SourceBits'(Cfg.mshrs) : issue_idx[c]);
      queue_in[c] = '0;
      queue_in[c].op = victim ? SNP_INV : req_op_q[mshr];
      queue_in[c].line = victim ? vic_line_q[mshr] : req_line_q[mshr];
      queue_in[c].id.bank = 1'(BankIndex);
      queue_in[c].id.mshr = MaxMshrIdBits'(mshr);
      queue_in[c].id.victim = victim && !victim_cmo_i[mshr];
    end

    assign queue_push[c] = issue_any[c] && !queue_full[c];

    // full and empty are enough here, so the occupancy output is left open
    /* verilator lint_off PINCONNECTEMPTY */
    svl2_fifo #(
        .data_t(snp_t),
        .Depth (SnoopQueueDepth)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (queue_push[c]),
        .data_i (queue_in[c]),
        .pop_i  (snp_pop_i[c]),
        .data_o (snp_o[c]),
        .empty_o(queue_empty[c]),
        .full_o (queue_full[c]),
        .count_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign snp_valid_o[c] = !queue_empty[c];
  end

  // response intake
  logic [Cfg.cores-1:0] rsp_core;
  logic [MshrBits-1:0] rsp_mshr;
  logic rsp_req;
  logic rsp_vic;
  logic [Cfg.cores-1:0] rsp_req_pend;
  logic [Cfg.cores-1:0] rsp_vic_pend;
  logic [Cfg.cores-1:0] rsp_keep;

  assign rsp_core = Cfg.cores'(1) << snprsp_i.core;
  assign rsp_mshr = MshrBits'(snprsp_i.id.mshr);
  assign rsp_req = snprsp_valid_i && !snprsp_i.id.victim && !victim_cmo_i[rsp_mshr];
  assign rsp_vic = snprsp_valid_i && (snprsp_i.id.victim || victim_cmo_i[rsp_mshr]);
  assign rsp_req_pend = req_pend_q[rsp_mshr] & ~rsp_core;
  assign rsp_vic_pend = vic_pend_q[rsp_mshr] & ~rsp_core;
  assign rsp_keep = req_keep_q[rsp_mshr] | ((snprsp_i.final_state == FINAL_S) ? rsp_core : '0);

  assign snprsp_seen_o = snprsp_valid_i ? rsp_core : '0;

  assign req_done_valid_o = rsp_req && rsp_req_pend == '0;
  assign req_done_mshr_o = rsp_mshr;
  assign req_done_keep_o = rsp_keep;
  assign req_done_dirty_o = req_dirty_q[rsp_mshr] || snprsp_i.dirty;
  assign snp_data_valid_o = rsp_req && snprsp_i.dirty;
  assign snp_data_mshr_o = rsp_mshr;
  assign snp_data_o = snprsp_i.line_data;

  assign victim_done_valid_o = rsp_vic && rsp_vic_pend == '0;
  assign victim_done_mshr_o = rsp_mshr;
  assign victim_done_l1_dirty_o = vic_dirty_q[rsp_mshr] || snprsp_i.dirty;
  assign wbuf_snp_valid_o = rsp_vic && snprsp_i.dirty && victim_keep_i[rsp_mshr];
  assign wbuf_snp_idx_o = victim_wbuf_i[rsp_mshr];
  assign wbuf_snp_data_o = snprsp_i.line_data;

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      snp_pending_o[m] = req_pend_q[m] | vic_pend_q[m];
    end
  end

  // snoop set state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_todo_q  <= '0;
      req_pend_q  <= '0;
      req_keep_q  <= '0;
      req_dirty_q <= '0;
      vic_todo_q  <= '0;
      vic_pend_q  <= '0;
      vic_dirty_q <= '0;
      req_block_q <= '0;
      vic_block_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Cfg.cores; c++) begin
        if (queue_push[c]) begin
          if (issue_idx[c] >= SourceBits'(Cfg.mshrs)) begin
            vic_todo_q[MshrBits'(issue_idx[c]-SourceBits'(Cfg.mshrs))][c] <= 1'b0;
          end else begin
            req_todo_q[MshrBits'(issue_idx[c])][c] <= 1'b0;
          end
        end
      end
      for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
        for (int unsigned c = 0; c < Cfg.cores; c++) begin
          for (int unsigned e = 0; e < Cfg.grant_entries; e++) begin
            if (ack_hit[c][e]) begin
              req_block_q[m][c][e] <= 1'b0;
              vic_block_q[m][c][e] <= 1'b0;
            end
          end
        end
      end
      if (rsp_req) begin
        req_pend_q[rsp_mshr]  <= rsp_req_pend;
        req_keep_q[rsp_mshr]  <= rsp_keep;
        req_dirty_q[rsp_mshr] <= req_done_dirty_o;
      end
      if (rsp_vic) begin
        vic_pend_q[rsp_mshr]  <= rsp_vic_pend;
        vic_dirty_q[rsp_mshr] <= victim_done_l1_dirty_o;
      end
      for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
        if (cmd_here[m] && cmd_req_targets != '0) begin
          req_todo_q[m]  <= cmd_req_targets;
          req_pend_q[m]  <= cmd_req_targets;
          req_keep_q[m]  <= '0;
          req_dirty_q[m] <= 1'b0;
          req_block_q[m] <= cmd_req_block;
        end
        if (cmd_here[m] && cmd_vic_targets != '0) begin
          vic_todo_q[m]  <= cmd_vic_targets;
          vic_pend_q[m]  <= cmd_vic_targets;
          vic_dirty_q[m] <= 1'b0;
          vic_block_q[m] <= cmd_vic_block;
        end
      end
    end
  end

  // snoop lines need no reset
  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      if (cmd_here[m] && cmd_req_targets != '0) begin
        req_op_q[m]   <= cmd_i.op;
        req_line_q[m] <= cmd_i.line;
      end
      if (cmd_here[m] && cmd_vic_targets != '0) begin
        vic_line_q[m] <= cmd_i.victim_line;
      end
    end
  end

  // grant tables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Cfg.cores; c++) begin
        for (int unsigned e = 0; e < Cfg.grant_entries; e++) begin
          if (grant_wr_hit[c][e]) begin
            grant_valid_q[c][e] <= 1'b1;
          end else if (ack_hit[c][e]) begin
            grant_valid_q[c][e] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      for (int unsigned e = 0; e < Cfg.grant_entries; e++) begin
        if (grant_wr_hit[c][e]) begin
          grant_line_q[c][e] <= grant_wr_line_i;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      ack_free_o[c] = ack_valid_i && ack_core_i == 2'(c);
      grant_free_idx_o[c] = '0;
      for (int e = int'(Cfg.grant_entries) - 1; e >= 0; e--) begin
        if (!grant_valid_q[c][e]) begin
          grant_free_idx_o[c] = GrantBits'(e);
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [Cfg.cores-1:0] issue_held;
  logic [Cfg.cores-1:0] grant_over_snoop;

  // full line compare, simulation only
  always_comb begin
    issue_held = '0;
    grant_over_snoop = '0;
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      for (int unsigned e = 0; e < Cfg.grant_entries; e++) begin
        if (queue_push[c] && grant_valid_q[c][e] && grant_line_q[c][e] == queue_in[c].line) begin
          issue_held[c] = 1'b1;
        end
      end
      for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
        if (grant_wr_valid_i && grant_wr_core_i == 2'(c)
            && ((req_todo_q[m][c] && req_line_q[m] == grant_wr_line_i)
                || (vic_todo_q[m][c] && vic_line_q[m] == grant_wr_line_i))) begin
          grant_over_snoop[c] = 1'b1;
        end
      end
    end
  end

  snoop_not_over_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_held == '0);
  grant_not_over_snoop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_over_snoop == '0);
  rsp_core_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snprsp_valid_i |-> 32'(snprsp_i.core) < Cfg.cores && 32'(snprsp_i.id.mshr) < Cfg.mshrs);
  rsp_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snprsp_valid_i |-> snprsp_i.id.bank == 1'(BankIndex)
      && (rsp_vic
          ? ((vic_pend_q[rsp_mshr] & ~vic_todo_q[rsp_mshr] & rsp_core) != '0)
          : ((req_pend_q[rsp_mshr] & ~req_todo_q[rsp_mshr] & rsp_core) != '0)));
  cmo_rsp_victim_low_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snprsp_valid_i && victim_cmo_i[rsp_mshr] |-> !snprsp_i.id.victim);
  victim_rsp_clean_shared_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_vic |-> snprsp_i.final_state == FINAL_I);
  cmd_on_idle_set_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_i.valid |-> (cmd_req_targets == '0 || req_pend_q[MshrBits'(cmd_i.mshr)] == '0)
      && (cmd_vic_targets == '0 || vic_pend_q[MshrBits'(cmd_i.mshr)] == '0));
  grant_wr_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_wr_valid_i |-> 32'(grant_wr_core_i) < Cfg.cores
      && !grant_valid_q[grant_wr_core_i][grant_wr_entry_i]);
  ack_valid_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_valid_i |-> 32'(ack_core_i) < Cfg.cores && 32'(ack_entry_i) < Cfg.grant_entries
      && grant_valid_q[ack_core_i][GrantBits'(ack_entry_i)]);
  pop_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (snp_pop_i & ~snp_valid_o) == '0);

  // a snoop leaves toward the port only once no grant of its line is unacknowledged, and a
  // snoop is held back only by a live grant of its own line
  logic [Cfg.cores-1:0] pop_over_grant;
  logic block_stale;
  always_comb begin
    pop_over_grant = '0;
    block_stale = 1'b0;
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      for (int unsigned e = 0; e < Cfg.grant_entries; e++) begin
        if (snp_pop_i[c] && grant_valid_q[c][e] && grant_line_q[c][e] == snp_o[c].line) begin
          pop_over_grant[c] = 1'b1;
        end
        for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
          if ((req_block_q[m][c][e] && !(grant_valid_q[c][e] && grant_line_q[c][e] == req_line_q[m]))
              || (vic_block_q[m][c][e]
                  && !(grant_valid_q[c][e] && grant_line_q[c][e] == vic_line_q[m]))) begin
            block_stale = 1'b1;
          end
        end
      end
    end
  end

  snoop_pop_not_over_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_over_grant == '0);
  block_only_by_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !block_stale);
  for (genvar c = 0; c < Cfg.cores; c++) begin : gen_grant_a
    for (genvar e = 0; e < Cfg.grant_entries; e++) begin : gen_entry_a
      grant_cleared_by_ack_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          grant_valid_q[c][e] && !ack_hit[c][e] |=> grant_valid_q[c][e] && $stable(
          grant_line_q[c][e]
      ));
    end
  end
`endif
endmodule
