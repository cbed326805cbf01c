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
    input svl2_pkg::svl2_line_t                io_base_line_i
);


  import svl2_pkg::*;

  localparam int unsigned Kinds = 3;
  localparam int unsigned WayBits = idx_bits(Cfg.ways);
  localparam int unsigned BankBits = bank_bits(Cfg.banks);
  localparam int unsigned WaitBits = idx_bits(Cfg.wait_entries);
  localparam int unsigned PipeSets = 3;
  localparam int unsigned KindLine = 0;
  localparam int unsigned KindVictim = 1;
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

  // pass chosen for an entry
  typedef enum logic [2:0] {
    SelVread,
    SelComplete,
    SelGrant,
    SelLine,
    SelVictim,
    SelPinned
  } sel_e;

  function automatic logic [SetBits-1:0] set_of(line_addr_t line);
    return SetBits'(line >> BankBits);
  endfunction

  // entry state
  phase_e [Cfg.mshrs-1:0] phase_q;
  logic [Cfg.mshrs-1:0] idle_prev_q;
  svl2_bank_req_t [Cfg.mshrs-1:0] req_q;
  logic [Cfg.mshrs-1:0][WayBits-1:0] way_q;
  svl2_line_t [Cfg.mshrs-1:0] line_q;
  logic [Cfg.mshrs-1:0] need_fill_q;
  logic [Cfg.mshrs-1:0] rd_issued_q;
  logic [Cfg.mshrs-1:0][BeatsPerLine-1:0] beat_q;
  logic [Cfg.mshrs-1:0] fill_err_q;
  logic [Cfg.mshrs-1:0] need_snoop_q;
  logic [Cfg.mshrs-1:0] snoop_done_q;
  logic [Cfg.mshrs-1:0][Cfg.cores-1:0] keep_q;
  logic [Cfg.mshrs-1:0] snp_dirty_q;

  // io write: written bytes, install at completion, old line still to come
  logic [Cfg.mshrs-1:0][LineBytes-1:0] io_strb_q;
  logic [Cfg.mshrs-1:0] io_install_q;
  logic [Cfg.mshrs-1:0] io_base_q;
  logic [Cfg.mshrs-1:0] io_base_done_q;
  logic [Cfg.mshrs-1:0] io_snp_data_q;

  // victim record
  logic [Cfg.mshrs-1:0] vic_lock_q;
  line_addr_t [Cfg.mshrs-1:0] vic_line_q;
  logic [Cfg.mshrs-1:0] wbuf_need_q;
  logic [Cfg.mshrs-1:0] wbuf_held_q;
  logic [Cfg.mshrs-1:0][WbufBits-1:0] wbuf_q;
  logic [Cfg.mshrs-1:0] l2_dirty_q;
  logic [Cfg.mshrs-1:0] vread_issued_q;
  logic [Cfg.mshrs-1:0] vread_landed_q;
  logic [Cfg.mshrs-1:0] vic_snoop_q;
  logic [Cfg.mshrs-1:0] l1_dirty_q;

  // maintenance entries hold their line through the victim lock alone
  logic [Cfg.mshrs-1:0] cmo_q;
  part_id_t [Cfg.mshrs-1:0] cmo_part_q;

  // write-back buffer completions not yet sent
  logic [Cfg.mshrs-1:0] done_pend_q;
  logic [Cfg.mshrs-1:0][WbufBits-1:0] done_idx_q;
  logic [Cfg.mshrs-1:0] done_dirty_q;

  // age order, older_q[m][k] set when k was allocated before m
  logic [Cfg.mshrs-1:0][Cfg.mshrs-1:0] older_q;

  // admission outputs
  logic [Cfg.mshrs-1:0] free_q;
  logic [MshrCountBits-1:0] free_count_q;
  logic [MshrBits-1:0] alloc_idx_q;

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

  // requester may be granted now
  function automatic logic core_ok(requester_t src, logic [Cfg.cores-1:0] grant_ok,
                                   logic [Cfg.cores-1:0] rsp_ok);
    logic ok;
    ok = 1'b1;
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      if (src == requester_t'(c)) begin
        ok = grant_ok[c] && rsp_ok[c];
      end
    end
    if ((Cfg.io_enable != 0) && src == requester_t'(RequesterIo)) begin
      ok = io_rsp_ok_i;
    end
    return ok;
  endfunction

  // Bytes written by an io write win over every older copy, and a word keeps the older
  // copy's poison unless all its bytes were written.
  function automatic svl2_line_t io_merge(svl2_line_t held, svl2_line_t incoming,
                                          logic [LineBytes-1:0] strb);
    svl2_line_t merged;
    for (int unsigned k = 0; k < LineBytes; k++) begin
      merged.data[8*k+:8] = strb[k] ? held.data[8*k+:8] : incoming.data[8*k+:8];
    end
    for (int unsigned w = 0; w < WordsPerLine; w++) begin
      merged.poison[w] = (&strb[8*w+:8]) ? held.poison[w] : incoming.poison[w];
    end
    return merged;
  endfunction

  function automatic logic set_busy(logic [SetBits-1:0] set, logic [PipeSets-1:0] valid,
                                    logic [PipeSets-1:0][15:0] sets);
    logic busy;
    busy = 1'b0;
    for (int unsigned s = 0; s < PipeSets; s++) begin
      busy |= valid[s] && (SetBits'(sets[s]) == set);
    end
    return busy;
  endfunction

  // wait entries ready to enter the pipe
  logic [Cfg.wait_entries-1:0] wait_go;

  always_comb begin
    for (int unsigned w = 0; w < Cfg.wait_entries; w++) begin
      wait_go[w] = core_ok(wait_req[w].src, grant_ok_i, rsp_ok_i) &&
          !set_busy(set_of(wait_req[w].line), pipe_set_valid_i, pipe_set_i);
    end
  end

  // victim lock release
  logic [Cfg.mshrs-1:0] vic_release;

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      vic_release[m] = vic_lock_q[m] && (!wbuf_need_q[m] || wbuf_held_q[m])
                       && (!l2_dirty_q[m] || vread_landed_q[m]) && !vic_snoop_q[m]
                       && !done_pend_q[m] && (!cmo_q[m] || phase_q[m] == PhHold);
    end
  end

  assign victim_go_o   = vic_lock_q & (~wbuf_need_q | wbuf_held_q);
  assign victim_wbuf_o = wbuf_q;

  // candidate passes per entry
  logic [Cfg.mshrs-1:0] cand;
  sel_e [Cfg.mshrs-1:0] cand_sel;

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      logic own_free;
      logic ok;
      logic line_go;
      logic victim_go;
      logic pinned_go;
      own_free = !set_busy(set_of(req_q[m].line), pipe_set_valid_i, pipe_set_i);
      ok = core_ok(req_q[m].src, grant_ok_i, rsp_ok_i);
      line_go = list_valid[m][KindLine] && wait_go[list_head[m][KindLine]]
                && (phase_q[m] == PhReplay || phase_q[m] == PhIdle);
      victim_go = list_valid[m][KindVictim] && wait_go[list_head[m][KindVictim]] && !vic_lock_q[m];
      pinned_go = list_valid[m][KindPinned] && wait_go[list_head[m][KindPinned]]
                  && phase_q[m] == PhIdle;
      cand[m] = 1'b1;
      cand_sel[m] = SelVread;
      if (own_free && vic_lock_q[m] && l2_dirty_q[m] && wbuf_held_q[m] && !vread_issued_q[m]
          && (!cmo_q[m] || phase_q[m] == PhHold)) begin
        cand_sel[m] = SelVread;
      end else if (own_free && phase_q[m] == PhComplete) begin
        cand_sel[m] = SelComplete;
      end else if (own_free && phase_q[m] == PhGrant && ok) begin
        cand_sel[m] = SelGrant;
      end else if (line_go) begin
        cand_sel[m] = SelLine;
      end else if (victim_go) begin
        cand_sel[m] = SelVictim;
      end else if (pinned_go) begin
        cand_sel[m] = SelPinned;
      end else begin
        cand[m] = 1'b0;
      end
    end
  end

  // op arbiter
  logic [Cfg.mshrs-1:0] op_grant;
  logic op_any;
  logic [MshrBits-1:0] op_idx;
  sel_e op_sel;
  logic op_accept;

  svl2_rr_arb #(
      .Width(Cfg.mshrs)
  ) u_op_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cand),
      .advance_i(op_accept),
      .grant_o  (op_grant),
      .valid_o  (op_any)
  );

  always_comb begin
    op_idx = '0;
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      if (op_grant[m]) begin
        op_idx = MshrBits'(m);
      end
    end
  end

  assign op_sel = cand_sel[op_idx];
  assign op_valid_o = op_any;
  assign op_accept = op_any && op_ready_i;

  always_comb begin
    logic [WaitBits-1:0] head;
    op_o = '0;
    op_o.mshr = MaxMshrIdBits'(op_idx);
    op_o.req = req_q[op_idx];
    op_o.fill_err = fill_err_q[op_idx];
    op_o.snp_keep = MaxCores'(keep_q[op_idx]);
    op_o.snp_dirty = snp_dirty_q[op_idx];
    op_o.line_data = line_q[op_idx];
    op_o.way = 16'(way_q[op_idx]);
    op_o.wbuf = MaxWbufIdBits'(wbuf_q[op_idx]);
    op_o.victim_line = vic_line_q[op_idx];
    head = '0;
    case (op_sel)
      SelVread: begin
        op_o.kind = OP_VREAD;
      end
      SelComplete: begin
        op_o.kind = (need_fill_q[op_idx] || io_install_q[op_idx]) ? OP_FILL : OP_SNPDONE;
        op_o.rsv  = core_ok(req_q[op_idx].src, grant_ok_i, rsp_ok_i);
      end
      SelGrant: begin
        op_o.kind = OP_GRANT;
        op_o.rsv  = 1'b1;
      end
      default: begin
        case (op_sel)
          SelLine:   head = list_head[op_idx][KindLine];
          SelVictim: head = list_head[op_idx][KindVictim];
          default:   head = list_head[op_idx][KindPinned];
        endcase
        op_o.kind = OP_REQ;
        op_o.rsv = 1'b1;
        op_o.req = wait_req[head];
        op_o.replay = (op_sel == SelLine) && (phase_q[op_idx] == PhReplay);
      end
    endcase
  end

  // pop the replayed waiter when its pass is taken
  always_comb begin
    wait_deq = 1'b0;
    wait_deq_holder = op_idx;
    wait_deq_kind = WAIT_LINE;
    if (op_accept) begin
      case (op_sel)
        SelLine: begin
          wait_deq = 1'b1;
          wait_deq_kind = WAIT_LINE;
        end
        SelVictim: begin
          wait_deq = 1'b1;
          wait_deq_kind = WAIT_VICTIM;
        end
        SelPinned: begin
          wait_deq = 1'b1;
          wait_deq_kind = WAIT_PINNED;
        end
        default: wait_deq = 1'b0;
      endcase
    end
  end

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

  // write-back buffer requests, oldest first, held until granted
  logic [Cfg.mshrs-1:0] wb_want;
  logic [Cfg.mshrs-1:0] wb_pick;
  logic wb_owner_valid_q;
  logic [MshrBits-1:0] wb_owner_q;
  logic [MshrBits-1:0] wb_pick_idx;
  logic [MshrBits-1:0] wb_idx;

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      wb_want[m] = vic_lock_q[m] && wbuf_need_q[m] && !wbuf_held_q[m];
    end
    wb_pick_idx = '0;
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      wb_pick[m] = wb_want[m] && ((wb_want & older_q[m]) == '0);
      if (wb_pick[m]) begin
        wb_pick_idx = MshrBits'(m);
      end
    end
  end

  assign wb_idx = wb_owner_valid_q ? wb_owner_q : wb_pick_idx;
  assign wbuf_req_valid_o = wb_owner_valid_q || (wb_want != '0);
  assign wbuf_req_line_o = vic_line_q[wb_idx];
  // the write-back is charged to the miss that evicts the victim, or for maintenance to the
  // line's own partition
  assign wbuf_req_part_o = cmo_q[wb_idx] ? cmo_part_q[wb_idx] : req_q[wb_idx].part;
  assign wbuf_req_cmo_o = cmo_q[wb_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_owner_valid_q <= 1'b0;
      wb_owner_q <= '0;
    end else if (wbuf_req_valid_o) begin
      wb_owner_valid_q <= !wbuf_gnt_valid_i;
      wb_owner_q <= wb_idx;
    end
  end

  // write-back buffer completions, one per cycle
  logic [MshrBits-1:0] done_idx;

  always_comb begin
    done_idx = '0;
    for (int m = int'(Cfg.mshrs) - 1; m >= 0; m--) begin
      if (done_pend_q[m]) begin
        done_idx = MshrBits'(m);
      end
    end
  end

  assign wbuf_done_valid_o = |done_pend_q;
  assign wbuf_done_idx_o   = done_idx_q[done_idx];
  assign wbuf_done_dirty_o = done_dirty_q[done_idx];

  // entry state updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= {Cfg.mshrs{PhIdle}};
      idle_prev_q <= '1;
      need_fill_q <= '0;
      rd_issued_q <= '0;
      beat_q <= '0;
      fill_err_q <= '0;
      need_snoop_q <= '0;
      snoop_done_q <= '0;
      keep_q <= '0;
      snp_dirty_q <= '0;
      vic_lock_q <= '0;
      wbuf_need_q <= '0;
      wbuf_held_q <= '0;
      l2_dirty_q <= '0;
      vread_issued_q <= '0;
      vread_landed_q <= '0;
      vic_snoop_q <= '0;
      l1_dirty_q <= '0;
      done_pend_q <= '0;
      older_q <= '0;
      cmo_q <= '0;
      io_strb_q <= '0;
      io_install_q <= '0;
      io_base_q <= '0;
      io_base_done_q <= '0;
      io_snp_data_q <= '0;
    end else begin
      for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
        logic own_accept;
        own_accept = op_accept && (op_idx == MshrBits'(m));
        idle_prev_q[m] <= (phase_q[m] == PhIdle);

        // phase
        unique case (phase_q[m])
          PhIdle:  ;
          PhWait: begin
            // An io write installed without a fill must not overwrite a dirty victim unread. A
            // maintenance entry's victim is its own line, read only after its snoops are done.
            if ((!need_fill_q[m] || (&beat_q[m])) && (!need_snoop_q[m] || snoop_done_q[m]) &&
                (!io_base_q[m] || io_base_done_q[m]) &&
                (!l2_dirty_q[m] || vread_issued_q[m] || cmo_q[m])) begin
              phase_q[m] <= PhComplete;
            end
          end
          PhComplete, PhGrant: begin
            if (own_accept && (op_sel == SelComplete || op_sel == SelGrant)) begin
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
            end else if (own_accept && op_sel == SelLine) begin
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

        // a CLEAN writes the owner's dirty data into the L2 first and then reads it out
        if (req_done_valid_i && req_done_mshr_i == MshrBits'(m) && cmo_q[m]) begin
          l2_dirty_q[m] <= l2_dirty_q[m] || req_done_dirty_i;
        end

        // victim progress
        if (wbuf_req_valid_o && wbuf_gnt_valid_i && wb_idx == MshrBits'(m)) begin
          wbuf_held_q[m] <= 1'b1;
        end
        if (own_accept && op_sel == SelVread) begin
          vread_issued_q[m] <= 1'b1;
        end
        if (wbuf_l2_valid_i && vic_lock_q[m] && wbuf_held_q[m] && vread_issued_q[m]
            && wbuf_q[m] == wbuf_l2_idx_i) begin
          vread_landed_q[m] <= 1'b1;
        end
        if (victim_done_valid_i && victim_done_mshr_i == MshrBits'(m)) begin
          vic_snoop_q[m] <= 1'b0;
          l1_dirty_q[m]  <= victim_done_l1_dirty_i;
        end
        if (vic_release[m]) begin
          vic_lock_q[m]  <= 1'b0;
          done_pend_q[m] <= wbuf_need_q[m];
        end
        if (done_pend_q[m] && done_idx == MshrBits'(m)) begin
          done_pend_q[m] <= 1'b0;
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
          vic_lock_q[m] <= cmd_i.victim_valid;
          wbuf_need_q[m] <= cmd_i.victim_valid && cmd_i.victim_needs_wbuf;
          wbuf_held_q[m] <= 1'b0;
          l2_dirty_q[m] <= cmd_i.victim_valid && cmd_i.victim_dirty;
          vread_issued_q[m] <= 1'b0;
          vread_landed_q[m] <= 1'b0;
          vic_snoop_q[m] <= cmd_i.victim_valid && cmd_i.victim_needs_snoop;
          l1_dirty_q[m] <= 1'b0;
          older_q[m] <= '0;
          for (int unsigned k = 0; k < Cfg.mshrs; k++) begin
            older_q[m][k] <= (k != m) && (phase_q[k] != PhIdle);
          end
        end
        for (int unsigned k = 0; k < Cfg.mshrs; k++) begin
          if (cmd_start[k] && k != m) begin
            older_q[m][k] <= 1'b0;
          end
        end

        // io
        if (io_base_valid_i && io_base_mshr_i == MshrBits'(m)) begin
          io_base_done_q[m] <= 1'b1;
        end
        if (snp_data_valid_i && snp_data_mshr_i == MshrBits'(m)) begin
          io_snp_data_q[m] <= 1'b1;
        end
        if (cmd_start[m]) begin
          io_strb_q[m] <= cmd_i.io_write ? cmd_i.io_strb : '0;
          io_install_q[m] <= cmd_i.io_install;
          io_base_q[m] <= cmd_i.io_base;
          io_base_done_q[m] <= 1'b0;
          io_snp_data_q[m] <= 1'b0;
        end
      end
    end
  end

  // a fill beat replaces its half of the line, except the bytes an io write has written
  svl2_line_t [Cfg.mshrs-1:0] fill_line;

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      fill_line[m] = line_q[m];
      fill_line[m].data[fill_beat_i*BeatBits+:BeatBits] = fill_data_i;
      fill_line[m].poison[fill_beat_i*WordsPerBeat+:WordsPerBeat] =
          {WordsPerBeat{fill_err_i || fill_poison_i}};
    end
  end

  // payload registers need no reset
  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      if (cmd_start[m]) begin
        req_q[m] <= cmd_i.req;
        way_q[m] <= WayBits'(cmd_i.way);
        if (cmd_i.victim_valid) begin
          vic_line_q[m] <= cmd_i.victim_line;
        end
        cmo_part_q[m] <= cmd_i.victim_part;
      end
      if (fill_valid_i && fill_mshr_i == MshrBits'(m)) begin
        line_q[m] <= io_merge(line_q[m], fill_line[m], io_strb_q[m]);
      end
      if (snp_data_valid_i && snp_data_mshr_i == MshrBits'(m)) begin
        line_q[m] <= io_merge(line_q[m], snp_data_i, io_strb_q[m]);
      end
      // the old line of a partial io write, unless dirty snoop data has already replaced it
      if (io_base_valid_i && io_base_mshr_i == MshrBits'(m) && !io_snp_data_q[m] &&
          !(snp_data_valid_i && snp_data_mshr_i == MshrBits'(m))) begin
        line_q[m] <= io_merge(line_q[m], io_base_line_i, io_strb_q[m]);
      end
      if (cmd_start[m] && cmd_i.io_write) begin
        line_q[m] <= cmd_i.io_line;
      end
      if (wbuf_req_valid_o && wbuf_gnt_valid_i && wb_idx == MshrBits'(m)) begin
        wbuf_q[m] <= wbuf_gnt_idx_i;
      end
      if (vic_release[m]) begin
        done_idx_q[m]   <= wbuf_q[m];
        done_dirty_q[m] <= l2_dirty_q[m] || l1_dirty_q[m];
      end
    end
  end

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
      closed[m] = list_valid[m][KindPinned] ||
          (cmd_wait_here[m] && cmd_i.wait_kind == WAIT_PINNED);
    end
  end

  assign lock_closed_o = |(lock_req_match & closed);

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

  // free entries, registered
  // an entry is offered for allocation only from its second idle cycle, because a waiter
  // enqueued in s4 on a lock or pin seen in s2 or s3 may still arrive for it
  logic [Cfg.mshrs-1:0] free_d;
  logic [MshrCountBits-1:0] free_count_d;
  logic [MshrBits-1:0] alloc_idx_d;

  always_comb begin
    free_count_d = '0;
    alloc_idx_d  = '0;
    for (int m = int'(Cfg.mshrs) - 1; m >= 0; m--) begin
      free_d[m] = phase_q[m] == PhIdle && idle_prev_q[m] && !cmd_start[m] && !cmd_wait_here[m]
                  && list_valid[m] == '0 && !done_pend_q[m];
      free_count_d = free_count_d + MshrCountBits'(free_d[m]);
      if (free_d[m]) begin
        alloc_idx_d = MshrBits'(m);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      free_count_q <= MshrCountBits'(Cfg.mshrs);
      alloc_idx_q <= '0;
    end else begin
      free_q <= free_d;
      free_count_q <= free_count_d;
      alloc_idx_q <= alloc_idx_d;
    end
  end

  assign free_mshr_count_o = free_count_q;
  assign alloc_idx_o = alloc_idx_q;
  assign entry_free_o = free_q;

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
  victim_done_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_done_valid_i |-> vic_lock_q[victim_done_mshr_i] && vic_snoop_q[victim_done_mshr_i]
                              && victim_go_o[victim_done_mshr_i]);
  victim_l1_dirty_has_wbuf_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_done_valid_i && victim_done_l1_dirty_i
      |-> wbuf_need_q[victim_done_mshr_i] || cmo_q[victim_done_mshr_i]);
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
  wbuf_req_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wbuf_req_valid_o && !wbuf_gnt_valid_i |=> wbuf_req_valid_o && $stable(
      wb_idx
  ));
  wbuf_gnt_requested_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wbuf_gnt_valid_i |-> wbuf_req_valid_o);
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

  // free entries are idle, unlocked and without waiters, and the count shows them all
  logic [Cfg.mshrs-1:0] free_busy;
  logic [Cfg.mshrs-1:0] replay_locked;
  logic [Cfg.mshrs-1:0] done_unheld;
  logic line_shared;
  always_comb begin
    line_shared = 1'b0;
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      free_busy[m] = free_q[m] && (phase_q[m] != PhIdle || vic_lock_q[m] || list_valid[m] != '0
          || done_pend_q[m]);
      replay_locked[m] = vic_lock_q[m] && (phase_q[m] == PhReplay || phase_q[m] == PhReplayPass);
      done_unheld[m] = done_pend_q[m] && !(wbuf_need_q[m] && wbuf_held_q[m]);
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
  free_count_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count_q == MshrCountBits'($countones(
      free_q
  )) && (free_count_q == '0 || free_q[alloc_idx_q]));
  replay_unlocked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_locked == '0);
  done_has_wbuf_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_unheld == '0);
  replay_pops_waiter_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_deq == (op_accept && op_o.kind == OP_REQ));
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
