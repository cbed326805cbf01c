module svl2_tagpipe_cmd #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgDefault,
    parameter int unsigned Bank = 0,
    parameter type pipe_op_t = logic,
    parameter type decision_t = logic,
    parameter type way_entry_t = logic,
    localparam int unsigned SetBits = svl2_pkg::idx_bits(Cfg.sets),
    localparam int unsigned WayBits = svl2_pkg::idx_bits(Cfg.ways),
    localparam int unsigned MshrBits = svl2_pkg::idx_bits(Cfg.mshrs),
    localparam int unsigned GrantBits = svl2_pkg::idx_bits(Cfg.grant_entries)
) (
    input logic clk_i,
    input logic rst_ni,

    // s3 data slot, for the ram command
    input logic                               s3_valid_i,
    input svl2_pkg::data_kind_e               s3_data_kind_i,
    input logic                 [SetBits-1:0] s3_set_i,
    input logic                 [WayBits-1:0] s3_way_i,
    input svl2_pkg::svl2_line_t               s3_line_i,

    // s4 op, its decision and the way it decided on
    input logic                               s4_valid_i,
    // s4 keeps the whole op, although replay, rsv, the snoop result and the way end in s3
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_op_t                           s4_op_i,
    input decision_t                          s4_dec_i,
    input way_entry_t                         s4_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 [WayBits-1:0] s4_way_i,
    input svl2_pkg::line_addr_t               s4_victim_line_i,
    input svl2_pkg::svl2_line_t               s4_line_i,

    // mshr unit
    input  logic                     [MshrBits-1:0] alloc_idx_i,
    output logic                                    mshr_cmd_valid_o,
    output svl2_pkg::svl2_mshr_cmd_t                mshr_cmd_o,

    // snoop unit
    input  logic                      [Cfg.cores-1:0][GrantBits-1:0] grant_free_idx_i,
    output svl2_pkg::svl2_snoop_cmd_t                                snoop_cmd_o,
    output logic                                                     grant_wr_valid_o,
    output logic                      [          1:0]                grant_wr_core_o,
    output logic                      [GrantBits-1:0]                grant_wr_entry_o,
    output svl2_pkg::line_addr_t                                     grant_wr_line_o,

    // data unit: the ram command a cycle ahead of the rest of the data command
    output logic                                   ram_valid_o,
    output logic                                   ram_write_o,
    output logic                     [SetBits-1:0] ram_set_o,
    output logic                     [WayBits-1:0] ram_way_o,
    output svl2_pkg::svl2_line_t                   ram_wdata_o,
    output logic                                   data_cmd_valid_o,
    output svl2_pkg::svl2_data_cmd_t               data_cmd_o,

    // write outcomes, maintenance step outcomes and events
    output logic                            wr_outcome_valid_o,
    output svl2_pkg::wr_outcome_e           wr_outcome_o,
    output logic                      [1:0] wr_outcome_core_o,
    output logic                            cmo_rsp_valid_o,
    output svl2_pkg::svl2_cmo_rsp_t         cmo_rsp_o,
    output logic                            miss_valid_o,
    output svl2_pkg::part_id_t              miss_part_o,
    output logic                            retry_valid_o,
    output svl2_pkg::part_id_t              retry_part_o,
    output svl2_pkg::requester_t            retry_src_o,
    output svl2_pkg::svl2_adm_event_t       adm_s4_o
);


  import svl2_pkg::*;

  localparam int unsigned CoreBits = 2;

  // maintenance step in s4
  /* verilator lint_off UNUSEDSIGNAL */
  svl2_cmo_txn_t s4_cmo_txn;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          s4_cmo;
  logic          s4_cmo_clean;
  logic          s4_cmo_keep;
  logic          s4_cmo_rsp;

  assign s4_cmo_txn = svl2_cmo_txn_t'(s4_op_i.req.txn);
  assign s4_cmo = s4_op_i.kind == OP_CMO;
  assign s4_cmo_clean = s4_cmo && s4_cmo_txn.op == CMO_CLEAN;
  assign s4_cmo_keep = s4_cmo_txn.op != CMO_INV;
  assign s4_cmo_rsp = s4_valid_i && s4_dec_i.rsp_valid &&
      s4_op_i.req.src == requester_t'(RequesterCmo);

  // mshr command
  logic       [ MshrBits-1:0] s4_mshr;
  logic       [Cfg.cores-1:0] s4_victim_targets;
  line_addr_t                 s4_line;

  assign s4_mshr = s4_dec_i.alloc ? alloc_idx_i : s4_op_i.mshr;
  assign s4_victim_targets = (s4_dec_i.victim_valid && !s4_cmo_clean) ? s4_entry_i.pres : '0;
  assign s4_line = (s4_op_i.kind == OP_SCRUB) ? s4_victim_line_i : s4_op_i.req.line;

  always_comb begin
    mshr_cmd_valid_o = s4_valid_i && (s4_dec_i.alloc || s4_dec_i.takeover || s4_dec_i.wait_valid ||
        s4_dec_i.done || s4_dec_i.deferred || s4_dec_i.replay_done);
    mshr_cmd_o = '0;
    mshr_cmd_o.alloc = s4_dec_i.alloc;
    mshr_cmd_o.takeover = s4_dec_i.takeover;
    mshr_cmd_o.mshr = MaxMshrIdBits'(s4_mshr);
    mshr_cmd_o.req = s4_op_i.req;
    mshr_cmd_o.way = 16'(s4_way_i);
    mshr_cmd_o.needs_fill = s4_dec_i.needs_fill;
    mshr_cmd_o.needs_snoop = s4_dec_i.needs_snoop;
    mshr_cmd_o.victim_valid = s4_dec_i.victim_valid;
    mshr_cmd_o.victim_line = s4_victim_line_i;
    mshr_cmd_o.victim_part = s4_entry_i.part;
    mshr_cmd_o.victim_needs_wbuf = s4_entry_i.dirty || s4_entry_i.excl;
    mshr_cmd_o.victim_dirty = s4_entry_i.dirty;
    mshr_cmd_o.victim_needs_snoop = (s4_entry_i.pres != '0);
    mshr_cmd_o.victim_pres = MaxCores'(s4_entry_i.pres);
    mshr_cmd_o.victim_excl = s4_entry_i.excl;
    if (!s4_dec_i.victim_valid) begin
      mshr_cmd_o.victim_line = '0;
      mshr_cmd_o.victim_part = '0;
      mshr_cmd_o.victim_needs_wbuf = 1'b0;
      mshr_cmd_o.victim_dirty = 1'b0;
      mshr_cmd_o.victim_needs_snoop = 1'b0;
      mshr_cmd_o.victim_pres = '0;
      mshr_cmd_o.victim_excl = 1'b0;
    end
    mshr_cmd_o.wait_valid = s4_dec_i.wait_valid;
    mshr_cmd_o.wait_kind = s4_dec_i.wait_kind;
    mshr_cmd_o.wait_holder = MaxMshrIdBits'(s4_dec_i.wait_holder);
    mshr_cmd_o.done = s4_dec_i.done;
    mshr_cmd_o.deferred = s4_dec_i.deferred;
    mshr_cmd_o.replay_done = s4_dec_i.replay_done;
    mshr_cmd_o.kind = s4_op_i.kind;

    // io write; its bytes stay in the io bridge until the install pass reads them
    mshr_cmd_o.io_write = (s4_op_i.kind == OP_IO_WRITE);
    mshr_cmd_o.io_install = s4_dec_i.io_install;
    mshr_cmd_o.io_base = s4_dec_i.io_base;

    // a maintenance transaction keeps its own line as the victim record; INV drops the data,
    // and CLEAN snoops through the request path and leaves the line in place
    if (s4_cmo && s4_dec_i.victim_valid) begin
      mshr_cmd_o.victim_needs_wbuf = s4_cmo_keep && (s4_entry_i.dirty || s4_entry_i.excl);
      mshr_cmd_o.victim_dirty = s4_cmo_keep && s4_entry_i.dirty;
      mshr_cmd_o.victim_excl = s4_cmo_keep && s4_entry_i.excl;
      mshr_cmd_o.victim_needs_snoop = (s4_victim_targets != '0);
      mshr_cmd_o.victim_pres = MaxCores'(s4_victim_targets);
    end
  end

  // maintenance step outcome
  always_comb begin
    cmo_rsp_valid_o = s4_cmo_rsp;
    cmo_rsp_o = '0;
    cmo_rsp_o.op = s4_dec_i.rsp_op;
    cmo_rsp_o.part = s4_op_i.req.part;
    cmo_rsp_o.cmo = s4_cmo_txn.op;
    cmo_rsp_o.line = s4_op_i.req.line;
  end

  // snoop command
  always_comb begin
    snoop_cmd_o = '0;
    snoop_cmd_o.valid = s4_valid_i && ((s4_dec_i.needs_snoop && s4_dec_i.snoop_targets != '0) ||
        s4_victim_targets != '0);
    snoop_cmd_o.mshr = MaxMshrIdBits'(s4_mshr);
    snoop_cmd_o.line = s4_op_i.req.line;
    snoop_cmd_o.op = s4_dec_i.snoop_op;
    snoop_cmd_o.targets = MaxCores'(s4_dec_i.needs_snoop ? s4_dec_i.snoop_targets : '0);
    snoop_cmd_o.victim_valid = (s4_victim_targets != '0);
    snoop_cmd_o.victim_line = (s4_victim_targets != '0) ? s4_victim_line_i : '0;
    snoop_cmd_o.victim_targets = MaxCores'(s4_victim_targets);
  end

  // grant entry: the snoop unit's lowest free entry, which the reservation guarantees
  logic [GrantBits-1:0] s4_grant_entry;

  always_comb begin
    s4_grant_entry = '0;
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      if (s4_op_i.core == CoreBits'(c)) begin
        s4_grant_entry = grant_free_idx_i[c];
      end
    end
  end

  assign grant_wr_valid_o = s4_valid_i && s4_dec_i.grant && s4_op_i.is_core;
  assign grant_wr_core_o = s4_op_i.core;
  assign grant_wr_entry_o = s4_grant_entry;
  assign grant_wr_line_o = s4_op_i.req.line;

  // ram command from s3, so that the data unit registers it into the ram pins at the edge into
  // s4 and the ram still works at the end of s4
  assign ram_valid_o = s3_valid_i && (s3_data_kind_i != DATA_NONE);
  assign ram_write_o = (s3_data_kind_i == DATA_WRITE) || (s3_data_kind_i == DATA_WRITE_FWD);
  assign ram_set_o = s3_set_i;
  assign ram_way_o = s3_way_i;
  assign ram_wdata_o = s3_line_i;

  // data command
  always_comb begin
    data_cmd_valid_o = s4_valid_i &&
        (s4_dec_i.data_kind != DATA_NONE || (s4_dec_i.rsp_valid && !s4_cmo_rsp));
    data_cmd_o = '0;
    data_cmd_o.kind = s4_dec_i.data_kind;
    data_cmd_o.set = 16'(s4_op_i.set);
    data_cmd_o.way = 16'(s4_way_i);
    data_cmd_o.line = s4_line;
    data_cmd_o.wdata = s4_line_i;
    data_cmd_o.rsp_valid = s4_dec_i.rsp_valid && !s4_cmo_rsp;
    data_cmd_o.rsp_dest = s4_op_i.req.src;
    data_cmd_o.rsp.op = s4_dec_i.rsp_op;
    data_cmd_o.rsp.txn = s4_op_i.req.txn;
    data_cmd_o.rsp.grant.bank = 1'(Bank);
    data_cmd_o.rsp.grant.entry = MaxGrantIdBits'(s4_grant_entry);
    data_cmd_o.rsp.part = s4_op_i.req.part;
    data_cmd_o.rsp.has_data = s4_dec_i.rsp_has_data;
    data_cmd_o.wbuf_valid = (s4_op_i.kind == OP_VREAD);
    data_cmd_o.wbuf = s4_op_i.wbuf;
    data_cmd_o.io_base_valid = s4_dec_i.io_base;
    data_cmd_o.io_base_mshr = MaxMshrIdBits'(s4_mshr);
  end

  // outcomes and events
  assign wr_outcome_valid_o = s4_valid_i && s4_dec_i.wr_valid;
  assign wr_outcome_o = s4_dec_i.wr_outcome;
  assign wr_outcome_core_o = s4_op_i.core;

  assign miss_valid_o = s4_valid_i && (s4_dec_i.alloc || s4_dec_i.takeover) && s4_dec_i.needs_fill;
  assign miss_part_o = s4_op_i.req.part;
  assign retry_valid_o = s4_valid_i && s4_dec_i.rsp_valid && s4_dec_i.rsp_op == RSP_RETRY;
  assign retry_part_o = s4_op_i.req.part;
  assign retry_src_o = s4_op_i.req.src;

  // admission event for the credit, quota and token units
  always_comb begin
    adm_s4_o = '0;
    if (s4_valid_i) begin
      adm_s4_o.credited = s4_op_i.credited;
      adm_s4_o.alloc = s4_dec_i.alloc;
      adm_s4_o.takeover = s4_dec_i.takeover;
      adm_s4_o.wait_entry = s4_dec_i.wait_valid;
      adm_s4_o.fill = (s4_dec_i.alloc || s4_dec_i.takeover) && s4_dec_i.needs_fill;
      adm_s4_o.done = s4_dec_i.done;
      adm_s4_o.no_token = s4_op_i.credited && !credit_needs_token(s4_op_i.req.src);
      adm_s4_o.mshr = MaxMshrIdBits'(s4_mshr);
      adm_s4_o.part = s4_op_i.req.part;
    end
  end

`ifndef SYNTHESIS
  // the data command of s4 is the ram command of s3 a cycle later
  logic                     ram_valid_a;
  logic                     ram_write_a;
  logic       [SetBits-1:0] ram_set_a;
  logic       [WayBits-1:0] ram_way_a;
  svl2_line_t               ram_wdata_a;
  logic                     s4_data_a;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_valid_a <= 1'b0;
    end else begin
      ram_valid_a <= ram_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin
    ram_write_a <= ram_write_o;
    ram_set_a   <= ram_set_o;
    ram_way_a   <= ram_way_o;
    ram_wdata_a <= ram_wdata_o;
  end

  assign s4_data_a = s4_valid_i && (s4_dec_i.data_kind != DATA_NONE);

  ram_cmd_is_s4_cmd_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_valid_a == s4_data_a);
  ram_cmd_fields_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_data_a |-> (ram_write_a == (s4_dec_i.data_kind != DATA_READ)) &&
      (ram_set_a == s4_op_i.set) && (ram_way_a == s4_way_i) && (ram_wdata_a == s4_line_i));

  logic [Cfg.cores-1:0] s4_self_a;
  always_comb begin
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      s4_self_a[c] = s4_op_i.is_core && (s4_op_i.core == CoreBits'(c));
    end
  end

  credited_never_retried_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_i && s4_op_i.credited |-> !(s4_dec_i.rsp_valid && s4_dec_i.rsp_op == RSP_RETRY));
  credit_pass_answered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_i && s4_op_i.kind == OP_CREDIT |-> s4_dec_i.rsp_valid &&
      s4_dec_i.rsp_op == RSP_CREDIT && !s4_dec_i.upd_en && !s4_dec_i.touch);
  grant_has_reservation_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_i && s4_dec_i.grant && s4_op_i.is_core |-> s4_op_i.rsv_grant && s4_op_i.rsv_rsp);
  rsp_has_reservation_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_i && s4_dec_i.rsp_valid && (s4_op_i.is_core || s4_op_i.is_io) |-> s4_op_i.rsv_rsp);
  fill_way_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_i && s4_op_i.kind == OP_FILL |-> !s4_entry_i.valid);
  exclusive_single_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_i && s4_dec_i.upd_en && s4_dec_i.upd_entry.valid && s4_dec_i.upd_entry.excl
      |-> $onehot(
      s4_dec_i.upd_entry.pres
  ));
  grant_writes_own_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_i && s4_dec_i.grant && s4_op_i.is_core |-> (s4_dec_i.upd_entry.pres & s4_self_a) != '0);

  // maintenance steps
  cmo_rsp_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmo_rsp_valid_o |-> cmo_rsp_o.op inside {RSP_COMP, RSP_RETRY, RSP_CREDIT});
  cmo_step_no_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_i && s4_op_i.req.src == requester_t'(RequesterCmo) |-> !s4_dec_i.grant &&
      !s4_dec_i.needs_fill);

  // io
  io_write_never_granted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_i && s4_op_i.kind == OP_IO_WRITE |-> !s4_dec_i.grant);
`endif

endmodule
