module svl2_fv_mshr (
    input logic clk_i,

    // tag pipe s4 command, with the request built from a few free bits
    input svl2_pkg::svl2_mshr_cmd_t       cmd_free_i,
    input logic                           cmd_valid_i,
    input logic                           cmd_src_i,
    input logic                     [2:0] cmd_line_i,
    input logic                     [2:0] cmd_victim_line_i,
    input logic                           cmd_mark_i,

    // tag pipe side
    input logic [1:0] grant_ok_i,
    input logic [1:0] rsp_ok_i,
    input logic       op_ready_i,
    input logic [2:0] pipe_set_valid_i,
    input logic [2:0] pipe_set_i,

    // snoop unit
    input logic req_done_valid_i,
    input logic req_done_mshr_i,
    input logic victim_done_valid_i,
    input logic victim_done_mshr_i,
    input logic victim_done_l1_dirty_i,

    // memory
    input logic rd_req_ready_i,
    input logic fill_valid_i,
    input logic fill_mshr_i,
    input logic fill_beat_i,
    input logic wbuf_gnt_valid_i,
    input logic wbuf_l2_valid_i,

    // one watched waiter
    input logic watch_arm_i
);

  import svl2_pkg::*;

  localparam svl2_cfg_t Cfg = CfgFormal;
  localparam int unsigned Mshrs = Cfg.mshrs;

  // entry phases of the mshr unit, in its encoding
  localparam logic [2:0] PhIdle = 3'd0;
  localparam logic [2:0] PhReplay = 3'd6;
  localparam logic [2:0] PhReplayPass = 3'd7;

  // reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // Lines are only compared for equality, and at most six can be in play (a request and a
  // victim line per mshr and the command), so three line bits cover every case. The mark bit
  // of the transaction id tags the watched waiter.
  svl2_mshr_cmd_t cmd;

  always_comb begin
    cmd = cmd_free_i;
    cmd.req.src = requester_t'(cmd_src_i);
    cmd.req.line = line_addr_t'(cmd_line_i);
    cmd.req.txn = txn_id_t'(cmd_mark_i);
    cmd.victim_line = line_addr_t'(cmd_victim_line_i);
    cmd.mshr = MaxMshrIdBits'(cmd_free_i.mshr[0]);
    cmd.wait_holder = MaxMshrIdBits'(cmd_free_i.wait_holder[0]);
  end

  line_addr_t lock_line;
  logic lock_hit;
  logic lock_idx;
  logic lock_victim;
  logic [Cfg.ways-1:0] pin_ways;
  logic pin_holder;
  logic [1:0] free_mshr_count;
  logic alloc_idx;
  logic [1:0] free_wait_count;
  logic op_valid;
  svl2_mshr_op_t op;
  logic [Mshrs-1:0] victim_go;
  logic [Mshrs-1:0][0:0] victim_wbuf;
  logic rd_req_valid;
  logic rd_req_mshr;
  line_addr_t rd_req_line;
  logic wbuf_req_valid;
  line_addr_t wbuf_req_line;
  part_id_t wbuf_req_part;
  logic wbuf_done_valid;
  logic [0:0] wbuf_done_idx;
  logic wbuf_done_dirty;

  assign lock_line = '0;

  svl2_mshr #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmd_valid_i           (cmd_valid_i),
      .cmd_i                 (cmd),
      .lock_line_i           (lock_line),
      .lock_hit_o            (lock_hit),
      .lock_idx_o            (lock_idx),
      .lock_victim_o         (lock_victim),
      .pin_set_i             (1'b0),
      .pin_ways_o            (pin_ways),
      .pin_holder_o          (pin_holder),
      .free_mshr_count_o     (free_mshr_count),
      .alloc_idx_o           (alloc_idx),
      .free_wait_count_o     (free_wait_count),
      .op_valid_o            (op_valid),
      .op_o                  (op),
      .op_ready_i            (op_ready_i),
      .grant_ok_i            (grant_ok_i),
      .rsp_ok_i              (rsp_ok_i),
      .pipe_set_valid_i      (pipe_set_valid_i),
      .pipe_set_i            ({15'd0, pipe_set_i[2], 15'd0, pipe_set_i[1], 15'd0, pipe_set_i[0]}),
      .victim_go_o           (victim_go),
      .victim_wbuf_o         (victim_wbuf),
      .req_done_valid_i      (req_done_valid_i),
      .req_done_mshr_i       (req_done_mshr_i),
      .req_done_keep_i       (2'b00),
      .req_done_dirty_i      (1'b0),
      .victim_done_valid_i   (victim_done_valid_i),
      .victim_done_mshr_i    (victim_done_mshr_i),
      .victim_done_l1_dirty_i(victim_done_l1_dirty_i),
      .snp_data_valid_i      (1'b0),
      .snp_data_mshr_i       (1'b0),
      .snp_data_i            ('0),
      .rd_req_valid_o        (rd_req_valid),
      .rd_req_mshr_o         (rd_req_mshr),
      .rd_req_line_o         (rd_req_line),
      .rd_req_ready_i        (rd_req_ready_i),
      .fill_valid_i          (fill_valid_i),
      .fill_mshr_i           (fill_mshr_i),
      .fill_beat_i           (fill_beat_i),
      .fill_data_i           ('0),
      .fill_err_i            (1'b0),
      .fill_poison_i         (1'b0),
      .wbuf_req_valid_o      (wbuf_req_valid),
      .wbuf_req_line_o       (wbuf_req_line),
      .wbuf_req_part_o       (wbuf_req_part),
      .wbuf_gnt_valid_i      (wbuf_gnt_valid_i),
      .wbuf_gnt_idx_i        (1'b0),
      .wbuf_l2_valid_i       (wbuf_l2_valid_i),
      .wbuf_l2_idx_i         (1'b0),
      .wbuf_done_valid_o     (wbuf_done_valid),
      .wbuf_done_idx_o       (wbuf_done_idx),
      .wbuf_done_dirty_o     (wbuf_done_dirty),
      .io_rsp_ok_i           (1'b0),
      .io_base_valid_i       (1'b0),
      .io_base_mshr_i        ('0),
      .io_base_line_i        ('0),
      .line_rd_i             (1'b0),
      .line_rd_mshr_i        ('0),
      .line_o                (),
      .snp_hold_o            (),
      .io_base_busy_o        ()
  );

  logic op_accept;
  logic start;
  logic [Mshrs-1:0] start_at;

  assign op_accept = op_valid && op_ready_i;
  assign start = cmd_valid_i && (cmd.alloc || cmd.takeover);
  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) start_at[m] = start && cmd.mshr[0] == 1'(m);
  end

  // ghost of what each mshr has asked for and not yet got back
  logic [Mshrs-1:0] pass_open_q;
  logic [Mshrs-1:0] replay_open_q;
  logic [Mshrs-1:0] snoop_open_q;
  logic [Mshrs-1:0] victim_open_q;
  logic [Mshrs-1:0] read_open_q;
  logic [Mshrs-1:0][1:0] beats_q;
  logic [Mshrs-1:0] vread_open_q;
  logic [Mshrs-1:0] wbuf_held_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pass_open_q <= '0;
      replay_open_q <= '0;
      snoop_open_q <= '0;
      victim_open_q <= '0;
      read_open_q <= '0;
      beats_q <= '0;
      vread_open_q <= '0;
      wbuf_held_q <= '0;
    end else begin
      if (op_accept && op.kind inside {OP_FILL, OP_SNPDONE, OP_GRANT}) begin
        pass_open_q[op.mshr[0]] <= 1'b1;
      end
      if (op_accept && op.kind == OP_REQ && op.replay) replay_open_q[op.mshr[0]] <= 1'b1;
      if (op_accept && op.kind == OP_VREAD) vread_open_q[op.mshr[0]] <= 1'b1;
      if (wbuf_l2_valid_i) vread_open_q <= '0;
      if (cmd_valid_i && (cmd.done || cmd.deferred)) pass_open_q[cmd.mshr[0]] <= 1'b0;
      if (cmd_valid_i && (cmd.replay_done || cmd.takeover)) replay_open_q[cmd.mshr[0]] <= 1'b0;
      if (req_done_valid_i) snoop_open_q[req_done_mshr_i] <= 1'b0;
      if (victim_done_valid_i) victim_open_q[victim_done_mshr_i] <= 1'b0;
      if (rd_req_valid && rd_req_ready_i) read_open_q[rd_req_mshr] <= 1'b1;
      if (fill_valid_i) beats_q[fill_mshr_i][fill_beat_i] <= 1'b1;
      if (wbuf_req_valid && wbuf_gnt_valid_i) wbuf_held_q[u_dut.wb_idx] <= 1'b1;
      if (wbuf_done_valid) wbuf_held_q[u_dut.done_idx] <= 1'b0;
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (start_at[m]) begin
          snoop_open_q[m] <= cmd.needs_snoop;
          victim_open_q[m] <= cmd.victim_valid && cmd.victim_needs_snoop;
          read_open_q[m] <= 1'b0;
          beats_q[m] <= '0;
        end
      end
    end
  end

  // environment: sizes of the formal build
  assume_fields :
  assume property (@(posedge clk_i) cmd.wait_kind != 2'd3);

  // nothing arrives during reset
  assume_idle_in_reset :
  assume property (@(posedge clk_i) rst_ni || (!cmd_valid_i && !req_done_valid_i
      && !victim_done_valid_i && !fill_valid_i && !wbuf_gnt_valid_i && !wbuf_l2_valid_i));

  // s4 allocates the lowest free mshr, which s3 found free
  assume_alloc_free :
  assume property (@(posedge clk_i) !(cmd_valid_i && cmd.alloc)
      || (!cmd.takeover && free_mshr_count != '0 && cmd.mshr[0] == alloc_idx));

  // a takeover, replay_done, done or deferred answers the pass that the mshr issued
  assume_takeover_in_replay :
  assume property (@(posedge clk_i) !(cmd_valid_i && (cmd.takeover || cmd.replay_done))
      || replay_open_q[cmd.mshr[0]]);
  assume_done_in_pass :
  assume property (@(posedge clk_i) !(cmd_valid_i && (cmd.done || cmd.deferred))
      || (pass_open_q[cmd.mshr[0]] && !cmd.alloc && !cmd.takeover && !cmd.replay_done
          && !(cmd.done && cmd.deferred)));
  assume_replay_alone :
  assume property (@(posedge clk_i) !(cmd_valid_i && cmd.replay_done) || (!cmd.takeover
      && !cmd.alloc));

  // a new transaction needs a fill or a snoop, and its victim fields are consistent
  assume_start_fields :
  assume property (@(posedge clk_i) !start || ((cmd.needs_fill || cmd.needs_snoop)
      && (!cmd.victim_valid || (cmd.victim_needs_wbuf == (cmd.victim_dirty || cmd.victim_excl)
          && cmd.victim_needs_snoop == (cmd.victim_pres != '0)))
      && (!cmd.victim_valid || cmd.needs_fill)));

  // a waiter is enqueued with a free entry, on a kind that exists
  assume_wait_room :
  assume property (@(posedge clk_i) !(cmd_valid_i && cmd.wait_valid)
      || (free_wait_count != '0 && !start));

  // snoop completions answer open snoop sets, victim snoops only once released
  assume_req_done_open :
  assume property (@(posedge clk_i) !req_done_valid_i || snoop_open_q[req_done_mshr_i]);
  assume_victim_done_open :
  assume property (@(posedge clk_i) !victim_done_valid_i
      || (victim_open_q[victim_done_mshr_i] && victim_go[victim_done_mshr_i]
          && (!victim_done_l1_dirty_i || u_dut.wbuf_need_q[victim_done_mshr_i])));

  // fills answer issued reads, one beat of each number
  assume_fill_open :
  assume property (@(posedge clk_i) !fill_valid_i
      || (read_open_q[fill_mshr_i] && !beats_q[fill_mshr_i][fill_beat_i]));

  // the memory grants only a request, and the data unit answers only an issued victim read
  assume_wbuf_grant :
  assume property (@(posedge clk_i) !wbuf_gnt_valid_i || (wbuf_req_valid && wbuf_held_q == '0));
  assume_vread_answer :
  assume property (@(posedge clk_i) !wbuf_l2_valid_i || vread_open_q != '0);

  // free entries: idle, unlocked, without waiters or a pending write-back completion
  logic [Mshrs-1:0] free_bad;
  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      free_bad[m] = u_dut.free_q[m] && (u_dut.phase_q[m] != PhIdle || u_dut.vic_lock_q[m]
          || u_dut.list_valid[m] != '0 || u_dut.done_pend_q[m] || pass_open_q[m]
          || replay_open_q[m] || snoop_open_q[m] || victim_open_q[m]
          || (read_open_q[m] && beats_q[m] != 2'b11));
    end
  end
  free_entry_idle_a :
  assert property (@(posedge clk_i) !rst_ni || free_bad == '0);

  // the free count is the number of free entries
  free_count_matches_a :
  assert property (@(posedge clk_i)
      !rst_ni || free_mshr_count == 2'(u_dut.free_q[0]) + 2'(u_dut.free_q[1]));
  alloc_idx_free_a :
  assert property (@(posedge clk_i) !rst_ni || free_mshr_count == '0 || u_dut.free_q[alloc_idx]);

  // an entry is neither freed nor taken over while its victim lock is held
  logic [Mshrs-1:0] locked_bad;
  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      locked_bad[m] = u_dut.vic_lock_q[m] && (u_dut.phase_q[m] == PhIdle
          || u_dut.phase_q[m] == PhReplay || u_dut.phase_q[m] == PhReplayPass);
    end
  end
  victim_lock_held_a :
  assert property (@(posedge clk_i) !rst_ni || locked_bad == '0);
  takeover_unlocked_a :
  assert property (@(posedge clk_i) !rst_ni || !(cmd_valid_i && cmd.takeover)
      || !(u_dut.vic_lock_q[cmd.mshr[0]] || victim_open_q[cmd.mshr[0]]));

  // every write-back buffer granted is completed exactly once
  wbuf_done_held_a :
  assert property (@(posedge clk_i) !rst_ni || !wbuf_done_valid || wbuf_held_q[u_dut.done_idx]);
  logic [Mshrs-1:0] held_lost;
  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      held_lost[m] = wbuf_held_q[m] && !(u_dut.vic_lock_q[m] || u_dut.done_pend_q[m]);
    end
  end
  wbuf_not_lost_a :
  assert property (@(posedge clk_i) !rst_ni || held_lost == '0);

  // one watched waiter, marked by the low transaction id bit
  logic watch_take;
  logic watch_used_q;
  logic watch_live_q;
  logic replay_watch;

  assign watch_take   = cmd_valid_i && cmd.wait_valid && watch_arm_i && !watch_used_q;
  assign replay_watch = op_accept && op.kind == OP_REQ && op.req.txn[0];

  assume_watch_unique :
  assume property (@(posedge clk_i) !(cmd_valid_i && cmd.wait_valid) || (cmd_mark_i == watch_take));

  // passes of the mshr's own request never carry the mark
  assume_own_unmarked :
  assume property (@(posedge clk_i) !start || !cmd_mark_i || cmd.wait_valid);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_used_q <= 1'b0;
      watch_live_q <= 1'b0;
    end else begin
      if (replay_watch) watch_live_q <= 1'b0;
      if (watch_take) begin
        watch_used_q <= 1'b1;
        watch_live_q <= 1'b1;
      end
    end
  end

  // the watched waiter is replayed once, as a request pass popped from its list
  watch_replayed_once_a :
  assert property (@(posedge clk_i) !rst_ni || !replay_watch || (watch_live_q && u_dut.wait_deq));
  replay_pops_a :
  assert property (@(posedge clk_i) !rst_ni || (op_accept && op.kind == OP_REQ) == u_dut.wait_deq);

endmodule
