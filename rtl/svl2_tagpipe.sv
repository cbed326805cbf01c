module svl2_tagpipe #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgDefault,
    parameter int unsigned Bank = 0,
    localparam int unsigned SetBits = svl2_pkg::idx_bits(Cfg.sets),
    localparam int unsigned WayBits = svl2_pkg::idx_bits(Cfg.ways),
    localparam int unsigned MshrBits = svl2_pkg::idx_bits(Cfg.mshrs),
    localparam int unsigned MshrCountBits = $clog2(Cfg.mshrs + 1),
    localparam int unsigned WaitCountBits = $clog2(Cfg.wait_entries + 1),
    localparam int unsigned GrantBits = svl2_pkg::idx_bits(Cfg.grant_entries),
    localparam int unsigned OccBits = $clog2(Cfg.sets * Cfg.ways + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // port; strb is read only by io writes
    input  logic                                          port_op_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  svl2_pkg::svl2_port_op_t                       port_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          port_op_ready_o,
    // index 0 is the mshr or scrub op entering s1 this cycle (combinational, never
    // the port op, so it does not depend on port_op_valid_i); 1 to 3 are s2 to s4
    output logic                    [          3:0]       busy_set_valid_o,
    output logic                    [          3:0][15:0] busy_set_o,
    // the sets of s2 to s4 alone, registered, for the mshr unit's offer
    output logic                    [          2:0]       stage_set_valid_o,
    output logic                    [          2:0][15:0] stage_set_o,
    output logic                    [Cfg.cores-1:0]       grant_ok_o,
    output logic                    [Cfg.cores-1:0]       rsp_ok_o,
    input  logic                    [Cfg.cores-1:0]       rsp_pop_i,
    output logic                                          wr_outcome_valid_o,
    output svl2_pkg::wr_outcome_e                         wr_outcome_o,
    output logic                    [          1:0]       wr_outcome_core_o,

    // mshr unit: op stream, pin lookup (s2), lock lookup (s3), counts, s4 command
    // an op that reserves is held while its core lacks a grant entry or response slot, and
    // the offer may change while ready is low. OP_VREAD takes its set from victim_line.
    input  logic                                         mshr_op_valid_i,
    // fill_err is not used here because a failed fill already arrives with its words poisoned
    /* verilator lint_off UNUSEDSIGNAL */
    input  svl2_pkg::svl2_mshr_op_t                      mshr_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         mshr_op_ready_o,
    output logic                     [      SetBits-1:0] pin_set_o,
    input  logic                     [     Cfg.ways-1:0] pin_ways_i,
    input  logic                     [     MshrBits-1:0] pin_holder_i,
    output svl2_pkg::line_addr_t                         lock_line_o,
    input  logic                                         lock_hit_i,
    input  logic                     [     MshrBits-1:0] lock_idx_i,
    input  logic                                         lock_victim_i,
    input  logic                                         lock_closed_i,
    // the counts must show every s4 command from the next cycle on; alloc_idx_i and
    // grant_free_idx_i are used in s4
    input  logic                     [MshrCountBits-1:0] free_mshr_count_i,
    input  logic                     [WaitCountBits-1:0] free_wait_count_i,
    input  logic                     [     MshrBits-1:0] alloc_idx_i,
    output logic                                         mshr_cmd_valid_o,
    output svl2_pkg::svl2_mshr_cmd_t                     mshr_cmd_o,

    // snoop unit
    input  logic                      [Cfg.mshrs-1:0][Cfg.cores-1:0] snp_pending_i,
    input  logic                      [Cfg.cores-1:0][GrantBits-1:0] grant_free_idx_i,
    input  logic                      [Cfg.cores-1:0]                ack_free_i,
    output svl2_pkg::svl2_snoop_cmd_t                                snoop_cmd_o,
    output logic                                                     grant_wr_valid_o,
    output logic                      [          1:0]                grant_wr_core_o,
    output logic                      [GrantBits-1:0]                grant_wr_entry_o,
    output svl2_pkg::line_addr_t                                     grant_wr_line_o,

    // data unit
    output logic                                   data_cmd_valid_o,
    output svl2_pkg::svl2_data_cmd_t               data_cmd_o,
    input  logic                                   scrub_valid_i,
    input  logic                     [SetBits-1:0] scrub_set_i,
    input  logic                     [WayBits-1:0] scrub_way_i,
    input  svl2_pkg::svl2_line_t                   scrub_line_i,
    output logic                                   scrub_ready_o,

    // register file and events
    input  logic                 [Cfg.partitions-1:0][Cfg.ways-1:0] part_ways_i,
    output logic                 [Cfg.partitions-1:0][ OccBits-1:0] part_occ_o,
    output logic                                                    miss_valid_o,
    output svl2_pkg::part_id_t                                      miss_part_o,
    output logic                                                    retry_valid_o,
    output svl2_pkg::part_id_t                                      retry_part_o,
    output svl2_pkg::requester_t                                    retry_src_o,

    // partition admission, tokens and retry credits; a credit pass has no set and is offered
    // independently of ready
    input  logic                      [Cfg.partitions-1:0] part_admit_i,
    input  logic                      [Cfg.partitions-1:0] token_ok_i,
    input  logic                      [Cfg.partitions-1:0] retry_gate_i,
    input  logic                                           wait_hold_i,
    input  logic                      [ MshrCountBits-1:0] rsv_mshr_count_i,
    input  logic                      [ WaitCountBits-1:0] rsv_wait_count_i,
    input  logic                                           credit_valid_i,
    input  svl2_pkg::part_id_t                             credit_part_i,
    input  svl2_pkg::requester_t                           credit_src_i,
    output logic                                           credit_ready_o,
    output logic                                           credit_requeue_o,
    output svl2_pkg::svl2_adm_event_t                      adm_s4_o,
    output svl2_pkg::svl2_adm_hint_t                       adm_s3_o,

    // maintenance
    input  logic                     cmo_step_valid_i,
    input  svl2_pkg::svl2_cmo_step_t cmo_step_i,
    output logic                     cmo_step_ready_o,
    output logic                     cmo_rsp_valid_o,
    output svl2_pkg::svl2_cmo_rsp_t  cmo_rsp_o,

    // io: response slot, and the data of a waiting io write read back from the bridge in s2
    output logic                                           io_rsp_ok_o,
    input  logic                                           io_rsp_pop_i,
    output svl2_pkg::txn_id_t                              io_fetch_txn_o,
    input  svl2_pkg::svl2_line_t                           io_fetch_line_i,
    input  logic                 [svl2_pkg::LineBytes-1:0] io_fetch_strb_i
);


  import svl2_pkg::*;

  localparam int unsigned BankBits = bank_bits(Cfg.banks);
  localparam int unsigned TagBits = tag_bits(Cfg.pa_bits, Cfg.banks, Cfg.sets);
  localparam int unsigned PlruBits = Cfg.ways - 1;
  localparam int unsigned CoreBits = 2;
  localparam int unsigned PartBits = idx_bits(Cfg.partitions);
  localparam int unsigned GrantCountBits = $clog2(Cfg.grant_entries + 1);
  localparam int unsigned RspCountBits = $clog2(Cfg.rsp_slots + 1);
  // internal passes that may enter s1 in a row before the port goes first
  localparam int unsigned PortLossBits = $clog2(PortLossLimit + 1);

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
    logic [PlruBits-1:0]       plru;
  } tag_row_t;

  typedef struct packed {
    pipe_kind_e               kind;
    svl2_bank_req_t           req;
    logic [SetBits-1:0]       set;
    logic [MshrBits-1:0]      mshr;
    logic                     replay;
    logic                     rsv;
    logic                     credited;
    logic                     fresh;
    logic                     is_core;
    logic [CoreBits-1:0]      core;
    logic                     rsv_grant;
    logic                     rsv_rsp;
    logic [Cfg.cores-1:0]     snp_keep;
    logic                     snp_dirty;
    logic [WayBits-1:0]       way;
    logic [MaxWbufIdBits-1:0] wbuf;
    // io
    logic                     is_io;
    logic                     io_full;
    logic                     io_fetch;
  } pipe_op_t;

  typedef struct packed {
    logic                 rsp_valid;
    rsp_op_e              rsp_op;
    logic                 rsp_has_data;
    logic                 grant;
    data_kind_e           data_kind;
    logic                 wr_valid;
    wr_outcome_e          wr_outcome;
    logic                 wait_valid;
    wait_kind_e           wait_kind;
    logic [MshrBits-1:0]  wait_holder;
    logic                 alloc;
    logic                 takeover;
    logic                 needs_fill;
    logic                 needs_snoop;
    snp_op_e              snoop_op;
    logic [Cfg.cores-1:0] snoop_targets;
    logic                 victim_valid;
    logic                 done;
    logic                 deferred;
    logic                 replay_done;
    logic                 upd_en;
    way_entry_t           upd_entry;
    logic                 touch;
    logic                 occ_inc;
    logic                 occ_dec;
    // io
    logic                 io_install;
    logic                 io_base;
  } decision_t;

  function automatic logic [SetBits-1:0] set_of(line_addr_t line);
    return SetBits'(line >> BankBits);
  endfunction

  function automatic logic [TagBits-1:0] tag_of(line_addr_t line);
    return TagBits'(line >> (BankBits + SetBits));
  endfunction

  function automatic line_addr_t make_line(logic [TagBits-1:0] tag, logic [SetBits-1:0] set);
    line_addr_t line;
    line = '0;
    line[BankBits+:SetBits] = set;
    line[BankBits+SetBits+:TagBits] = tag;
    if (BankBits > 0) begin
      line = line | line_addr_t'(Bank);
    end
    return line;
  endfunction

  function automatic logic [Cfg.cores-1:0] core_mask(logic is_core, logic [CoreBits-1:0] core);
    logic [Cfg.cores-1:0] mask;
    mask = '0;
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      mask[c] = is_core && (core == CoreBits'(c));
    end
    return mask;
  endfunction

  logic       [GrantCountBits-1:0] grant_cnt_q      [Cfg.cores];
  logic       [  RspCountBits-1:0] rsp_cnt_q        [Cfg.cores];
  logic       [  RspCountBits-1:0] io_rsp_cnt_q;

  logic                            init_done_q;
  logic       [       SetBits-1:0] walk_set_q;

  logic                            s2_valid_q;
  pipe_op_t                        s2_op_q;
  svl2_line_t                      s2_line_q;
  logic       [     LineBytes-1:0] s2_strb_q;
  logic       [     LineBytes-1:0] s3_strb_q;
  logic       [     LineBytes-1:0] s4_strb_q;
  logic                            s3_valid_q;
  pipe_op_t                        s3_op_q;
  svl2_line_t                      s3_line_q;
  tag_row_t                        s3_row_q;
  logic                            s3_hit_q;
  logic       [       WayBits-1:0] s3_way_q;
  way_entry_t                      s3_entry_q;
  logic                            s3_victim_ok_q;
  logic                            s3_pin_any_q;
  logic       [      MshrBits-1:0] s3_pin_holder_q;
  logic                            s4_valid_q;
  // s4 keeps the whole op, although replay, rsv, the snoop result and the way end in s3
  /* verilator lint_off UNUSEDSIGNAL */
  pipe_op_t                        s4_op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  svl2_line_t                      s4_line_q;
  tag_row_t                        s4_row_q;
  logic       [       WayBits-1:0] s4_way_q;
  way_entry_t                      s4_entry_q;
  decision_t                       s4_dec_q;

  // input arbiter, s1
  pipe_op_t                        mshr_cand;
  pipe_op_t                        credit_cand;
  pipe_op_t                        scrub_cand;
  pipe_op_t                        port_cand;
  pipe_op_t                        cmo_cand;
  logic                            cmo_ok;
  logic                            take_cmo;
  logic                            mshr_credit;
  logic                            credit_pass_slot;
  logic                            port_credit;
  logic                            mshr_ok;
  logic                            credit_pass_ok;
  logic                            scrub_ok;
  logic                            port_ok;
  logic                            take_mshr;
  logic                            take_credit;
  logic                            take_scrub;
  logic                            take_port;
  logic                            port_first;
  logic        [PortLossBits-1:0]  port_loss_q;
  logic                            port_due;
  logic                            s1_valid;
  pipe_op_t                        s1_op;
  svl2_line_t                      s1_line;
  logic       [     LineBytes-1:0] s1_strb;

  // a credit pass holds no set
  function automatic logic holds_set(logic valid, pipe_kind_e kind, logic [SetBits-1:0] op_set,
                                     logic [SetBits-1:0] set);
    return valid && kind != OP_CREDIT && op_set == set;
  endfunction

  function automatic logic set_busy(logic [SetBits-1:0] set);
    return holds_set(s2_valid_q, s2_op_q.kind, s2_op_q.set, set) ||
        holds_set(s3_valid_q, s3_op_q.kind, s3_op_q.set, set) ||
        holds_set(s4_valid_q, s4_op_q.kind, s4_op_q.set, set);
  endfunction

  function automatic logic credit_ok(logic [CoreBits-1:0] core, logic need_grant, logic need_rsp);
    logic ok;
    ok = 1'b1;
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      if (core == CoreBits'(c)) begin
        ok = (!need_grant || grant_cnt_q[c] != '0) && (!need_rsp || rsp_cnt_q[c] != '0);
      end
    end
    return ok;
  endfunction

  // the io bridge takes no grant entry, only its response slot
  function automatic logic io_slot_ok(logic need_rsp);
    return !need_rsp || io_rsp_cnt_q != '0;
  endfunction

  function automatic logic is_io_src(requester_t src);
    return (Cfg.io_enable != 0) && (src == requester_t'(RequesterIo));
  endfunction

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
    scrub_cand.req.line = make_line('0, scrub_set_i);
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
      cmo_cand.req.line = make_line('0, SetBits'(cmo_step_i.set));
    end else begin
      cmo_cand.set = set_of(cmo_step_i.line);
      cmo_cand.req.line = cmo_step_i.line;
    end
    cmo_cand.way = WayBits'(cmo_step_i.way);
    cmo_cand.credited = cmo_step_i.credited;
    cmo_cand.fresh = !cmo_step_i.credited;
  end

  // mshr op, then maintenance step, then credit pass, then scrub, then port; an op on a set in
  // s2 to s4 waits. After PortLossLimit internal passes in a row the port goes first when it
  // has an op.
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
  assign port_credit = port_cand.is_io ? io_slot_ok(
      port_cand.rsv_rsp
  ) : credit_ok(
      port_cand.core, port_cand.rsv_grant, port_cand.rsv_rsp
  );
  assign mshr_ok = init_done_q && mshr_op_valid_i && !set_busy(mshr_cand.set) && mshr_credit;
  assign credit_pass_ok = init_done_q && credit_valid_i && credit_pass_slot;
  assign scrub_ok = init_done_q && scrub_valid_i && !set_busy(scrub_cand.set);
  assign port_ok = init_done_q && port_op_valid_i && !set_busy(port_cand.set) && port_credit;
  assign cmo_ok = init_done_q && cmo_step_valid_i && !set_busy(cmo_cand.set);
  assign port_due = (port_loss_q == PortLossBits'(PortLossLimit));
  assign port_first = port_due && port_ok;
  assign take_mshr = mshr_ok && !port_first;
  assign take_cmo = cmo_ok && !mshr_ok && !port_first;
  assign take_credit = credit_pass_ok && !mshr_ok && !cmo_ok && !port_first;
  assign take_scrub = scrub_ok && !mshr_ok && !cmo_ok && !credit_pass_ok && !port_first;
  assign take_port = port_ok &&
      (port_first || (!mshr_ok && !cmo_ok && !credit_pass_ok && !scrub_ok));
  assign mshr_op_ready_o = take_mshr;
  assign cmo_step_ready_o = take_cmo;
  assign credit_ready_o = take_credit;
  assign scrub_ready_o = take_scrub;
  assign port_op_ready_o = take_port;
  assign s1_valid = take_mshr || take_cmo || take_credit || take_scrub || take_port;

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
      s1_op   = mshr_cand;
      s1_line = mshr_op_i.line_data;
    end else if (take_cmo) begin
      s1_op   = cmo_cand;
      s1_line = '0;
    end else if (take_credit) begin
      s1_op   = credit_cand;
      s1_line = '0;
    end else if (take_scrub) begin
      s1_op   = scrub_cand;
      s1_line = scrub_line_i;
    end else begin
      s1_op   = port_cand;
      s1_line = port_op_i.line_data;
    end
  end

  // io write strobes travel beside the line
  assign s1_strb = (take_port && port_cand.kind == OP_IO_WRITE) ? port_op_i.strb : '0;

  // busy sets
  // While the port is due, entry 0 is left empty so that the port's offer does not depend on
  // the internal op, which then enters only if the port has nothing to offer.
  always_comb begin
    busy_set_valid_o = {
      s4_valid_q && s4_op_q.kind != OP_CREDIT,
      s3_valid_q && s3_op_q.kind != OP_CREDIT,
      s2_valid_q && s2_op_q.kind != OP_CREDIT,
      !port_due && (mshr_ok || cmo_ok || (scrub_ok && !credit_pass_ok))
    };
    busy_set_o = '0;
    if (mshr_ok) begin
      busy_set_o[0] = 16'(mshr_cand.set);
    end else if (cmo_ok) begin
      busy_set_o[0] = 16'(cmo_cand.set);
    end else begin
      busy_set_o[0] = 16'(scrub_cand.set);
    end
    busy_set_o[1] = 16'(s2_op_q.set);
    busy_set_o[2] = 16'(s3_op_q.set);
    busy_set_o[3] = 16'(s4_op_q.set);
  end

  // kept apart from busy_set_o, whose entry 0 depends on the offered mshr op
  always_comb begin
    stage_set_valid_o = {
      s4_valid_q && s4_op_q.kind != OP_CREDIT,
      s3_valid_q && s3_op_q.kind != OP_CREDIT,
      s2_valid_q && s2_op_q.kind != OP_CREDIT
    };
    stage_set_o = '0;
    stage_set_o[0] = 16'(s2_op_q.set);
    stage_set_o[1] = 16'(s3_op_q.set);
    stage_set_o[2] = 16'(s4_op_q.set);
  end

  // reset walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      walk_set_q  <= '0;
    end else if (!init_done_q) begin
      walk_set_q <= walk_set_q + 1'b1;
      if (walk_set_q == SetBits'(Cfg.sets - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // tag and directory ram
  logic     [$bits(tag_row_t)-1:0] ram_rd_data;
  logic                            ram_wr_en;
  logic     [         SetBits-1:0] ram_wr_addr;
  tag_row_t                        ram_wr_row;
  tag_row_t                        s4_new_row;

  assign ram_wr_en   = !init_done_q || (s4_valid_q && (s4_dec_q.upd_en || s4_dec_q.touch));
  assign ram_wr_addr = init_done_q ? s4_op_q.set : walk_set_q;
  assign ram_wr_row  = init_done_q ? s4_new_row : '0;

  svl2_sram_1r1w #(
      .Depth(Cfg.sets),
      .Width($bits(tag_row_t))
  ) u_tag_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (s1_valid),
      .rd_addr_i(s1_op.set),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_row)
  );

  // s2: compare and victim choice
  tag_row_t                s2_row;
  logic     [Cfg.ways-1:0] s2_match;
  logic                    s2_hit;
  logic     [ WayBits-1:0] s2_hit_way;
  logic     [Cfg.ways-1:0] s2_valid_ways;
  logic     [Cfg.ways-1:0] s2_allowed;
  logic     [ WayBits-1:0] s2_victim;
  logic                    s2_victim_ok;
  logic     [ WayBits-1:0] s2_way;
  logic     [PlruBits-1:0] s4_touch_plru;

  assign s2_row = tag_row_t'(ram_rd_data);
  assign s2_allowed = part_ways_i[s2_op_q.req.part[PartBits-1:0]];
  assign pin_set_o = s2_op_q.set;

  always_comb begin
    s2_hit_way = '0;
    for (int unsigned w = 0; w < Cfg.ways; w++) begin
      s2_valid_ways[w] = s2_row.ways[w].valid;
      s2_match[w] = s2_row.ways[w].valid && s2_row.ways[w].tag == tag_of(s2_op_q.req.line);
      if (s2_match[w]) begin
        s2_hit_way = WayBits'(w);
      end
    end
    s2_hit = (s2_match != '0);
  end

  svl2_repl #(
      .Cfg(Cfg)
  ) u_repl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (s2_valid_ways),
      .plru_i        (s2_row.plru),
      .allowed_i     (s2_allowed),
      .pinned_i      (pin_ways_i),
      .victim_o      (s2_victim),
      .victim_ok_o   (s2_victim_ok),
      .touch_plru_i  (s4_row_q.plru),
      .touch_way_i   (s4_way_q),
      .touch_plru_o  (s4_touch_plru),
      .occ_inc_i     (s4_valid_q && s4_dec_q.occ_inc),
      .occ_inc_part_i(s4_op_q.req.part),
      .occ_dec_i     (s4_valid_q && s4_dec_q.occ_dec),
      .occ_dec_part_i(s4_entry_q.part),
      .part_occ_o    (part_occ_o)
  );

  // s2: a step by way takes the line of its way, and hits when the way is valid
  svl2_cmo_txn_t s2_cmo_txn;
  pipe_op_t      s2_op_next;
  logic          s2_hit_next;

  assign s2_cmo_txn = svl2_cmo_txn_t'(s2_op_q.req.txn);

  always_comb begin
    svl2_cmo_txn_t txn;
    s2_op_next = s2_op_q;
    s2_hit_next = s2_hit;
    txn = s2_cmo_txn;
    if (s2_op_q.kind == OP_CMO && s2_cmo_txn.by_way) begin
      txn.by_way = 1'b0;
      s2_op_next.req.txn = txn_id_t'(txn);
      s2_op_next.req.line = make_line(s2_row.ways[s2_op_q.way].tag, s2_op_q.set);
      s2_hit_next = s2_row.ways[s2_op_q.way].valid;
    end
    if (s2_op_q.io_fetch) begin
      s2_op_next.io_full = (io_fetch_strb_i == '1);
    end
  end

  assign io_fetch_txn_o = s2_op_q.req.txn;

  // the way that s3 decides on: the op's own way, else the hit way, else the victim
  always_comb begin
    unique case (s2_op_q.kind)
      OP_FILL, OP_VREAD, OP_SCRUB: s2_way = s2_op_q.way;
      OP_CMO: s2_way = s2_cmo_txn.by_way ? s2_op_q.way : (s2_hit ? s2_hit_way : s2_victim);
      default: s2_way = s2_hit ? s2_hit_way : s2_victim;
    endcase
  end

  // s3: lock lookup and decision
  logic                       s3_mshr_free;
  logic                       s3_wait_free;
  logic                       s3_part_ok;
  logic                       s3_token_ok;
  logic                       s3_gate;
  logic                       s4_plain;
  logic                       s4_credited;
  logic                       mshr_avail;
  logic                       wait_avail;
  logic       [Cfg.cores-1:0] s3_self;
  way_entry_t                 s3_new_entry;
  logic                       s3_upd_install;
  logic                       s3_upd_valid;
  logic                       s3_upd_dirty;
  logic                       s3_upd_excl;
  logic       [Cfg.cores-1:0] s3_upd_pres;
  decision_t                  s3_dec;

  assign lock_line_o = s3_op_q.req.line;
  assign s3_self = core_mask(s3_op_q.is_core, s3_op_q.core);

  // only the op of the txn encoding is read past s2
  /* verilator lint_off UNUSEDSIGNAL */
  svl2_cmo_txn_t s3_cmo_txn;
  /* verilator lint_on UNUSEDSIGNAL */
  assign s3_cmo_txn = svl2_cmo_txn_t'(s3_op_q.req.txn);

  // S4 takes or gives back an mshr or a wait entry this cycle that the registered counts do
  // not show yet. A credited request uses its reservation, keeps it while it waits and
  // gives back what it did not use.
  assign s4_credited = s4_valid_q && s4_op_q.credited;
  assign s4_plain = s4_valid_q && !s4_op_q.credited;
  assign mshr_avail = (MshrCountBits + 1)'(free_mshr_count_i) +
      (MshrCountBits + 1)'(s4_credited && !s4_dec_q.alloc && !s4_dec_q.wait_valid) >
      (MshrCountBits + 1)'(rsv_mshr_count_i) + (MshrCountBits + 1)'(s4_plain && s4_dec_q.alloc);
  assign wait_avail = (WaitCountBits + 1)'(free_wait_count_i) +
      (WaitCountBits + 1)'(s4_credited && !s4_dec_q.wait_valid) >
      (WaitCountBits + 1)'(rsv_wait_count_i) +
      (WaitCountBits + 1)'(s4_plain && s4_dec_q.wait_valid);

  // A new request of a partition whose retries wait too long gets no mshr, wait entry or
  // token, so that the credits are served first. A credited request is always admitted.
  assign s3_gate = s3_op_q.fresh && retry_gate_i[s3_op_q.req.part[PartBits-1:0]];
  assign s3_mshr_free = s3_op_q.credited || (mshr_avail && !s3_gate);
  assign s3_wait_free = s3_op_q.credited ||
      (wait_avail && !s3_gate && !(s3_op_q.fresh && wait_hold_i));
  assign s3_part_ok = s3_op_q.credited ||
      (part_admit_i[s3_op_q.req.part[PartBits-1:0]] && !s3_gate);
  assign s3_token_ok = s3_op_q.credited || (token_ok_i[s3_op_q.req.part[PartBits-1:0]] && !s3_gate);

  svl2_tagpipe_decide #(
      .Cfg(Cfg)
  ) u_decide (
      .kind_i         (s3_op_q.kind),
      .req_op_i       (s3_op_q.req.op),
      .cmo_i          (s3_op_q.req.src == requester_t'(RequesterCmo)),
      .cmo_op_i       (s3_cmo_txn.op),
      .io_full_i      (s3_op_q.io_full),
      .self_i         (s3_self),
      .replay_i       (s3_op_q.replay),
      .rsv_i          (s3_op_q.rsv),
      .mshr_i         (s3_op_q.mshr),
      .snp_keep_i     (s3_op_q.snp_keep),
      .snp_dirty_i    (s3_op_q.snp_dirty),
      .hit_i          (s3_hit_q),
      .way_valid_i    (s3_entry_q.valid),
      .way_dirty_i    (s3_entry_q.dirty),
      .way_excl_i     (s3_entry_q.excl),
      .way_pres_i     (s3_entry_q.pres),
      .victim_ok_i    (s3_victim_ok_q),
      .pin_any_i      (s3_pin_any_q),
      .pin_holder_i   (s3_pin_holder_q),
      .lock_hit_i     (lock_hit_i),
      .lock_idx_i     (lock_idx_i),
      .lock_victim_i  (lock_victim_i),
      .lock_closed_i  (lock_closed_i),
      .snp_pending_i  (snp_pending_i),
      .mshr_free_i    (s3_mshr_free),
      .wait_free_i    (s3_wait_free),
      .part_ok_i      (s3_part_ok),
      .token_ok_i     (s3_token_ok),
      .rsp_valid_o    (s3_dec.rsp_valid),
      .rsp_op_o       (s3_dec.rsp_op),
      .rsp_has_data_o (s3_dec.rsp_has_data),
      .grant_o        (s3_dec.grant),
      .data_kind_o    (s3_dec.data_kind),
      .wr_valid_o     (s3_dec.wr_valid),
      .wr_outcome_o   (s3_dec.wr_outcome),
      .wait_valid_o   (s3_dec.wait_valid),
      .wait_kind_o    (s3_dec.wait_kind),
      .wait_holder_o  (s3_dec.wait_holder),
      .alloc_o        (s3_dec.alloc),
      .takeover_o     (s3_dec.takeover),
      .needs_fill_o   (s3_dec.needs_fill),
      .needs_snoop_o  (s3_dec.needs_snoop),
      .snoop_op_o     (s3_dec.snoop_op),
      .snoop_targets_o(s3_dec.snoop_targets),
      .victim_valid_o (s3_dec.victim_valid),
      .done_o         (s3_dec.done),
      .deferred_o     (s3_dec.deferred),
      .replay_done_o  (s3_dec.replay_done),
      .upd_en_o       (s3_dec.upd_en),
      .upd_install_o  (s3_upd_install),
      .upd_valid_o    (s3_upd_valid),
      .upd_dirty_o    (s3_upd_dirty),
      .upd_excl_o     (s3_upd_excl),
      .upd_pres_o     (s3_upd_pres),
      .touch_o        (s3_dec.touch),
      .occ_inc_o      (s3_dec.occ_inc),
      .occ_dec_o      (s3_dec.occ_dec),
      .io_install_o   (s3_dec.io_install),
      .io_base_o      (s3_dec.io_base)
  );

  always_comb begin
    s3_new_entry = s3_entry_q;
    s3_new_entry.valid = s3_upd_valid;
    s3_new_entry.dirty = s3_upd_dirty;
    s3_new_entry.excl = s3_upd_excl;
    s3_new_entry.pres = s3_upd_pres;
    if (s3_upd_install) begin
      s3_new_entry.tag  = tag_of(s3_op_q.req.line);
      s3_new_entry.part = s3_op_q.req.part;
    end
    s3_dec.upd_entry = s3_new_entry;
  end

  // pipe registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s2_op_q <= '0;
      s3_op_q <= '0;
      s4_op_q <= '0;
      s3_hit_q <= 1'b0;
      s3_way_q <= '0;
      s3_entry_q <= '0;
      s3_victim_ok_q <= 1'b0;
      s3_pin_any_q <= 1'b0;
      s3_pin_holder_q <= '0;
      s4_way_q <= '0;
      s4_entry_q <= '0;
      s4_dec_q <= '0;
    end else begin
      s2_valid_q <= s1_valid;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      if (s1_valid) begin
        s2_op_q <= s1_op;
      end
      if (s2_valid_q) begin
        s3_op_q <= s2_op_next;
        s3_hit_q <= s2_hit_next;
        s3_way_q <= s2_way;
        s3_entry_q <= s2_row.ways[s2_way];
        s3_victim_ok_q <= s2_victim_ok;
        s3_pin_any_q <= (pin_ways_i != '0);
        s3_pin_holder_q <= pin_holder_i;
      end
      if (s3_valid_q) begin
        s4_op_q <= s3_op_q;
        s4_way_q <= s3_way_q;
        s4_entry_q <= s3_entry_q;
        s4_dec_q <= s3_dec;
      end
    end
  end

  // rows and line data are payload
  always_ff @(posedge clk_i) begin
    if (s1_valid) begin
      s2_line_q <= s1_line;
    end
    if (s2_valid_q) begin
      s3_line_q <= s2_op_q.io_fetch ? io_fetch_line_i : s2_line_q;
      s3_row_q  <= s2_row;
    end
    if (s3_valid_q) begin
      s4_line_q <= s3_line_q;
      s4_row_q  <= s3_row_q;
    end
  end

  // io write strobes
  always_ff @(posedge clk_i) begin
    if (s1_valid) begin
      s2_strb_q <= s1_strb;
    end
    if (s2_valid_q) begin
      s3_strb_q <= s2_op_q.io_fetch ? io_fetch_strb_i : s2_strb_q;
    end
    if (s3_valid_q) begin
      s4_strb_q <= s3_strb_q;
    end
  end

  // s4: row write
  always_comb begin
    s4_new_row = s4_row_q;
    if (s4_dec_q.upd_en) begin
      s4_new_row.ways[s4_way_q] = s4_dec_q.upd_entry;
    end
    if (s4_dec_q.touch) begin
      s4_new_row.plru = s4_touch_plru;
    end
  end

  // maintenance step in s4
  /* verilator lint_off UNUSEDSIGNAL */
  svl2_cmo_txn_t s4_cmo_txn;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          s4_cmo;
  logic          s4_cmo_clean;
  logic          s4_cmo_keep;
  logic          s4_cmo_rsp;

  assign s4_cmo_txn = svl2_cmo_txn_t'(s4_op_q.req.txn);
  assign s4_cmo = s4_op_q.kind == OP_CMO;
  assign s4_cmo_clean = s4_cmo && s4_cmo_txn.op == CMO_CLEAN;
  assign s4_cmo_keep = s4_cmo_txn.op != CMO_INV;
  assign s4_cmo_rsp = s4_valid_q && s4_dec_q.rsp_valid &&
      s4_op_q.req.src == requester_t'(RequesterCmo);

  // s4: commands
  logic       [ MshrBits-1:0] s4_mshr;
  logic       [Cfg.cores-1:0] s4_victim_targets;
  line_addr_t                 s4_line;
  line_addr_t                 s4_victim_line;

  assign s4_mshr = s4_dec_q.alloc ? alloc_idx_i : s4_op_q.mshr;
  assign s4_victim_targets = (s4_dec_q.victim_valid && !s4_cmo_clean) ? s4_entry_q.pres : '0;
  assign s4_victim_line = make_line(s4_entry_q.tag, s4_op_q.set);
  assign s4_line = (s4_op_q.kind == OP_SCRUB) ? s4_victim_line : s4_op_q.req.line;

  always_comb begin
    mshr_cmd_valid_o = s4_valid_q && (s4_dec_q.alloc || s4_dec_q.takeover || s4_dec_q.wait_valid ||
        s4_dec_q.done || s4_dec_q.deferred || s4_dec_q.replay_done);
    mshr_cmd_o = '0;
    mshr_cmd_o.alloc = s4_dec_q.alloc;
    mshr_cmd_o.takeover = s4_dec_q.takeover;
    mshr_cmd_o.mshr = MaxMshrIdBits'(s4_mshr);
    mshr_cmd_o.req = s4_op_q.req;
    mshr_cmd_o.way = 16'(s4_way_q);
    mshr_cmd_o.needs_fill = s4_dec_q.needs_fill;
    mshr_cmd_o.needs_snoop = s4_dec_q.needs_snoop;
    mshr_cmd_o.victim_valid = s4_dec_q.victim_valid;
    mshr_cmd_o.victim_line = s4_victim_line;
    mshr_cmd_o.victim_part = s4_entry_q.part;
    mshr_cmd_o.victim_needs_wbuf = s4_entry_q.dirty || s4_entry_q.excl;
    mshr_cmd_o.victim_dirty = s4_entry_q.dirty;
    mshr_cmd_o.victim_needs_snoop = (s4_entry_q.pres != '0);
    mshr_cmd_o.victim_pres = MaxCores'(s4_entry_q.pres);
    mshr_cmd_o.victim_excl = s4_entry_q.excl;
    if (!s4_dec_q.victim_valid) begin
      mshr_cmd_o.victim_line = '0;
      mshr_cmd_o.victim_part = '0;
      mshr_cmd_o.victim_needs_wbuf = 1'b0;
      mshr_cmd_o.victim_dirty = 1'b0;
      mshr_cmd_o.victim_needs_snoop = 1'b0;
      mshr_cmd_o.victim_pres = '0;
      mshr_cmd_o.victim_excl = 1'b0;
    end
    mshr_cmd_o.wait_valid = s4_dec_q.wait_valid;
    mshr_cmd_o.wait_kind = s4_dec_q.wait_kind;
    mshr_cmd_o.wait_holder = MaxMshrIdBits'(s4_dec_q.wait_holder);
    mshr_cmd_o.done = s4_dec_q.done;
    mshr_cmd_o.deferred = s4_dec_q.deferred;
    mshr_cmd_o.replay_done = s4_dec_q.replay_done;
    mshr_cmd_o.kind = s4_op_q.kind;

    // io write: the line and strobes go to the mshr, which merges them over the old data
    mshr_cmd_o.io_write = (s4_op_q.kind == OP_IO_WRITE);
    mshr_cmd_o.io_install = s4_dec_q.io_install;
    mshr_cmd_o.io_base = s4_dec_q.io_base;
    if (s4_op_q.kind == OP_IO_WRITE) begin
      mshr_cmd_o.io_strb = s4_strb_q;
      mshr_cmd_o.io_line = s4_line_q;
    end

    // a maintenance transaction keeps its own line as the victim record; INV drops the data,
    // and CLEAN snoops through the request path and leaves the line in place
    if (s4_cmo && s4_dec_q.victim_valid) begin
      mshr_cmd_o.victim_needs_wbuf = s4_cmo_keep && (s4_entry_q.dirty || s4_entry_q.excl);
      mshr_cmd_o.victim_dirty = s4_cmo_keep && s4_entry_q.dirty;
      mshr_cmd_o.victim_excl = s4_cmo_keep && s4_entry_q.excl;
      mshr_cmd_o.victim_needs_snoop = (s4_victim_targets != '0);
      mshr_cmd_o.victim_pres = MaxCores'(s4_victim_targets);
    end
  end

  // maintenance step outcome
  always_comb begin
    cmo_rsp_valid_o = s4_cmo_rsp;
    cmo_rsp_o = '0;
    cmo_rsp_o.op = s4_dec_q.rsp_op;
    cmo_rsp_o.part = s4_op_q.req.part;
    cmo_rsp_o.cmo = s4_cmo_txn.op;
    cmo_rsp_o.line = s4_op_q.req.line;
  end

  always_comb begin
    snoop_cmd_o = '0;
    snoop_cmd_o.valid = s4_valid_q && ((s4_dec_q.needs_snoop && s4_dec_q.snoop_targets != '0) ||
        s4_victim_targets != '0);
    snoop_cmd_o.mshr = MaxMshrIdBits'(s4_mshr);
    snoop_cmd_o.line = s4_op_q.req.line;
    snoop_cmd_o.op = s4_dec_q.snoop_op;
    snoop_cmd_o.targets = MaxCores'(s4_dec_q.needs_snoop ? s4_dec_q.snoop_targets : '0);
    snoop_cmd_o.victim_valid = (s4_victim_targets != '0);
    snoop_cmd_o.victim_line = (s4_victim_targets != '0) ? s4_victim_line : '0;
    snoop_cmd_o.victim_targets = MaxCores'(s4_victim_targets);
  end

  // grant entry: the snoop unit's lowest free entry, which the reservation guarantees
  logic [GrantBits-1:0] s4_grant_entry;

  always_comb begin
    s4_grant_entry = '0;
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      if (s4_op_q.core == CoreBits'(c)) begin
        s4_grant_entry = grant_free_idx_i[c];
      end
    end
  end

  assign grant_wr_valid_o = s4_valid_q && s4_dec_q.grant && s4_op_q.is_core;
  assign grant_wr_core_o  = s4_op_q.core;
  assign grant_wr_entry_o = s4_grant_entry;
  assign grant_wr_line_o  = s4_op_q.req.line;

  always_comb begin
    data_cmd_valid_o = s4_valid_q &&
        (s4_dec_q.data_kind != DATA_NONE || (s4_dec_q.rsp_valid && !s4_cmo_rsp));
    data_cmd_o = '0;
    data_cmd_o.kind = s4_dec_q.data_kind;
    data_cmd_o.set = 16'(s4_op_q.set);
    data_cmd_o.way = 16'(s4_way_q);
    data_cmd_o.line = s4_line;
    data_cmd_o.wdata = s4_line_q;
    data_cmd_o.rsp_valid = s4_dec_q.rsp_valid && !s4_cmo_rsp;
    data_cmd_o.rsp_dest = s4_op_q.req.src;
    data_cmd_o.rsp.op = s4_dec_q.rsp_op;
    data_cmd_o.rsp.txn = s4_op_q.req.txn;
    data_cmd_o.rsp.grant.bank = 1'(Bank);
    data_cmd_o.rsp.grant.entry = MaxGrantIdBits'(s4_grant_entry);
    data_cmd_o.rsp.part = s4_op_q.req.part;
    data_cmd_o.rsp.has_data = s4_dec_q.rsp_has_data;
    data_cmd_o.wbuf_valid = (s4_op_q.kind == OP_VREAD);
    data_cmd_o.wbuf = s4_op_q.wbuf;
    data_cmd_o.io_base_valid = s4_dec_q.io_base;
    data_cmd_o.io_base_mshr = MaxMshrIdBits'(s4_mshr);
  end

  assign wr_outcome_valid_o = s4_valid_q && s4_dec_q.wr_valid;
  assign wr_outcome_o = s4_dec_q.wr_outcome;
  assign wr_outcome_core_o = s4_op_q.core;

  assign miss_valid_o = s4_valid_q && (s4_dec_q.alloc || s4_dec_q.takeover) && s4_dec_q.needs_fill;
  assign miss_part_o = s4_op_q.req.part;
  assign retry_valid_o = s4_valid_q && s4_dec_q.rsp_valid && s4_dec_q.rsp_op == RSP_RETRY;
  assign retry_part_o = s4_op_q.req.part;
  assign retry_src_o = s4_op_q.req.src;

  // admission events for the credit, quota and token units
  always_comb begin
    adm_s4_o = '0;
    if (s4_valid_q) begin
      adm_s4_o.credited = s4_op_q.credited;
      adm_s4_o.alloc = s4_dec_q.alloc;
      adm_s4_o.takeover = s4_dec_q.takeover;
      adm_s4_o.wait_entry = s4_dec_q.wait_valid;
      adm_s4_o.fill = (s4_dec_q.alloc || s4_dec_q.takeover) && s4_dec_q.needs_fill;
      adm_s4_o.done = s4_dec_q.done;
      adm_s4_o.no_token = s4_op_q.credited && !credit_needs_token(s4_op_q.req.src);
      adm_s4_o.mshr = MaxMshrIdBits'(s4_mshr);
      adm_s4_o.part = s4_op_q.req.part;
    end
    adm_s3_o = '0;
    if (s3_valid_q && (s3_op_q.kind inside {OP_REQ, OP_CMO, OP_IO_WRITE}) && !s3_op_q.credited &&
        !s3_gate) begin
      adm_s3_o.alloc = 1'b1;
      adm_s3_o.wait_entry = !(s3_op_q.fresh && wait_hold_i);
      adm_s3_o.fill = !s3_hit_q && (s3_op_q.kind == OP_REQ ||
          (s3_op_q.kind == OP_IO_WRITE && !s3_op_q.io_full));
      adm_s3_o.part = s3_op_q.req.part;
    end
  end

  // grant entry and response slot counters
  logic [Cfg.cores-1:0] s1_rsv_grant;
  logic [Cfg.cores-1:0] s1_rsv_rsp;
  logic [Cfg.cores-1:0] s4_rel_grant;
  logic [Cfg.cores-1:0] s4_rel_rsp;

  always_comb begin
    logic [Cfg.cores-1:0] s1_self;
    logic [Cfg.cores-1:0] s4_self;
    s1_self = core_mask(s1_op.is_core, s1_op.core);
    s4_self = core_mask(s4_op_q.is_core, s4_op_q.core);
    s1_rsv_grant = (s1_valid && s1_op.rsv_grant) ? s1_self : '0;
    s1_rsv_rsp = (s1_valid && s1_op.rsv_rsp) ? s1_self : '0;
    s4_rel_grant = (s4_valid_q && s4_op_q.rsv_grant && !s4_dec_q.grant) ? s4_self : '0;
    s4_rel_rsp = (s4_valid_q && s4_op_q.rsv_rsp && !s4_dec_q.rsp_valid) ? s4_self : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < Cfg.cores; c++) begin
        grant_cnt_q[c] <= GrantCountBits'(Cfg.grant_entries);
        rsp_cnt_q[c]   <= RspCountBits'(Cfg.rsp_slots);
      end
    end else begin
      for (int unsigned c = 0; c < Cfg.cores; c++) begin
        grant_cnt_q[c] <= grant_cnt_q[c] - GrantCountBits'(s1_rsv_grant[c]) +
            GrantCountBits'(s4_rel_grant[c]) + GrantCountBits'(ack_free_i[c]);
        rsp_cnt_q[c] <= rsp_cnt_q[c] - RspCountBits'(s1_rsv_rsp[c]) +
            RspCountBits'(s4_rel_rsp[c]) + RspCountBits'(rsp_pop_i[c]);
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      grant_ok_o[c] = (grant_cnt_q[c] != '0);
      rsp_ok_o[c]   = (rsp_cnt_q[c] != '0);
    end
  end

  // io response slots
  logic io_rsv_rsp;
  logic io_rel_rsp;

  assign io_rsv_rsp = s1_valid && s1_op.rsv_rsp && s1_op.is_io;
  assign io_rel_rsp = s4_valid_q && s4_op_q.rsv_rsp && s4_op_q.is_io && !s4_dec_q.rsp_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_rsp_cnt_q <= RspCountBits'(Cfg.rsp_slots);
    end else begin
      io_rsp_cnt_q <= io_rsp_cnt_q - RspCountBits'(io_rsv_rsp) + RspCountBits'(io_rel_rsp) +
          RspCountBits'(io_rsp_pop_i);
    end
  end

  assign io_rsp_ok_o = (io_rsp_cnt_q != '0);

`ifndef SYNTHESIS
  logic [Cfg.cores-1:0] s4_self_a;
  assign s4_self_a = core_mask(s4_op_q.is_core, s4_op_q.core);

  // port arbitration bound: a port op that could enter loses s1 at most PortLossLimit times
  logic [PortLossBits:0] port_lost_a;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_lost_a <= '0;
    end else if (take_port) begin
      port_lost_a <= '0;
    end else if (port_ok && port_lost_a <= (PortLossBits + 1)'(PortLossLimit)) begin
      port_lost_a <= port_lost_a + 1'b1;
    end
  end
  port_loss_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_ok |-> port_lost_a < (PortLossBits + 1)'(PortLossLimit) || take_port);

  no_op_before_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_q |-> !s1_valid);
  logic s2_holds_set_a;
  logic s3_holds_set_a;
  logic s4_holds_set_a;
  assign s2_holds_set_a = s2_valid_q && s2_op_q.kind != OP_CREDIT;
  assign s3_holds_set_a = s3_valid_q && s3_op_q.kind != OP_CREDIT;
  assign s4_holds_set_a = s4_valid_q && s4_op_q.kind != OP_CREDIT;
  one_op_per_set_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(s2_holds_set_a && s3_holds_set_a && s2_op_q.set == s3_op_q.set) &&
      !(s2_holds_set_a && s4_holds_set_a && s2_op_q.set == s4_op_q.set) &&
      !(s3_holds_set_a && s4_holds_set_a && s3_op_q.set == s4_op_q.set));
  credited_never_retried_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q && s4_op_q.credited |-> !(s4_dec_q.rsp_valid && s4_dec_q.rsp_op == RSP_RETRY));
  credit_pass_answered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q && s4_op_q.kind == OP_CREDIT |-> s4_dec_q.rsp_valid &&
      s4_dec_q.rsp_op == RSP_CREDIT && !s4_dec_q.upd_en && !s4_dec_q.touch);
  grant_has_reservation_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q && s4_dec_q.grant && s4_op_q.is_core |-> s4_op_q.rsv_grant && s4_op_q.rsv_rsp);
  rsp_has_reservation_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q && s4_dec_q.rsp_valid && (s4_op_q.is_core || s4_op_q.is_io) |-> s4_op_q.rsv_rsp);
  alloc_has_free_mshr_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q && s4_dec_q.alloc |-> free_mshr_count_i != '0);
  wait_has_free_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q && s4_dec_q.wait_valid |-> free_wait_count_i != '0);
  fill_way_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q && s4_op_q.kind == OP_FILL |-> !s4_entry_q.valid);
  completion_hits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && (s3_op_q.kind == OP_SNPDONE || s3_op_q.kind == OP_GRANT) |-> s3_hit_q);
  grant_pass_reserved_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && (s3_op_q.kind == OP_GRANT || (s3_op_q.kind == OP_REQ && s3_op_q.replay))
      |-> s3_op_q.rsv);
  exclusive_single_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q && s4_dec_q.upd_en && s4_dec_q.upd_entry.valid && s4_dec_q.upd_entry.excl
      |-> $onehot(
      s4_dec_q.upd_entry.pres
  ));
  grant_writes_own_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q && s4_dec_q.grant && s4_op_q.is_core |-> (s4_dec_q.upd_entry.pres & s4_self_a) != '0);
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
  cmo_rsp_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmo_rsp_valid_o |-> cmo_rsp_o.op inside {RSP_COMP, RSP_RETRY, RSP_CREDIT});
  cmo_step_no_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q && s4_op_q.req.src == requester_t'(RequesterCmo) |-> !s4_dec_q.grant &&
      !s4_dec_q.needs_fill);
  cmo_by_way_resolved_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && s3_op_q.kind == OP_CMO |-> !s3_cmo_txn.by_way);
  for (genvar c = 0; c < Cfg.cores; c++) begin : gen_counter_a
    logic [GrantCountBits+1:0] grant_next_wide;
    logic [  RspCountBits+1:0] rsp_next_wide;
    assign grant_next_wide = (GrantCountBits + 2)'(grant_cnt_q[c]) +
        (GrantCountBits + 2)'(s4_rel_grant[c]) + (GrantCountBits + 2)'(ack_free_i[c]);
    assign rsp_next_wide = (RspCountBits + 2)'(rsp_cnt_q[c]) +
        (RspCountBits + 2)'(s4_rel_rsp[c]) + (RspCountBits + 2)'(rsp_pop_i[c]);
    grant_cnt_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_next_wide <= (GrantCountBits + 2)'(Cfg.grant_entries) +
        (GrantCountBits + 2)'(s1_rsv_grant[c]));
    rsp_cnt_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_next_wide <= (RspCountBits + 2)'(Cfg.rsp_slots) + (RspCountBits + 2)'(s1_rsv_rsp[c]));
    grant_reserve_ok_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s1_rsv_grant[c] |-> grant_cnt_q[c] != '0);
    rsp_reserve_ok_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) s1_rsv_rsp[c] |-> rsp_cnt_q[c] != '0);
  end

  // io
  logic [RspCountBits+1:0] io_rsp_next_wide;
  assign io_rsp_next_wide = (RspCountBits + 2)'(io_rsp_cnt_q) + (RspCountBits + 2)'(io_rel_rsp) +
      (RspCountBits + 2)'(io_rsp_pop_i);
  io_rsp_cnt_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      io_rsp_next_wide <= (RspCountBits + 2)'(Cfg.rsp_slots) + (RspCountBits + 2)'(io_rsv_rsp));
  io_rsp_reserve_ok_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) io_rsv_rsp |-> io_rsp_cnt_q != '0);
  io_takes_no_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid && s1_op.is_io |-> !s1_op.rsv_grant && !s1_op.is_core);
  io_write_never_granted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q && s4_op_q.kind == OP_IO_WRITE |-> !s4_dec_q.grant);
  io_fetch_only_io_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && s2_op_q.io_fetch |-> s2_op_q.kind == OP_IO_WRITE && s2_op_q.is_io);
  io_only_in_io_build_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid |-> (Cfg.io_enable != 0) || !s1_op.is_io);
`endif

endmodule
