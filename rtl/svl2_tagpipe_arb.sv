module svl2_tagpipe_arb #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgDefault,
    parameter int unsigned Bank = 0,
    parameter type pipe_op_t = logic,
    localparam int unsigned SetBits = svl2_pkg::idx_bits(Cfg.sets),
    localparam int unsigned WayBits = svl2_pkg::idx_bits(Cfg.ways),
    localparam int unsigned MshrBits = svl2_pkg::idx_bits(Cfg.mshrs),
    localparam int unsigned Stages = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // port, offered only on a set out of s1 to s3 and with its grant entry and response slot
    // free; strb is read only by io writes
    input  logic                    port_op_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  svl2_pkg::svl2_port_op_t port_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    port_op_ready_o,

    // mshr unit; OP_VREAD takes its set from victim_line
    input  logic                    mshr_op_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  svl2_pkg::svl2_mshr_op_t mshr_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    mshr_op_ready_o,

    // maintenance step
    input  logic                     cmo_step_valid_i,
    input  svl2_pkg::svl2_cmo_step_t cmo_step_i,
    output logic                     cmo_step_ready_o,

    // retry credit pass, which has no set and is offered independently of ready
    input  logic                 credit_valid_i,
    input  svl2_pkg::part_id_t   credit_part_i,
    input  svl2_pkg::requester_t credit_src_i,
    output logic                 credit_ready_o,
    output logic                 credit_requeue_o,

    // scrub
    input  logic                               scrub_valid_i,
    input  logic                 [SetBits-1:0] scrub_set_i,
    input  logic                 [WayBits-1:0] scrub_way_i,
    input  svl2_pkg::svl2_line_t               scrub_line_i,
    output logic                               scrub_ready_o,

    // free grant entries and response slots
    input logic [Cfg.cores-1:0] grant_ok_i,
    input logic [Cfg.cores-1:0] rsp_ok_i,
    input logic                 io_rsp_ok_i,

    // sets held by s1 to s4
    input logic [Stages-1:0]              stage_hold_i,
    input logic [Stages-1:0][SetBits-1:0] stage_set_i,

    // op chosen for s1
    output logic                                           choice_valid_o,
    output pipe_op_t                                       choice_op_o,
    output svl2_pkg::svl2_line_t                           choice_line_o,
    output logic                 [svl2_pkg::LineBytes-1:0] choice_strb_o
);


  import svl2_pkg::*;

  localparam int unsigned BankBits = bank_bits(Cfg.banks);
  localparam int unsigned CoreBits = 2;
  // internal passes that may enter s1 in a row before the port goes first
  localparam int unsigned PortLossBits = $clog2(PortLossLimit + 1);

  function automatic logic [SetBits-1:0] set_of(line_addr_t line);
    return SetBits'(line >> BankBits);
  endfunction

  function automatic line_addr_t set_line(logic [SetBits-1:0] set);
    line_addr_t line;
    line = '0;
    line[BankBits+:SetBits] = set;
    if (BankBits > 0) begin
      line = line | line_addr_t'(Bank);
    end
    return line;
  endfunction

  // the op chosen now reads its row at the end of the next cycle, after the op in s4 has written
  // it, so s4 is left out. A scrub also waits for s4, because its line data was read before the
  // choice and a data write in s4 would cancel it.
  function automatic logic set_busy(logic [SetBits-1:0] set, logic with_s4);
    logic busy;
    busy = 1'b0;
    for (int unsigned s = 0; s < Stages; s++) begin
      if (s < Stages - 1 || with_s4) begin
        busy |= stage_hold_i[s] && stage_set_i[s] == set;
      end
    end
    return busy;
  endfunction

  function automatic logic credit_ok(logic [CoreBits-1:0] core, logic need_grant, logic need_rsp);
    logic ok;
    ok = 1'b1;
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      if (core == CoreBits'(c)) begin
        ok = (!need_grant || grant_ok_i[c]) && (!need_rsp || rsp_ok_i[c]);
      end
    end
    return ok;
  endfunction

  // the io bridge takes no grant entry, only its response slot
  function automatic logic io_slot_ok(logic need_rsp);
    return !need_rsp || io_rsp_ok_i;
  endfunction

  function automatic logic is_io_src(requester_t src);
    return (Cfg.io_enable != 0) && (src == requester_t'(RequesterIo));
  endfunction

  pipe_op_t                    mshr_cand;
  pipe_op_t                    credit_cand;
  pipe_op_t                    scrub_cand;
  pipe_op_t                    port_cand;
  pipe_op_t                    cmo_cand;
  logic                        cmo_ok;
  logic                        take_cmo;
  logic                        mshr_credit;
  logic                        credit_pass_slot;
  logic                        mshr_ok;
  logic                        credit_pass_ok;
  logic                        scrub_ok;
  logic                        internal_ok;
  logic                        take_mshr;
  logic                        take_credit;
  logic                        take_scrub;
  logic                        take_port;
  logic                        port_first;
  logic     [PortLossBits-1:0] port_loss_q;
  logic                        port_due;

  // candidates
  always_comb begin
    logic is_core;
    logic is_io;
    logic is_write;
    logic is_io_write;

    is_core = (mshr_op_i.req.src < requester_t'(Cfg.cores));
    is_io = is_io_src(mshr_op_i.req.src);
    mshr_cand = '0;
    mshr_cand.kind = mshr_op_i.kind;
    mshr_cand.req = mshr_op_i.req;
    if (mshr_op_i.kind == OP_VREAD) begin
      mshr_cand.req.line = mshr_op_i.victim_line;
    end
    mshr_cand.set = set_of(mshr_cand.req.line);
    mshr_cand.mshr = mshr_op_i.mshr[MshrBits-1:0];
    mshr_cand.replay = mshr_op_i.replay;
    mshr_cand.rsv = mshr_op_i.rsv;
    mshr_cand.credited = (mshr_op_i.kind == OP_REQ) && mshr_op_i.req.credited;

    // a waiting io write is replayed without its data, which s2 reads from the io bridge
    if (mshr_op_i.kind == OP_REQ && is_io && mshr_op_i.req.op == REQ_IO_WRITE) begin
      mshr_cand.kind = OP_IO_WRITE;
      mshr_cand.io_fetch = 1'b1;
    end
    mshr_cand.is_core = is_core;
    mshr_cand.core = mshr_op_i.req.src[CoreBits-1:0];
    mshr_cand.rsv_grant = mshr_op_i.rsv && is_core;
    mshr_cand.rsv_rsp = mshr_op_i.rsv && (is_core || is_io);
    mshr_cand.is_io = is_io;
    mshr_cand.snp_keep = mshr_op_i.snp_keep[Cfg.cores-1:0];
    mshr_cand.snp_dirty = mshr_op_i.snp_dirty;
    mshr_cand.fill_err = mshr_op_i.fill_err;
    mshr_cand.way = mshr_op_i.way[WayBits-1:0];
    mshr_cand.wbuf = mshr_op_i.wbuf;
    if (mshr_op_i.kind == OP_REQ && mshr_op_i.req.src == requester_t'(RequesterCmo)) begin
      mshr_cand.kind = OP_CMO;
    end

    is_core = (credit_src_i < requester_t'(Cfg.cores));
    is_io = is_io_src(credit_src_i);
    credit_cand = '0;
    credit_cand.kind = OP_CREDIT;
    credit_cand.req.src = credit_src_i;
    credit_cand.req.part = credit_part_i;
    credit_cand.rsv = is_core;
    credit_cand.is_core = is_core;
    credit_cand.core = credit_src_i[CoreBits-1:0];
    credit_cand.rsv_rsp = is_core || is_io;
    credit_cand.is_io = is_io;

    scrub_cand = '0;
    scrub_cand.kind = OP_SCRUB;
    scrub_cand.req.line = set_line(scrub_set_i);
    scrub_cand.set = scrub_set_i;
    scrub_cand.way = scrub_way_i;

    is_core = (port_op_i.req.src < requester_t'(Cfg.cores));
    is_io = is_io_src(port_op_i.req.src);
    is_write = (port_op_i.req.op == REQ_WRITE_BACK) || (port_op_i.req.op == REQ_EVICT);
    is_io_write = is_io && (port_op_i.req.op == REQ_IO_WRITE);
    port_cand = '0;
    port_cand.kind = is_write ? OP_WRITE : (is_io_write ? OP_IO_WRITE : OP_REQ);
    port_cand.req = port_op_i.req;
    port_cand.set = set_of(port_op_i.req.line);
    port_cand.rsv = is_core;
    port_cand.credited = !is_write && port_op_i.req.credited;
    port_cand.fresh = !is_write && !port_op_i.req.credited;
    port_cand.is_core = is_core;
    port_cand.core = port_op_i.req.src[CoreBits-1:0];
    port_cand.rsv_grant = is_core && !is_write;
    port_cand.rsv_rsp = is_core;

    // io
    port_cand.rsv = port_cand.rsv || is_io;
    port_cand.rsv_rsp = port_cand.rsv_rsp || is_io;
    port_cand.is_io = is_io;
    port_cand.io_full = is_io_write && (port_op_i.strb == '1);
  end

  // maintenance step; a step by way learns its line from the row in s2
  always_comb begin
    svl2_cmo_txn_t cmo_txn;
    cmo_txn = '0;
    cmo_txn.op = cmo_step_i.op;
    cmo_txn.by_way = cmo_step_i.by_way;
    cmo_cand = '0;
    cmo_cand.kind = OP_CMO;
    cmo_cand.req.src = requester_t'(RequesterCmo);
    cmo_cand.req.txn = txn_id_t'(cmo_txn);
    cmo_cand.req.part = cmo_step_i.part;
    cmo_cand.req.credited = cmo_step_i.credited;
    if (cmo_step_i.by_way) begin
      cmo_cand.set = SetBits'(cmo_step_i.set);
      cmo_cand.req.line = set_line(SetBits'(cmo_step_i.set));
    end else begin
      cmo_cand.set = set_of(cmo_step_i.line);
      cmo_cand.req.line = cmo_step_i.line;
    end
    cmo_cand.way = WayBits'(cmo_step_i.way);
    cmo_cand.credited = cmo_step_i.credited;
    cmo_cand.fresh = !cmo_step_i.credited;
  end

  // mshr op, then maintenance step, then credit pass, then scrub, then port; an op on a set in
  // s1 to s3 waits. After PortLossLimit internal passes in a row the port goes first when it
  // has an op. The port has checked its own set and slots, so its ready does not depend on its
  // op.
  assign mshr_credit = mshr_cand.is_io ? io_slot_ok(
      mshr_cand.rsv_rsp
  ) : credit_ok(
      mshr_cand.core, mshr_cand.rsv_grant, mshr_cand.rsv_rsp
  );
  assign credit_pass_slot = credit_cand.is_io ? io_slot_ok(
      credit_cand.rsv_rsp
  ) : credit_ok(
      credit_cand.core, 1'b0, credit_cand.rsv_rsp
  );
  assign mshr_ok = init_done_i && mshr_op_valid_i && !set_busy(mshr_cand.set, 1'b0) && mshr_credit;
  assign credit_pass_ok = init_done_i && credit_valid_i && credit_pass_slot;
  assign scrub_ok = init_done_i && scrub_valid_i && !set_busy(scrub_cand.set, 1'b1);
  assign cmo_ok = init_done_i && cmo_step_valid_i && !set_busy(cmo_cand.set, 1'b0);
  assign internal_ok = mshr_ok || cmo_ok || credit_pass_ok || scrub_ok;
  assign port_due = (port_loss_q == PortLossBits'(PortLossLimit));
  assign port_first = port_due && port_op_valid_i;
  assign take_mshr = mshr_ok && !port_first;
  assign take_cmo = cmo_ok && !mshr_ok && !port_first;
  assign take_credit = credit_pass_ok && !mshr_ok && !cmo_ok && !port_first;
  assign take_scrub = scrub_ok && !mshr_ok && !cmo_ok && !credit_pass_ok && !port_first;
  assign port_op_ready_o = init_done_i && (port_due || !internal_ok);
  assign take_port = port_op_valid_i && port_op_ready_o;
  assign mshr_op_ready_o = take_mshr;
  assign cmo_step_ready_o = take_cmo;
  assign credit_ready_o = take_credit;
  assign scrub_ready_o = take_scrub;
  assign choice_valid_o = take_mshr || take_cmo || take_credit || take_scrub || take_port;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_loss_q <= '0;
    end else if (take_port) begin
      port_loss_q <= '0;
    end else if ((take_mshr || take_cmo || take_credit || take_scrub) && !port_due) begin
      port_loss_q <= port_loss_q + 1'b1;
    end
  end

  // a credited request keeps its reservation while it waits, and the wait entry that it
  // leaves here is reserved again
  assign credit_requeue_o = take_mshr && mshr_cand.credited;

  always_comb begin
    if (take_mshr) begin
      choice_op_o   = mshr_cand;
      choice_line_o = '0;
    end else if (take_cmo) begin
      choice_op_o   = cmo_cand;
      choice_line_o = '0;
    end else if (take_credit) begin
      choice_op_o   = credit_cand;
      choice_line_o = '0;
    end else if (take_scrub) begin
      choice_op_o   = scrub_cand;
      choice_line_o = scrub_line_i;
    end else begin
      choice_op_o   = port_cand;
      choice_line_o = port_op_i.line_data;
    end
  end

  // io write strobes travel beside the line
  assign choice_strb_o = (take_port && port_cand.kind == OP_IO_WRITE) ? port_op_i.strb : '0;

`ifndef SYNTHESIS
  // port arbitration bound: a port op that could enter loses s1 at most PortLossLimit times
  logic port_ok_a;
  logic [PortLossBits:0] port_lost_a;
  assign port_ok_a = init_done_i && port_op_valid_i;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_lost_a <= '0;
    end else if (take_port) begin
      port_lost_a <= '0;
    end else if (port_ok_a && port_lost_a <= (PortLossBits + 1)'(PortLossLimit)) begin
      port_lost_a <= port_lost_a + 1'b1;
    end
  end
  port_loss_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_ok_a |-> port_lost_a < (PortLossBits + 1)'(PortLossLimit) || take_port);

  // the port's own checks, made on the same registered state
  port_set_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_op_valid_i |-> !set_busy(
      port_cand.set, 1'b0
  ));
  port_slot_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_op_valid_i |-> (port_cand.is_io ? io_slot_ok(
      port_cand.rsv_rsp
  ) : credit_ok(
      port_cand.core, port_cand.rsv_grant, port_cand.rsv_rsp
  )));

  no_op_before_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_i |-> !choice_valid_o);

  // maintenance steps
  localparam int unsigned CmoStepGap = 8;
  logic [$clog2(CmoStepGap)-1:0] cmo_gap_a;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmo_gap_a <= '0;
    end else if (take_cmo) begin
      cmo_gap_a <= $clog2(CmoStepGap)'(CmoStepGap - 1);
    end else if (cmo_gap_a != '0) begin
      cmo_gap_a <= cmo_gap_a - 1'b1;
    end
  end

  cmo_one_slot_in_eight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_cmo |-> cmo_gap_a == '0);
  cmo_step_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmo_step_valid_i && !cmo_step_ready_o |=> cmo_step_valid_i && $stable(
      cmo_step_i
  ));

  // io
  io_takes_no_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      choice_valid_o && choice_op_o.is_io |-> !choice_op_o.rsv_grant && !choice_op_o.is_core);
  io_only_in_io_build_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      choice_valid_o |-> (Cfg.io_enable != 0) || !choice_op_o.is_io);
`endif

endmodule
