module svl2_mem #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgDefault,
    localparam int unsigned MshrBits = svl2_pkg::idx_bits(Cfg.mshrs),
    localparam int unsigned WbufBits = svl2_pkg::idx_bits(Cfg.wbufs)
) (
    input logic clk_i,
    input logic rst_ni,

    // memory reads, per bank
    input  logic                 [Cfg.banks-1:0]               rd_req_valid_i,
    input  logic                 [Cfg.banks-1:0][MshrBits-1:0] rd_req_mshr_i,
    input  svl2_pkg::line_addr_t [Cfg.banks-1:0]               rd_req_line_i,
    output logic                 [Cfg.banks-1:0]               rd_req_ready_o,

    // fill beats, per bank
    output logic                 [Cfg.banks-1:0]               fill_valid_o,
    output logic                 [Cfg.banks-1:0][MshrBits-1:0] fill_mshr_o,
    output logic                 [Cfg.banks-1:0]               fill_beat_o,
    output svl2_pkg::beat_data_t [Cfg.banks-1:0]               fill_data_o,
    output logic                 [Cfg.banks-1:0]               fill_err_o,
    output logic                 [Cfg.banks-1:0]               fill_poison_o,

    // write-back buffers, per bank
    input  logic                 [Cfg.banks-1:0]               wbuf_req_valid_i,
    input  svl2_pkg::line_addr_t [Cfg.banks-1:0]               wbuf_req_line_i,
    input  logic                 [Cfg.banks-1:0]               wbuf_req_cmo_i,
    // charged by the bandwidth regulator, which is not part of this unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  svl2_pkg::part_id_t   [Cfg.banks-1:0]               wbuf_req_part_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // a grant answers the request of the same cycle, which is held until granted
    output logic                 [Cfg.banks-1:0]               wbuf_gnt_valid_o,
    output logic                 [Cfg.banks-1:0][WbufBits-1:0] wbuf_gnt_idx_o,
    input  logic                 [Cfg.banks-1:0]               wbuf_l2_valid_i,
    input  logic                 [Cfg.banks-1:0][WbufBits-1:0] wbuf_l2_idx_i,
    input  svl2_pkg::svl2_line_t [Cfg.banks-1:0]               wbuf_l2_data_i,
    input  logic                 [Cfg.banks-1:0]               wbuf_snp_valid_i,
    input  logic                 [Cfg.banks-1:0][WbufBits-1:0] wbuf_snp_idx_i,
    input  svl2_pkg::svl2_line_t [Cfg.banks-1:0]               wbuf_snp_data_i,
    input  logic                 [Cfg.banks-1:0]               wbuf_done_valid_i,
    input  logic                 [Cfg.banks-1:0][WbufBits-1:0] wbuf_done_idx_i,
    input  logic                 [Cfg.banks-1:0]               wbuf_done_dirty_i,

    // failed-write tables
    input logic failed_wr_clear_i,

    // error events
    output logic                 err_valid_o,
    output svl2_pkg::err_type_e  err_type_o,
    output svl2_pkg::line_addr_t err_line_o,

    // maintenance
    output logic [Cfg.banks-1:0][2*Cfg.wbufs-1:0] pend_valid_o,
    output logic                                  wr_resp_err_o,

    // AXI4 master, 256-bit
    output logic [svl2_pkg::AxiIdBits-1:0] m_axi_awid_o,
    output logic [                   39:0] m_axi_awaddr_o,
    output logic [                    7:0] m_axi_awlen_o,
    output logic [                    2:0] m_axi_awsize_o,
    output logic [                    1:0] m_axi_awburst_o,
    output logic [                    3:0] m_axi_awcache_o,
    output logic [                    2:0] m_axi_awprot_o,
    output logic                           m_axi_awvalid_o,
    input  logic                           m_axi_awready_i,
    output logic [                  255:0] m_axi_wdata_o,
    output logic [                   31:0] m_axi_wstrb_o,
    output logic                           m_axi_wlast_o,
    output logic                           m_axi_wvalid_o,
    input  logic                           m_axi_wready_i,
    input  logic [svl2_pkg::AxiIdBits-1:0] m_axi_bid_i,
    input  logic [                    1:0] m_axi_bresp_i,
    input  logic                           m_axi_bvalid_i,
    output logic                           m_axi_bready_o,
    output logic [svl2_pkg::AxiIdBits-1:0] m_axi_arid_o,
    output logic [                   39:0] m_axi_araddr_o,
    output logic [                    7:0] m_axi_arlen_o,
    output logic [                    2:0] m_axi_arsize_o,
    output logic [                    1:0] m_axi_arburst_o,
    output logic [                    3:0] m_axi_arcache_o,
    output logic [                    2:0] m_axi_arprot_o,
    output logic                           m_axi_arvalid_o,
    input  logic                           m_axi_arready_i,
    input  logic [svl2_pkg::AxiIdBits-1:0] m_axi_rid_i,
    input  logic [                  255:0] m_axi_rdata_i,
    input  logic [                    1:0] m_axi_rresp_i,
    input  logic                           m_axi_rlast_i,
    input  logic                           m_axi_rvalid_i,
    output logic                           m_axi_rready_o
);

  import svl2_pkg::*;

  localparam int unsigned Banks = Cfg.banks;
  localparam int unsigned BankIdxBits = idx_bits(Cfg.banks);
  localparam int unsigned PendEntries = 2 * Cfg.wbufs;

  // axi handshakes start the cycle after reset ends
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  logic [Banks-1:0] rd_pending;
  logic [BankIdxBits-1:0] fill_bank;
  line_addr_t fill_line;
  logic fill_failed;
  logic rd_err_valid;
  err_type_e rd_err_type;
  line_addr_t rd_err_line;
  logic wb_err_valid;
  err_type_e wb_err_type;
  line_addr_t wb_err_line;
  logic ovf_err_valid;
  line_addr_t ovf_err_line;

  svl2_mem_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .live_i         (live_q),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_mshr_i  (rd_req_mshr_i),
      .rd_req_line_i  (rd_req_line_i),
      .rd_req_ready_o (rd_req_ready_o),
      .rd_pending_i   (rd_pending),
      .fill_valid_o   (fill_valid_o),
      .fill_mshr_o    (fill_mshr_o),
      .fill_beat_o    (fill_beat_o),
      .fill_data_o    (fill_data_o),
      .fill_err_o     (fill_err_o),
      .fill_poison_o  (fill_poison_o),
      .fill_bank_o    (fill_bank),
      .fill_line_o    (fill_line),
      .fill_failed_i  (fill_failed),
      .err_valid_o    (rd_err_valid),
      .err_type_o     (rd_err_type),
      .err_line_o     (rd_err_line),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  svl2_mem_wbuf #(
      .Cfg(Cfg)
  ) u_wbuf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .live_i           (live_q),
      .wbuf_req_valid_i (wbuf_req_valid_i),
      .wbuf_req_line_i  (wbuf_req_line_i),
      .wbuf_req_cmo_i   (wbuf_req_cmo_i),
      .wbuf_gnt_valid_o (wbuf_gnt_valid_o),
      .wbuf_gnt_idx_o   (wbuf_gnt_idx_o),
      .wbuf_l2_valid_i  (wbuf_l2_valid_i),
      .wbuf_l2_idx_i    (wbuf_l2_idx_i),
      .wbuf_l2_data_i   (wbuf_l2_data_i),
      .wbuf_snp_valid_i (wbuf_snp_valid_i),
      .wbuf_snp_idx_i   (wbuf_snp_idx_i),
      .wbuf_snp_data_i  (wbuf_snp_data_i),
      .wbuf_done_valid_i(wbuf_done_valid_i),
      .wbuf_done_idx_i  (wbuf_done_idx_i),
      .wbuf_done_dirty_i(wbuf_done_dirty_i),
      .failed_wr_clear_i(failed_wr_clear_i),
      .rd_line_i        (rd_req_line_i),
      .rd_pending_o     (rd_pending),
      .fill_bank_i      (fill_bank),
      .fill_line_i      (fill_line),
      .fill_failed_o    (fill_failed),
      .wb_err_valid_o   (wb_err_valid),
      .wb_err_type_o    (wb_err_type),
      .wb_err_line_o    (wb_err_line),
      .ovf_err_valid_o  (ovf_err_valid),
      .ovf_err_line_o   (ovf_err_line),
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
      .pend_valid_o     (pend_valid_o),
      .wr_resp_err_o    (wr_resp_err_o)
  );

  // error events, one source register each, round-robin out
  localparam int unsigned ErrSources = 3;

  logic [ErrSources-1:0] err_new;
  err_type_e [ErrSources-1:0] err_new_type;
  line_addr_t [ErrSources-1:0] err_new_line;
  logic [ErrSources-1:0] err_valid_q;
  err_type_e [ErrSources-1:0] err_type_q;
  line_addr_t [ErrSources-1:0] err_line_q;
  logic [ErrSources-1:0] err_grant;
  logic err_any;

  assign err_new = {ovf_err_valid, wb_err_valid, rd_err_valid};
  assign err_new_type = {ERR_FAILED_WR_OVF, wb_err_type, rd_err_type};
  assign err_new_line = {ovf_err_line, wb_err_line, rd_err_line};

  svl2_rr_arb #(
      .Width(ErrSources)
  ) u_err_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (err_valid_q),
      .advance_i(1'b1),
      .grant_o  (err_grant),
      .valid_o  (err_any)
  );

  // an event that meets a still-waiting one of its own source is dropped, so the first stays
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
      err_type_q  <= {ErrSources{ERR_NONE}};
      err_line_q  <= '0;
    end else begin
      for (int s = 0; s < ErrSources; s++) begin
        if (err_new[s] && (!err_valid_q[s] || err_grant[s])) begin
          err_valid_q[s] <= 1'b1;
          err_type_q[s]  <= err_new_type[s];
          err_line_q[s]  <= err_new_line[s];
        end else if (err_grant[s]) begin
          err_valid_q[s] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    err_type_o = ERR_NONE;
    err_line_o = '0;
    for (int s = 0; s < ErrSources; s++) begin
      if (err_grant[s]) begin
        err_type_o = err_type_q[s];
        err_line_o = err_line_q[s];
      end
    end
  end

  assign err_valid_o = err_any;

`ifndef SYNTHESIS
  // no read of a line goes out or is in flight while a write of it is pending
  for (genvar b = 0; b < Banks; b++) begin : g_read_gate
    for (genvar e = 0; e < PendEntries; e++) begin : g_entry
      ar_not_pending_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          m_axi_arvalid_o && (m_axi_arid_o[AxiIdBits-1] == (b != 0)) &&
          u_wbuf.pend_valid_q[b][e] |->
          (u_wbuf.pend_line_q[b][e] != m_axi_araddr_o[MaxPaBits-1:LineOffsetBits]));
      for (genvar m = 0; m < Cfg.mshrs; m++) begin : g_mshr
        read_not_pending_a :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            u_rd.rd_busy_q[b][m] && u_wbuf.pend_valid_q[b][e] |->
            (u_wbuf.pend_line_q[b][e] != u_rd.rd_line_q[b][m]));
      end
    end
  end

  err_out_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(err_grant));
`endif

endmodule
