module svl2_mem_wbuf_table
  import svl2_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgFull,
    localparam int unsigned WbufBits = idx_bits(Cfg.wbufs),
    localparam int unsigned BankIdxBits = idx_bits(Cfg.banks),
    localparam int unsigned PendEntries = 2 * Cfg.wbufs,
    localparam int unsigned PendBits = idx_bits(PendEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    // new entries, one per bank and cycle
    input logic       [Cfg.banks-1:0]               alloc_i,
    input logic       [Cfg.banks-1:0][PendBits-1:0] alloc_entry_i,
    input logic       [Cfg.banks-1:0][WbufBits-1:0] alloc_wbuf_i,
    input line_addr_t [Cfg.banks-1:0]               alloc_line_i,
    input logic       [Cfg.banks-1:0]               alloc_cmo_i,

    // entries of buffers freed without a write
    input logic [Cfg.banks-1:0]               clean_free_i,
    input logic [Cfg.banks-1:0][PendBits-1:0] clean_entry_i,

    // send pick and address channel
    input logic                   send_valid_i,
    input logic [BankIdxBits-1:0] send_bank_i,
    input logic [   PendBits-1:0] send_entry_i,
    input logic                   send_poison_i,
    input logic                   aw_fire_i,
    input logic [BankIdxBits-1:0] aw_bank_i,
    input logic [   WbufBits-1:0] aw_wbuf_i,
    input logic [   PendBits-1:0] aw_entry_i,

    // registered write response
    input logic                 b_valid_i,
    input logic [AxiIdBits-1:0] b_id_i,
    input logic [          1:0] b_resp_i,

    // lookups for the read side
    input  line_addr_t [  Cfg.banks-1:0] rd_line_i,
    output logic       [  Cfg.banks-1:0] rd_pending_o,
    input  logic       [BankIdxBits-1:0] fill_bank_i,
    input  line_addr_t                   fill_line_i,
    output logic                         fill_failed_o,
    input  logic                         failed_wr_clear_i,

    // pending-write entries
    output logic       [Cfg.banks-1:0][PendEntries-1:0]                  pend_valid_o,
    output logic       [Cfg.banks-1:0][PendEntries-1:0]                  pend_issued_o,
    output line_addr_t [Cfg.banks-1:0][PendEntries-1:0]                  pend_line_o,
    output logic       [Cfg.banks-1:0][PendEntries-1:0][   WbufBits-1:0] pend_wbuf_o,
    output logic       [Cfg.banks-1:0][PendEntries-1:0][PendEntries-1:0] pend_older_o,

    // write-back error events
    output logic       wb_err_valid_o,
    output err_type_e  wb_err_type_o,
    output line_addr_t wb_err_line_o,
    output logic       ovf_err_valid_o,
    output line_addr_t ovf_err_line_o,
    output logic       wr_resp_err_o
);

  localparam int unsigned Banks = Cfg.banks;
  localparam int unsigned FailEntries = Cfg.failed_wr_entries;

  typedef logic [WbufBits-1:0] wbuf_idx_t;
  typedef logic [PendBits-1:0] pend_idx_t;
  typedef logic [PendEntries-1:0] pend_mask_t;
  typedef logic [FailEntries-1:0] fail_mask_t;
  typedef logic [BankIdxBits-1:0] bank_idx_t;
  typedef logic [AxiIdBits-1:0] axi_id_t;

  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  function automatic axi_id_t write_id(int unsigned bank, wbuf_idx_t wbuf);
    axi_id_t id;
    id = '0;
    id[AxiIdBits-1] = (bank != 0);
    id[WbufBits-1:0] = wbuf;
    return id;
  endfunction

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
        b_retire[b][e] = b_valid_i && pend_valid_q[b][e] && pend_issued_q[b][e] &&
            (b_id_i == write_id(b, pend_wbuf_q[b][e])) && (pend_order_q[b][e] == '0);
        if (b_retire[b][e]) begin
          b_line   = b_line | pend_line_q[b][e];
          b_poison = b_poison | pend_poison_q[b][e];
          b_cmo    = b_cmo | pend_cmo_q[b][e];
        end
      end
      b_retire_bank[b] = |b_retire[b];
    end
    b_any = |b_retire_bank;
    b_resp_err = (b_resp_i == AxiRespSlvErr) || (b_resp_i == AxiRespDecErr);
    b_fail = b_any && (b_resp_err || b_poison);
  end

  assign wr_resp_err_o = b_any && b_resp_err && b_cmo;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int e = 0; e < PendEntries; e++) begin
        pend_line_o[b][e]  = pend_line_q[b][e];
        pend_wbuf_o[b][e]  = pend_wbuf_q[b][e];
        pend_older_o[b][e] = pend_older_q[b][e];
      end
    end
  end

  assign pend_valid_o  = pend_valid_q;
  assign pend_issued_o = pend_issued_q;

  // entries that leave this cycle
  pend_mask_t [Banks-1:0] leave;
  pend_mask_t [Banks-1:0] alloc_older;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      leave[b] = b_retire[b];
      if (clean_free_i[b]) begin
        leave[b][clean_entry_i[b]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int e = 0; e < PendEntries; e++) begin
        alloc_older[b][e] = pend_valid_q[b][e] && !leave[b][e] &&
            (pend_line_q[b][e] == alloc_line_i[b]);
      end
    end
  end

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

  // same-id writes are answered in address order, so each counts the earlier ones unanswered
  pend_idx_t aw_order;

  always_comb begin
    aw_order = '0;
    for (int b = 0; b < Banks; b++) begin
      for (int e = 0; e < PendEntries; e++) begin
        if ((aw_bank_i == bank_idx_t'(b)) && pend_valid_q[b][e] && pend_issued_q[b][e] &&
            !b_retire[b][e] && (pend_wbuf_q[b][e] == aw_wbuf_i)) begin
          aw_order = aw_order + 1'b1;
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

          if (alloc_i[b] && (alloc_entry_i[b] == pend_idx_t'(e))) begin
            pend_valid_q[b][e]  <= 1'b1;
            pend_issued_q[b][e] <= 1'b0;
            pend_poison_q[b][e] <= 1'b0;
            pend_cmo_q[b][e]    <= alloc_cmo_i[b];
            pend_line_q[b][e]   <= alloc_line_i[b];
            pend_wbuf_q[b][e]   <= alloc_wbuf_i[b];
            pend_older_q[b][e]  <= alloc_older[b];
          end

          if (send_valid_i && (send_bank_i == bank_idx_t'(b)) &&
              (send_entry_i == pend_idx_t'(e))) begin
            pend_poison_q[b][e] <= send_poison_i;
          end

          if (aw_fire_i && (aw_bank_i == bank_idx_t'(b)) && (aw_entry_i == pend_idx_t'(e))) begin
            pend_issued_q[b][e] <= 1'b1;
            pend_order_q[b][e]  <= aw_order;
          end else if (b_any && (b_id_i == write_id(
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
  // every b response answers exactly one issued write
  b_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> $onehot(b_retire));

  for (genvar b = 0; b < Banks; b++) begin : g_bank_checks
    for (genvar e = 0; e < PendEntries; e++) begin : g_entry
      for (genvar j = 0; j < PendEntries; j++) begin : g_other
        if (j != e) begin : g_pair
          line_order_total_a :
          assert property (@(posedge clk_i) disable iff (!rst_ni)
              pend_valid_q[b][e] && pend_valid_q[b][j] &&
              (pend_line_q[b][e] == pend_line_q[b][j]) |->
              (pend_older_q[b][e][j] != pend_older_q[b][j][e]));
        end
      end
    end

    leave_valid_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (leave[b] & ~pend_valid_q[b]) == '0);
  end
`endif

endmodule
