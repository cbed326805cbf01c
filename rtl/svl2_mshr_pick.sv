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
      own_free = !set_busy(set_of(req_i[m].line), pipe_set_valid_i, pipe_set_i);
      ok = core_ok(req_i[m].src, grant_ok_i, rsp_ok_i);
      line_go = list_valid_i[m][KindLine] && wait_go[list_head_i[m][KindLine]]
                && (replay_i[m] || idle_i[m]);
      victim_go = list_valid_i[m][KindVictim] && wait_go[list_head_i[m][KindVictim]] &&
          !vic_lock_i[m];
      pinned_go = list_valid_i[m][KindPinned] && wait_go[list_head_i[m][KindPinned]] && idle_i[m];
      cand[m] = 1'b1;
      cand_sel[m] = SelVread;
      if (own_free && vic_lock_i[m] && l2_dirty_i[m] && wbuf_held_i[m] && !vread_issued_i[m]
          && (!cmo_i[m] || hold_i[m])) begin
        cand_sel[m] = SelVread;
      end else if (own_free && complete_i[m]) begin
        cand_sel[m] = SelComplete;
      end else if (own_free && grant_i[m] && ok) begin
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
  logic                 op_any;
  logic [ MshrBits-1:0] op_idx;
  sel_e                 op_sel;
  logic                 op_accept;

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
    op_o.req = req_i[op_idx];
    op_o.fill_err = fill_err_i[op_idx];
    op_o.snp_keep = MaxCores'(keep_i[op_idx]);
    op_o.snp_dirty = snp_dirty_i[op_idx];
    op_o.way = 16'(way_i[op_idx]);
    op_o.wbuf = MaxWbufIdBits'(wbuf_i[op_idx]);
    op_o.victim_line = vic_line_i[op_idx];
    head = '0;
    case (op_sel)
      SelVread: begin
        op_o.kind = OP_VREAD;
      end
      SelComplete: begin
        op_o.kind = (need_fill_i[op_idx] || io_install_i[op_idx]) ? OP_FILL : OP_SNPDONE;
        op_o.rsv  = core_ok(req_i[op_idx].src, grant_ok_i, rsp_ok_i);
      end
      SelGrant: begin
        op_o.kind = OP_GRANT;
        op_o.rsv  = 1'b1;
      end
      default: begin
        case (op_sel)
          SelLine:   head = list_head_i[op_idx][KindLine];
          SelVictim: head = list_head_i[op_idx][KindVictim];
          default:   head = list_head_i[op_idx][KindPinned];
        endcase
        op_o.kind = OP_REQ;
        op_o.rsv = 1'b1;
        op_o.req = wait_req_i[head];
        op_o.replay = (op_sel == SelLine) && replay_i[op_idx];
      end
    endcase
  end

  // the pass taken, per entry
  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      logic own_accept;
      own_accept = op_accept && (op_idx == MshrBits'(m));
      pass_taken_o[m] = own_accept && (op_sel == SelComplete || op_sel == SelGrant);
      line_taken_o[m] = own_accept && op_sel == SelLine;
      vread_taken_o[m] = own_accept && op_sel == SelVread;
    end
  end

  // pop the replayed waiter when its pass is taken
  always_comb begin
    wait_deq_o = 1'b0;
    wait_deq_holder_o = op_idx;
    wait_deq_kind_o = WAIT_LINE;
    if (op_accept) begin
      case (op_sel)
        SelLine: begin
          wait_deq_o = 1'b1;
          wait_deq_kind_o = WAIT_LINE;
        end
        SelVictim: begin
          wait_deq_o = 1'b1;
          wait_deq_kind_o = WAIT_VICTIM;
        end
        SelPinned: begin
          wait_deq_o = 1'b1;
          wait_deq_kind_o = WAIT_PINNED;
        end
        default: wait_deq_o = 1'b0;
      endcase
    end
  end

`ifndef SYNTHESIS
  replay_pops_waiter_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_deq_o == (op_accept && op_o.kind == OP_REQ));
`endif

endmodule
