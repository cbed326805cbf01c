module svl2_mem_wbuf
  import svl2_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgFull,
    localparam int unsigned WbufBits = idx_bits(Cfg.wbufs),
    localparam int unsigned BankIdxBits = idx_bits(Cfg.banks)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    // buffer allocation and data
    input  logic       [Cfg.banks-1:0]               wbuf_req_valid_i,
    input  line_addr_t [Cfg.banks-1:0]               wbuf_req_line_i,
    input  logic       [Cfg.banks-1:0]               wbuf_req_cmo_i,
    output logic       [Cfg.banks-1:0]               wbuf_gnt_valid_o,
    output logic       [Cfg.banks-1:0][WbufBits-1:0] wbuf_gnt_idx_o,
    input  logic       [Cfg.banks-1:0]               wbuf_l2_valid_i,
    input  logic       [Cfg.banks-1:0][WbufBits-1:0] wbuf_l2_idx_i,
    input  svl2_line_t [Cfg.banks-1:0]               wbuf_l2_data_i,
    input  logic       [Cfg.banks-1:0]               wbuf_snp_valid_i,
    input  logic       [Cfg.banks-1:0][WbufBits-1:0] wbuf_snp_idx_i,
    input  svl2_line_t [Cfg.banks-1:0]               wbuf_snp_data_i,
    input  logic       [Cfg.banks-1:0]               wbuf_done_valid_i,
    input  logic       [Cfg.banks-1:0][WbufBits-1:0] wbuf_done_idx_i,
    input  logic       [Cfg.banks-1:0]               wbuf_done_dirty_i,
    input  logic                                     failed_wr_clear_i,

    // lookups for the read side
    input  line_addr_t [  Cfg.banks-1:0] rd_line_i,
    output logic       [  Cfg.banks-1:0] rd_pending_o,
    input  logic       [BankIdxBits-1:0] fill_bank_i,
    input  line_addr_t                   fill_line_i,
    output logic                         fill_failed_o,

    // write-back error events
    output logic       wb_err_valid_o,
    output err_type_e  wb_err_type_o,
    output line_addr_t wb_err_line_o,
    output logic       ovf_err_valid_o,
    output line_addr_t ovf_err_line_o,

    // axi write channels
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

    // maintenance: pending-write entries and maintenance write responses with an error
    output logic [Cfg.banks-1:0][2*Cfg.wbufs-1:0] pend_valid_o,
    output logic                                  wr_resp_err_o
);

  localparam int unsigned Banks = Cfg.banks;
  localparam int unsigned Wbufs = Cfg.wbufs;
  localparam int unsigned Bufs = Banks * Wbufs;
  // an entry outlives its buffer by the B latency, so the table is twice the buffer count
  localparam int unsigned PendEntries = 2 * Wbufs;
  localparam int unsigned PendBits = idx_bits(PendEntries);

  typedef logic [WbufBits-1:0] wbuf_idx_t;
  typedef logic [PendBits-1:0] pend_idx_t;
  typedef logic [PendEntries-1:0] pend_mask_t;
  typedef logic [BankIdxBits-1:0] bank_idx_t;
  typedef logic [AxiIdBits-1:0] axi_id_t;

  typedef enum logic [1:0] {
    BUF_FREE  = 2'd0,
    BUF_FILL  = 2'd1,
    BUF_READY = 2'd2,
    BUF_SEND  = 2'd3
  } buf_state_e;

  typedef struct packed {
    bank_idx_t bank;
    wbuf_idx_t wbuf;
  } buf_ref_t;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheModifiable = 4'b0011;
  localparam logic [2:0] AxiSizeBeat = 3'd5;
  localparam logic [7:0] AxiLenLine = 8'd1;

  function automatic axi_id_t write_id(int unsigned bank, wbuf_idx_t wbuf);
    axi_id_t id;
    id = '0;
    id[AxiIdBits-1] = (bank != 0);
    id[WbufBits-1:0] = wbuf;
    return id;
  endfunction

  function automatic pend_idx_t first_pend(pend_mask_t mask);
    pend_idx_t idx;
    idx = '0;
    for (int e = PendEntries - 1; e >= 0; e--) begin
      if (mask[e]) idx = pend_idx_t'(e);
    end
    return idx;
  endfunction

  function automatic wbuf_idx_t first_wbuf(logic [Wbufs-1:0] mask);
    wbuf_idx_t idx;
    idx = '0;
    for (int i = Wbufs - 1; i >= 0; i--) begin
      if (mask[i]) idx = wbuf_idx_t'(i);
    end
    return idx;
  endfunction

  // buffers
  buf_state_e buf_state_q[Banks][Wbufs];
  pend_idx_t buf_entry_q[Banks][Wbufs];
  logic [Banks-1:0][Wbufs-1:0] buf_snooped_q;
  logic [Banks-1:0][Wbufs-1:0] buf_poisoned;

  // pending-write entries, the table's registers under their own names because the checks
  // of svl2_mem read them by hierarchy
  pend_mask_t [Banks-1:0] pend_valid_q;
  pend_mask_t [Banks-1:0] pend_issued_q;
  line_addr_t [Banks-1:0][PendEntries-1:0] pend_line_q;
  wbuf_idx_t [Banks-1:0][PendEntries-1:0] pend_wbuf_q;
  pend_mask_t [Banks-1:0][PendEntries-1:0] pend_older_q;

  // send order and channel registers
  logic [Bufs-1:0][Bufs-1:0] buf_older_q;
  logic aw_valid_q;
  bank_idx_t aw_bank_q;
  wbuf_idx_t aw_wbuf_q;
  pend_idx_t aw_entry_q;
  line_addr_t aw_line_q;
  logic w_last_fire;
  buf_ref_t w_ref;
  logic b_valid_q;
  axi_id_t b_id_q;
  logic [1:0] b_resp_q;

  assign pend_valid_o = pend_valid_q;

  // buffers freed without a write
  logic [Banks-1:0] clean_free;
  pend_idx_t [Banks-1:0] clean_entry;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      clean_free[b]  = wbuf_done_valid_i[b] && !wbuf_done_dirty_i[b];
      clean_entry[b] = buf_entry_q[b][wbuf_done_idx_i[b]];
    end
  end

  // allocation
  logic [Banks-1:0][Wbufs-1:0] buf_free;
  logic [Banks-1:0] alloc;
  wbuf_idx_t [Banks-1:0] alloc_buf;
  pend_idx_t [Banks-1:0] alloc_entry;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int i = 0; i < Wbufs; i++) begin
        buf_free[b][i] = (buf_state_q[b][i] == BUF_FREE);
      end
      alloc[b] = live_i && wbuf_req_valid_i[b] && (buf_free[b] != '0) && (pend_valid_q[b] != '1);
      alloc_buf[b] = first_wbuf(buf_free[b]);
      alloc_entry[b] = first_pend(~pend_valid_q[b]);
    end
  end

  assign wbuf_gnt_valid_o = alloc;
  assign wbuf_gnt_idx_o   = alloc_buf;

  // send pick, the oldest ready buffer whose line has no older write
  logic [Bufs-1:0] buf_ready_set;
  logic [Bufs-1:0] send_elig;
  logic [Bufs-1:0] send_pick;
  logic send_room;
  logic send_valid;
  buf_ref_t send_ref;
  pend_idx_t send_entry;
  line_addr_t send_line;
  logic send_poison;
  logic wq_full;

  assign send_room = (!aw_valid_q || m_axi_awready_i) && !wq_full;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int i = 0; i < Wbufs; i++) begin
        buf_ready_set[b*Wbufs+i] = wbuf_done_valid_i[b] && wbuf_done_dirty_i[b] &&
            (wbuf_done_idx_i[b] == wbuf_idx_t'(i));
        send_elig[b*Wbufs+i] = (buf_state_q[b][i] == BUF_READY) &&
            (pend_older_q[b][buf_entry_q[b][i]] == '0);
      end
    end
    for (int k = 0; k < Bufs; k++) begin
      send_pick[k] = send_room && send_elig[k];
      for (int j = 0; j < Bufs; j++) begin
        if ((j != k) && send_elig[j] && buf_older_q[j][k]) send_pick[k] = 1'b0;
      end
    end
    send_valid = |send_pick;
  end

  always_comb begin
    send_ref = '0;
    send_entry = '0;
    send_line = '0;
    send_poison = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      for (int i = 0; i < Wbufs; i++) begin
        if (send_pick[b*Wbufs+i]) begin
          send_ref.bank = send_ref.bank | bank_idx_t'(b);
          send_ref.wbuf = send_ref.wbuf | wbuf_idx_t'(i);
          send_entry = send_entry | buf_entry_q[b][i];
          send_line = send_line | pend_line_q[b][buf_entry_q[b][i]];
          send_poison = send_poison | buf_poisoned[b][i];
        end
      end
    end
  end

  // address channel
  logic aw_fire;

  assign aw_fire = aw_valid_q && m_axi_awready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_bank_q  <= '0;
      aw_wbuf_q  <= '0;
      aw_entry_q <= '0;
      aw_line_q  <= '0;
    end else if (!aw_valid_q || m_axi_awready_i) begin
      aw_valid_q <= send_valid;
      if (send_valid) begin
        aw_bank_q  <= send_ref.bank;
        aw_wbuf_q  <= send_ref.wbuf;
        aw_entry_q <= send_entry;
        aw_line_q  <= send_line;
      end
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o = write_id(int'(aw_bank_q), aw_wbuf_q);
  assign m_axi_awaddr_o = {aw_line_q, {LineOffsetBits{1'b0}}};
  assign m_axi_awlen_o = AxiLenLine;
  assign m_axi_awsize_o = AxiSizeBeat;
  assign m_axi_awburst_o = AxiBurstIncr;
  assign m_axi_awcache_o = AxiCacheModifiable;
  assign m_axi_awprot_o = 3'b000;

  // pending-write and failed-write tables
  svl2_mem_wbuf_table #(
      .Cfg(Cfg)
  ) u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (alloc),
      .alloc_entry_i    (alloc_entry),
      .alloc_wbuf_i     (alloc_buf),
      .alloc_line_i     (wbuf_req_line_i),
      .alloc_cmo_i      (wbuf_req_cmo_i),
      .clean_free_i     (clean_free),
      .clean_entry_i    (clean_entry),
      .send_valid_i     (send_valid),
      .send_bank_i      (send_ref.bank),
      .send_entry_i     (send_entry),
      .send_poison_i    (send_poison),
      .aw_fire_i        (aw_fire),
      .aw_bank_i        (aw_bank_q),
      .aw_wbuf_i        (aw_wbuf_q),
      .aw_entry_i       (aw_entry_q),
      .b_valid_i        (b_valid_q),
      .b_id_i           (b_id_q),
      .b_resp_i         (b_resp_q),
      .rd_line_i        (rd_line_i),
      .rd_pending_o     (rd_pending_o),
      .fill_bank_i      (fill_bank_i),
      .fill_line_i      (fill_line_i),
      .fill_failed_o    (fill_failed_o),
      .failed_wr_clear_i(failed_wr_clear_i),
      .pend_valid_o     (pend_valid_q),
      .pend_issued_o    (pend_issued_q),
      .pend_line_o      (pend_line_q),
      .pend_wbuf_o      (pend_wbuf_q),
      .pend_older_o     (pend_older_q),
      .wb_err_valid_o   (wb_err_valid_o),
      .wb_err_type_o    (wb_err_type_o),
      .wb_err_line_o    (wb_err_line_o),
      .ovf_err_valid_o  (ovf_err_valid_o),
      .ovf_err_line_o   (ovf_err_line_o),
      .wr_resp_err_o    (wr_resp_err_o)
  );

  // buffer rams and data channel
  svl2_mem_wbuf_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wbuf_l2_valid_i (wbuf_l2_valid_i),
      .wbuf_l2_idx_i   (wbuf_l2_idx_i),
      .wbuf_l2_data_i  (wbuf_l2_data_i),
      .wbuf_snp_valid_i(wbuf_snp_valid_i),
      .wbuf_snp_idx_i  (wbuf_snp_idx_i),
      .wbuf_snp_data_i (wbuf_snp_data_i),
      .snooped_i       (buf_snooped_q),
      .poisoned_o      (buf_poisoned),
      .send_valid_i    (send_valid),
      .send_bank_i     (send_ref.bank),
      .send_wbuf_i     (send_ref.wbuf),
      .queue_full_o    (wq_full),
      .sent_o          (w_last_fire),
      .sent_bank_o     (w_ref.bank),
      .sent_wbuf_o     (w_ref.wbuf),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i)
  );

  // response channel, registered ahead of the table lookup
  assign m_axi_bready_o = live_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q <= '0;
      b_resp_q <= '0;
    end else begin
      b_valid_q <= m_axi_bvalid_i && live_i;
      if (m_axi_bvalid_i && live_i) begin
        b_id_q   <= m_axi_bid_i;
        b_resp_q <= m_axi_bresp_i;
      end
    end
  end

  // buffer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < Banks; b++) begin
        for (int i = 0; i < Wbufs; i++) begin
          buf_state_q[b][i] <= BUF_FREE;
          buf_entry_q[b][i] <= '0;
        end
      end
      buf_snooped_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        for (int i = 0; i < Wbufs; i++) begin
          unique case (buf_state_q[b][i])
            BUF_FREE: begin
              if (alloc[b] && (alloc_buf[b] == wbuf_idx_t'(i))) begin
                buf_state_q[b][i]   <= BUF_FILL;
                buf_entry_q[b][i]   <= alloc_entry[b];
                buf_snooped_q[b][i] <= 1'b0;
              end
            end
            BUF_FILL: begin
              if (wbuf_snp_valid_i[b] && (wbuf_snp_idx_i[b] == wbuf_idx_t'(i))) begin
                buf_snooped_q[b][i] <= 1'b1;
              end
              if (wbuf_done_valid_i[b] && (wbuf_done_idx_i[b] == wbuf_idx_t'(i))) begin
                buf_state_q[b][i] <= wbuf_done_dirty_i[b] ? BUF_READY : BUF_FREE;
              end
            end
            BUF_READY: begin
              if (send_pick[b*Wbufs+i]) begin
                buf_state_q[b][i] <= BUF_SEND;
              end
            end
            BUF_SEND: begin
              if (w_last_fire && (w_ref.bank == bank_idx_t'(b)) &&
                  (w_ref.wbuf == wbuf_idx_t'(i))) begin
                buf_state_q[b][i] <= BUF_FREE;
              end
            end
            default: buf_state_q[b][i] <= BUF_FREE;
          endcase
        end
      end
    end
  end

  // send age, in order of becoming ready, lower index first on a tie
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_older_q <= '0;
    end else begin
      for (int k = 0; k < Bufs; k++) begin
        for (int j = 0; j < Bufs; j++) begin
          if (j != k) begin
            if (buf_ready_set[k] && buf_ready_set[j]) begin
              buf_older_q[k][j] <= (k < j);
            end else if (buf_ready_set[k]) begin
              buf_older_q[k][j] <= 1'b0;
            end else if (buf_ready_set[j]) begin
              buf_older_q[k][j] <= 1'b1;
            end
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // entries whose buffer has not been picked yet
  pend_mask_t [Banks-1:0] pend_waiting;
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      pend_waiting[b] = '0;
      for (int i = 0; i < Wbufs; i++) begin
        if ((buf_state_q[b][i] == BUF_FILL) || (buf_state_q[b][i] == BUF_READY)) begin
          pend_waiting[b][buf_entry_q[b][i]] = 1'b1;
        end
      end
    end
  end

  // axi payload held under back-pressure
  aw_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(
      m_axi_awid_o
  ) && $stable(
      m_axi_awaddr_o
  ));

  // nothing offered or taken in reset
  axi_quiet_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !m_axi_awvalid_o && !m_axi_wvalid_o &&
      !m_axi_bready_o);

  for (genvar b = 0; b < Banks; b++) begin : g_bank_checks
    for (genvar e = 0; e < PendEntries; e++) begin : g_entry
      // a line's write leaves its buffer only once no older write of the line is pending
      sent_has_no_older_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pend_valid_q[b][e] && !pend_waiting[b][e] |-> (pend_older_q[b][e] == '0));
      for (genvar j = 0; j < PendEntries; j++) begin : g_other
        if (j != e) begin : g_pair
          one_write_per_line_a :
          assert property (@(posedge clk_i) disable iff (!rst_ni)
              pend_valid_q[b][e] && pend_valid_q[b][j] && !pend_waiting[b][e] &&
              !pend_waiting[b][j] |-> (pend_line_q[b][e] != pend_line_q[b][j]));
        end
      end
    end

    for (genvar i = 0; i < Wbufs; i++) begin : g_buf
      // a held buffer owns its own live entry
      buf_owns_entry_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (buf_state_q[b][i] != BUF_FREE) |-> pend_valid_q[b][buf_entry_q[b][i]] &&
          (pend_wbuf_q[b][buf_entry_q[b][i]] == wbuf_idx_t'(i)) &&
          !pend_issued_q[b][buf_entry_q[b][i]] || (buf_state_q[b][i] == BUF_SEND));
      for (genvar j = 0; j < Wbufs; j++) begin : g_other
        if (j != i) begin : g_pair
          buf_entry_unique_a :
          assert property (@(posedge clk_i) disable iff (!rst_ni)
              (buf_state_q[b][i] != BUF_FREE) && (buf_state_q[b][j] != BUF_FREE) |->
              (buf_entry_q[b][i] != buf_entry_q[b][j]));
        end
      end
    end

    // the bank writes a buffer only while it fills
    l2_write_to_filling_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wbuf_l2_valid_i[b] |-> (buf_state_q[b][wbuf_l2_idx_i[b]] == BUF_FILL));
    snp_write_to_filling_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wbuf_snp_valid_i[b] |-> (buf_state_q[b][wbuf_snp_idx_i[b]] == BUF_FILL));
    done_to_filling_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wbuf_done_valid_i[b] |-> (buf_state_q[b][wbuf_done_idx_i[b]] == BUF_FILL));
    // the port holds snoop responses back while the data unit writes a victim line
    one_buffer_write_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wbuf_l2_valid_i[b] && wbuf_snp_valid_i[b] |-> (wbuf_l2_idx_i[b] == wbuf_snp_idx_i[b]));
  end
`endif

endmodule
