module svl2_mshr_pick #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgDefault,
    parameter type mshr_op_t = svl2_pkg::svl2_mshr_op_t,
    localparam int unsigned MshrBits = svl2_pkg::idx_bits(Cfg.mshrs),
    localparam int unsigned WbufBits = svl2_pkg::idx_bits(Cfg.wbufs),
    localparam int unsigned WayBits = svl2_pkg::idx_bits(Cfg.ways),
    localparam int unsigned WaitBits = svl2_pkg::idx_bits(Cfg.wait_entries),
    localparam int unsigned Kinds = 3,
    localparam int unsigned PipeSets = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // entry phases
    input logic [Cfg.mshrs-1:0] idle_i,
    input logic [Cfg.mshrs-1:0] complete_i,
    input logic [Cfg.mshrs-1:0] grant_i,
    input logic [Cfg.mshrs-1:0] hold_i,
    input logic [Cfg.mshrs-1:0] replay_i,

    // entry state carried by a pass
    input svl2_pkg::svl2_bank_req_t [Cfg.mshrs-1:0]                req_i,
    input logic                     [Cfg.mshrs-1:0][  WayBits-1:0] way_i,
    input logic                     [Cfg.mshrs-1:0]                fill_err_i,
    input logic                     [Cfg.mshrs-1:0][Cfg.cores-1:0] keep_i,
    input logic                     [Cfg.mshrs-1:0]                snp_dirty_i,
    input logic                     [Cfg.mshrs-1:0]                need_fill_i,
    input logic                     [Cfg.mshrs-1:0]                io_install_i,
    input logic                     [Cfg.mshrs-1:0]                cmo_i,

    // victim records
    input logic                 [Cfg.mshrs-1:0]               vic_lock_i,
    input svl2_pkg::line_addr_t [Cfg.mshrs-1:0]               vic_line_i,
    input logic                 [Cfg.mshrs-1:0]               l2_dirty_i,
    input logic                 [Cfg.mshrs-1:0]               wbuf_held_i,
    input logic                 [Cfg.mshrs-1:0]               vread_issued_i,
    input logic                 [Cfg.mshrs-1:0][WbufBits-1:0] wbuf_i,

    // wait lists and their entries
    input svl2_pkg::svl2_bank_req_t [Cfg.wait_entries-1:0]                          wait_req_i,
    input logic                     [       Cfg.mshrs-1:0][Kinds-1:0]               list_valid_i,
    input logic                     [       Cfg.mshrs-1:0][Kinds-1:0][WaitBits-1:0] list_head_i,

    // free grant entries and response slots, and the sets held by the tag pipe
    input logic [Cfg.cores-1:0]       grant_ok_i,
    input logic [Cfg.cores-1:0]       rsp_ok_i,
    input logic                       io_rsp_ok_i,
    input logic [ PipeSets-1:0]       pipe_set_valid_i,
    input logic [ PipeSets-1:0][15:0] pipe_set_i,

    // pass to the tag pipe
    output logic     op_valid_o,
    output mshr_op_t op_o,
    input  logic     op_ready_i,

    // the pass taken this cycle, per entry
    output logic [Cfg.mshrs-1:0] pass_taken_o,
    output logic [Cfg.mshrs-1:0] line_taken_o,
    output logic [Cfg.mshrs-1:0] vread_taken_o,

    // waiter popped by its replay
    output logic                                wait_deq_o,
    output logic                 [MshrBits-1:0] wait_deq_holder_o,
    output svl2_pkg::wait_kind_e                wait_deq_kind_o
);

  import svl2_pkg::*;

  localparam int unsigned SetBits = idx_bits(Cfg.sets);
  localparam int unsigned BankBits = bank_bits(Cfg.banks);
  localparam int unsigned KindLine = 0;
  localparam int unsigned KindVictim = 1;
  localparam int unsigned KindPinned = 2;

  function automatic logic [SetBits-1:0] set_of(line_addr_t line);
    return SetBits'(line >> BankBits);
  endfunction

  // requester may be granted now; the sum of products keeps the late inputs one level deep
  function automatic logic core_ok(requester_t src, logic [Cfg.cores-1:0] grant_ok,
                                   logic [Cfg.cores-1:0] rsp_ok);
    logic gated;
    logic ready;
    gated = 1'b0;
    ready = 1'b0;
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      gated |= src == requester_t'(c);
      ready |= (src == requester_t'(c)) && grant_ok[c] && rsp_ok[c];
    end
    if (Cfg.io_enable != 0) begin
      gated |= src == requester_t'(RequesterIo);
      ready |= (src == requester_t'(RequesterIo)) && io_rsp_ok_i;
    end
    return ready || !gated;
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
      wait_go[w] = core_ok(wait_req_i[w].src, grant_ok_i, rsp_ok_i) &&
          !set_busy(set_of(wait_req_i[w].line), pipe_set_valid_i, pipe_set_i);
    end
  end

  // list heads decoded from the flops, and the wait entries each entry could replay
  logic [Cfg.mshrs-1:0][Kinds-1:0][Cfg.wait_entries-1:0] head_at;
  logic [Cfg.mshrs-1:0][Kinds-1:0] list_ready;
  logic [Cfg.mshrs-1:0][Cfg.wait_entries-1:0] wait_ready;

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      for (int unsigned k = 0; k < Kinds; k++) begin
        for (int unsigned w = 0; w < Cfg.wait_entries; w++) begin
          head_at[m][k][w] = list_head_i[m][k] == WaitBits'(w);
        end
      end
      list_ready[m][KindLine] = list_valid_i[m][KindLine] && (replay_i[m] || idle_i[m]);
      list_ready[m][KindVictim] = list_valid_i[m][KindVictim] && !vic_lock_i[m];
      list_ready[m][KindPinned] = list_valid_i[m][KindPinned] && idle_i[m];
      wait_ready[m] = '0;
      for (int unsigned k = 0; k < Kinds; k++) begin
        wait_ready[m] |= list_ready[m][k] ? head_at[m][k] : '0;
      end
    end
  end

  // passes ready per entry, highest priority first, at most one set per entry
  logic [Cfg.mshrs-1:0] take_vread;
  logic [Cfg.mshrs-1:0] take_complete;
  logic [Cfg.mshrs-1:0] take_grant;
  logic [Cfg.mshrs-1:0] take_line;
  logic [Cfg.mshrs-1:0] take_victim;
  logic [Cfg.mshrs-1:0] take_pinned;
  logic [Cfg.mshrs-1:0] take_own;
  logic [Cfg.mshrs-1:0] own_ok;
  logic [Cfg.mshrs-1:0][Kinds-1:0] list_go;
  logic [Cfg.mshrs-1:0] cand;

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      logic own_free;
      logic vread_ready;
      own_free = !set_busy(set_of(req_i[m].line), pipe_set_valid_i, pipe_set_i);
      own_ok[m] = core_ok(req_i[m].src, grant_ok_i, rsp_ok_i);
      vread_ready = vic_lock_i[m] && l2_dirty_i[m] && wbuf_held_i[m] && !vread_issued_i[m]
          && (!cmo_i[m] || hold_i[m]);
      for (int unsigned k = 0; k < Kinds; k++) begin
        list_go[m][k] = list_ready[m][k] && |(head_at[m][k] & wait_go);
      end

      take_vread[m] = own_free && vread_ready;
      take_complete[m] = own_free && !vread_ready && complete_i[m];
      take_grant[m] = own_free && !vread_ready && !complete_i[m] && grant_i[m] && own_ok[m];
      take_own[m] = take_vread[m] || take_complete[m] || take_grant[m];
      take_line[m] = !take_own[m] && list_go[m][KindLine];
      take_victim[m] = !take_own[m] && !list_go[m][KindLine] && list_go[m][KindVictim];
      take_pinned[m] = !take_own[m] && !list_go[m][KindLine] && !list_go[m][KindVictim]
          && list_go[m][KindPinned];

      // the same as take_own or any list going, with the list heads folded into one mask
      cand[m] = own_free && (vread_ready || complete_i[m] || (grant_i[m] && own_ok[m]))
          || |(wait_ready[m] & wait_go);
    end
  end

  // pass fields per entry, ready before the grant; they are read only for the granted entry,
  // so the list passes need not check the own passes above them
  pipe_kind_e [Cfg.mshrs-1:0] pass_kind;
  logic [Cfg.mshrs-1:0] pass_rsv;
  logic [Cfg.mshrs-1:0] pass_replay;
  logic [Cfg.mshrs-1:0][Cfg.wait_entries-1:0] pass_wait;
  svl2_bank_req_t [Cfg.mshrs-1:0] pass_req;

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      if (take_vread[m]) begin
        pass_kind[m] = OP_VREAD;
        pass_rsv[m] = 1'b0;
      end else if (take_complete[m]) begin
        pass_kind[m] = (need_fill_i[m] || io_install_i[m]) ? OP_FILL : OP_SNPDONE;
        pass_rsv[m] = own_ok[m];
      end else if (take_grant[m]) begin
        pass_kind[m] = OP_GRANT;
        pass_rsv[m] = 1'b1;
      end else begin
        pass_kind[m] = OP_REQ;
        pass_rsv[m] = 1'b1;
      end
      pass_replay[m] = take_line[m] && replay_i[m];
      if (!take_own[m] && list_go[m][KindLine]) begin
        pass_wait[m] = head_at[m][KindLine];
      end else if (!take_own[m] && list_go[m][KindVictim]) begin
        pass_wait[m] = head_at[m][KindVictim];
      end else if (!take_own[m]) begin
        pass_wait[m] = head_at[m][KindPinned];
      end else begin
        pass_wait[m] = '0;
      end
      pass_req[m] = take_own[m] ? req_i[m] : '0;
      for (int unsigned w = 0; w < Cfg.wait_entries; w++) begin
        pass_req[m] |= pass_wait[m][w] ? wait_req_i[w] : '0;
      end
    end
  end

  // op arbiter, round robin from above the last winner
  logic [Cfg.mshrs-1:0] op_last_q;
  logic [Cfg.mshrs-1:0] op_above;
  logic [Cfg.mshrs-1:0][Cfg.mshrs-1:0] op_ahead;
  logic [Cfg.mshrs-1:0] op_grant;
  logic                 op_any;
  logic [ MshrBits-1:0] op_idx;
  logic                 op_accept;

  always_comb begin
    op_above = '0;
    for (int unsigned m = 1; m < Cfg.mshrs; m++) begin
      op_above[m] = op_above[m-1] || op_last_q[m-1];
    end
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      for (int unsigned n = 0; n < Cfg.mshrs; n++) begin
        op_ahead[m][n] = (op_above[n] == op_above[m]) ? (n < m) : op_above[n];
      end
    end
  end

  // the grant is one AND per entry over the candidates ahead of it, so no carry chain
  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      op_grant[m] = cand[m] && !(|(cand & op_ahead[m]));
    end
  end

  assign op_any = |cand;
  assign op_accept = op_any && op_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_last_q <= Cfg.mshrs'(1) << (Cfg.mshrs - 1);
    end else if (op_accept) begin
      op_last_q <= op_grant;
    end
  end

  always_comb begin
    op_idx = '0;
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      if (op_grant[m]) begin
        op_idx |= MshrBits'(m);
      end
    end
  end

  // op fields by AND-OR over the one-hot grant; with no candidate they are those of entry 0
  // as a victim read
  always_comb begin
    logic [3:0] kind;
    kind = op_any ? '0 : OP_VREAD;
    op_o = '0;
    op_o.mshr = MaxMshrIdBits'(op_idx);
    if (!op_any) begin
      op_o.req = req_i[0];
      op_o.fill_err = fill_err_i[0];
      op_o.snp_keep = MaxCores'(keep_i[0]);
      op_o.snp_dirty = snp_dirty_i[0];
      op_o.way = 16'(way_i[0]);
      op_o.wbuf = MaxWbufIdBits'(wbuf_i[0]);
      op_o.victim_line = vic_line_i[0];
    end
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      if (op_grant[m]) begin
        kind |= pass_kind[m];
        op_o.rsv |= pass_rsv[m];
        op_o.replay |= pass_replay[m];
        op_o.req |= pass_req[m];
        op_o.fill_err |= fill_err_i[m];
        op_o.snp_keep |= MaxCores'(keep_i[m]);
        op_o.snp_dirty |= snp_dirty_i[m];
        op_o.way |= 16'(way_i[m]);
        op_o.wbuf |= MaxWbufIdBits'(wbuf_i[m]);
        op_o.victim_line |= vic_line_i[m];
      end
    end
    op_o.kind = pipe_kind_e'(kind);
  end

  assign op_valid_o = op_any;

  // the pass taken, per entry
  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      logic own_accept;
      own_accept = op_accept && op_grant[m];
      pass_taken_o[m] = own_accept && (take_complete[m] || take_grant[m]);
      line_taken_o[m] = own_accept && take_line[m];
      vread_taken_o[m] = own_accept && take_vread[m];
    end
  end

  // pop the replayed waiter when its pass is taken
  always_comb begin
    wait_deq_o = op_accept && |(op_grant & (take_line | take_victim | take_pinned));
    wait_deq_holder_o = op_idx;
    wait_deq_kind_o = WAIT_LINE;
    if (op_accept && |(op_grant & take_victim)) begin
      wait_deq_kind_o = WAIT_VICTIM;
    end else if (op_accept && |(op_grant & take_pinned)) begin
      wait_deq_kind_o = WAIT_PINNED;
    end
  end

`ifndef SYNTHESIS
  op_grant_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(op_grant));
  op_grant_in_cand_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (op_grant & ~cand) == '0);
  replay_pops_waiter_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_deq_o == (op_accept && op_o.kind == OP_REQ));
`endif

endmodule
