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
  localparam int unsigned FailEntries = Cfg.failed_wr_entries;
  localparam int unsigned WqDepth = 2;

  typedef logic [WbufBits-1:0] wbuf_idx_t;
  typedef logic [PendBits-1:0] pend_idx_t;
  typedef logic [PendEntries-1:0] pend_mask_t;
  typedef logic [FailEntries-1:0] fail_mask_t;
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
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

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
  logic [Banks-1:0][Wbufs-1:0] buf_poisoned_q;

  // pending-write table
  pend_mask_t [Banks-1:0] pend_valid_q;
  pend_mask_t [Banks-1:0] pend_issued_q;
  pend_mask_t [Banks-1:0] pend_poison_q;
  pend_mask_t [Banks-1:0] pend_cmo_q;
  line_addr_t pend_line_q[Banks][PendEntries];
  wbuf_idx_t pend_wbuf_q[Banks][PendEntries];
  pend_idx_t pend_order_q[Banks][PendEntries];
  pend_mask_t pend_older_q[Banks][PendEntries];

  // failed-write table
  fail_mask_t [Banks-1:0] fail_valid_q;
  line_addr_t fail_line_q[Banks][FailEntries];

  // send order and channel registers
  logic [Bufs-1:0][Bufs-1:0] buf_older_q;
  logic aw_valid_q;
  bank_idx_t aw_bank_q;
  wbuf_idx_t aw_wbuf_q;
  pend_idx_t aw_entry_q;
  line_addr_t aw_line_q;
  logic w_valid_q;
  logic w_last_q;
  buf_ref_t w_ref_q;
  logic w_beat_q;
  logic b_valid_q;
  axi_id_t b_id_q;
  logic [1:0] b_resp_q;

  // b response match
  pend_mask_t [Banks-1:0] b_retire;
  logic [Banks-1:0] b_retire_bank;
  logic b_any;
  line_addr_t b_line;
  logic b_poison;
  logic b_cmo;
  logic b_resp_err;
  logic b_fail;

  always_comb begin
    b_line   = '0;
    b_poison = 1'b0;
    b_cmo    = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      for (int e = 0; e < PendEntries; e++) begin
        b_retire[b][e] = b_valid_q && pend_valid_q[b][e] && pend_issued_q[b][e] &&
            (b_id_q == write_id(b, pend_wbuf_q[b][e])) && (pend_order_q[b][e] == '0);
        if (b_retire[b][e]) begin
          b_line   = b_line | pend_line_q[b][e];
          b_poison = b_poison | pend_poison_q[b][e];
          b_cmo    = b_cmo | pend_cmo_q[b][e];
        end
      end
      b_retire_bank[b] = |b_retire[b];
    end
    b_any = |b_retire_bank;
    b_resp_err = (b_resp_q == AxiRespSlvErr) || (b_resp_q == AxiRespDecErr);
    b_fail = b_any && (b_resp_err || b_poison);
  end

  assign pend_valid_o  = pend_valid_q;
  assign wr_resp_err_o = b_any && b_resp_err && b_cmo;

  // entries that leave this cycle
  logic [Banks-1:0] clean_free;
  pend_mask_t [Banks-1:0] leave;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      clean_free[b] = wbuf_done_valid_i[b] && !wbuf_done_dirty_i[b];
      leave[b] = b_retire[b];
      if (clean_free[b]) begin
        leave[b][buf_entry_q[b][wbuf_done_idx_i[b]]] = 1'b1;
      end
    end
  end

  // allocation
  logic [Banks-1:0][Wbufs-1:0] buf_free;
  logic [Banks-1:0] alloc;
  wbuf_idx_t [Banks-1:0] alloc_buf;
  pend_idx_t [Banks-1:0] alloc_entry;
  pend_mask_t [Banks-1:0] alloc_older;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int i = 0; i < Wbufs; i++) begin
        buf_free[b][i] = (buf_state_q[b][i] == BUF_FREE);
      end
      alloc[b] = live_i && wbuf_req_valid_i[b] && (buf_free[b] != '0) && (pend_valid_q[b] != '1);
      alloc_buf[b] = first_wbuf(buf_free[b]);
      alloc_entry[b] = first_pend(~pend_valid_q[b]);
      for (int e = 0; e < PendEntries; e++) begin
        alloc_older[b][e] = pend_valid_q[b][e] && !leave[b][e] &&
            (pend_line_q[b][e] == wbuf_req_line_i[b]);
      end
    end
  end

  assign wbuf_gnt_valid_o = alloc;
  assign wbuf_gnt_idx_o   = alloc_buf;

  // pending lookup for reads
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      rd_pending_o[b] = 1'b0;
      for (int e = 0; e < PendEntries; e++) begin
        if (pend_valid_q[b][e] && (pend_line_q[b][e] == rd_line_i[b])) rd_pending_o[b] = 1'b1;
      end
    end
  end

  // failed lookup for fills
  always_comb begin
    fill_failed_o = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      for (int f = 0; f < FailEntries; f++) begin
        if ((fill_bank_i == bank_idx_t'(b)) && fail_valid_q[b][f] &&
            (fail_line_q[b][f] == fill_line_i)) begin
          fill_failed_o = 1'b1;
        end
      end
    end
  end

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
  logic wq_empty;
  logic [$clog2(WqDepth+1)-1:0] unused_wq_count;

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
          send_poison = send_poison | buf_poisoned_q[b][i];
        end
      end
    end
  end

  // address channel
  logic aw_fire;
  pend_idx_t aw_order;

  assign aw_fire = aw_valid_q && m_axi_awready_i;

  // same-id writes are answered in address order, so each counts the earlier ones unanswered
  always_comb begin
    aw_order = '0;
    for (int b = 0; b < Banks; b++) begin
      for (int e = 0; e < PendEntries; e++) begin
        if ((aw_bank_q == bank_idx_t'(b)) && pend_valid_q[b][e] && pend_issued_q[b][e] &&
            !b_retire[b][e] && (pend_wbuf_q[b][e] == aw_wbuf_q)) begin
          aw_order = aw_order + 1'b1;
        end
      end
    end
  end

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

  // data channel, buffers in address order
  buf_ref_t wq_head;
  logic w_load;
  logic w_hold;
  logic w_last_fire;
  buf_ref_t w_read_ref;
  svl2_line_t [Banks-1:0] buf_rd_line;
  beat_data_t w_beat_data;

  svl2_fifo #(
      .data_t(buf_ref_t),
      .Depth (WqDepth)
  ) u_wq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (send_valid),
      .data_i (send_ref),
      .pop_i  (w_load && w_beat_q),
      .data_o (wq_head),
      .empty_o(wq_empty),
      .full_o (wq_full),
      .count_o(unused_wq_count)
  );

  assign w_load = !wq_empty && (!w_valid_q || m_axi_wready_i);
  assign w_hold = w_valid_q && !m_axi_wready_i;
  assign w_last_fire = w_valid_q && m_axi_wready_i && w_last_q;

  // a stalled beat reads its row again, because the macro output does not hold
  assign w_read_ref = w_load ? wq_head : w_ref_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
      w_ref_q   <= '0;
      w_beat_q  <= 1'b0;
    end else if (!w_valid_q || m_axi_wready_i) begin
      w_valid_q <= !wq_empty;
      if (w_load) begin
        w_last_q <= w_beat_q;
        w_ref_q  <= wq_head;
        w_beat_q <= !w_beat_q;
      end
    end
  end

  always_comb begin
    w_beat_data = '0;
    for (int b = 0; b < Banks; b++) begin
      if (w_ref_q.bank == bank_idx_t'(b)) begin
        w_beat_data = w_last_q ? buf_rd_line[b].data[LineBits-1:BeatBits] :
            buf_rd_line[b].data[BeatBits-1:0];
      end
    end
  end

  assign m_axi_wvalid_o = w_valid_q;
  assign m_axi_wdata_o  = w_beat_data;
  assign m_axi_wstrb_o  = '1;
  assign m_axi_wlast_o  = w_last_q;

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
              if (w_last_fire && (w_ref_q.bank == bank_idx_t'(b)) &&
                  (w_ref_q.wbuf == wbuf_idx_t'(i))) begin
                buf_state_q[b][i] <= BUF_FREE;
              end
            end
            default: buf_state_q[b][i] <= BUF_FREE;
          endcase
        end
      end
    end
  end

  // buffer data, one write per bank and cycle; l1 snoop data wins over the l2 copy
  logic [Banks-1:0] buf_wr_en;
  wbuf_idx_t [Banks-1:0] buf_wr_idx;
  svl2_line_t [Banks-1:0] buf_wr_line;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      buf_wr_en[b]   = wbuf_snp_valid_i[b];
      buf_wr_idx[b]  = wbuf_snp_idx_i[b];
      buf_wr_line[b] = wbuf_snp_data_i[b];
      if (!wbuf_snp_valid_i[b] && wbuf_l2_valid_i[b] && !buf_snooped_q[b][wbuf_l2_idx_i[b]]) begin
        buf_wr_en[b]   = 1'b1;
        buf_wr_idx[b]  = wbuf_l2_idx_i[b];
        buf_wr_line[b] = wbuf_l2_data_i[b];
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : gen_buf_ram
    svl2_sram_1r1w #(
        .Depth(Wbufs),
        .Width($bits(svl2_line_t))
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  ((w_load || w_hold) && (w_read_ref.bank == bank_idx_t'(b))),
        .rd_addr_i(w_read_ref.wbuf),
        .rd_data_o(buf_rd_line[b]),
        .wr_en_i  (buf_wr_en[b]),
        .wr_addr_i(buf_wr_idx[b]),
        .wr_data_i(buf_wr_line[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_poisoned_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (buf_wr_en[b]) begin
          buf_poisoned_q[b][buf_wr_idx[b]] <= (buf_wr_line[b].poison != '0);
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

  // pending-write entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q  <= '0;
      pend_issued_q <= '0;
      pend_poison_q <= '0;
      pend_cmo_q    <= '0;
      for (int b = 0; b < Banks; b++) begin
        for (int e = 0; e < PendEntries; e++) begin
          pend_line_q[b][e]  <= '0;
          pend_wbuf_q[b][e]  <= '0;
          pend_order_q[b][e] <= '0;
          pend_older_q[b][e] <= '0;
        end
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        for (int e = 0; e < PendEntries; e++) begin
          pend_older_q[b][e] <= pend_older_q[b][e] & ~leave[b];

          if (leave[b][e]) begin
            pend_valid_q[b][e] <= 1'b0;
          end

          if (alloc[b] && (alloc_entry[b] == pend_idx_t'(e))) begin
            pend_valid_q[b][e]  <= 1'b1;
            pend_issued_q[b][e] <= 1'b0;
            pend_poison_q[b][e] <= 1'b0;
            pend_cmo_q[b][e]    <= wbuf_req_cmo_i[b];
            pend_line_q[b][e]   <= wbuf_req_line_i[b];
            pend_wbuf_q[b][e]   <= alloc_buf[b];
            pend_older_q[b][e]  <= alloc_older[b];
          end

          if (send_valid && (send_ref.bank == bank_idx_t'(b)) &&
              (send_entry == pend_idx_t'(e))) begin
            pend_poison_q[b][e] <= send_poison;
          end

          if (aw_fire && (aw_bank_q == bank_idx_t'(b)) && (aw_entry_q == pend_idx_t'(e))) begin
            pend_issued_q[b][e] <= 1'b1;
            pend_order_q[b][e]  <= aw_order;
          end else if (b_any && (b_id_q == write_id(
                  b, pend_wbuf_q[b][e]
              )) && pend_valid_q[b][e] && pend_issued_q[b][e] && !b_retire[b][e]) begin
            pend_order_q[b][e] <= pend_order_q[b][e] - 1'b1;
          end
        end
      end
    end
  end

  // failed-write table, a same-cycle insert survives a clear
  fail_mask_t [Banks-1:0] fail_kept;
  fail_mask_t [Banks-1:0] fail_hit;
  fail_mask_t [Banks-1:0] fail_slot;
  fail_mask_t [Banks-1:0] fail_valid_next;
  logic [Banks-1:0] fail_insert;
  logic [Banks-1:0] fail_overflow;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      fail_kept[b] = failed_wr_clear_i ? '0 : fail_valid_q[b];
      for (int f = 0; f < FailEntries; f++) begin
        fail_hit[b][f] = fail_kept[b][f] && (fail_line_q[b][f] == b_line);
      end
      fail_slot[b] = ~fail_kept[b] & (fail_kept[b] + 1'b1);
      fail_insert[b] = b_retire_bank[b] && b_fail && (fail_hit[b] == '0) && (fail_kept[b] != '1);
      fail_overflow[b] = b_retire_bank[b] && b_fail && (fail_hit[b] == '0) && (fail_kept[b] == '1);
      fail_valid_next[b] = fail_kept[b];
      if (b_retire_bank[b] && !b_fail) begin
        fail_valid_next[b] = fail_valid_next[b] & ~fail_hit[b];
      end
      if (fail_insert[b]) begin
        fail_valid_next[b] = fail_valid_next[b] | fail_slot[b];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_valid_q <= '0;
      for (int b = 0; b < Banks; b++) begin
        for (int f = 0; f < FailEntries; f++) begin
          fail_line_q[b][f] <= '0;
        end
      end
    end else begin
      fail_valid_q <= fail_valid_next;
      for (int b = 0; b < Banks; b++) begin
        for (int f = 0; f < FailEntries; f++) begin
          if (fail_insert[b] && fail_slot[b][f]) begin
            fail_line_q[b][f] <= b_line;
          end
        end
      end
    end
  end

  // a response error is reported ahead of poison when a write has both
  assign wb_err_valid_o  = b_fail;
  assign wb_err_type_o   = b_resp_err ? ERR_WB_RESP : ERR_WB_POISON;
  assign wb_err_line_o   = b_line;
  assign ovf_err_valid_o = |fail_overflow;
  assign ovf_err_line_o  = b_line;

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
  w_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(
      m_axi_wdata_o
  ) && $stable(
      m_axi_wlast_o
  ));

  // wlast on every second beat
  logic w_count_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) w_count_q <= 1'b0;
    else if (m_axi_wvalid_o && m_axi_wready_i) w_count_q <= !w_count_q;
  end
  wlast_second_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid_o |-> (m_axi_wlast_o == w_count_q));

  // nothing offered or taken in reset
  axi_quiet_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !m_axi_awvalid_o && !m_axi_wvalid_o &&
      !m_axi_bready_o);

  // every b response answers exactly one issued write
  b_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> $onehot(b_retire));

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
          line_order_total_a :
          assert property (@(posedge clk_i) disable iff (!rst_ni)
              pend_valid_q[b][e] && pend_valid_q[b][j] &&
              (pend_line_q[b][e] == pend_line_q[b][j]) |->
              (pend_older_q[b][e][j] != pend_older_q[b][j][e]));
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
    leave_valid_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (leave[b] & ~pend_valid_q[b]) == '0);
  end
`endif

endmodule
