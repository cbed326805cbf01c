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
  logic w_valid_q;
  logic w_last_q;
  buf_ref_t w_ref_q;
  logic w_beat_q;
  buf_ref_t send_ref;
  buf_ref_t wq_head;
  logic wq_full;
  logic wq_empty;
  logic [$clog2(WqDepth+1)-1:0] unused_wq_count;
  logic w_load;
  logic w_hold;
  logic w_last_fire;
  buf_ref_t w_read_ref;
  svl2_line_t [Banks-1:0] buf_rd_line;
  beat_data_t w_beat_data;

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
  assign m_axi_wdata_o = w_beat_data;
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = w_last_q;

  assign queue_full_o = wq_full;
  assign sent_o = w_last_fire;
  assign sent_bank_o = w_ref_q.bank;
  assign sent_wbuf_o = w_ref_q.wbuf;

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
`endif

endmodule
