module svl2_mem_wbuf_data
  import svl2_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgFull,
    localparam int unsigned WbufBits = idx_bits(Cfg.wbufs),
    localparam int unsigned BankIdxBits = idx_bits(Cfg.banks)
) (
    input logic clk_i,
    input logic rst_ni,

    // buffer writes
    input  logic       [Cfg.banks-1:0]                wbuf_l2_valid_i,
    input  logic       [Cfg.banks-1:0][ WbufBits-1:0] wbuf_l2_idx_i,
    input  svl2_line_t [Cfg.banks-1:0]                wbuf_l2_data_i,
    input  logic       [Cfg.banks-1:0]                wbuf_snp_valid_i,
    input  logic       [Cfg.banks-1:0][ WbufBits-1:0] wbuf_snp_idx_i,
    input  svl2_line_t [Cfg.banks-1:0]                wbuf_snp_data_i,
    input  logic       [Cfg.banks-1:0][Cfg.wbufs-1:0] snooped_i,
    output logic       [Cfg.banks-1:0][Cfg.wbufs-1:0] poisoned_o,

    // buffers picked to send, in address order
    input  logic                   send_valid_i,
    input  logic [BankIdxBits-1:0] send_bank_i,
    input  logic [   WbufBits-1:0] send_wbuf_i,
    output logic                   queue_full_o,
    output logic                   sent_o,
    output logic [BankIdxBits-1:0] sent_bank_o,
    output logic [   WbufBits-1:0] sent_wbuf_o,

    // axi write data channel
    output logic [255:0] m_axi_wdata_o,
    output logic [ 31:0] m_axi_wstrb_o,
    output logic         m_axi_wlast_o,
    output logic         m_axi_wvalid_o,
    input  logic         m_axi_wready_i
);

  localparam int unsigned Banks = Cfg.banks;
  localparam int unsigned Wbufs = Cfg.wbufs;
  localparam int unsigned WqDepth = 2;

  typedef logic [WbufBits-1:0] wbuf_idx_t;
  typedef logic [BankIdxBits-1:0] bank_idx_t;

  typedef struct packed {
    bank_idx_t bank;
    wbuf_idx_t wbuf;
  } buf_ref_t;

  // data channel, buffers in address order
  typedef struct packed {
    buf_ref_t   buffer;
    line_data_t data;
  } w_line_t;

  localparam int unsigned LineSlots = 2;

  buf_ref_t send_ref;
  buf_ref_t wq_head;
  logic wq_full;
  logic wq_empty;
  logic [$clog2(WqDepth+1)-1:0] unused_wq_count;
  logic rd_issue;
  logic [1:0] rd_valid_q;
  buf_ref_t [1:0] rd_ref_q;
  svl2_line_t [Banks-1:0] buf_rd_line;
  w_line_t rd_line;
  w_line_t w_line;
  logic w_empty;
  logic w_full;
  logic [$clog2(LineSlots+1)-1:0] w_count;
  logic w_beat_q;
  logic w_fire;
  logic w_last_fire;
  logic [2:0] claims;

  assign send_ref.bank = send_bank_i;
  assign send_ref.wbuf = send_wbuf_i;

  svl2_fifo #(
      .data_t(buf_ref_t),
      .Depth (WqDepth)
  ) u_wq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (send_valid_i),
      .data_i (send_ref),
      .pop_i  (rd_issue),
      .data_o (wq_head),
      .empty_o(wq_empty),
      .full_o (wq_full),
      .count_o(unused_wq_count)
  );

  // A line is read two cycles before it reaches the line slots, because the ram registers its
  // pins. A read is started only while a slot is free for it, counting the lines still in the
  // read and the slot that the last beat of this cycle frees, so that W streams back to back.
  assign w_fire = !w_empty && m_axi_wready_i;
  assign w_last_fire = w_fire && w_beat_q;
  assign claims = 3'(w_count) + 3'(rd_valid_q[0]) + 3'(rd_valid_q[1]) - 3'(w_last_fire);
  assign rd_issue = !wq_empty && (claims < 3'(LineSlots));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      rd_ref_q   <= '0;
      w_beat_q   <= 1'b0;
    end else begin
      rd_valid_q <= {rd_valid_q[0], rd_issue};
      rd_ref_q   <= {rd_ref_q[0], wq_head};
      if (w_fire) begin
        w_beat_q <= !w_beat_q;
      end
    end
  end

  always_comb begin
    rd_line.buffer = rd_ref_q[1];
    rd_line.data   = '0;
    for (int b = 0; b < Banks; b++) begin
      if (rd_ref_q[1].bank == bank_idx_t'(b)) begin
        rd_line.data = buf_rd_line[b].data;
      end
    end
  end

  svl2_fifo #(
      .data_t(w_line_t),
      .Depth (LineSlots)
  ) u_lines (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rd_valid_q[1]),
      .data_i (rd_line),
      .pop_i  (w_last_fire),
      .data_o (w_line),
      .empty_o(w_empty),
      .full_o (w_full),
      .count_o(w_count)
  );

  assign m_axi_wvalid_o = !w_empty;
  assign m_axi_wdata_o = w_beat_q ? w_line.data[LineBits-1:BeatBits] : w_line.data[BeatBits-1:0];
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = w_beat_q;

  assign queue_full_o = wq_full;
  assign sent_o = w_last_fire;
  assign sent_bank_o = w_line.buffer.bank;
  assign sent_wbuf_o = w_line.buffer.wbuf;

  // buffer data, one write per bank and cycle; l1 snoop data wins over the l2 copy
  logic [Banks-1:0] buf_wr_en;
  wbuf_idx_t [Banks-1:0] buf_wr_idx;
  svl2_line_t [Banks-1:0] buf_wr_line;
  logic [Banks-1:0][Wbufs-1:0] buf_poisoned_q;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      buf_wr_en[b]   = wbuf_snp_valid_i[b];
      buf_wr_idx[b]  = wbuf_snp_idx_i[b];
      buf_wr_line[b] = wbuf_snp_data_i[b];
      if (!wbuf_snp_valid_i[b] && wbuf_l2_valid_i[b] && !snooped_i[b][wbuf_l2_idx_i[b]]) begin
        buf_wr_en[b]   = 1'b1;
        buf_wr_idx[b]  = wbuf_l2_idx_i[b];
        buf_wr_line[b] = wbuf_l2_data_i[b];
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : gen_buf_ram
    svl2_sram_1r1w #(
        .Depth   (Wbufs),
        .Width   ($bits(svl2_line_t)),
        .PinFlops(1'b1)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (rd_issue && (wq_head.bank == bank_idx_t'(b))),
        .rd_addr_i(wq_head.wbuf),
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

  assign poisoned_o = buf_poisoned_q;

`ifndef SYNTHESIS
  // axi payload held under back-pressure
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

  // a line read, or still in the read, always has a slot waiting for it
  line_slot_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_q[1] |-> !w_full || w_last_fire);

  // A buffer is read only after its last write has left the pin flops, because a read and a
  // write there in one cycle return the old row. The buffer stays unwritten until it is sent.
  for (genvar b = 0; b < Banks; b++) begin : g_read_checks
    read_not_behind_write_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_issue && wq_head.bank == bank_idx_t'(b) && buf_wr_en[b] |-> buf_wr_idx[b] != wq_head.wbuf);
    for (genvar s = 0; s < 2; s++) begin : g_stage
      no_write_under_read_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          rd_valid_q[s] && rd_ref_q[s].bank == bank_idx_t'(b) && buf_wr_en[b]
          |-> buf_wr_idx[b] != rd_ref_q[s].wbuf);
    end
  end

  // a line waiting to be read is on W after the read latency, so W streams back to back
  w_no_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wq_empty |-> ##3 m_axi_wvalid_o);
`endif

endmodule
