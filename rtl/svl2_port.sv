module svl2_port #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgDefault,
    parameter type req_t = svl2_pkg::svl2_req_t,
    parameter type rsp_t = svl2_pkg::svl2_rsp_t,
    parameter type snp_t = svl2_pkg::svl2_snp_t,
    parameter type snprsp_t = svl2_pkg::svl2_snprsp_t,
    parameter type ack_t = svl2_pkg::svl2_ack_t
) (
    input logic clk_i,
    input logic rst_ni,

    // both banks have finished their invalidation walk
    input logic init_done_i,

    // register file, index = core, then io
    input svl2_pkg::part_id_t [Cfg.cores:0]      port_part_i,
    input logic               [Cfg.cores:0][3:0] port_weight_i,

    // core links, index = core
    input  logic    [Cfg.cores-1:0] core_req_valid_i,
    input  req_t    [Cfg.cores-1:0] core_req_i,
    output logic    [Cfg.cores-1:0] core_req_rd_credit_o,
    output logic    [Cfg.cores-1:0] core_req_wr_credit_o,
    output logic    [Cfg.cores-1:0] core_rsp_valid_o,
    output rsp_t    [Cfg.cores-1:0] core_rsp_o,
    input  logic    [Cfg.cores-1:0] core_rsp_credit_i,
    output logic    [Cfg.cores-1:0] core_snp_valid_o,
    output snp_t    [Cfg.cores-1:0] core_snp_o,
    input  logic    [Cfg.cores-1:0] core_snp_credit_i,
    input  logic    [Cfg.cores-1:0] core_snprsp_valid_i,
    input  snprsp_t [Cfg.cores-1:0] core_snprsp_i,
    output logic    [Cfg.cores-1:0] core_snprsp_credit_o,
    input  logic    [Cfg.cores-1:0] core_ack_valid_i,
    input  ack_t    [Cfg.cores-1:0] core_ack_i,
    output logic    [Cfg.cores-1:0] core_ack_credit_o,

    // io slave, held idle in the cpu build
    input  logic [  3:0] s_axi_awid_i,
    input  logic [ 39:0] s_axi_awaddr_i,
    input  logic [  7:0] s_axi_awlen_i,
    input  logic [  2:0] s_axi_awsize_i,
    input  logic [  1:0] s_axi_awburst_i,
    input  logic         s_axi_awlock_i,
    input  logic         s_axi_awvalid_i,
    output logic         s_axi_awready_o,
    input  logic [127:0] s_axi_wdata_i,
    input  logic [ 15:0] s_axi_wstrb_i,
    input  logic         s_axi_wlast_i,
    input  logic         s_axi_wvalid_i,
    output logic         s_axi_wready_o,
    output logic [  3:0] s_axi_bid_o,
    output logic [  1:0] s_axi_bresp_o,
    output logic         s_axi_bvalid_o,
    input  logic         s_axi_bready_i,
    input  logic [  3:0] s_axi_arid_i,
    input  logic [ 39:0] s_axi_araddr_i,
    input  logic [  7:0] s_axi_arlen_i,
    input  logic [  2:0] s_axi_arsize_i,
    input  logic [  1:0] s_axi_arburst_i,
    input  logic         s_axi_arlock_i,
    input  logic         s_axi_arvalid_i,
    output logic         s_axi_arready_o,
    output logic [  3:0] s_axi_rid_o,
    output logic [127:0] s_axi_rdata_o,
    output logic [  1:0] s_axi_rresp_o,
    output logic         s_axi_rlast_o,
    output logic         s_axi_rvalid_o,
    input  logic         s_axi_rready_i,

    // bank side, index = bank
    output logic [Cfg.banks-1:0] bank_op_valid_o,
    output svl2_pkg::svl2_port_op_t [Cfg.banks-1:0] bank_op_o,
    input logic [Cfg.banks-1:0] bank_op_ready_i,
    input logic [Cfg.banks-1:0][2:0] bank_busy_set_valid_i,
    input logic [Cfg.banks-1:0][2:0][15:0] bank_busy_set_i,
    input logic [Cfg.banks-1:0][Cfg.cores-1:0] bank_grant_ok_i,
    input logic [Cfg.banks-1:0][Cfg.cores-1:0] bank_rsp_ok_i,
    input logic [Cfg.banks-1:0] bank_wr_outcome_valid_i,
    input svl2_pkg::wr_outcome_e [Cfg.banks-1:0] bank_wr_outcome_i,
    input logic [Cfg.banks-1:0][1:0] bank_wr_outcome_core_i,
    input logic [Cfg.banks-1:0][Cfg.cores-1:0] bank_snprsp_seen_i,
    input logic [Cfg.banks-1:0][Cfg.cores-1:0] bank_rsp_valid_i,
    input svl2_pkg::svl2_rsp_msg_t [Cfg.banks-1:0][Cfg.cores-1:0] bank_rsp_i,
    output logic [Cfg.banks-1:0][Cfg.cores-1:0] bank_rsp_pop_o,
    input logic [Cfg.banks-1:0][Cfg.cores-1:0] bank_snp_valid_i,
    input snp_t [Cfg.banks-1:0][Cfg.cores-1:0] bank_snp_i,
    output logic [Cfg.banks-1:0][Cfg.cores-1:0] bank_snp_pop_o,
    input logic [Cfg.banks-1:0] bank_victim_next_i,
    output logic [Cfg.banks-1:0] bank_snprsp_valid_o,
    output svl2_pkg::svl2_snprsp_msg_t [Cfg.banks-1:0] bank_snprsp_o,
    output logic [Cfg.banks-1:0] bank_ack_valid_o,
    output logic [Cfg.banks-1:0][1:0] bank_ack_core_o,
    output logic [Cfg.banks-1:0][svl2_pkg::MaxGrantIdBits-1:0] bank_ack_entry_o,

    // io
    input  logic                    [Cfg.banks-1:0]                          bank_io_rsp_ok_i,
    input  logic                    [Cfg.banks-1:0]                          bank_io_rsp_valid_i,
    input  svl2_pkg::svl2_rsp_msg_t [Cfg.banks-1:0]                          bank_io_rsp_i,
    output logic                    [Cfg.banks-1:0]                          bank_io_rsp_pop_o,
    input  svl2_pkg::txn_id_t       [Cfg.banks-1:0]                          bank_io_fetch_txn_i,
    output svl2_pkg::svl2_line_t    [Cfg.banks-1:0]                          bank_io_fetch_line_o,
    output logic                    [Cfg.banks-1:0][svl2_pkg::LineBytes-1:0] bank_io_fetch_strb_o
);

  import svl2_pkg::*;

  localparam int unsigned Cores = Cfg.cores;
  localparam int unsigned Banks = Cfg.banks;

  // core links
  logic [Cores-1:0][Banks-1:0] link_rd_valid;
  svl2_bank_req_t [Cores-1:0][Banks-1:0] link_rd_req;
  logic [Cores-1:0][Banks-1:0] link_rd_next_valid;
  svl2_bank_req_t [Cores-1:0][Banks-1:0] link_rd_next;
  logic [Cores-1:0][Banks-1:0] link_rd_pop;
  logic [Cores-1:0][Banks-1:0] link_wr_valid;
  svl2_port_op_t [Cores-1:0][Banks-1:0] link_wr_op;
  logic [Cores-1:0][Banks-1:0] link_wr_issue;
  logic [Cores-1:0][Banks-1:0] link_wr_outcome_valid;
  wr_outcome_e [Cores-1:0][Banks-1:0] link_wr_outcome;
  logic [Cores-1:0][Banks-1:0] link_snprsp_seen;
  logic [Cores-1:0][Banks-1:0] link_rsp_valid;
  svl2_rsp_msg_t [Cores-1:0][Banks-1:0] link_rsp;
  logic [Cores-1:0][Banks-1:0] link_rsp_pop;
  logic [Cores-1:0][Banks-1:0] link_snp_valid;
  snp_t [Cores-1:0][Banks-1:0] link_snp;
  logic [Cores-1:0][Banks-1:0] link_snp_pop;
  logic [Cores-1:0] snprsp_head_valid;
  svl2_snprsp_msg_t [Cores-1:0] snprsp_head;
  logic [Cores-1:0] snprsp_pop;
  logic [Cores-1:0] ack_head_valid;
  ack_t [Cores-1:0] ack_head;
  logic [Cores-1:0] ack_pop;

  // bank arbiters
  logic [Banks-1:0][Cores-1:0] arb_rd_valid;
  svl2_bank_req_t [Banks-1:0][Cores-1:0] arb_rd_req;
  logic [Banks-1:0][Cores-1:0] arb_rd_pop;
  logic [Banks-1:0][Cores-1:0] arb_wr_valid;
  svl2_port_op_t [Banks-1:0][Cores-1:0] arb_wr_op;
  logic [Banks-1:0][Cores-1:0] arb_wr_issue;

  for (genvar c = 0; c < Cores; c++) begin : gen_cross
    for (genvar b = 0; b < Banks; b++) begin : gen_bank
      assign arb_rd_valid[b][c] = link_rd_valid[c][b];
      assign arb_rd_req[b][c] = link_rd_req[c][b];
      assign link_rd_pop[c][b] = arb_rd_pop[b][c];
      assign arb_wr_valid[b][c] = link_wr_valid[c][b];
      assign arb_wr_op[b][c] = link_wr_op[c][b];
      assign link_wr_issue[c][b] = arb_wr_issue[b][c];
      assign link_wr_outcome[c][b] = bank_wr_outcome_i[b];
      assign link_snprsp_seen[c][b] = bank_snprsp_seen_i[b][c];
      assign link_rsp_valid[c][b] = bank_rsp_valid_i[b][c];
      assign link_rsp[c][b] = bank_rsp_i[b][c];
      assign bank_rsp_pop_o[b][c] = link_rsp_pop[c][b];
      assign link_snp_valid[c][b] = bank_snp_valid_i[b][c];
      assign link_snp[c][b] = bank_snp_i[b][c];
      assign bank_snp_pop_o[b][c] = link_snp_pop[c][b];
    end
  end

  for (genvar c = 0; c < Cores; c++) begin : gen_link
    svl2_port_link #(
        .Cfg(Cfg),
        .req_t(req_t),
        .rsp_t(rsp_t),
        .snp_t(snp_t),
        .snprsp_t(snprsp_t),
        .ack_t(ack_t),
        .Core(c)
    ) u_link (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .init_done_i(init_done_i),
        .port_part_i(port_part_i[c]),
        .req_valid_i(core_req_valid_i[c]),
        .req_i(core_req_i[c]),
        .req_rd_credit_o(core_req_rd_credit_o[c]),
        .req_wr_credit_o(core_req_wr_credit_o[c]),
        .rsp_valid_o(core_rsp_valid_o[c]),
        .rsp_o(core_rsp_o[c]),
        .rsp_credit_i(core_rsp_credit_i[c]),
        .snp_valid_o(core_snp_valid_o[c]),
        .snp_o(core_snp_o[c]),
        .snp_credit_i(core_snp_credit_i[c]),
        .snprsp_valid_i(core_snprsp_valid_i[c]),
        .snprsp_i(core_snprsp_i[c]),
        .snprsp_credit_o(core_snprsp_credit_o[c]),
        .ack_valid_i(core_ack_valid_i[c]),
        .ack_i(core_ack_i[c]),
        .ack_credit_o(core_ack_credit_o[c]),
        .rd_head_valid_o(link_rd_valid[c]),
        .rd_head_o(link_rd_req[c]),
        .rd_next_valid_o(link_rd_next_valid[c]),
        .rd_next_o(link_rd_next[c]),
        .rd_pop_i(link_rd_pop[c]),
        .wr_head_valid_o(link_wr_valid[c]),
        .wr_head_o(link_wr_op[c]),
        .wr_issue_i(link_wr_issue[c]),
        .wr_outcome_valid_i(link_wr_outcome_valid[c]),
        .wr_outcome_i(link_wr_outcome[c]),
        .snprsp_seen_i(link_snprsp_seen[c]),
        .rsp_head_valid_i(link_rsp_valid[c]),
        .rsp_head_i(link_rsp[c]),
        .rsp_pop_o(link_rsp_pop[c]),
        .snp_head_valid_i(link_snp_valid[c]),
        .snp_head_i(link_snp[c]),
        .snp_pop_o(link_snp_pop[c]),
        .snprsp_head_valid_o(snprsp_head_valid[c]),
        .snprsp_head_o(snprsp_head[c]),
        .snprsp_pop_i(snprsp_pop[c]),
        .ack_head_valid_o(ack_head_valid[c]),
        .ack_head_o(ack_head[c]),
        .ack_pop_i(ack_pop[c])
    );
  end

  // io bridge requests, index = bank
  logic [Banks-1:0] io_req_valid;
  svl2_port_op_t [Banks-1:0] io_req;
  logic [Banks-1:0] io_req_issue;

  // the bank arbiters pick from the heads alone
  logic unused_rd_next;
  assign unused_rd_next = ^{link_rd_next_valid, link_rd_next};

  for (genvar b = 0; b < Banks; b++) begin : gen_arb
    svl2_port_bank_arb #(
        .Cfg(Cfg)
    ) u_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .weight_i(port_weight_i[Cores+Cfg.io_enable-1:0]),
        .rd_valid_i(arb_rd_valid[b]),
        .rd_req_i(arb_rd_req[b]),
        .rd_pop_o(arb_rd_pop[b]),
        .wr_valid_i(arb_wr_valid[b]),
        .wr_op_i(arb_wr_op[b]),
        .wr_issue_o(arb_wr_issue[b]),
        .busy_set_valid_i(bank_busy_set_valid_i[b]),
        .busy_set_i(bank_busy_set_i[b]),
        .grant_ok_i(bank_grant_ok_i[b]),
        .rsp_ok_i(bank_rsp_ok_i[b]),
        .op_valid_o(bank_op_valid_o[b]),
        .op_o(bank_op_o[b]),
        .op_ready_i(bank_op_ready_i[b]),
        .io_valid_i(io_req_valid[b]),
        .io_op_i(io_req[b]),
        .io_issue_o(io_req_issue[b]),
        .io_rsp_ok_i(bank_io_rsp_ok_i[b])
    );
  end

  // snoop responses, acks and write outcomes
  svl2_port_fwd #(
      .Cfg  (Cfg),
      .ack_t(ack_t)
  ) u_fwd (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .snprsp_head_valid_i    (snprsp_head_valid),
      .snprsp_head_i          (snprsp_head),
      .snprsp_pop_o           (snprsp_pop),
      .ack_head_valid_i       (ack_head_valid),
      .ack_head_i             (ack_head),
      .ack_pop_o              (ack_pop),
      .bank_wr_outcome_valid_i(bank_wr_outcome_valid_i),
      .bank_wr_outcome_core_i (bank_wr_outcome_core_i),
      .link_wr_outcome_valid_o(link_wr_outcome_valid),
      .bank_victim_next_i     (bank_victim_next_i),
      .bank_snprsp_valid_o    (bank_snprsp_valid_o),
      .bank_snprsp_o          (bank_snprsp_o),
      .bank_ack_valid_o       (bank_ack_valid_o),
      .bank_ack_core_o        (bank_ack_core_o),
      .bank_ack_entry_o       (bank_ack_entry_o)
  );

  // io slave: the bridge in the io build, idle in the cpu build
  if (Cfg.io_enable != 0) begin : gen_io
    svl2_io_bridge #(
        .Cfg(Cfg)
    ) u_io_bridge (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .init_done_i    (init_done_i),
        .port_part_i    (port_part_i[Cores]),
        .s_axi_awid_i   (s_axi_awid_i),
        .s_axi_awaddr_i (s_axi_awaddr_i),
        .s_axi_awlen_i  (s_axi_awlen_i),
        .s_axi_awsize_i (s_axi_awsize_i),
        .s_axi_awburst_i(s_axi_awburst_i),
        .s_axi_awvalid_i(s_axi_awvalid_i),
        .s_axi_awready_o(s_axi_awready_o),
        .s_axi_wdata_i  (s_axi_wdata_i),
        .s_axi_wstrb_i  (s_axi_wstrb_i),
        .s_axi_wlast_i  (s_axi_wlast_i),
        .s_axi_wvalid_i (s_axi_wvalid_i),
        .s_axi_wready_o (s_axi_wready_o),
        .s_axi_bid_o    (s_axi_bid_o),
        .s_axi_bresp_o  (s_axi_bresp_o),
        .s_axi_bvalid_o (s_axi_bvalid_o),
        .s_axi_bready_i (s_axi_bready_i),
        .s_axi_arid_i   (s_axi_arid_i),
        .s_axi_araddr_i (s_axi_araddr_i),
        .s_axi_arlen_i  (s_axi_arlen_i),
        .s_axi_arsize_i (s_axi_arsize_i),
        .s_axi_arburst_i(s_axi_arburst_i),
        .s_axi_arvalid_i(s_axi_arvalid_i),
        .s_axi_arready_o(s_axi_arready_o),
        .s_axi_rid_o    (s_axi_rid_o),
        .s_axi_rdata_o  (s_axi_rdata_o),
        .s_axi_rresp_o  (s_axi_rresp_o),
        .s_axi_rlast_o  (s_axi_rlast_o),
        .s_axi_rvalid_o (s_axi_rvalid_o),
        .s_axi_rready_i (s_axi_rready_i),
        .req_valid_o    (io_req_valid),
        .req_o          (io_req),
        .req_issue_i    (io_req_issue),
        .rsp_valid_i    (bank_io_rsp_valid_i),
        .rsp_i          (bank_io_rsp_i),
        .rsp_pop_o      (bank_io_rsp_pop_o),
        .fetch_txn_i    (bank_io_fetch_txn_i),
        .fetch_line_o   (bank_io_fetch_line_o),
        .fetch_strb_o   (bank_io_fetch_strb_o)
    );

    // exclusive accesses complete as normal accesses
    logic unused_lock;
    assign unused_lock = ^{s_axi_awlock_i, s_axi_arlock_i};
  end else begin : gen_no_io
    assign s_axi_awready_o = 1'b0;
    assign s_axi_wready_o = 1'b0;
    assign s_axi_bid_o = '0;
    assign s_axi_bresp_o = '0;
    assign s_axi_bvalid_o = 1'b0;
    assign s_axi_arready_o = 1'b0;
    assign s_axi_rid_o = '0;
    assign s_axi_rdata_o = '0;
    assign s_axi_rresp_o = '0;
    assign s_axi_rlast_o = 1'b0;
    assign s_axi_rvalid_o = 1'b0;
    assign io_req_valid = '0;
    assign io_req = '0;
    assign bank_io_rsp_pop_o = '0;
    assign bank_io_fetch_line_o = '0;
    assign bank_io_fetch_strb_o = '0;

    logic unused_io;
    assign unused_io = ^{s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i,
                         s_axi_awburst_i, s_axi_awlock_i, s_axi_awvalid_i, s_axi_wdata_i,
                         s_axi_wstrb_i, s_axi_wlast_i, s_axi_wvalid_i, s_axi_bready_i,
                         s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i,
                         s_axi_arburst_i, s_axi_arlock_i, s_axi_arvalid_i, s_axi_rready_i,
                         port_part_i[Cores], port_weight_i[Cores], io_req_issue,
                         bank_io_rsp_ok_i, bank_io_rsp_valid_i, bank_io_rsp_i, bank_io_fetch_txn_i};
  end

`ifndef SYNTHESIS
  for (genvar b = 0; b < Banks; b++) begin : gen_bank_asserts
    op_handshake_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_op_valid_o[b] |-> bank_op_o[b].req.src < requester_t'(Cores) ||
        ((Cfg.io_enable != 0) && bank_op_o[b].req.src == requester_t'(RequesterIo)));
    op_bank_matches_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_op_valid_o[b] |-> (Banks == 1) || (bank_op_o[b].req.line[0] == b[0]));
  end

  io_slave_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (Cfg.io_enable != 0) || (!s_axi_awready_o && !s_axi_wready_o && !s_axi_arready_o &&
      !s_axi_bvalid_o && !s_axi_rvalid_o));
`endif

endmodule
