module svl2_top
  import svl2_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgDefault,
    parameter type req_t = svl2_req_t,
    parameter type rsp_t = svl2_rsp_t,
    parameter type snp_t = svl2_snp_t,
    parameter type snprsp_t = svl2_snprsp_t,
    parameter type ack_t = svl2_ack_t
) (
    input logic clk_i,
    input logic rst_ni,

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

    // axi4 memory master
    output logic [AxiIdBits-1:0] m_axi_awid_o,
    output logic [         39:0] m_axi_awaddr_o,
    output logic [          7:0] m_axi_awlen_o,
    output logic [          2:0] m_axi_awsize_o,
    output logic [          1:0] m_axi_awburst_o,
    output logic [          3:0] m_axi_awcache_o,
    output logic [          2:0] m_axi_awprot_o,
    output logic                 m_axi_awvalid_o,
    input  logic                 m_axi_awready_i,
    output logic [        255:0] m_axi_wdata_o,
    output logic [         31:0] m_axi_wstrb_o,
    output logic                 m_axi_wlast_o,
    output logic                 m_axi_wvalid_o,
    input  logic                 m_axi_wready_i,
    input  logic [AxiIdBits-1:0] m_axi_bid_i,
    input  logic [          1:0] m_axi_bresp_i,
    input  logic                 m_axi_bvalid_i,
    output logic                 m_axi_bready_o,
    output logic [AxiIdBits-1:0] m_axi_arid_o,
    output logic [         39:0] m_axi_araddr_o,
    output logic [          7:0] m_axi_arlen_o,
    output logic [          2:0] m_axi_arsize_o,
    output logic [          1:0] m_axi_arburst_o,
    output logic [          3:0] m_axi_arcache_o,
    output logic [          2:0] m_axi_arprot_o,
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i,
    input  logic [AxiIdBits-1:0] m_axi_rid_i,
    input  logic [        255:0] m_axi_rdata_i,
    input  logic [          1:0] m_axi_rresp_i,
    input  logic                 m_axi_rlast_i,
    input  logic                 m_axi_rvalid_i,
    output logic                 m_axi_rready_o,

    // axi4 io slave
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

    // apb register file
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [11:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    output logic        apb_pready_o,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pslverr_o,

    output logic irq_o
);

  localparam int unsigned MshrBits = idx_bits(Cfg.mshrs);
  localparam int unsigned WbufBits = idx_bits(Cfg.wbufs);

  // register file outputs
  logic [NumParts-1:0][15:0] part_ways;
  part_id_t [Cfg.cores:0] port_part;
  logic [Cfg.cores:0][3:0] port_weight;
  logic failed_wr_clear;
  logic [NumParts-1:0][7:0] part_mshr_min;
  logic [NumParts-1:0][7:0] part_mshr_max;
  logic part_mshr_wr;
  logic [NumParts-1:0][8:0] part_bw_tokens;
  logic [NumParts-1:0][15:0] part_bw_burst;
  logic [NumParts-1:0] bw_stall;

  // maintenance
  logic cmo_cmd_valid;
  cmo_op_e cmo_op;
  cmo_by_e cmo_by;
  part_id_t cmo_part;
  logic [31:0] cmo_addr_lo;
  logic [7:0] cmo_addr_hi;
  logic cmo_clear_done;
  logic cmo_clear_error;
  logic cmo_busy;
  logic cmo_done;
  logic cmo_error;
  logic cmo_err_event;
  logic [Cfg.banks-1:0] cmo_step_valid;
  svl2_cmo_step_t [Cfg.banks-1:0] cmo_step;
  logic [Cfg.banks-1:0] cmo_step_ready;
  logic [Cfg.banks-1:0] cmo_rsp_valid;
  svl2_cmo_rsp_t [Cfg.banks-1:0] cmo_rsp;
  logic [Cfg.banks-1:0] cmo_active;
  logic [Cfg.banks-1:0][Cfg.mshrs-1:0] cmo_victim_wb;
  logic [Cfg.banks-1:0][2*Cfg.wbufs-1:0] pend_valid;
  logic wr_resp_err;

  // port and banks
  logic [Cfg.banks-1:0] init_done;
  logic [Cfg.banks-1:0] bank_op_valid;
  svl2_port_op_t [Cfg.banks-1:0] bank_op;
  logic [Cfg.banks-1:0] bank_op_ready;
  logic [Cfg.banks-1:0][2:0] bank_busy_set_valid;
  logic [Cfg.banks-1:0][2:0][15:0] bank_busy_set;
  logic [Cfg.banks-1:0][Cfg.cores-1:0] bank_grant_ok;
  logic [Cfg.banks-1:0][Cfg.cores-1:0] bank_rsp_ok;
  logic [Cfg.banks-1:0] bank_wr_outcome_valid;
  wr_outcome_e [Cfg.banks-1:0] bank_wr_outcome;
  logic [Cfg.banks-1:0][1:0] bank_wr_outcome_core;
  logic [Cfg.banks-1:0][Cfg.cores-1:0] bank_snprsp_seen;
  logic [Cfg.banks-1:0][Cfg.cores-1:0] bank_rsp_valid;
  svl2_rsp_msg_t [Cfg.banks-1:0][Cfg.cores-1:0] bank_rsp;
  logic [Cfg.banks-1:0][Cfg.cores-1:0] bank_rsp_pop;
  logic [Cfg.banks-1:0][Cfg.cores-1:0] bank_snp_valid;
  snp_t [Cfg.banks-1:0][Cfg.cores-1:0] bank_snp;
  logic [Cfg.banks-1:0][Cfg.cores-1:0] bank_snp_pop;
  logic [Cfg.banks-1:0] bank_snprsp_valid;
  svl2_snprsp_msg_t [Cfg.banks-1:0] bank_snprsp;
  logic [Cfg.banks-1:0] bank_ack_valid;
  logic [Cfg.banks-1:0][1:0] bank_ack_core;
  logic [Cfg.banks-1:0][MaxGrantIdBits-1:0] bank_ack_entry;

  // io
  logic [Cfg.banks-1:0] bank_io_rsp_ok;
  logic [Cfg.banks-1:0] bank_io_rsp_valid;
  svl2_rsp_msg_t [Cfg.banks-1:0] bank_io_rsp;
  logic [Cfg.banks-1:0] bank_io_rsp_pop;
  txn_id_t [Cfg.banks-1:0] bank_io_fetch_txn;
  svl2_line_t [Cfg.banks-1:0] bank_io_fetch_line;
  logic [Cfg.banks-1:0][LineBytes-1:0] bank_io_fetch_strb;

  // banks and memory unit
  logic [Cfg.banks-1:0] rd_req_valid;
  logic [Cfg.banks-1:0][MshrBits-1:0] rd_req_mshr;
  line_addr_t [Cfg.banks-1:0] rd_req_line;
  logic [Cfg.banks-1:0] rd_req_ready;
  logic [Cfg.banks-1:0] fill_valid;
  logic [Cfg.banks-1:0][MshrBits-1:0] fill_mshr;
  logic [Cfg.banks-1:0] fill_beat;
  beat_data_t [Cfg.banks-1:0] fill_data;
  logic [Cfg.banks-1:0] fill_err;
  logic [Cfg.banks-1:0] fill_poison;
  logic [Cfg.banks-1:0] wbuf_req_valid;
  line_addr_t [Cfg.banks-1:0] wbuf_req_line;
  part_id_t [Cfg.banks-1:0] wbuf_req_part;
  logic [Cfg.banks-1:0] wbuf_req_cmo;
  logic [Cfg.banks-1:0] wbuf_gnt_valid;
  logic [Cfg.banks-1:0][WbufBits-1:0] wbuf_gnt_idx;
  logic [Cfg.banks-1:0] snprsp_hold;
  logic [Cfg.banks-1:0] wbuf_l2_valid;
  logic [Cfg.banks-1:0][WbufBits-1:0] wbuf_l2_idx;
  svl2_line_t [Cfg.banks-1:0] wbuf_l2_data;
  logic [Cfg.banks-1:0] wbuf_snp_valid;
  logic [Cfg.banks-1:0][WbufBits-1:0] wbuf_snp_idx;
  svl2_line_t [Cfg.banks-1:0] wbuf_snp_data;
  logic [Cfg.banks-1:0] wbuf_done_valid;
  logic [Cfg.banks-1:0][WbufBits-1:0] wbuf_done_idx;
  logic [Cfg.banks-1:0] wbuf_done_dirty;

  // banks and register file
  logic [Cfg.banks-1:0][NumParts-1:0][15:0] part_occ;
  logic [Cfg.banks-1:0] miss_valid;
  part_id_t [Cfg.banks-1:0] miss_part;
  logic [Cfg.banks-1:0] retry_valid;
  part_id_t [Cfg.banks-1:0] retry_part;
  logic [Cfg.banks-1:0] corr_err;
  logic [Cfg.banks-1:0] scrub_drop;
  logic [Cfg.banks-1:0] data_err_valid;
  line_addr_t [Cfg.banks-1:0] data_err_line;
  svl2_ecc_inject_t [Cfg.banks-1:0] ecc_inject;
  logic [Cfg.banks-1:0] ecc_inject_done;
  logic mem_err_valid;
  err_type_e mem_err_type;
  line_addr_t mem_err_line;

  // banks and token buckets
  svl2_adm_event_t [Cfg.banks-1:0] adm_s4;
  svl2_adm_hint_t [Cfg.banks-1:0] adm_s3;
  logic [Cfg.banks-1:0] rsv_valid;
  logic [Cfg.banks-1:0] rsv_token;
  part_id_t [Cfg.banks-1:0] rsv_part;
  logic [Cfg.banks-1:0][Cfg.partitions-1:0] retry_pending;
  logic [Cfg.banks-1:0][Cfg.partitions-1:0] token_ok;
  logic [Cfg.banks-1:0][Cfg.partitions-1:0] arb_token_ok;

  svl2_port #(
      .Cfg     (Cfg),
      .req_t   (req_t),
      .rsp_t   (rsp_t),
      .snp_t   (snp_t),
      .snprsp_t(snprsp_t),
      .ack_t   (ack_t)
  ) u_port (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .init_done_i            (&init_done),
      .port_part_i            (port_part),
      .port_weight_i          (port_weight),
      .core_req_valid_i       (core_req_valid_i),
      .core_req_i             (core_req_i),
      .core_req_rd_credit_o   (core_req_rd_credit_o),
      .core_req_wr_credit_o   (core_req_wr_credit_o),
      .core_rsp_valid_o       (core_rsp_valid_o),
      .core_rsp_o             (core_rsp_o),
      .core_rsp_credit_i      (core_rsp_credit_i),
      .core_snp_valid_o       (core_snp_valid_o),
      .core_snp_o             (core_snp_o),
      .core_snp_credit_i      (core_snp_credit_i),
      .core_snprsp_valid_i    (core_snprsp_valid_i),
      .core_snprsp_i          (core_snprsp_i),
      .core_snprsp_credit_o   (core_snprsp_credit_o),
      .core_ack_valid_i       (core_ack_valid_i),
      .core_ack_i             (core_ack_i),
      .core_ack_credit_o      (core_ack_credit_o),
      .s_axi_awid_i           (s_axi_awid_i),
      .s_axi_awaddr_i         (s_axi_awaddr_i),
      .s_axi_awlen_i          (s_axi_awlen_i),
      .s_axi_awsize_i         (s_axi_awsize_i),
      .s_axi_awburst_i        (s_axi_awburst_i),
      .s_axi_awlock_i         (s_axi_awlock_i),
      .s_axi_awvalid_i        (s_axi_awvalid_i),
      .s_axi_awready_o        (s_axi_awready_o),
      .s_axi_wdata_i          (s_axi_wdata_i),
      .s_axi_wstrb_i          (s_axi_wstrb_i),
      .s_axi_wlast_i          (s_axi_wlast_i),
      .s_axi_wvalid_i         (s_axi_wvalid_i),
      .s_axi_wready_o         (s_axi_wready_o),
      .s_axi_bid_o            (s_axi_bid_o),
      .s_axi_bresp_o          (s_axi_bresp_o),
      .s_axi_bvalid_o         (s_axi_bvalid_o),
      .s_axi_bready_i         (s_axi_bready_i),
      .s_axi_arid_i           (s_axi_arid_i),
      .s_axi_araddr_i         (s_axi_araddr_i),
      .s_axi_arlen_i          (s_axi_arlen_i),
      .s_axi_arsize_i         (s_axi_arsize_i),
      .s_axi_arburst_i        (s_axi_arburst_i),
      .s_axi_arlock_i         (s_axi_arlock_i),
      .s_axi_arvalid_i        (s_axi_arvalid_i),
      .s_axi_arready_o        (s_axi_arready_o),
      .s_axi_rid_o            (s_axi_rid_o),
      .s_axi_rdata_o          (s_axi_rdata_o),
      .s_axi_rresp_o          (s_axi_rresp_o),
      .s_axi_rlast_o          (s_axi_rlast_o),
      .s_axi_rvalid_o         (s_axi_rvalid_o),
      .s_axi_rready_i         (s_axi_rready_i),
      .bank_op_valid_o        (bank_op_valid),
      .bank_op_o              (bank_op),
      .bank_op_ready_i        (bank_op_ready),
      .bank_busy_set_valid_i  (bank_busy_set_valid),
      .bank_busy_set_i        (bank_busy_set),
      .bank_grant_ok_i        (bank_grant_ok),
      .bank_rsp_ok_i          (bank_rsp_ok),
      .bank_wr_outcome_valid_i(bank_wr_outcome_valid),
      .bank_wr_outcome_i      (bank_wr_outcome),
      .bank_wr_outcome_core_i (bank_wr_outcome_core),
      .bank_snprsp_seen_i     (bank_snprsp_seen),
      .bank_rsp_valid_i       (bank_rsp_valid),
      .bank_rsp_i             (bank_rsp),
      .bank_rsp_pop_o         (bank_rsp_pop),
      .bank_snp_valid_i       (bank_snp_valid),
      .bank_snp_i             (bank_snp),
      .bank_snp_pop_o         (bank_snp_pop),
      .bank_victim_next_i     (snprsp_hold),
      .bank_snprsp_valid_o    (bank_snprsp_valid),
      .bank_snprsp_o          (bank_snprsp),
      .bank_ack_valid_o       (bank_ack_valid),
      .bank_ack_core_o        (bank_ack_core),
      .bank_ack_entry_o       (bank_ack_entry),
      .bank_io_rsp_ok_i       (bank_io_rsp_ok),
      .bank_io_rsp_valid_i    (bank_io_rsp_valid),
      .bank_io_rsp_i          (bank_io_rsp),
      .bank_io_rsp_pop_o      (bank_io_rsp_pop),
      .bank_io_fetch_txn_i    (bank_io_fetch_txn),
      .bank_io_fetch_line_o   (bank_io_fetch_line),
      .bank_io_fetch_strb_o   (bank_io_fetch_strb)
  );

  for (genvar b = 0; b < Cfg.banks; b++) begin : g_bank
    svl2_bank #(
        .Cfg  (Cfg),
        .Bank (b),
        .snp_t(snp_t)
    ) u_bank (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .init_done_o       (init_done[b]),
        .port_op_valid_i   (bank_op_valid[b]),
        .port_op_i         (bank_op[b]),
        .port_op_ready_o   (bank_op_ready[b]),
        .busy_set_valid_o  (bank_busy_set_valid[b]),
        .busy_set_o        (bank_busy_set[b]),
        .grant_ok_o        (bank_grant_ok[b]),
        .rsp_ok_o          (bank_rsp_ok[b]),
        .wr_outcome_valid_o(bank_wr_outcome_valid[b]),
        .wr_outcome_o      (bank_wr_outcome[b]),
        .wr_outcome_core_o (bank_wr_outcome_core[b]),
        .snprsp_seen_o     (bank_snprsp_seen[b]),
        .rsp_valid_o       (bank_rsp_valid[b]),
        .rsp_o             (bank_rsp[b]),
        .rsp_pop_i         (bank_rsp_pop[b]),
        .snp_valid_o       (bank_snp_valid[b]),
        .snp_o             (bank_snp[b]),
        .snp_pop_i         (bank_snp_pop[b]),
        .snprsp_valid_i    (bank_snprsp_valid[b]),
        .snprsp_i          (bank_snprsp[b]),
        .ack_valid_i       (bank_ack_valid[b]),
        .ack_core_i        (bank_ack_core[b]),
        .ack_entry_i       (bank_ack_entry[b]),
        .rd_req_valid_o    (rd_req_valid[b]),
        .rd_req_mshr_o     (rd_req_mshr[b]),
        .rd_req_line_o     (rd_req_line[b]),
        .rd_req_ready_i    (rd_req_ready[b]),
        .fill_valid_i      (fill_valid[b]),
        .fill_mshr_i       (fill_mshr[b]),
        .fill_beat_i       (fill_beat[b]),
        .fill_data_i       (fill_data[b]),
        .fill_err_i        (fill_err[b]),
        .fill_poison_i     (fill_poison[b]),
        .wbuf_req_valid_o  (wbuf_req_valid[b]),
        .wbuf_req_line_o   (wbuf_req_line[b]),
        .wbuf_req_part_o   (wbuf_req_part[b]),
        .wbuf_req_cmo_o    (wbuf_req_cmo[b]),
        .wbuf_gnt_valid_i  (wbuf_gnt_valid[b]),
        .wbuf_gnt_idx_i    (wbuf_gnt_idx[b]),
        .snprsp_hold_o     (snprsp_hold[b]),
        .wbuf_l2_valid_o   (wbuf_l2_valid[b]),
        .wbuf_l2_idx_o     (wbuf_l2_idx[b]),
        .wbuf_l2_data_o    (wbuf_l2_data[b]),
        .wbuf_snp_valid_o  (wbuf_snp_valid[b]),
        .wbuf_snp_idx_o    (wbuf_snp_idx[b]),
        .wbuf_snp_data_o   (wbuf_snp_data[b]),
        .wbuf_done_valid_o (wbuf_done_valid[b]),
        .wbuf_done_idx_o   (wbuf_done_idx[b]),
        .wbuf_done_dirty_o (wbuf_done_dirty[b]),
        .part_ways_i       (part_ways),
        .part_occ_o        (part_occ[b]),
        .miss_valid_o      (miss_valid[b]),
        .miss_part_o       (miss_part[b]),
        .retry_valid_o     (retry_valid[b]),
        .retry_part_o      (retry_part[b]),
        .part_mshr_min_i   (part_mshr_min),
        .part_mshr_max_i   (part_mshr_max),
        .part_mshr_wr_i    (part_mshr_wr),
        .corr_err_o        (corr_err[b]),
        .scrub_drop_o      (scrub_drop[b]),
        .err_valid_o       (data_err_valid[b]),
        .err_line_o        (data_err_line[b]),
        .ecc_inject_i      (ecc_inject[b]),
        .ecc_inject_done_o (ecc_inject_done[b]),
        .adm_s4_o          (adm_s4[b]),
        .adm_s3_o          (adm_s3[b]),
        .rsv_valid_o       (rsv_valid[b]),
        .rsv_token_o       (rsv_token[b]),
        .rsv_part_o        (rsv_part[b]),
        .retry_pending_o   (retry_pending[b]),
        .token_ok_i        (token_ok[b]),
        .arb_token_ok_i    (arb_token_ok[b]),
        .cmo_step_valid_i  (cmo_step_valid[b]),
        .cmo_step_i        (cmo_step[b]),
        .cmo_step_ready_o  (cmo_step_ready[b]),
        .cmo_rsp_valid_o   (cmo_rsp_valid[b]),
        .cmo_rsp_o         (cmo_rsp[b]),
        .cmo_active_o      (cmo_active[b]),
        .cmo_victim_wb_o   (cmo_victim_wb[b]),
        .io_rsp_ok_o       (bank_io_rsp_ok[b]),
        .io_rsp_valid_o    (bank_io_rsp_valid[b]),
        .io_rsp_o          (bank_io_rsp[b]),
        .io_rsp_pop_i      (bank_io_rsp_pop[b]),
        .io_fetch_txn_o    (bank_io_fetch_txn[b]),
        .io_fetch_line_i   (bank_io_fetch_line[b]),
        .io_fetch_strb_i   (bank_io_fetch_strb[b])
    );
  end

  svl2_tokens #(
      .Cfg(Cfg)
  ) u_tokens (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .part_bw_tokens_i (part_bw_tokens),
      .part_bw_burst_i  (part_bw_burst),
      .bw_stall_o       (bw_stall),
      .adm_s4_i         (adm_s4),
      .adm_s3_i         (adm_s3),
      .rsv_valid_i      (rsv_valid),
      .rsv_token_i      (rsv_token),
      .rsv_part_i       (rsv_part),
      .pending_i        (retry_pending),
      .wbuf_req_valid_i (wbuf_req_valid),
      .wbuf_req_part_i  (wbuf_req_part),
      .wbuf_gnt_valid_i (wbuf_gnt_valid),
      .wbuf_gnt_idx_i   (wbuf_gnt_idx),
      .wbuf_done_valid_i(wbuf_done_valid),
      .wbuf_done_idx_i  (wbuf_done_idx),
      .wbuf_done_dirty_i(wbuf_done_dirty),
      .token_ok_o       (token_ok),
      .arb_token_ok_o   (arb_token_ok)
  );

  svl2_mem #(
      .Cfg(Cfg)
  ) u_mem (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_req_valid_i   (rd_req_valid),
      .rd_req_mshr_i    (rd_req_mshr),
      .rd_req_line_i    (rd_req_line),
      .rd_req_ready_o   (rd_req_ready),
      .fill_valid_o     (fill_valid),
      .fill_mshr_o      (fill_mshr),
      .fill_beat_o      (fill_beat),
      .fill_data_o      (fill_data),
      .fill_err_o       (fill_err),
      .fill_poison_o    (fill_poison),
      .wbuf_req_valid_i (wbuf_req_valid),
      .wbuf_req_line_i  (wbuf_req_line),
      .wbuf_req_cmo_i   (wbuf_req_cmo),
      .wbuf_req_part_i  (wbuf_req_part),
      .wbuf_gnt_valid_o (wbuf_gnt_valid),
      .wbuf_gnt_idx_o   (wbuf_gnt_idx),
      .wbuf_l2_valid_i  (wbuf_l2_valid),
      .wbuf_l2_idx_i    (wbuf_l2_idx),
      .wbuf_l2_data_i   (wbuf_l2_data),
      .wbuf_snp_valid_i (wbuf_snp_valid),
      .wbuf_snp_idx_i   (wbuf_snp_idx),
      .wbuf_snp_data_i  (wbuf_snp_data),
      .wbuf_done_valid_i(wbuf_done_valid),
      .wbuf_done_idx_i  (wbuf_done_idx),
      .wbuf_done_dirty_i(wbuf_done_dirty),
      .failed_wr_clear_i(failed_wr_clear),
      .err_valid_o      (mem_err_valid),
      .err_type_o       (mem_err_type),
      .err_line_o       (mem_err_line),
      .pend_valid_o     (pend_valid),
      .wr_resp_err_o    (wr_resp_err),
      .m_axi_awid_o     (m_axi_awid_o),
      .m_axi_awaddr_o   (m_axi_awaddr_o),
      .m_axi_awlen_o    (m_axi_awlen_o),
      .m_axi_awsize_o   (m_axi_awsize_o),
      .m_axi_awburst_o  (m_axi_awburst_o),
      .m_axi_awcache_o  (m_axi_awcache_o),
      .m_axi_awprot_o   (m_axi_awprot_o),
      .m_axi_awvalid_o  (m_axi_awvalid_o),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_wdata_o    (m_axi_wdata_o),
      .m_axi_wstrb_o    (m_axi_wstrb_o),
      .m_axi_wlast_o    (m_axi_wlast_o),
      .m_axi_wvalid_o   (m_axi_wvalid_o),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (m_axi_bready_o),
      .m_axi_arid_o     (m_axi_arid_o),
      .m_axi_araddr_o   (m_axi_araddr_o),
      .m_axi_arlen_o    (m_axi_arlen_o),
      .m_axi_arsize_o   (m_axi_arsize_o),
      .m_axi_arburst_o  (m_axi_arburst_o),
      .m_axi_arcache_o  (m_axi_arcache_o),
      .m_axi_arprot_o   (m_axi_arprot_o),
      .m_axi_arvalid_o  (m_axi_arvalid_o),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    (m_axi_rdata_i),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (m_axi_rready_o)
  );

  svl2_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .apb_psel_i       (apb_psel_i),
      .apb_penable_i    (apb_penable_i),
      .apb_pwrite_i     (apb_pwrite_i),
      .apb_paddr_i      (apb_paddr_i),
      .apb_pwdata_i     (apb_pwdata_i),
      .apb_pready_o     (apb_pready_o),
      .apb_prdata_o     (apb_prdata_o),
      .apb_pslverr_o    (apb_pslverr_o),
      .part_ways_o      (part_ways),
      .port_part_o      (port_part),
      .port_weight_o    (port_weight),
      .failed_wr_clear_o(failed_wr_clear),
      .part_mshr_min_o  (part_mshr_min),
      .part_mshr_max_o  (part_mshr_max),
      .part_mshr_wr_o   (part_mshr_wr),
      .part_bw_tokens_o (part_bw_tokens),
      .part_bw_burst_o  (part_bw_burst),
      .init_done_i      (&init_done),
      .part_occ_i       (part_occ),
      .miss_valid_i     (miss_valid),
      .miss_part_i      (miss_part),
      .retry_valid_i    (retry_valid),
      .retry_part_i     (retry_part),
      .corr_err_i       (corr_err),
      .scrub_drop_i     (scrub_drop),
      .data_err_valid_i (data_err_valid),
      .data_err_line_i  (data_err_line),
      .mem_err_valid_i  (mem_err_valid),
      .mem_err_type_i   (mem_err_type),
      .mem_err_line_i   (mem_err_line),
      .bw_stall_i       (bw_stall),
      .cmo_cmd_valid_o  (cmo_cmd_valid),
      .cmo_op_o         (cmo_op),
      .cmo_by_o         (cmo_by),
      .cmo_part_o       (cmo_part),
      .cmo_addr_lo_o    (cmo_addr_lo),
      .cmo_addr_hi_o    (cmo_addr_hi),
      .cmo_clear_done_o (cmo_clear_done),
      .cmo_clear_error_o(cmo_clear_error),
      .cmo_busy_i       (cmo_busy),
      .cmo_done_i       (cmo_done),
      .cmo_error_i      (cmo_error),
      .cmo_err_event_i  (cmo_err_event),
      .ecc_inject_o     (ecc_inject),
      .ecc_inject_done_i(ecc_inject_done),
      .irq_o            (irq_o)
  );

  svl2_cmo_seq #(
      .Cfg(Cfg)
  ) u_cmo_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_i  (&init_done),
      .cmd_valid_i  (cmo_cmd_valid),
      .cmd_op_i     (cmo_op),
      .cmd_by_i     (cmo_by),
      .cmd_part_i   (cmo_part),
      .cmd_addr_lo_i(cmo_addr_lo),
      .cmd_addr_hi_i(cmo_addr_hi),
      .clear_done_i (cmo_clear_done),
      .clear_error_i(cmo_clear_error),
      .busy_o       (cmo_busy),
      .done_o       (cmo_done),
      .error_o      (cmo_error),
      .err_event_o  (cmo_err_event),
      .step_valid_o (cmo_step_valid),
      .step_o       (cmo_step),
      .step_ready_i (cmo_step_ready),
      .rsp_valid_i  (cmo_rsp_valid),
      .rsp_i        (cmo_rsp),
      .active_i     (cmo_active),
      .victim_wb_i  (cmo_victim_wb),
      .pend_valid_i (pend_valid),
      .wr_resp_err_i(wr_resp_err)
  );

endmodule
