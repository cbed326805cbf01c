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
    // the sets of s1 to s3, registered, for the port's pick and the mshr unit's offer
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
    input  logic                     [    Cfg.mshrs-1:0] mshr_closed_i,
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

    // data unit: ram command from s3, the rest of the data command from s4
    output logic                                   ram_valid_o,
    output logic                                   ram_write_o,
    output logic                     [SetBits-1:0] ram_set_o,
    output logic                     [WayBits-1:0] ram_way_o,
    output svl2_pkg::svl2_line_t                   ram_wdata_o,
    output logic                                   data_cmd_valid_o,
    output svl2_pkg::svl2_data_cmd_t               data_cmd_o,
    input  logic                                   scrub_valid_i,
    input  logic                     [SetBits-1:0] scrub_set_i,
    input  logic                     [WayBits-1:0] scrub_way_i,
    input  svl2_pkg::svl2_line_t                   scrub_line_i,
    output logic                                   scrub_ready_o,
    output logic                                   scrub_check_o,
    input  logic                                   scrub_cancel_i,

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

    // mshr line data, read in s1 and returned in s3
    output logic                                mshr_line_rd_o,
    output logic                 [MshrBits-1:0] mshr_line_rd_mshr_o,
    input  svl2_pkg::svl2_line_t                mshr_line_i,

    // io: response slot, the bytes of an io write read back from the bridge for the offered
    // mshr pass and registered there into s2, and the mshr's staging of old lines
    output logic                                           io_rsp_ok_o,
    input  logic                                           io_rsp_pop_i,
    output svl2_pkg::txn_id_t                              io_fetch_txn_o,
    input  svl2_pkg::svl2_line_t                           io_fetch_line_i,
    input  logic                 [svl2_pkg::LineBytes-1:0] io_fetch_strb_i,
    input  logic                                           io_base_busy_i
);


  import svl2_pkg::*;

  localparam int unsigned BankBits = bank_bits(Cfg.banks);
  localparam int unsigned TagBits = tag_bits(Cfg.pa_bits, Cfg.banks, Cfg.sets);
  localparam int unsigned PlruBits = Cfg.ways - 1;
  localparam int unsigned CoreBits = 2;
  localparam int unsigned PartBits = idx_bits(Cfg.partitions);
  // s1 to s4, the stages that hold a set
  localparam int unsigned Stages = 4;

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
    logic                     fill_err;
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

  logic                                    init_done_q;
  logic       [  SetBits-1:0]              walk_set_q;

  logic                                    s1_valid_q;
  pipe_op_t                                s1_op_q;
  svl2_line_t                              s1_line_q;
  logic       [LineBytes-1:0]              s1_strb_q;
  logic                                    s2_valid_q;
  pipe_op_t                                s2_op_q;
  svl2_line_t                              s2_line_q;
  logic       [LineBytes-1:0]              s2_strb_q;
  logic       [LineBytes-1:0]              s3_strb_q;
  logic                                    s3_valid_q;
  pipe_op_t                                s3_op_q;
  svl2_line_t                              s3_line_q;
  tag_row_t                                s3_row_q;
  logic                                    s3_hit_q;
  logic       [  WayBits-1:0]              s3_way_q;
  way_entry_t                              s3_entry_q;
  logic                                    s3_victim_ok_q;
  logic                                    s3_pin_any_q;
  logic       [ MshrBits-1:0]              s3_pin_holder_q;
  logic                                    s4_valid_q;
  pipe_op_t                                s4_op_q;
  svl2_line_t                              s4_line_q;
  logic       [  WayBits-1:0]              s4_way_q;
  way_entry_t                              s4_entry_q;
  decision_t                               s4_dec_q;

  // input arbiter, one cycle ahead of s1
  logic       [Cfg.cores-1:0]              grant_ok;
  logic       [Cfg.cores-1:0]              rsp_ok;
  logic                                    io_rsp_ok;
  logic       [   Stages-1:0]              stage_hold;
  logic       [   Stages-1:0][SetBits-1:0] stage_set;
  logic                                    choice_valid;
  pipe_op_t                                choice_op;
  svl2_line_t                              choice_line;
  logic       [LineBytes-1:0]              choice_strb;

  // a credit pass holds no set
  assign stage_hold = {
    s4_valid_q && s4_op_q.kind != OP_CREDIT,
    s3_valid_q && s3_op_q.kind != OP_CREDIT,
    s2_valid_q && s2_op_q.kind != OP_CREDIT,
    s1_valid_q && s1_op_q.kind != OP_CREDIT
  };
  assign stage_set = {s4_op_q.set, s3_op_q.set, s2_op_q.set, s1_op_q.set};

  // Partial io writes are kept out of s1 while the old line of an earlier one is on its way to
  // the mshr unit, whose staging holds one old line and cannot refuse it. A replayed io write
  // counts as partial because its strobes are read only in s2. The window starts at the choice,
  // a cycle ahead of s1, and covers s1 to d2.
  localparam int unsigned BaseWindow = 7;

  logic                  io_base_hold;
  logic [BaseWindow-1:0] io_base_window_q;
  logic                  port_io_partial;
  logic                  mshr_io_replay;
  logic                  port_op_offer;
  logic                  mshr_op_offer;
  logic                  arb_port_ready;

  assign io_base_hold = (io_base_window_q != '0) || io_base_busy_i;
  assign port_io_partial = (Cfg.io_enable != 0) &&
      (port_op_i.req.src == requester_t'(RequesterIo)) && (port_op_i.req.op == REQ_IO_WRITE) &&
      (port_op_i.strb != '1);
  assign mshr_io_replay = (Cfg.io_enable != 0) && (mshr_op_i.kind == OP_REQ) &&
      (mshr_op_i.req.src == requester_t'(RequesterIo)) && (mshr_op_i.req.op == REQ_IO_WRITE);
  assign port_op_offer = port_op_valid_i && !(io_base_hold && port_io_partial);
  assign mshr_op_offer = mshr_op_valid_i && !(io_base_hold && mshr_io_replay);

  // the port takes its op when ready is high, so a held partial io write also lowers ready
  assign port_op_ready_o = arb_port_ready && !(io_base_hold && port_io_partial);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_base_window_q <= '0;
    end else begin
      io_base_window_q <= {
        io_base_window_q[BaseWindow-2:0], choice_valid && choice_op.kind == OP_IO_WRITE && !choice_op.io_full
      };
    end
  end

  svl2_tagpipe_arb #(
      .Cfg      (Cfg),
      .Bank     (Bank),
      .pipe_op_t(pipe_op_t)
  ) u_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_q),
      .port_op_valid_i (port_op_offer),
      .port_op_i       (port_op_i),
      .port_op_ready_o (arb_port_ready),
      .mshr_op_valid_i (mshr_op_offer),
      .mshr_op_i       (mshr_op_i),
      .mshr_op_ready_o (mshr_op_ready_o),
      .cmo_step_valid_i(cmo_step_valid_i),
      .cmo_step_i      (cmo_step_i),
      .cmo_step_ready_o(cmo_step_ready_o),
      .credit_valid_i  (credit_valid_i),
      .credit_part_i   (credit_part_i),
      .credit_src_i    (credit_src_i),
      .credit_ready_o  (credit_ready_o),
      .credit_requeue_o(credit_requeue_o),
      .scrub_valid_i   (scrub_valid_i),
      .scrub_set_i     (scrub_set_i),
      .scrub_way_i     (scrub_way_i),
      .scrub_line_i    (scrub_line_i),
      .scrub_ready_o   (scrub_ready_o),
      .grant_ok_i      (grant_ok),
      .rsp_ok_i        (rsp_ok),
      .io_rsp_ok_i     (io_rsp_ok),
      .stage_hold_i    (stage_hold),
      .stage_set_i     (stage_set),
      .choice_valid_o  (choice_valid),
      .choice_op_o     (choice_op),
      .choice_line_o   (choice_line),
      .choice_strb_o   (choice_strb)
  );

  always_comb begin
    stage_set_valid_o = stage_hold[Stages-2:0];
    stage_set_o = '0;
    for (int unsigned s = 0; s < Stages - 1; s++) begin
      stage_set_o[s] = 16'(stage_set[s]);
    end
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
  //
  // every macro pin comes from a flop in the wrapper, so the read address is the choice and the
  // row of s4 is built in s3. The row is written at the end of s4 as before, and the op chosen
  // in that cycle reads it a cycle later.
  logic     [$bits(tag_row_t)-1:0] ram_rd_data;
  logic                            ram_wr_en;
  logic     [         SetBits-1:0] ram_wr_addr;
  tag_row_t                        ram_wr_row;
  tag_row_t                        s3_new_row;

  svl2_sram_1r1w #(
      .Depth   (Cfg.sets),
      .Width   ($bits(tag_row_t)),
      .PinFlops(1'b1)
  ) u_tag_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (choice_valid),
      .rd_addr_i(choice_op.set),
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
  logic     [PlruBits-1:0] s3_touch_plru;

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
      .touch_plru_i  (s3_row_q.plru),
      .touch_way_i   (s3_way_q),
      .touch_plru_o  (s3_touch_plru),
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

  // the bridge registers the slot named by the op in s1, so its line is ready in s2; only mshr
  // passes read it
  assign io_fetch_txn_o = s1_op_q.req.txn;

  // the completion pass of an io write merges the bridge's bytes over the mshr line in s3
  logic s2_io_merge;
  logic s3_io_merge;
  logic s3_mshr_line;

  assign s2_io_merge = s2_op_q.is_io && (s2_op_q.req.op == REQ_IO_WRITE) &&
      (s2_op_q.kind == OP_FILL || s2_op_q.kind == OP_SNPDONE);
  assign s3_io_merge = s3_op_q.is_io && (s3_op_q.req.op == REQ_IO_WRITE) &&
      (s3_op_q.kind == OP_FILL || s3_op_q.kind == OP_SNPDONE);
  assign s3_mshr_line = (s3_op_q.kind == OP_FILL || s3_op_q.kind == OP_SNPDONE);

  // The mshr line ram poisons only the beat that carried the error, so a fill with an error
  // on either beat is poisoned whole here, before the io bytes are merged.
  svl2_line_t s3_fill_line;

  always_comb begin
    s3_fill_line = mshr_line_i;
    if (s3_op_q.kind == OP_FILL && s3_op_q.fill_err) begin
      s3_fill_line.poison = '1;
    end
  end

  // the line of s3, which the data ram pins take at the edge into s4
  svl2_line_t s3_line;

  always_comb begin
    if (s3_io_merge) begin
      s3_line = io_merge(s3_line_q.data, s3_strb_q, s3_fill_line);
    end else if (s3_mshr_line) begin
      s3_line = s3_fill_line;
    end else begin
      s3_line = s3_line_q;
    end
  end

  // the line ram registers its pins, so the pass reads its line from s1
  assign mshr_line_rd_o = s1_valid_q && (s1_op_q.kind == OP_FILL || s1_op_q.kind == OP_SNPDONE);
  assign mshr_line_rd_mshr_o = s1_op_q.mshr;

  // Written bytes come from the bridge and the rest from the mshr line. A word keeps the
  // mshr line's poison unless every byte of it was written.
  function automatic svl2_line_t io_merge(line_data_t written, logic [LineBytes-1:0] strb,
                                          svl2_line_t held);
    svl2_line_t merged;
    for (int unsigned k = 0; k < LineBytes; k++) begin
      merged.data[8*k+:8] = strb[k] ? written[8*k+:8] : held.data[8*k+:8];
    end
    for (int unsigned w = 0; w < WordsPerLine; w++) begin
      merged.poison[w] = (&strb[8*w+:8]) ? 1'b0 : held.poison[w];
    end
    return merged;
  endfunction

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
  // the refusal for retry pressure is read only by the coverage points
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       s3_gate;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [Cfg.cores-1:0] s3_self;
  way_entry_t                 s3_new_entry;
  logic                       s3_upd_install;
  logic                       s3_upd_valid;
  logic                       s3_upd_dirty;
  logic                       s3_upd_excl;
  logic       [Cfg.cores-1:0] s3_upd_pres;
  decision_t                  s3_dec;
  data_kind_e                 s3_data_kind;

  assign lock_line_o = s3_op_q.req.line;
  assign s3_self = core_mask(s3_op_q.is_core, s3_op_q.core);

  // only the op of the txn encoding is read past s2
  /* verilator lint_off UNUSEDSIGNAL */
  svl2_cmo_txn_t s3_cmo_txn;
  /* verilator lint_on UNUSEDSIGNAL */
  assign s3_cmo_txn = svl2_cmo_txn_t'(s3_op_q.req.txn);

  svl2_tagpipe_admit #(
      .Cfg      (Cfg),
      .pipe_op_t(pipe_op_t)
  ) u_admit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s3_valid_i       (s3_valid_q),
      .s3_op_i          (s3_op_q),
      .s3_hit_i         (s3_hit_q),
      .s4_valid_i       (s4_valid_q),
      .s4_credited_i    (s4_op_q.credited),
      .s4_alloc_i       (s4_dec_q.alloc),
      .s4_wait_i        (s4_dec_q.wait_valid),
      .free_mshr_count_i(free_mshr_count_i),
      .free_wait_count_i(free_wait_count_i),
      .rsv_mshr_count_i (rsv_mshr_count_i),
      .rsv_wait_count_i (rsv_wait_count_i),
      .part_admit_i     (part_admit_i),
      .token_ok_i       (token_ok_i),
      .retry_gate_i     (retry_gate_i),
      .wait_hold_i      (wait_hold_i),
      .gate_o           (s3_gate),
      .mshr_free_o      (s3_mshr_free),
      .wait_free_o      (s3_wait_free),
      .part_ok_o        (s3_part_ok),
      .token_ok_o       (s3_token_ok),
      .adm_s3_o         (adm_s3_o)
  );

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
      .own_closed_i   (mshr_closed_i[s3_op_q.mshr]),
      .snp_pending_i  (snp_pending_i),
      .mshr_free_i    (s3_mshr_free),
      .wait_free_i    (s3_wait_free),
      .part_ok_i      (s3_part_ok),
      .token_ok_i     (s3_token_ok),
      .rsp_valid_o    (s3_dec.rsp_valid),
      .rsp_op_o       (s3_dec.rsp_op),
      .rsp_has_data_o (s3_dec.rsp_has_data),
      .grant_o        (s3_dec.grant),
      .data_kind_o    (s3_data_kind),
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

  // s3: a scrub whose line was written after its choice is dropped
  assign scrub_check_o = s3_valid_q && (s3_op_q.kind == OP_SCRUB);
  assign s3_dec.data_kind = (scrub_check_o && scrub_cancel_i) ? DATA_NONE : s3_data_kind;

  // s3: row for s4 to write
  always_comb begin
    s3_new_row = s3_row_q;
    if (s3_dec.upd_en) begin
      s3_new_row.ways[s3_way_q] = s3_new_entry;
    end
    if (s3_dec.touch) begin
      s3_new_row.plru = s3_touch_plru;
    end
  end

  assign ram_wr_en   = !init_done_q || (s3_valid_q && (s3_dec.upd_en || s3_dec.touch));
  assign ram_wr_addr = init_done_q ? s3_op_q.set : walk_set_q;
  assign ram_wr_row  = init_done_q ? s3_new_row : '0;

  // pipe registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s1_op_q <= '0;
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
      s1_valid_q <= choice_valid;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      if (choice_valid) begin
        s1_op_q <= choice_op;
      end
      if (s1_valid_q) begin
        s2_op_q <= s1_op_q;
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
    if (choice_valid) begin
      s1_line_q <= choice_line;
    end
    if (s1_valid_q) begin
      s2_line_q <= s1_line_q;
    end
    if (s2_valid_q) begin
      s3_line_q <= (s2_op_q.io_fetch || s2_io_merge) ? io_fetch_line_i : s2_line_q;
      s3_row_q  <= s2_row;
    end
    if (s3_valid_q) begin
      s4_line_q <= s3_line;
    end
  end

  // io write strobes
  always_ff @(posedge clk_i) begin
    if (choice_valid) begin
      s1_strb_q <= choice_strb;
    end
    if (s1_valid_q) begin
      s2_strb_q <= s1_strb_q;
    end
    if (s2_valid_q) begin
      s3_strb_q <= (s2_op_q.io_fetch || s2_io_merge) ? io_fetch_strb_i : s2_strb_q;
    end
  end

  // s4: commands
  line_addr_t s4_victim_line;

  assign s4_victim_line = make_line(s4_entry_q.tag, s4_op_q.set);

  svl2_tagpipe_cmd #(
      .Cfg        (Cfg),
      .Bank       (Bank),
      .pipe_op_t  (pipe_op_t),
      .decision_t (decision_t),
      .way_entry_t(way_entry_t)
  ) u_cmd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s3_valid_i        (s3_valid_q),
      .s3_data_kind_i    (s3_dec.data_kind),
      .s3_set_i          (s3_op_q.set),
      .s3_way_i          (s3_way_q),
      .s3_line_i         (s3_line),
      .s4_valid_i        (s4_valid_q),
      .s4_op_i           (s4_op_q),
      .s4_dec_i          (s4_dec_q),
      .s4_entry_i        (s4_entry_q),
      .s4_way_i          (s4_way_q),
      .s4_victim_line_i  (s4_victim_line),
      .s4_line_i         (s4_line_q),
      .alloc_idx_i       (alloc_idx_i),
      .mshr_cmd_valid_o  (mshr_cmd_valid_o),
      .mshr_cmd_o        (mshr_cmd_o),
      .grant_free_idx_i  (grant_free_idx_i),
      .snoop_cmd_o       (snoop_cmd_o),
      .grant_wr_valid_o  (grant_wr_valid_o),
      .grant_wr_core_o   (grant_wr_core_o),
      .grant_wr_entry_o  (grant_wr_entry_o),
      .grant_wr_line_o   (grant_wr_line_o),
      .ram_valid_o       (ram_valid_o),
      .ram_write_o       (ram_write_o),
      .ram_set_o         (ram_set_o),
      .ram_way_o         (ram_way_o),
      .ram_wdata_o       (ram_wdata_o),
      .data_cmd_valid_o  (data_cmd_valid_o),
      .data_cmd_o        (data_cmd_o),
      .wr_outcome_valid_o(wr_outcome_valid_o),
      .wr_outcome_o      (wr_outcome_o),
      .wr_outcome_core_o (wr_outcome_core_o),
      .cmo_rsp_valid_o   (cmo_rsp_valid_o),
      .cmo_rsp_o         (cmo_rsp_o),
      .miss_valid_o      (miss_valid_o),
      .miss_part_o       (miss_part_o),
      .retry_valid_o     (retry_valid_o),
      .retry_part_o      (retry_part_o),
      .retry_src_o       (retry_src_o),
      .adm_s4_o          (adm_s4_o)
  );

  // grant entries and response slots
  svl2_tagpipe_slots #(
      .Cfg      (Cfg),
      .pipe_op_t(pipe_op_t)
  ) u_slots (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .s1_valid_i  (choice_valid),
      .s1_op_i     (choice_op),
      .s4_valid_i  (s4_valid_q),
      .s4_op_i     (s4_op_q),
      .s4_grant_i  (s4_dec_q.grant),
      .s4_rsp_i    (s4_dec_q.rsp_valid),
      .ack_free_i  (ack_free_i),
      .rsp_pop_i   (rsp_pop_i),
      .io_rsp_pop_i(io_rsp_pop_i),
      .grant_ok_o  (grant_ok),
      .rsp_ok_o    (rsp_ok),
      .io_rsp_ok_o (io_rsp_ok)
  );

  assign grant_ok_o  = grant_ok;
  assign rsp_ok_o    = rsp_ok;
  assign io_rsp_ok_o = io_rsp_ok;

`ifndef SYNTHESIS
  // the op in s4 was in s3 when the op now in s1 was chosen, so s1 to s4 hold distinct sets
  for (genvar i = 0; i < Stages; i++) begin : gen_set_a
    for (genvar j = i + 1; j < Stages; j++) begin : gen_pair
      one_op_per_set_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(stage_hold[i] && stage_hold[j] && stage_set[i] == stage_set[j]));
    end
  end
  completion_hits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && (s3_op_q.kind == OP_SNPDONE || s3_op_q.kind == OP_GRANT) |-> s3_hit_q);
  grant_pass_reserved_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && (s3_op_q.kind == OP_GRANT || (s3_op_q.kind == OP_REQ && s3_op_q.replay))
      |-> s3_op_q.rsv);
  cmo_by_way_resolved_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && s3_op_q.kind == OP_CMO |-> !s3_cmo_txn.by_way);
  io_fetch_only_io_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && s2_op_q.io_fetch |-> s2_op_q.kind == OP_IO_WRITE && s2_op_q.is_io);
`endif

endmodule
