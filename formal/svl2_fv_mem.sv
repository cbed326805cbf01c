module svl2_fv_mem (
    input logic clk_i,

    // bank side, lines built from a few free bits
    input logic       rd_req_valid_i,
    input logic       rd_req_mshr_i,
    input logic [2:0] rd_req_line_i,
    input logic       wbuf_req_valid_i,
    input logic [2:0] wbuf_req_line_i,
    input logic       wbuf_l2_valid_i,
    input logic       wbuf_snp_valid_i,
    input logic       wbuf_done_valid_i,
    input logic       wbuf_done_dirty_i,
    input logic       wbuf_poison_i,
    input logic       failed_wr_clear_i,

    // memory side
    input logic                           m_axi_awready_i,
    input logic                           m_axi_wready_i,
    input logic [svl2_pkg::AxiIdBits-1:0] m_axi_bid_i,
    input logic [                    1:0] m_axi_bresp_i,
    input logic                           m_axi_bvalid_i,
    input logic                           m_axi_arready_i,
    input logic [svl2_pkg::AxiIdBits-1:0] m_axi_rid_i,
    input logic [                    1:0] m_axi_rresp_i,
    input logic                           m_axi_rlast_i,
    input logic                           m_axi_rvalid_i,

    // the watched line
    input logic [2:0] watch_line_i
);

  import svl2_pkg::*;

  localparam svl2_cfg_t Cfg = CfgFormal;
  localparam int unsigned Mshrs = Cfg.mshrs;
  localparam int unsigned Outstanding = 2 * Cfg.wbufs;

  // reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // Lines are only compared for equality, so three bits give enough distinct lines for the
  // two reads, two pending writes and the requests of one cycle.
  line_addr_t rd_line;
  line_addr_t wbuf_line;
  line_addr_t watch_line;
  svl2_line_t wbuf_data;

  assign rd_line = line_addr_t'(rd_req_line_i);
  assign wbuf_line = line_addr_t'(wbuf_req_line_i);
  assign watch_line = line_addr_t'(watch_line_i);
  assign wbuf_data = '{poison: {WordsPerLine{wbuf_poison_i}}, data: '0};

  logic rd_req_ready;
  logic fill_valid;
  logic fill_mshr;
  logic fill_beat;
  beat_data_t fill_data;
  logic fill_err;
  logic fill_poison;
  logic wbuf_gnt_valid;
  logic [0:0] wbuf_gnt_idx;
  logic err_valid;
  err_type_e err_type;
  line_addr_t err_line;
  logic [AxiIdBits-1:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;
  logic [AxiIdBits-1:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic rready;

  svl2_mem #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_req_valid_i   (rd_req_valid_i),
      .rd_req_mshr_i    (rd_req_mshr_i),
      .rd_req_line_i    (rd_line),
      .rd_req_ready_o   (rd_req_ready),
      .fill_valid_o     (fill_valid),
      .fill_mshr_o      (fill_mshr),
      .fill_beat_o      (fill_beat),
      .fill_data_o      (fill_data),
      .fill_err_o       (fill_err),
      .fill_poison_o    (fill_poison),
      .wbuf_req_valid_i (wbuf_req_valid_i),
      .wbuf_req_line_i  (wbuf_line),
      .wbuf_req_cmo_i   ('0),
      .wbuf_req_part_i  ('0),
      .wbuf_gnt_valid_o (wbuf_gnt_valid),
      .wbuf_gnt_idx_o   (wbuf_gnt_idx),
      .wbuf_l2_valid_i  (wbuf_l2_valid_i),
      .wbuf_l2_idx_i    (1'b0),
      .wbuf_l2_data_i   (wbuf_data),
      .wbuf_snp_valid_i (wbuf_snp_valid_i),
      .wbuf_snp_idx_i   (1'b0),
      .wbuf_snp_data_i  (wbuf_data),
      .wbuf_done_valid_i(wbuf_done_valid_i),
      .wbuf_done_idx_i  (1'b0),
      .wbuf_done_dirty_i(wbuf_done_dirty_i),
      .failed_wr_clear_i(failed_wr_clear_i),
      .err_valid_o      (err_valid),
      .err_type_o       (err_type),
      .err_line_o       (err_line),
      .m_axi_awid_o     (awid),
      .m_axi_awaddr_o   (awaddr),
      .m_axi_awlen_o    (awlen),
      .m_axi_awsize_o   (awsize),
      .m_axi_awburst_o  (awburst),
      .m_axi_awcache_o  (awcache),
      .m_axi_awprot_o   (awprot),
      .m_axi_awvalid_o  (awvalid),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_wdata_o    (wdata),
      .m_axi_wstrb_o    (wstrb),
      .m_axi_wlast_o    (wlast),
      .m_axi_wvalid_o   (wvalid),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (bready),
      .m_axi_arid_o     (arid),
      .m_axi_araddr_o   (araddr),
      .m_axi_arlen_o    (arlen),
      .m_axi_arsize_o   (arsize),
      .m_axi_arburst_o  (arburst),
      .m_axi_arcache_o  (arcache),
      .m_axi_arprot_o   (arprot),
      .m_axi_arvalid_o  (arvalid),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    ('0),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (rready)
  );

  // the watched line never changes
  logic [2:0] watch_line_q;
  always_ff @(posedge clk_i) watch_line_q <= watch_line_i;
  assume_watch_const :
  assume property (@(posedge clk_i) init_q || watch_line_i == watch_line_q);

  logic aw_fire;
  logic w_last_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic rd_accept;
  logic wbuf_grant;

  assign aw_fire = awvalid && m_axi_awready_i;
  assign w_last_fire = wvalid && m_axi_wready_i && wlast;
  assign b_fire = m_axi_bvalid_i && bready;
  assign ar_fire = arvalid && m_axi_arready_i;
  assign r_fire = m_axi_rvalid_i && rready;
  assign rd_accept = rd_req_valid_i && rd_req_ready;
  assign wbuf_grant = wbuf_req_valid_i && wbuf_gnt_valid;

  // ghost: reads per mshr from acceptance to the last beat, and the burst in progress
  logic [Mshrs-1:0] rd_busy_q;
  line_addr_t [Mshrs-1:0] rd_busy_line_q;
  logic [Mshrs-1:0] ar_sent_q;
  logic r_burst_q;
  logic r_burst_mshr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_busy_q <= '0;
      ar_sent_q <= '0;
      r_burst_q <= 1'b0;
      r_burst_mshr_q <= 1'b0;
    end else begin
      if (r_fire) begin
        r_burst_q <= !m_axi_rlast_i;
        r_burst_mshr_q <= m_axi_rid_i[0];
        if (m_axi_rlast_i) begin
          rd_busy_q[m_axi_rid_i[0]] <= 1'b0;
          ar_sent_q[m_axi_rid_i[0]] <= 1'b0;
        end
      end
      if (ar_fire) ar_sent_q[arid[0]] <= 1'b1;
      if (rd_accept) begin
        rd_busy_q[rd_req_mshr_i] <= 1'b1;
        rd_busy_line_q[rd_req_mshr_i] <= rd_line;
      end
    end
  end

  // ghost: the write-back buffer from grant to completion, and writes sent and unanswered in
  // address order (every write uses the one awid of this build)
  logic buf_busy_q;
  line_addr_t buf_line_q;
  logic [1:0] w_count_q;
  logic [1:0] aw_count_q;
  logic [Outstanding-1:0] aw_watch_q;
  logic [1:0] pend_watch_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      buf_busy_q <= 1'b0;
      w_count_q  <= '0;
      aw_count_q <= '0;
      aw_watch_q <= '0;
    end else begin
      if (wbuf_grant) begin
        buf_busy_q <= 1'b1;
        buf_line_q <= wbuf_line;
      end
      if (wbuf_done_valid_i) buf_busy_q <= 1'b0;
      w_count_q  <= w_count_q + 2'(w_last_fire) - 2'(b_fire);
      aw_count_q <= aw_count_q + 2'(aw_fire) - 2'(b_fire);
      if (b_fire && aw_fire) begin
        aw_watch_q <= (aw_watch_q >> 1) | (Outstanding'(awaddr[39:6] == watch_line)
            << (aw_count_q - 1'b1));
      end else if (b_fire) begin
        aw_watch_q <= aw_watch_q >> 1;
      end else if (aw_fire) begin
        aw_watch_q[aw_count_q[0]] <= awaddr[39:6] == watch_line;
      end
    end
  end

  // ghost: writes of the watched line from buffer grant until their b response, or until the
  // buffer is given back clean
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pend_watch_q <= '0;
    end else begin
      pend_watch_q <= pend_watch_q
          + 2'(wbuf_grant && wbuf_line == watch_line)
          - 2'(wbuf_done_valid_i && !wbuf_done_dirty_i && buf_line_q == watch_line)
          - 2'(b_fire && aw_watch_q[0]);
    end
  end

  // nothing arrives during reset
  assume_idle_in_reset :
  assume property (@(posedge clk_i) rst_ni || (!rd_req_valid_i && !wbuf_req_valid_i
      && !wbuf_l2_valid_i && !wbuf_snp_valid_i && !wbuf_done_valid_i && !m_axi_bvalid_i
      && !m_axi_rvalid_i));

  // one read per mshr in flight
  assume_read_per_mshr :
  assume property (@(posedge clk_i) !rd_req_valid_i || !rd_busy_q[rd_req_mshr_i]);

  // one transaction per line: a line being read is not a victim
  assume_read_not_victim :
  assume property (@(posedge clk_i) !wbuf_req_valid_i
      || !((rd_busy_q[0] && rd_busy_line_q[0] == wbuf_line)
           || (rd_busy_q[1] && rd_busy_line_q[1] == wbuf_line)
           || (rd_req_valid_i && rd_line == wbuf_line)));

  // the buffer request is held until granted, and the buffer is written and completed only
  // between its grant and its completion
  logic wbuf_req_q;
  logic [2:0] wbuf_req_line_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wbuf_req_q <= 1'b0;
    end else begin
      wbuf_req_q <= wbuf_req_valid_i && !wbuf_gnt_valid;
      wbuf_req_line_q <= wbuf_req_line_i;
    end
  end
  assume_wbuf_req_held :
  assume property (@(posedge clk_i) !wbuf_req_q
      || (wbuf_req_valid_i && wbuf_req_line_i == wbuf_req_line_q));
  assume_wbuf_use :
  assume property (@(posedge clk_i) !(wbuf_l2_valid_i || wbuf_snp_valid_i || wbuf_done_valid_i)
      || buf_busy_q);
  assume_one_buffer :
  assume property (@(posedge clk_i) !wbuf_req_valid_i || !buf_busy_q);

  // the memory answers reads in flight, a burst at a time with the second beat last, and
  // without exokay
  assume_r_known :
  assume property (@(posedge clk_i) !m_axi_rvalid_i || (m_axi_rid_i[AxiIdBits-1:1] == '0
      && ar_sent_q[m_axi_rid_i[0]] && m_axi_rresp_i != 2'b01
      && (!r_burst_q || m_axi_rid_i[0] == r_burst_mshr_q) && m_axi_rlast_i == r_burst_q));

  // b only for a write whose address and data have both been taken, with its id
  assume_b_known :
  assume property (@(posedge clk_i) !m_axi_bvalid_i || (m_axi_bid_i == '0
      && aw_count_q != '0 && w_count_q != '0 && m_axi_bresp_i != 2'b01));

  // one write of a line in flight toward memory
  write_once_per_line_a :
  assert property (@(posedge clk_i) !rst_ni || !(aw_fire && awaddr[39:6] == watch_line)
      || (aw_watch_q & ((Outstanding'(1) << aw_count_q) - 1'b1) & ~Outstanding'(b_fire)) == '0);

  // no read of a line while a write of it is pending
  read_not_pending_a :
  assert property (@(posedge clk_i) !rst_ni || !(arvalid && araddr[39:6] == watch_line)
      || pend_watch_q == '0);

  // internal state against the ghost, which makes the properties above inductive
  logic [1:0] pend_valid;
  logic [1:0] pend_issued;
  logic [1:0] pend_is_watch;
  logic [1:0] issued_count;
  logic [1:0] watch_count;
  logic b_watch;
  logic order_bad;

  always_comb begin
    pend_valid = u_dut.u_wbuf.u_table.pend_valid_q[0];
    pend_issued = u_dut.u_wbuf.u_table.pend_issued_q[0];
    issued_count = '0;
    watch_count = '0;
    b_watch = 1'b0;
    order_bad = 1'b0;
    for (int unsigned e = 0; e < Outstanding; e++) begin
      pend_is_watch[e] = u_dut.u_wbuf.u_table.pend_line_q[0][e] == watch_line;
      if (pend_valid[e] && u_dut.u_wbuf.u_table.pend_wbuf_q[0][e] != '0) order_bad = 1'b1;
      issued_count = issued_count + 2'(pend_valid[e] && pend_issued[e]);
      watch_count  = watch_count + 2'(pend_valid[e] && pend_is_watch[e]);
      if (u_dut.u_wbuf.b_valid_q && pend_valid[e] && pend_issued[e]
          && u_dut.u_wbuf.u_table.pend_order_q[0][e] == '0) begin
        b_watch = pend_is_watch[e];
      end
      // the ghost keeps issued writes in address order, shifted by a b being retired
      if (pend_valid[e] && pend_issued[e]) begin
        if (32'(u_dut.u_wbuf.u_table.pend_order_q[0][e]) >= 32'(aw_count_q) + 32'(u_dut.u_wbuf.b_valid_q)) begin
          order_bad = 1'b1;
        end else if (u_dut.u_wbuf.u_table.pend_order_q[0][e] != '0 || !u_dut.u_wbuf.b_valid_q) begin
          if (aw_watch_q[u_dut.u_wbuf.u_table.pend_order_q[0][e][0] ^ u_dut.u_wbuf.b_valid_q]
              != pend_is_watch[e]) begin
            order_bad = 1'b1;
          end
        end
      end
    end
    if (pend_valid == 2'b11 && pend_issued == 2'b11
        && u_dut.u_wbuf.u_table.pend_order_q[0][0] == u_dut.u_wbuf.u_table.pend_order_q[0][1]) begin
      order_bad = 1'b1;
    end
    if ((aw_watch_q >> aw_count_q) != '0) order_bad = 1'b1;
  end

  aw_count_matches_a :
  assert property (@(posedge clk_i) !rst_ni
      || aw_count_q + 2'(u_dut.u_wbuf.b_valid_q) == issued_count);
  aw_order_matches_a :
  assert property (@(posedge clk_i) !rst_ni || !order_bad);
  pend_watch_matches_a :
  assert property (@(posedge clk_i) !rst_ni || pend_watch_q + 2'(b_watch) == watch_count);
  buffer_matches_a :
  assert property (@(posedge clk_i) !rst_ni || (buf_busy_q == (u_dut.u_wbuf.buf_state_q[0][0] == 2'd1)
      && (!buf_busy_q || (pend_valid[u_dut.u_wbuf.buf_entry_q[0][0]]
          && u_dut.u_wbuf.u_table.pend_line_q[0][u_dut.u_wbuf.buf_entry_q[0][0]] == buf_line_q))));
  aw_register_matches_a :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.u_wbuf.aw_valid_q
      || (pend_valid[u_dut.u_wbuf.aw_entry_q] && !pend_issued[u_dut.u_wbuf.aw_entry_q]
          && u_dut.u_wbuf.aw_bank_q == '0 && u_dut.u_wbuf.aw_wbuf_q == '0
          && u_dut.u_wbuf.aw_line_q == u_dut.u_wbuf.u_table.pend_line_q[0][u_dut.u_wbuf.aw_entry_q]));

  // the buffer owns a live entry that is not yet in the address register or sent
  logic buf_waiting;
  logic [0:0] buf_entry;
  assign buf_waiting = u_dut.u_wbuf.buf_state_q[0][0] == 2'd1
                       || u_dut.u_wbuf.buf_state_q[0][0] == 2'd2;
  assign buf_entry = u_dut.u_wbuf.buf_entry_q[0][0];
  buffer_owns_entry_a :
  assert property (@(posedge clk_i) !rst_ni || u_dut.u_wbuf.buf_state_q[0][0] == 2'd0
      || (pend_valid[buf_entry] && (!buf_waiting || (!pend_issued[buf_entry]
          && !(u_dut.u_wbuf.aw_valid_q && u_dut.u_wbuf.aw_entry_q == buf_entry)))));

  // a sending buffer has its address beat in the register or taken, and every other write
  // picked for memory has its data sent
  logic buf_sending;
  logic [1:0] data_done_count;
  assign buf_sending = u_dut.u_wbuf.buf_state_q[0][0] == 2'd3;
  always_comb begin
    data_done_count = '0;
    for (int unsigned e = 0; e < Outstanding; e++) begin
      data_done_count = data_done_count + 2'(pend_valid[e] && (pend_issued[e]
          || (u_dut.u_wbuf.aw_valid_q && u_dut.u_wbuf.aw_entry_q == 1'(e)))
          && !(buf_sending && buf_entry == 1'(e)));
    end
  end
  buffer_sending_a :
  assert property (@(posedge clk_i) !rst_ni || !buf_sending || (pend_valid[buf_entry]
      && (u_dut.u_wbuf.aw_valid_q ? u_dut.u_wbuf.aw_entry_q == buf_entry
                                  : pend_issued[buf_entry])
      && !(pend_valid == 2'b11 && pend_issued == 2'b11
           && u_dut.u_wbuf.u_table.pend_order_q[0][buf_entry] == '0)));
  data_count_matches_a :
  assert property (@(posedge clk_i) !rst_ni
      || w_count_q + 2'(u_dut.u_wbuf.b_valid_q) == data_done_count);

  // the sending buffer's line sits in one place on its way to W (the queue, a read stage or a
  // line slot), and only a line slot walks its two beats
  logic [1:0] wq_count;
  logic [1:0] rd_valid;
  logic [1:0] slot_count;
  logic w_beat;
  logic w_state_ok;
  assign wq_count   = u_dut.u_wbuf.u_data.u_wq.count_q;
  assign rd_valid   = u_dut.u_wbuf.u_data.rd_valid_q;
  assign slot_count = u_dut.u_wbuf.u_data.u_lines.count_q;
  assign w_beat     = u_dut.u_wbuf.u_data.w_beat_q;
  always_comb begin
    if (buf_sending) begin
      w_state_ok = (wq_count == 2'd1 && rd_valid == 2'b00 && slot_count == 2'd0 && !w_beat)
                   || (wq_count == 2'd0 && rd_valid == 2'b01 && slot_count == 2'd0 && !w_beat)
                   || (wq_count == 2'd0 && rd_valid == 2'b10 && slot_count == 2'd0 && !w_beat)
                   || (wq_count == 2'd0 && rd_valid == 2'b00 && slot_count == 2'd1);
    end else begin
      w_state_ok = wq_count == 2'd0 && rd_valid == 2'b00 && slot_count == 2'd0 && !w_beat;
    end

    // every reference names the one buffer of this build
    if (wq_count != '0 && u_dut.u_wbuf.u_data.u_wq.storage_q[u_dut.u_wbuf.u_data.u_wq.rd_ptr_q] != '0) begin
      w_state_ok = 1'b0;
    end
    for (int unsigned s = 0; s < 2; s++) begin
      if (rd_valid[s] && u_dut.u_wbuf.u_data.rd_ref_q[s] != '0) w_state_ok = 1'b0;
    end
    if (slot_count != '0
        && u_dut.u_wbuf.u_data.u_lines.storage_q[u_dut.u_wbuf.u_data.u_lines.rd_ptr_q].buffer != '0) begin
      w_state_ok = 1'b0;
    end

    // pointers agree with the counts
    if (u_dut.u_wbuf.u_data.u_wq.wr_ptr_q != (u_dut.u_wbuf.u_data.u_wq.rd_ptr_q ^ wq_count[0])) begin
      w_state_ok = 1'b0;
    end
    if (u_dut.u_wbuf.u_data.u_lines.wr_ptr_q
        != (u_dut.u_wbuf.u_data.u_lines.rd_ptr_q ^ slot_count[0])) begin
      w_state_ok = 1'b0;
    end
  end
  data_channel_a :
  assert property (@(posedge clk_i) !rst_ni || w_state_ok);

  // two writes of one line: the younger waits for the older and is not yet sent
  logic same_line_bad;
  always_comb begin
    same_line_bad = 1'b0;
    for (int unsigned e = 0; e < Outstanding; e++) begin
      if (pend_valid[e]) begin
        if (u_dut.u_wbuf.u_table.pend_older_q[0][e][e]) same_line_bad = 1'b1;
        if (u_dut.u_wbuf.u_table.pend_older_q[0][e][1-e] && !(pend_valid[1-e]
            && u_dut.u_wbuf.u_table.pend_line_q[0][e] == u_dut.u_wbuf.u_table.pend_line_q[0][1-e])) begin
          same_line_bad = 1'b1;
        end
        if (u_dut.u_wbuf.u_table.pend_older_q[0][e] != '0 && (pend_issued[e]
            || (u_dut.u_wbuf.aw_valid_q && u_dut.u_wbuf.aw_entry_q == 1'(e))
            || (buf_sending && buf_entry == 1'(e)))) begin
          same_line_bad = 1'b1;
        end
      end
    end
    if (pend_valid == 2'b11
        && u_dut.u_wbuf.u_table.pend_line_q[0][0] == u_dut.u_wbuf.u_table.pend_line_q[0][1]
        && u_dut.u_wbuf.u_table.pend_older_q[0][0][1] == u_dut.u_wbuf.u_table.pend_older_q[0][1][0]) begin
      same_line_bad = 1'b1;
    end
  end
  same_line_ordered_a :
  assert property (@(posedge clk_i) !rst_ni || !same_line_bad);

  // a read between acceptance and its address beat names a line with no write pending
  logic [Mshrs-1:0] read_bad;
  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      read_bad[m] = 1'b0;
      if (rd_busy_q[m] && !ar_sent_q[m]) begin
        read_bad[m] = !((u_dut.u_rd.hold_valid_q[0] && u_dut.u_rd.hold_mshr_q[0] == 1'(m)
                         && u_dut.u_rd.hold_line_q[0] == rd_busy_line_q[m])
                        || (u_dut.u_rd.ar_valid_q && u_dut.u_rd.ar_id_q[0] == 1'(m)
                            && u_dut.u_rd.ar_line_q == rd_busy_line_q[m]));
        for (int unsigned e = 0; e < Outstanding; e++) begin
          if (pend_valid[e] && u_dut.u_wbuf.u_table.pend_line_q[0][e] == rd_busy_line_q[m]) begin
            read_bad[m] = 1'b1;
          end
        end
        if (buf_busy_q && buf_line_q == rd_busy_line_q[m]) read_bad[m] = 1'b1;
      end
    end
  end
  read_in_flight_a :
  assert property (@(posedge clk_i) !rst_ni || read_bad == '0);
  read_registers_a :
  assert property (@(posedge clk_i) !rst_ni
      || ((!u_dut.u_rd.hold_valid_q[0] || (rd_busy_q[u_dut.u_rd.hold_mshr_q[0]]
           && !ar_sent_q[u_dut.u_rd.hold_mshr_q[0]]))
          && (!u_dut.u_rd.ar_valid_q || (rd_busy_q[u_dut.u_rd.ar_id_q[0]]
           && !ar_sent_q[u_dut.u_rd.ar_id_q[0]] && u_dut.u_rd.ar_id_q[AxiIdBits-1:1] == '0))
          && !(u_dut.u_rd.hold_valid_q[0] && u_dut.u_rd.ar_valid_q
               && u_dut.u_rd.hold_mshr_q[0] == u_dut.u_rd.ar_id_q[0])
          && (ar_sent_q & ~rd_busy_q) == '0
          && (!r_burst_q || ar_sent_q[r_burst_mshr_q])));

  // every read accepted is sent once, and every write-back sent is answered in order
  ar_once_a :
  assert property (@(posedge clk_i) !rst_ni || !ar_fire
      || (rd_busy_q[arid[0]] && !ar_sent_q[arid[0]] && arid[AxiIdBits-1:1] == '0));
  logic r_fire_q;
  logic r_mshr_q;
  logic r_last_q;
  always_ff @(posedge clk_i) begin
    r_fire_q <= rst_ni && r_fire;
    r_mshr_q <= m_axi_rid_i[0];
    r_last_q <= m_axi_rlast_i;
  end
  fill_follows_beat_a :
  assert property (@(posedge clk_i) !rst_ni || (fill_valid == r_fire_q && (!fill_valid
      || (fill_mshr == r_mshr_q && fill_beat == r_last_q))));
  writes_in_table_a :
  assert property (@(posedge clk_i) !rst_ni || aw_count_q <= 2'(Outstanding));

endmodule
