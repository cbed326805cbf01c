module svl2_mshr #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgDefault,
    parameter type mshr_cmd_t = svl2_pkg::svl2_mshr_cmd_t,
    parameter type mshr_op_t = svl2_pkg::svl2_mshr_op_t,
    localparam int unsigned MshrBits = svl2_pkg::idx_bits(Cfg.mshrs),
    localparam int unsigned WbufBits = svl2_pkg::idx_bits(Cfg.wbufs),
    localparam int unsigned SetBits = svl2_pkg::idx_bits(Cfg.sets),
    localparam int unsigned MshrCountBits = $clog2(Cfg.mshrs + 1),
    localparam int unsigned WaitCountBits = $clog2(Cfg.wait_entries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // tag pipe s4 command; the victim's partition is not needed, because the write-back is
    // charged to the miss that evicts it
    input logic      cmd_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_cmd_t cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // s3 lock lookup
    input  svl2_pkg::line_addr_t                lock_line_i,
    output logic                                lock_hit_o,
    output logic                 [MshrBits-1:0] lock_idx_o,
    output logic                                lock_victim_o,
    output logic                                lock_closed_o,
    output logic                 [Cfg.mshrs-1:0] closed_o,

    // s2 pin lookup
    input  logic [ SetBits-1:0] pin_set_i,
    output logic [Cfg.ways-1:0] pin_ways_o,
    output logic [MshrBits-1:0] pin_holder_o,

    // admission, registered; entry_free_o rises when an entry's partition charge ends
    output logic [MshrCountBits-1:0] free_mshr_count_o,
    output logic [     MshrBits-1:0] alloc_idx_o,
    output logic [WaitCountBits-1:0] free_wait_count_o,
    output logic [    Cfg.mshrs-1:0] entry_free_o,

    // internal passes to the tag pipe
    output logic                           op_valid_o,
    output mshr_op_t                       op_o,
    input  logic                           op_ready_i,
    input  logic     [Cfg.cores-1:0]       grant_ok_i,
    input  logic     [Cfg.cores-1:0]       rsp_ok_i,
    input  logic     [          2:0]       pipe_set_valid_i,
    input  logic     [          2:0][15:0] pipe_set_i,

    // snoop unit
    output logic                 [Cfg.mshrs-1:0]               victim_go_o,
    output logic                 [Cfg.mshrs-1:0][WbufBits-1:0] victim_wbuf_o,
    input  logic                                               req_done_valid_i,
    input  logic                 [ MshrBits-1:0]               req_done_mshr_i,
    input  logic                 [Cfg.cores-1:0]               req_done_keep_i,
    input  logic                                               req_done_dirty_i,
    input  logic                                               victim_done_valid_i,
    input  logic                 [ MshrBits-1:0]               victim_done_mshr_i,
    input  logic                                               victim_done_l1_dirty_i,
    input  logic                                               snp_data_valid_i,
    input  logic                 [ MshrBits-1:0]               snp_data_mshr_i,
    input  svl2_pkg::svl2_line_t                               snp_data_i,

    // memory reads and fills
    output logic                                rd_req_valid_o,
    output logic                 [MshrBits-1:0] rd_req_mshr_o,
    output svl2_pkg::line_addr_t                rd_req_line_o,
    input  logic                                rd_req_ready_i,
    input  logic                                fill_valid_i,
    input  logic                 [MshrBits-1:0] fill_mshr_i,
    input  logic                                fill_beat_i,
    input  svl2_pkg::beat_data_t                fill_data_i,
    input  logic                                fill_err_i,
    input  logic                                fill_poison_i,

    // write-back buffers
    output logic                                wbuf_req_valid_o,
    output svl2_pkg::line_addr_t                wbuf_req_line_o,
    output svl2_pkg::part_id_t                  wbuf_req_part_o,
    output logic                                wbuf_req_cmo_o,
    input  logic                                wbuf_gnt_valid_i,
    input  logic                 [WbufBits-1:0] wbuf_gnt_idx_i,
    input  logic                                wbuf_l2_valid_i,
    input  logic                 [WbufBits-1:0] wbuf_l2_idx_i,
    output logic                                wbuf_done_valid_o,
    output logic                 [WbufBits-1:0] wbuf_done_idx_o,
    output logic                                wbuf_done_dirty_o,

    // maintenance: victim data kept per entry, entries whose victim snoops serve a step,
    // entries still working for the sequencer, and victims locked until their write-back
    output logic [Cfg.mshrs-1:0] victim_keep_o,
    output logic [Cfg.mshrs-1:0] victim_cmo_o,
    output logic                 cmo_active_o,
    output logic [Cfg.mshrs-1:0] victim_wb_o,

    // io: response slot of the bridge and the old line read for a partial write
    input logic                                io_rsp_ok_i,
    input logic                                io_base_valid_i,
    input logic                 [MshrBits-1:0] io_base_mshr_i,
    input svl2_pkg::svl2_line_t                io_base_line_i,

    // line data: read by the tag pipe in s1 for s3, snoop data staged, and old line staged
    input  logic                                line_rd_i,
    input  logic                 [MshrBits-1:0] line_rd_mshr_i,
    output svl2_pkg::svl2_line_t                line_o,
    output logic                                snp_hold_o,
    output logic                                io_base_busy_o
);


  import svl2_pkg::*;

  localparam int unsigned Kinds = 3;
  localparam int unsigned WayBits = idx_bits(Cfg.ways);
  localparam int unsigned BankBits = bank_bits(Cfg.banks);
  localparam int unsigned WaitBits = idx_bits(Cfg.wait_entries);
  localparam int unsigned KindLine = 0;
  localparam int unsigned KindPinned = 2;

  typedef enum logic [2:0] {
    PhIdle,
    PhWait,
    PhComplete,
    PhGrant,
    PhPass,
    PhHold,
    PhReplay,
    PhReplayPass
  } phase_e;

  function automatic logic [SetBits-1:0] set_of(line_addr_t line);
    return SetBits'(line >> BankBits);
  endfunction

  // entry state
  phase_e [Cfg.mshrs-1:0] phase_q;
  svl2_bank_req_t [Cfg.mshrs-1:0] req_q;
  logic [Cfg.mshrs-1:0][WayBits-1:0] way_q;
  logic [Cfg.mshrs-1:0] need_fill_q;
  logic [Cfg.mshrs-1:0] rd_issued_q;
  logic [Cfg.mshrs-1:0][BeatsPerLine-1:0] beat_q;
  logic [Cfg.mshrs-1:0] fill_err_q;
  logic [Cfg.mshrs-1:0] need_snoop_q;
  logic [Cfg.mshrs-1:0] snoop_done_q;
  logic [Cfg.mshrs-1:0][Cfg.cores-1:0] keep_q;
  logic [Cfg.mshrs-1:0] snp_dirty_q;

  // io write: install at completion, old line still to come
  logic [Cfg.mshrs-1:0] io_install_q;
  logic [Cfg.mshrs-1:0] io_base_q;
  logic [Cfg.mshrs-1:0] io_base_done_q;

  // line data still staged
  logic [Cfg.mshrs-1:0] line_busy;

  // maintenance entries hold their line through the victim lock alone
  logic [Cfg.mshrs-1:0] cmo_q;

  // victim records, registered in the victim unit
  logic [Cfg.mshrs-1:0] vic_lock_q;
  line_addr_t [Cfg.mshrs-1:0] vic_line_q;
  // victim snoops due, read only by the coverage points
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Cfg.mshrs-1:0] vic_snoop_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Cfg.mshrs-1:0] wbuf_need_q;
  logic [Cfg.mshrs-1:0] wbuf_held_q;
  logic [Cfg.mshrs-1:0][WbufBits-1:0] wbuf_q;
  logic [Cfg.mshrs-1:0] l2_dirty_q;
  logic [Cfg.mshrs-1:0] vread_issued_q;
  logic [Cfg.mshrs-1:0] done_pend_q;

  // free entries and age order, registered in the free unit
  logic [Cfg.mshrs-1:0] free_q;
  logic [MshrCountBits-1:0] free_count_q;
  logic [MshrBits-1:0] alloc_idx_q;
  logic [Cfg.mshrs-1:0][Cfg.mshrs-1:0] older_q;

  // wait pool
  logic wait_enq;
  logic wait_deq;
  logic [MshrBits-1:0] wait_deq_holder;
  wait_kind_e wait_deq_kind;
  svl2_bank_req_t [Cfg.wait_entries-1:0] wait_req;
  logic [Cfg.mshrs-1:0][Kinds-1:0] list_valid;
  logic [Cfg.mshrs-1:0][Kinds-1:0][WaitBits-1:0] list_head;

  assign wait_enq = cmd_valid_i && cmd_i.wait_valid;

  svl2_wait_pool #(
      .Cfg  (Cfg),
      .req_t(svl2_bank_req_t)
  ) u_wait_pool (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enq_valid_i (wait_enq),
      .enq_holder_i(MshrBits'(cmd_i.wait_holder)),
      .enq_kind_i  (cmd_i.wait_kind),
      .enq_req_i   (cmd_i.req),
      .deq_valid_i (wait_deq),
      .deq_holder_i(wait_deq_holder),
      .deq_kind_i  (wait_deq_kind),
      .entry_req_o (wait_req),
      .list_valid_o(list_valid),
      .list_head_o (list_head),
      .free_count_o(free_wait_count_o)
  );

  // s4 command decode
  logic [Cfg.mshrs-1:0] cmd_start;
  logic [Cfg.mshrs-1:0] cmd_done;
  logic [Cfg.mshrs-1:0] cmd_deferred;
  logic [Cfg.mshrs-1:0] cmd_replay_done;
  logic [Cfg.mshrs-1:0] cmd_wait_here;

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      logic here;
      here = cmd_valid_i && (MshrBits'(cmd_i.mshr) == MshrBits'(m));
      cmd_start[m] = here && (cmd_i.alloc || cmd_i.takeover);
      cmd_done[m] = here && cmd_i.done;
      cmd_deferred[m] = here && cmd_i.deferred;
      cmd_replay_done[m] = here && cmd_i.replay_done;
      cmd_wait_here[m] = wait_enq && (MshrBits'(cmd_i.wait_holder) == MshrBits'(m));
    end
  end

  // phases seen by the pass and free units
  logic [Cfg.mshrs-1:0] idle;
  logic [Cfg.mshrs-1:0] complete;
  logic [Cfg.mshrs-1:0] grant;
  logic [Cfg.mshrs-1:0] hold;
  logic [Cfg.mshrs-1:0] replay;
  logic [Cfg.mshrs-1:0] waiters;

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      idle[m] = phase_q[m] == PhIdle;
      complete[m] = phase_q[m] == PhComplete;
      grant[m] = phase_q[m] == PhGrant;
      hold[m] = phase_q[m] == PhHold;
      replay[m] = phase_q[m] == PhReplay;
      waiters[m] = list_valid[m] != '0;
    end
  end

  // passes to the tag pipe
  logic [Cfg.mshrs-1:0] pass_taken;
  logic [Cfg.mshrs-1:0] line_taken;
  logic [Cfg.mshrs-1:0] vread_taken;

  svl2_mshr_pick #(
      .Cfg      (Cfg),
      .mshr_op_t(mshr_op_t)
  ) u_pick (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .idle_i           (idle),
      .complete_i       (complete),
      .grant_i          (grant),
      .hold_i           (hold),
      .replay_i         (replay),
      .req_i            (req_q),
      .way_i            (way_q),
      .fill_err_i       (fill_err_q),
      .keep_i           (keep_q),
      .snp_dirty_i      (snp_dirty_q),
      .need_fill_i      (need_fill_q),
      .io_install_i     (io_install_q),
      .cmo_i            (cmo_q),
      .vic_lock_i       (vic_lock_q),
      .vic_line_i       (vic_line_q),
      .l2_dirty_i       (l2_dirty_q),
      .wbuf_held_i      (wbuf_held_q),
      .vread_issued_i   (vread_issued_q),
      .wbuf_i           (wbuf_q),
      .wait_req_i       (wait_req),
      .list_valid_i     (list_valid),
      .list_head_i      (list_head),
      .grant_ok_i       (grant_ok_i),
      .rsp_ok_i         (rsp_ok_i),
      .io_rsp_ok_i      (io_rsp_ok_i),
      .pipe_set_valid_i (pipe_set_valid_i),
      .pipe_set_i       (pipe_set_i),
      .op_valid_o       (op_valid_o),
      .op_o             (op_o),
      .op_ready_i       (op_ready_i),
      .pass_taken_o     (pass_taken),
      .line_taken_o     (line_taken),
      .vread_taken_o    (vread_taken),
      .wait_deq_o       (wait_deq),
      .wait_deq_holder_o(wait_deq_holder),
      .wait_deq_kind_o  (wait_deq_kind)
  );

  // victim records and write-back buffers; the entries of the buffer request and completion
  // are read only by the unit proof
  part_id_t [Cfg.mshrs-1:0] req_part;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MshrBits-1:0] wb_idx;
  logic [MshrBits-1:0] done_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      req_part[m] = req_q[m].part;
    end
  end

  svl2_mshr_victim #(
      .Cfg       (Cfg),
      .mshr_cmd_t(mshr_cmd_t)
  ) u_victim (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .start_i               (cmd_start),
      .cmd_i                 (cmd_i),
      .cmo_i                 (cmo_q),
      .hold_i                (hold),
      .part_i                (req_part),
      .older_i               (older_q),
      .vread_taken_i         (vread_taken),
      .req_done_valid_i      (req_done_valid_i),
      .req_done_mshr_i       (req_done_mshr_i),
      .req_done_dirty_i      (req_done_dirty_i),
      .victim_done_valid_i   (victim_done_valid_i),
      .victim_done_mshr_i    (victim_done_mshr_i),
      .victim_done_l1_dirty_i(victim_done_l1_dirty_i),
      .lock_o                (vic_lock_q),
      .line_o                (vic_line_q),
      .snoop_o               (vic_snoop_q),
      .wbuf_need_o           (wbuf_need_q),
      .wbuf_held_o           (wbuf_held_q),
      .wbuf_o                (wbuf_q),
      .l2_dirty_o            (l2_dirty_q),
      .vread_issued_o        (vread_issued_q),
      .done_pend_o           (done_pend_q),
      .go_o                  (victim_go_o),
      .wbuf_req_valid_o      (wbuf_req_valid_o),
      .wbuf_req_line_o       (wbuf_req_line_o),
      .wbuf_req_part_o       (wbuf_req_part_o),
      .wbuf_req_cmo_o        (wbuf_req_cmo_o),
      .wbuf_gnt_valid_i      (wbuf_gnt_valid_i),
      .wbuf_gnt_idx_i        (wbuf_gnt_idx_i),
      .wbuf_l2_valid_i       (wbuf_l2_valid_i),
      .wbuf_l2_idx_i         (wbuf_l2_idx_i),
      .wbuf_done_valid_o     (wbuf_done_valid_o),
      .wbuf_done_idx_o       (wbuf_done_idx_o),
      .wbuf_done_dirty_o     (wbuf_done_dirty_o),
      .wbuf_req_mshr_o       (wb_idx),
      .wbuf_done_mshr_o      (done_idx)
  );

  assign victim_wbuf_o = wbuf_q;

  // free entries and age order
  svl2_mshr_free #(
      .Cfg(Cfg)
  ) u_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .idle_i      (idle),
      .start_i     (cmd_start),
      .wait_here_i (cmd_wait_here),
      .waiters_i   (waiters),
      .done_pend_i (done_pend_q),
      .free_o      (free_q),
      .free_count_o(free_count_q),
      .alloc_idx_o (alloc_idx_q),
      .older_o     (older_q)
  );

  assign free_mshr_count_o = free_count_q;
  assign alloc_idx_o = alloc_idx_q;
  assign entry_free_o = free_q;

  // memory reads, oldest eligible first
  logic [Cfg.mshrs-1:0] rd_elig;
  logic [Cfg.mshrs-1:0] rd_pick;

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      rd_elig[m] = phase_q[m] == PhWait && need_fill_q[m] && !rd_issued_q[m]
                   && (!l2_dirty_q[m] || vread_issued_q[m]);
    end
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      rd_pick[m] = rd_elig[m] && ((rd_elig & older_q[m]) == '0);
    end
  end

  always_comb begin
    rd_req_mshr_o = '0;
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      if (rd_pick[m]) begin
        rd_req_mshr_o = MshrBits'(m);
      end
    end
  end

  assign rd_req_valid_o = |rd_elig;
  assign rd_req_line_o  = req_q[rd_req_mshr_o].line;

  // entry state updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= {Cfg.mshrs{PhIdle}};
      need_fill_q <= '0;
      rd_issued_q <= '0;
      beat_q <= '0;
      fill_err_q <= '0;
      need_snoop_q <= '0;
      snoop_done_q <= '0;
      keep_q <= '0;
      snp_dirty_q <= '0;
      cmo_q <= '0;
      io_install_q <= '0;
      io_base_q <= '0;
      io_base_done_q <= '0;
    end else begin
      for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
        // phase
        unique case (phase_q[m])
          PhIdle:  ;
          PhWait: begin
            // An io write installed without a fill must not overwrite a dirty victim unread. A
            // maintenance entry's victim is its own line, read only after its snoops are done.
            if ((!need_fill_q[m] || (&beat_q[m])) && (!need_snoop_q[m] || snoop_done_q[m]) &&
                (!io_base_q[m] || io_base_done_q[m]) && !line_busy[m] &&
                (!l2_dirty_q[m] || vread_issued_q[m] || cmo_q[m])) begin
              phase_q[m] <= PhComplete;
            end
          end
          PhComplete, PhGrant: begin
            if (pass_taken[m]) begin
              phase_q[m] <= PhPass;
            end
          end
          PhPass: begin
            if (cmd_done[m]) begin
              phase_q[m] <= PhHold;
            end else if (cmd_deferred[m]) begin
              phase_q[m] <= PhGrant;
            end
          end
          PhHold: begin
            if (!vic_lock_q[m]) begin
              phase_q[m] <= PhReplay;
            end
          end
          PhReplay: begin
            if (!list_valid[m][KindLine]) begin
              phase_q[m] <= PhIdle;
            end else if (line_taken[m]) begin
              phase_q[m] <= PhReplayPass;
            end
          end
          PhReplayPass: begin
            if (cmd_replay_done[m]) begin
              phase_q[m] <= PhReplay;
            end
          end
          default: phase_q[m] <= PhIdle;
        endcase

        // fill beats and request snoop completion
        if (rd_req_valid_o && rd_req_ready_i && rd_req_mshr_o == MshrBits'(m)) begin
          rd_issued_q[m] <= 1'b1;
        end
        if (fill_valid_i && fill_mshr_i == MshrBits'(m)) begin
          beat_q[m][fill_beat_i] <= 1'b1;
          fill_err_q[m] <= fill_err_q[m] || fill_err_i;
        end
        if (req_done_valid_i && req_done_mshr_i == MshrBits'(m)) begin
          snoop_done_q[m] <= 1'b1;
          keep_q[m] <= req_done_keep_i;
          snp_dirty_q[m] <= req_done_dirty_i;
        end

        // a new transaction, or a waiter taking the entry over
        if (cmd_start[m]) begin
          phase_q[m] <= (cmd_i.kind == OP_CMO && !cmd_i.needs_snoop) ? PhHold : PhWait;
          cmo_q[m] <= (cmd_i.kind == OP_CMO);
          need_fill_q[m] <= cmd_i.needs_fill;
          rd_issued_q[m] <= 1'b0;
          beat_q[m] <= '0;
          fill_err_q[m] <= 1'b0;
          need_snoop_q[m] <= cmd_i.needs_snoop;
          snoop_done_q[m] <= 1'b0;
          keep_q[m] <= '0;
          snp_dirty_q[m] <= 1'b0;
        end

        // io
        if (io_base_valid_i && io_base_mshr_i == MshrBits'(m)) begin
          io_base_done_q[m] <= 1'b1;
        end
        if (cmd_start[m]) begin
          io_install_q[m] <= cmd_i.io_install;
          io_base_q[m] <= cmd_i.io_base;
          io_base_done_q[m] <= 1'b0;
        end
      end
    end
  end

  // payload registers need no reset
  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      if (cmd_start[m]) begin
        req_q[m] <= cmd_i.req;
        way_q[m] <= WayBits'(cmd_i.way);
      end
    end
  end

  // line data in ram, one ram per beat
  svl2_mshr_line #(
      .Cfg(Cfg)
  ) u_line (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (cmd_start),
      .fill_valid_i (fill_valid_i),
      .fill_mshr_i  (fill_mshr_i),
      .fill_beat_i  (fill_beat_i),
      .fill_data_i  (fill_data_i),
      .fill_poison_i(fill_err_i || fill_poison_i),
      .snp_valid_i  (snp_data_valid_i),
      .snp_mshr_i   (snp_data_mshr_i),
      .snp_line_i   (snp_data_i),
      .base_valid_i (io_base_valid_i),
      .base_mshr_i  (io_base_mshr_i),
      .base_line_i  (io_base_line_i),
      .rd_en_i      (line_rd_i),
      .rd_mshr_i    (line_rd_mshr_i),
      .rd_line_o    (line_o),
      .busy_o       (line_busy),
      .snp_hold_o   (snp_hold_o),
      .base_busy_o  (io_base_busy_o)
  );

  // lock lookup
  logic [Cfg.mshrs-1:0] lock_req_match;
  logic [Cfg.mshrs-1:0] lock_vic_match;

  always_comb begin
    lock_idx_o = '0;
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      lock_req_match[m] = phase_q[m] != PhIdle && !cmo_q[m] && req_q[m].line == lock_line_i;
      lock_vic_match[m] = vic_lock_q[m] && vic_line_q[m] == lock_line_i;
      if (lock_req_match[m] || lock_vic_match[m]) begin
        lock_idx_o = MshrBits'(m);
      end
    end
  end

  assign lock_hit_o = |(lock_req_match | lock_vic_match);
  assign lock_victim_o = |lock_vic_match;

  // A request-line holder with a pinned waiter takes no new line waiters and no takeover, so
  // that the pinned waiter's wait ends with the holder's current transaction. S4's enqueue of
  // this cycle counts.
  logic [Cfg.mshrs-1:0] closed;

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      closed[m] = list_valid[m][KindPinned] || (cmd_wait_here[m] && cmd_i.wait_kind == WAIT_PINNED);
    end
  end

  assign lock_closed_o = |(lock_req_match & closed);
  assign closed_o = closed;

  // pin lookup
  logic [Cfg.mshrs-1:0] pin_match;

  always_comb begin
    pin_ways_o   = '0;
    pin_holder_o = '0;
    for (int m = int'(Cfg.mshrs) - 1; m >= 0; m--) begin
      pin_match[m] = phase_q[m] != PhIdle && set_of(req_q[m].line) == pin_set_i;
      if (pin_match[m]) begin
        pin_ways_o[way_q[m]] = 1'b1;
        pin_holder_o = MshrBits'(m);
      end
    end
  end

  // maintenance
  logic [Cfg.mshrs-1:0] cmo_busy;

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      cmo_busy[m] = cmo_q[m] && (phase_q[m] != PhIdle || done_pend_q[m]);
    end
  end

  assign victim_keep_o = wbuf_need_q;
  assign victim_cmo_o  = cmo_q & ~need_snoop_q;
  assign cmo_active_o  = |cmo_busy;
  assign victim_wb_o   = vic_lock_q & wbuf_need_q;

`ifndef SYNTHESIS
  logic [MshrBits-1:0] cmd_idx;
  assign cmd_idx = MshrBits'(cmd_i.mshr);

  alloc_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && cmd_i.alloc |-> free_q[cmd_idx] && !cmd_i.takeover);
  takeover_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && cmd_i.takeover |-> phase_q[cmd_idx] == PhReplayPass && !vic_lock_q[cmd_idx]);
  done_in_pass_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && (cmd_i.done || cmd_i.deferred) |-> phase_q[cmd_idx] == PhPass);
  replay_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && cmd_i.replay_done |-> phase_q[cmd_idx] == PhReplayPass);
  start_has_work_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && (cmd_i.alloc || cmd_i.takeover)
      |-> cmd_i.needs_fill || cmd_i.needs_snoop || cmd_i.io_write ||
      (cmd_i.kind == OP_CMO && cmd_i.victim_valid));
  dirty_victim_has_wbuf_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && (cmd_i.alloc || cmd_i.takeover) && cmd_i.victim_valid && cmd_i.victim_dirty
      |-> cmd_i.victim_needs_wbuf);
  fill_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_valid_i |-> phase_q[fill_mshr_i] == PhWait && need_fill_q[fill_mshr_i]
                       && rd_issued_q[fill_mshr_i] && !beat_q[fill_mshr_i][fill_beat_i]);
  req_done_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_done_valid_i |-> phase_q[req_done_mshr_i] == PhWait && need_snoop_q[req_done_mshr_i]
                           && !snoop_done_q[req_done_mshr_i]);
  logic [Cfg.mshrs-1:0] idle_locked;
  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      idle_locked[m] = phase_q[m] == PhIdle && vic_lock_q[m];
    end
  end

  idle_unlocked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_locked == '0);
  lock_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      lock_req_match | lock_vic_match
  ) && ((lock_req_match & lock_vic_match) == '0));
  rd_req_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o);
  done_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && (cmd_i.done || cmd_i.deferred)
      |-> cmd_i.kind inside {OP_FILL, OP_SNPDONE, OP_GRANT});
  victim_fields_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && (cmd_i.alloc || cmd_i.takeover) && cmd_i.victim_valid
      |-> cmd_i.victim_needs_snoop == (cmd_i.victim_pres != '0)
          && cmd_i.victim_needs_wbuf == (cmd_i.victim_dirty || cmd_i.victim_excl));
  wait_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_enq |-> free_wait_count_o != '0 || wait_deq);

  // free entries are idle, unlocked and without waiters
  logic [Cfg.mshrs-1:0] free_busy;
  logic [Cfg.mshrs-1:0] replay_locked;
  logic line_shared;
  always_comb begin
    line_shared = 1'b0;
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      free_busy[m] = free_q[m] && (phase_q[m] != PhIdle || vic_lock_q[m] || list_valid[m] != '0
          || done_pend_q[m]);
      replay_locked[m] = vic_lock_q[m] && (phase_q[m] == PhReplay || phase_q[m] == PhReplayPass);
      for (int unsigned k = 0; k < Cfg.mshrs; k++) begin
        if (k != m && phase_q[m] != PhIdle && phase_q[k] != PhIdle && !cmo_q[m] && !cmo_q[k]
            && req_q[m].line == req_q[k].line) begin
          line_shared = 1'b1;
        end
        if (phase_q[m] != PhIdle && !cmo_q[m] && vic_lock_q[k] && req_q[m].line == vic_line_q[k]) begin
          line_shared = 1'b1;
        end
        if (k != m && vic_lock_q[m] && vic_lock_q[k] && vic_line_q[m] == vic_line_q[k]) begin
          line_shared = 1'b1;
        end
      end
    end
  end

  free_entry_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_busy == '0);
  replay_unlocked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_locked == '0);
  one_transaction_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !line_shared);

  // maintenance entries: their line is the victim record, and they never fill or grant
  logic [Cfg.mshrs-1:0] cmo_bad;
  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      cmo_bad[m] = cmo_q[m] && phase_q[m] != PhIdle &&
          (need_fill_q[m] || phase_q[m] == PhGrant || (vic_lock_q[m] && vic_line_q[m] != req_q[m].line));
    end
  end

  cmo_entry_shape_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmo_bad == '0);
  cmo_start_locks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && (cmd_i.alloc || cmd_i.takeover) && cmd_i.kind == OP_CMO
      |-> cmd_i.victim_valid && cmd_i.victim_line == cmd_i.req.line && !cmd_i.needs_fill);

  // io
  io_base_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      io_base_valid_i |-> phase_q[io_base_mshr_i] == PhWait && io_base_q[io_base_mshr_i] &&
      !io_base_done_q[io_base_mshr_i]);
  if (Cfg.io_enable != 0) begin : gen_io_asserts
    io_write_only_from_io_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cmd_valid_i && cmd_i.io_write |-> cmd_i.req.src == requester_t'(RequesterIo));
  end else begin : gen_no_io_asserts
    no_io_write_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmd_valid_i && cmd_i.io_write));
  end

  // newest copy of each entry's line, kept from the arrival order alone; dirty snoop data is
  // newer than the old line of the same entry, also when both arrive in one cycle
  svl2_line_t [Cfg.mshrs-1:0] newest_q;
  logic [Cfg.mshrs-1:0][BeatsPerLine-1:0] newest_valid_q;
  logic [Cfg.mshrs-1:0] newest_snp_q;
  logic line_read_q;
  logic [MshrBits-1:0] line_read_mshr_q;
  logic line_check_q;
  logic [MshrBits-1:0] line_check_mshr_q;
  logic line_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_valid_q <= '0;
      newest_snp_q <= '0;
      line_read_q <= 1'b0;
      line_read_mshr_q <= '0;
      line_check_q <= 1'b0;
      line_check_mshr_q <= '0;
    end else begin
      for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
        if (cmd_start[m]) begin
          newest_valid_q[m] <= '0;
          newest_snp_q[m]   <= 1'b0;
        end
      end
      if (fill_valid_i) begin
        newest_q[fill_mshr_i].data[fill_beat_i*BeatBits+:BeatBits] <= fill_data_i;
        newest_q[fill_mshr_i].poison[fill_beat_i*WordsPerBeat+:WordsPerBeat] <=
            {WordsPerBeat{fill_err_i || fill_poison_i}};
        newest_valid_q[fill_mshr_i][fill_beat_i] <= 1'b1;
      end
      if (io_base_valid_i && !newest_snp_q[io_base_mshr_i] &&
          !(snp_data_valid_i && snp_data_mshr_i == io_base_mshr_i)) begin
        newest_q[io_base_mshr_i] <= io_base_line_i;
        newest_valid_q[io_base_mshr_i] <= '1;
      end
      if (snp_data_valid_i) begin
        newest_q[snp_data_mshr_i] <= snp_data_i;
        newest_valid_q[snp_data_mshr_i] <= '1;
        newest_snp_q[snp_data_mshr_i] <= 1'b1;
      end
      line_read_q <= line_rd_i && phase_q[line_rd_mshr_i] == PhPass;
      line_read_mshr_q <= line_rd_mshr_i;
      line_check_q <= line_read_q;
      line_check_mshr_q <= line_read_mshr_q;
    end
  end

  always_comb begin
    line_stale = 1'b0;
    for (int unsigned b = 0; b < BeatsPerLine; b++) begin
      line_stale |= newest_valid_q[line_check_mshr_q][b] &&
          (line_o.data[b*BeatBits+:BeatBits] !=
           newest_q[line_check_mshr_q].data[b*BeatBits+:BeatBits] ||
           line_o.poison[b*WordsPerBeat+:WordsPerBeat] !=
           newest_q[line_check_mshr_q].poison[b*WordsPerBeat+:WordsPerBeat]);
    end
  end

  line_newest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_check_q |-> !line_stale);
  pass_not_staged_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_rd_i && phase_q[line_rd_mshr_i] == PhPass |-> !line_busy[line_rd_mshr_i]);

  // pinned wait bound: nothing extends the holder's work once a pinned waiter is queued
  for (genvar m = 0; m < Cfg.mshrs; m++) begin : gen_pinned_a
    pinned_no_takeover_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        list_valid[m][KindPinned] |-> !cmd_start[m]);
    pinned_no_line_waiter_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        list_valid[m][KindPinned] && phase_q[m] != PhIdle
        |-> !(cmd_wait_here[m] && cmd_i.wait_kind == WAIT_LINE));
  end
`endif
endmodule
