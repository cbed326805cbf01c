module svl2_fv_snoop (
    input logic clk_i,

    // tag pipe side
    input svl2_pkg::svl2_snoop_cmd_t       cmd_free_i,
    input logic                      [2:0] cmd_line_i,
    input logic                      [2:0] cmd_victim_line_i,
    input logic                            grant_wr_valid_i,
    input logic                      [1:0] grant_wr_core_i,
    input logic                            grant_wr_entry_i,
    input logic                      [2:0] grant_wr_line_i,

    // mshr side
    input logic [1:0] victim_go_i,
    input logic [1:0] victim_wbuf_i,
    input logic [1:0] victim_keep_i,

    // port side
    input logic                       [1:0] snp_pop_i,
    input logic                             snprsp_valid_i,
    input svl2_pkg::svl2_snprsp_msg_t       snprsp_i,
    input logic                             ack_valid_i,
    input logic                       [1:0] ack_core_i,
    input logic                       [1:0] ack_entry_i
);

  import svl2_pkg::*;

  localparam svl2_cfg_t Cfg = CfgFormal;
  localparam int unsigned Cores = Cfg.cores;
  localparam int unsigned Mshrs = Cfg.mshrs;
  localparam int unsigned Entries = Cfg.grant_entries;
  localparam int unsigned Sets = 2;

  // Lines are only compared for equality here, and at most eight can be in play at once (four
  // snoop sets, two grant entries, two inputs), so three line bits cover every case.
  svl2_snoop_cmd_t cmd_i;
  line_addr_t grant_wr_line;

  always_comb begin
    cmd_i = cmd_free_i;
    cmd_i.line = line_addr_t'(cmd_line_i);
    cmd_i.victim_line = line_addr_t'(cmd_victim_line_i);
  end
  assign grant_wr_line = line_addr_t'(grant_wr_line_i);

  // reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  logic [Cores-1:0] snp_valid;
  svl2_snp_t [Cores-1:0] snp;
  logic [Cores-1:0] snprsp_seen;
  logic [Cores-1:0] ack_free;
  logic [Cores-1:0][0:0] grant_free_idx;
  logic [Mshrs-1:0][Cores-1:0] snp_pending;
  logic req_done_valid;
  logic req_done_mshr;
  logic [Cores-1:0] req_done_keep;
  logic req_done_dirty;
  logic victim_done_valid;
  logic victim_done_mshr;
  logic victim_done_l1_dirty;
  logic snp_data_valid;
  logic snp_data_mshr;
  svl2_line_t snp_data;
  logic wbuf_snp_valid;
  logic [0:0] wbuf_snp_idx;
  svl2_line_t wbuf_snp_data;

  svl2_snoop #(
      .Cfg      (Cfg),
      .BankIndex(0)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmd_i                 (cmd_i),
      .grant_wr_valid_i      (grant_wr_valid_i),
      .grant_wr_core_i       (grant_wr_core_i),
      .grant_wr_entry_i      (grant_wr_entry_i),
      .grant_wr_line_i       (grant_wr_line),
      .victim_go_i           (victim_go_i),
      .victim_wbuf_i         (victim_wbuf_i),
      .snp_valid_o           (snp_valid),
      .snp_o                 (snp),
      .snp_pop_i             (snp_pop_i),
      .snprsp_valid_i        (snprsp_valid_i),
      .snprsp_i              (snprsp_i),
      .snprsp_seen_o         (snprsp_seen),
      .ack_valid_i           (ack_valid_i),
      .ack_core_i            (ack_core_i),
      .ack_entry_i           (ack_entry_i),
      .ack_free_o            (ack_free),
      .grant_free_idx_o      (grant_free_idx),
      .snp_pending_o         (snp_pending),
      .req_done_valid_o      (req_done_valid),
      .req_done_mshr_o       (req_done_mshr),
      .req_done_keep_o       (req_done_keep),
      .req_done_dirty_o      (req_done_dirty),
      .victim_done_valid_o   (victim_done_valid),
      .victim_done_mshr_o    (victim_done_mshr),
      .victim_done_l1_dirty_o(victim_done_l1_dirty),
      .snp_data_valid_o      (snp_data_valid),
      .snp_data_mshr_o       (snp_data_mshr),
      .snp_data_o            (snp_data),
      .wbuf_snp_valid_o      (wbuf_snp_valid),
      .wbuf_snp_idx_o        (wbuf_snp_idx),
      .wbuf_snp_data_o       (wbuf_snp_data),
      .victim_keep_i         (victim_keep_i),
      .victim_cmo_i          ('0)
  );

  // ghost grant tables, from grant writes and acks
  logic [Cores-1:0][Entries-1:0] gnt_valid_q;
  logic [Cores-1:0][Entries-1:0][2:0] gnt_line_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gnt_valid_q <= '0;
    end else begin
      if (ack_valid_i) gnt_valid_q[ack_core_i[0]][0] <= 1'b0;
      if (grant_wr_valid_i) begin
        gnt_valid_q[grant_wr_core_i[0]][0] <= 1'b1;
        gnt_line_q[grant_wr_core_i[0]][0]  <= grant_wr_line_i;
      end
    end
  end

  // ghost snoop sets, index 0 request and 1 victim
  logic [Mshrs-1:0][1:0] set_busy_q;
  logic [Mshrs-1:0][1:0][2:0] set_line_q;
  snp_op_e [Mshrs-1:0] set_op_q;
  logic [Mshrs-1:0][1:0][Cores-1:0] set_target_q;
  logic [Mshrs-1:0][1:0][Cores-1:0] set_sent_q;
  logic [Mshrs-1:0][1:0][Cores-1:0] set_answered_q;
  logic [Mshrs-1:0][1:0][Cores-1:0] set_shared_q;
  logic [Mshrs-1:0][1:0] set_dirty_q;

  logic [Cores-1:0] cmd_req_targets;
  logic [Cores-1:0] cmd_vic_targets;
  logic rsp_mshr;
  logic rsp_kind;
  logic rsp_core;

  assign cmd_req_targets = cmd_i.targets[Cores-1:0];
  assign cmd_vic_targets = cmd_i.victim_valid ? cmd_i.victim_targets[Cores-1:0] : '0;
  assign rsp_mshr = snprsp_i.id.mshr[0];
  assign rsp_kind = snprsp_i.id.victim;
  assign rsp_core = snprsp_i.core[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      set_busy_q <= '0;
      set_sent_q <= '0;
      set_answered_q <= '0;
      set_shared_q <= '0;
      set_dirty_q <= '0;
      set_target_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Cores; c++) begin
        if (snp_pop_i[c]) begin
          set_sent_q[snp[c].id.mshr[0]][snp[c].id.victim][c] <= 1'b1;
        end
      end
      if (snprsp_valid_i) begin
        set_answered_q[rsp_mshr][rsp_kind][rsp_core] <= 1'b1;
        if (snprsp_i.final_state == FINAL_S) set_shared_q[rsp_mshr][rsp_kind][rsp_core] <= 1'b1;
        if (snprsp_i.dirty) set_dirty_q[rsp_mshr][rsp_kind] <= 1'b1;
      end
      if (req_done_valid) set_busy_q[req_done_mshr][0] <= 1'b0;
      if (victim_done_valid) set_busy_q[victim_done_mshr][1] <= 1'b0;
      if (cmd_i.valid && cmd_req_targets != '0) begin
        set_busy_q[cmd_i.mshr[0]][0] <= 1'b1;
        set_line_q[cmd_i.mshr[0]][0] <= cmd_line_i;
        set_op_q[cmd_i.mshr[0]] <= cmd_i.op;
        set_target_q[cmd_i.mshr[0]][0] <= cmd_req_targets;
        set_sent_q[cmd_i.mshr[0]][0] <= '0;
        set_answered_q[cmd_i.mshr[0]][0] <= '0;
        set_shared_q[cmd_i.mshr[0]][0] <= '0;
        set_dirty_q[cmd_i.mshr[0]][0] <= 1'b0;
      end
      if (cmd_i.valid && cmd_vic_targets != '0) begin
        set_busy_q[cmd_i.mshr[0]][1] <= 1'b1;
        set_line_q[cmd_i.mshr[0]][1] <= cmd_victim_line_i;
        set_target_q[cmd_i.mshr[0]][1] <= cmd_vic_targets;
        set_sent_q[cmd_i.mshr[0]][1] <= '0;
        set_answered_q[cmd_i.mshr[0]][1] <= '0;
        set_shared_q[cmd_i.mshr[0]][1] <= '0;
        set_dirty_q[cmd_i.mshr[0]][1] <= 1'b0;
      end
    end
  end

  // environment: sizes of the formal build
  assume_cmd_fields :
  assume property (@(posedge clk_i) cmd_i.mshr < 4'(Mshrs) && cmd_i.targets[3:Cores] == '0
      && cmd_i.victim_targets[3:Cores] == '0);
  assume_grant_fields :
  assume property (@(posedge clk_i) grant_wr_core_i < 2'(Cores) && grant_wr_entry_i == 1'b0);
  assume_ack_fields :
  assume property (@(posedge clk_i) ack_core_i < 2'(Cores) && ack_entry_i == 2'd0);
  assume_rsp_fields :
  assume property (@(posedge clk_i) snprsp_i.core < 2'(Cores) && snprsp_i.id.bank == 1'b0
      && snprsp_i.id.mshr < 4'(Mshrs));

  // nothing arrives during reset
  assume_idle_in_reset :
  assume property (@(posedge clk_i) rst_ni || (!cmd_i.valid && !grant_wr_valid_i
      && !snprsp_valid_i && !ack_valid_i && snp_pop_i == '0));

  // the tag pipe starts a snoop set only on an mshr whose previous set of that kind is done
  assume_cmd_on_idle_set :
  assume property (@(posedge clk_i) !cmd_i.valid
      || ((cmd_req_targets == '0 || !set_busy_q[cmd_i.mshr[0]][0])
          && (cmd_vic_targets == '0 || !set_busy_q[cmd_i.mshr[0]][1])));

  // a request snoop and a victim snoop of one mshr are for different lines
  assume_cmd_lines_differ :
  assume property (@(posedge clk_i) !cmd_i.valid || cmd_req_targets == '0
      || cmd_vic_targets == '0 || cmd_line_i != cmd_victim_line_i);

  // the line under a snoop set is locked, so no grant of it goes to a snooped core
  logic grant_over_set;
  always_comb begin
    grant_over_set = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (grant_wr_valid_i && set_busy_q[m][k] && set_target_q[m][k][grant_wr_core_i[0]]
            && set_line_q[m][k] == grant_wr_line_i) begin
          grant_over_set = 1'b1;
        end
      end
    end
  end
  assume_no_grant_over_set :
  assume property (@(posedge clk_i) !grant_over_set);

  // one transaction per line: two busy sets never share a line
  logic set_lines_clash;
  always_comb begin
    set_lines_clash = 1'b0;
    for (int unsigned i = 0; i < 2 * Mshrs; i++) begin
      for (int unsigned j = 0; j < 2 * Mshrs; j++) begin
        if (i != j && set_busy_q[i/2][i%2] && set_busy_q[j/2][j%2]
            && set_line_q[i/2][i%2] == set_line_q[j/2][j%2]) begin
          set_lines_clash = 1'b1;
        end
      end
      if (cmd_i.valid && cmd_req_targets != '0 && set_busy_q[i/2][i%2]
          && set_line_q[i/2][i%2] == cmd_line_i) begin
        set_lines_clash = 1'b1;
      end
      if (cmd_i.valid && cmd_vic_targets != '0 && set_busy_q[i/2][i%2]
          && set_line_q[i/2][i%2] == cmd_victim_line_i) begin
        set_lines_clash = 1'b1;
      end
    end
  end
  assume_one_set_per_line :
  assume property (@(posedge clk_i) !set_lines_clash);

  // grant entries are written free, as the reservation guarantees
  assume_grant_to_free :
  assume property (@(posedge clk_i) !grant_wr_valid_i || !gnt_valid_q[grant_wr_core_i[0]][0]);

  // the l1 acknowledges only its unacknowledged grants (rule 5)
  assume_ack_known :
  assume property (@(posedge clk_i) !ack_valid_i || gnt_valid_q[ack_core_i[0]][0]);

  // the port takes only a snoop at the head
  assume_pop_valid :
  assume property (@(posedge clk_i) (snp_pop_i & ~snp_valid) == '0);

  // the l1 answers only snoops that it was sent, once each (rule 3); victims end in I
  assume_rsp_known :
  assume property (@(posedge clk_i) !snprsp_valid_i
      || (set_busy_q[rsp_mshr][rsp_kind] && set_sent_q[rsp_mshr][rsp_kind][rsp_core]
          && !set_answered_q[rsp_mshr][rsp_kind][rsp_core]
          && (!rsp_kind || snprsp_i.final_state == FINAL_I)));

  // ordering: a snoop never leaves toward a core that holds an unacknowledged grant of its line
  logic [Cores-1:0] snoop_over_grant;
  always_comb begin
    for (int unsigned c = 0; c < Cores; c++) begin
      snoop_over_grant[c] = snp_pop_i[c] && gnt_valid_q[c][0] && line_addr_t'(gnt_line_q[c][0]) == snp[c].line;
    end
  end
  snoop_not_over_grant_a :
  assert property (@(posedge clk_i) !rst_ni || snoop_over_grant == '0);

  // a snoop is held back only by a live grant of its own line, so the ack releases it
  logic block_stale;
  always_comb begin
    block_stale = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      for (int unsigned c = 0; c < Cores; c++) begin
        if (u_dut.req_block_q[m][c][0]
            && !(gnt_valid_q[c][0] && gnt_line_q[c][0] == set_line_q[m][0])) begin
          block_stale = 1'b1;
        end
        if (u_dut.vic_block_q[m][c][0]
            && !(gnt_valid_q[c][0] && gnt_line_q[c][0] == set_line_q[m][1])) begin
          block_stale = 1'b1;
        end
      end
    end
  end
  block_only_by_grant_a :
  assert property (@(posedge clk_i) !rst_ni || !block_stale);

  // grant entries are set by grants and cleared only by acks
  grant_table_matches_a :
  assert property (@(posedge clk_i) !rst_ni || u_dut.grant_valid_q == gnt_valid_q);
  grant_line_matches_a :
  assert property (@(posedge clk_i) !rst_ni || !gnt_valid_q[0][0]
      || u_dut.grant_line_q[0][0] == line_addr_t'(gnt_line_q[0][0]));
  grant_line_matches_core1_a :
  assert property (@(posedge clk_i) !rst_ni || !gnt_valid_q[1][0]
      || u_dut.grant_line_q[1][0] == line_addr_t'(gnt_line_q[1][0]));
  ack_frees_entry_a :
  assert property (@(posedge clk_i) !rst_ni
      || ack_free == (ack_valid_i ? (Cores'(1) << ack_core_i[0]) : '0));

  // each target gets exactly one snoop of its set, with the set's line and kind
  logic [Cores-1:0] pop_unexpected;
  always_comb begin
    for (int unsigned c = 0; c < Cores; c++) begin
      pop_unexpected[c] = snp_pop_i[c] && !(snp[c].id.mshr < 4'(Mshrs)
          && set_busy_q[snp[c].id.mshr[0]][snp[c].id.victim]
          && set_target_q[snp[c].id.mshr[0]][snp[c].id.victim][c]
          && !set_sent_q[snp[c].id.mshr[0]][snp[c].id.victim][c]
          && snp[c].line == line_addr_t'(set_line_q[snp[c].id.mshr[0]][snp[c].id.victim])
          && snp[c].id.bank == 1'b0
          && snp[c].op == (snp[c].id.victim ? SNP_INV : set_op_q[snp[c].id.mshr[0]]));
    end
  end
  snoop_once_per_target_a :
  assert property (@(posedge clk_i) !rst_ni || pop_unexpected == '0);

  // a set completes exactly with its last response, with the answers collected
  logic [1:0][Cores-1:0] answered_next;
  logic [Cores-1:0] shared_next;
  always_comb begin
    answered_next = set_answered_q[rsp_mshr];
    answered_next[rsp_kind][rsp_core] = 1'b1;
    shared_next = set_shared_q[rsp_mshr][0];
    if (snprsp_i.final_state == FINAL_S) shared_next[rsp_core] = 1'b1;
  end
  req_done_exact_a :
  assert property (@(posedge clk_i) !rst_ni || req_done_valid == (snprsp_valid_i && !rsp_kind
      && answered_next[0] == set_target_q[rsp_mshr][0]));
  victim_done_exact_a :
  assert property (@(posedge clk_i) !rst_ni || victim_done_valid == (snprsp_valid_i && rsp_kind
      && answered_next[1] == set_target_q[rsp_mshr][1]));
  req_done_fields_a :
  assert property (@(posedge clk_i) !rst_ni || !req_done_valid
      || (req_done_mshr == rsp_mshr && req_done_keep == shared_next
          && req_done_dirty == (set_dirty_q[rsp_mshr][0] || snprsp_i.dirty)));
  victim_done_fields_a :
  assert property (@(posedge clk_i) !rst_ni || !victim_done_valid
      || (victim_done_mshr == rsp_mshr
          && victim_done_l1_dirty == (set_dirty_q[rsp_mshr][1] || snprsp_i.dirty)));

  // pending snoops seen by the tag pipe are the unanswered targets
  logic [Mshrs-1:0][Cores-1:0] pending_ghost;
  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      pending_ghost[m] =
          (set_busy_q[m][0] ? set_target_q[m][0] & ~set_answered_q[m][0] : '0)
          | (set_busy_q[m][1] ? set_target_q[m][1] & ~set_answered_q[m][1] : '0);
    end
  end
  pending_matches_a :
  assert property (@(posedge clk_i) !rst_ni || snp_pending == pending_ghost);

endmodule
