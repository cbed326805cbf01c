module svl2_mem_rd
  import svl2_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgFull,
    localparam int unsigned MshrBits = idx_bits(Cfg.mshrs),
    localparam int unsigned BankIdxBits = idx_bits(Cfg.banks)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    // read requests
    input  logic       [Cfg.banks-1:0]               rd_req_valid_i,
    input  logic       [Cfg.banks-1:0][MshrBits-1:0] rd_req_mshr_i,
    input  line_addr_t [Cfg.banks-1:0]               rd_req_line_i,
    output logic       [Cfg.banks-1:0]               rd_req_ready_o,
    input  logic       [Cfg.banks-1:0]               rd_pending_i,

    // fill beats
    output logic       [Cfg.banks-1:0]               fill_valid_o,
    output logic       [Cfg.banks-1:0][MshrBits-1:0] fill_mshr_o,
    output logic       [Cfg.banks-1:0]               fill_beat_o,
    output beat_data_t [Cfg.banks-1:0]               fill_data_o,
    output logic       [Cfg.banks-1:0]               fill_err_o,
    output logic       [Cfg.banks-1:0]               fill_poison_o,

    // failed-write lookup
    output logic       [BankIdxBits-1:0] fill_bank_o,
    output line_addr_t                   fill_line_o,
    input  logic                         fill_failed_i,

    // fill error events
    output logic       err_valid_o,
    output err_type_e  err_type_o,
    output line_addr_t err_line_o,

    // axi read channels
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
    output logic                 m_axi_rready_o
);

  localparam int unsigned Banks = Cfg.banks;
  localparam int unsigned Mshrs = Cfg.mshrs;

  typedef logic [MshrBits-1:0] mshr_idx_t;
  typedef logic [BankIdxBits-1:0] bank_idx_t;
  typedef logic [AxiIdBits-1:0] axi_id_t;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheModifiable = 4'b0011;
  localparam logic [2:0] AxiSizeBeat = 3'd5;
  localparam logic [7:0] AxiLenLine = 8'd1;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  function automatic axi_id_t read_id(int unsigned bank, mshr_idx_t mshr);
    axi_id_t id;
    id = '0;
    id[AxiIdBits-1] = (bank != 0);
    id[MshrBits-1:0] = mshr;
    return id;
  endfunction

  // one waiting read per bank
  logic [Banks-1:0] hold_valid_q;
  mshr_idx_t [Banks-1:0] hold_mshr_q;
  line_addr_t [Banks-1:0] hold_line_q;
  logic [Banks-1:0][Banks-1:0] hold_older_q;
  line_addr_t rd_line_q[Banks][Mshrs];

  logic [Banks-1:0] accept;
  logic [Banks-1:0] ar_pick;
  logic ar_room;
  logic ar_valid_q;
  axi_id_t ar_id_q;
  line_addr_t ar_line_q;

  // a read of a line with a pending write waits at the bank
  assign rd_req_ready_o = {Banks{live_i}} & ~hold_valid_q & ~rd_pending_i;
  assign accept = rd_req_valid_i & rd_req_ready_o;
  assign ar_room = !ar_valid_q || m_axi_arready_i;

  always_comb begin
    for (int k = 0; k < Banks; k++) begin
      ar_pick[k] = ar_room && hold_valid_q[k];
      for (int j = 0; j < Banks; j++) begin
        if ((j != k) && hold_valid_q[j] && hold_older_q[j][k]) ar_pick[k] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
      hold_mshr_q  <= '0;
      hold_line_q  <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (accept[b]) begin
          hold_valid_q[b] <= 1'b1;
          hold_mshr_q[b]  <= rd_req_mshr_i[b];
          hold_line_q[b]  <= rd_req_line_i[b];
        end else if (ar_pick[b]) begin
          hold_valid_q[b] <= 1'b0;
        end
      end
    end
  end

  // arrival order, lower bank first on a tie
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_older_q <= '0;
    end else begin
      for (int k = 0; k < Banks; k++) begin
        for (int j = 0; j < Banks; j++) begin
          if (j != k) begin
            if (accept[k] && accept[j]) begin
              hold_older_q[k][j] <= (k < j);
            end else if (accept[k]) begin
              hold_older_q[k][j] <= 1'b0;
            end else if (accept[j]) begin
              hold_older_q[k][j] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // line of each read in flight, for the fill lookup and error reports
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < Banks; b++) begin
      if (accept[b]) begin
        rd_line_q[b][rd_req_mshr_i[b]] <= rd_req_line_i[b];
      end
    end
  end

  // address channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_line_q <= '0;
    end else if (ar_room) begin
      ar_valid_q <= |ar_pick;
      for (int b = 0; b < Banks; b++) begin
        if (ar_pick[b]) begin
          ar_id_q   <= read_id(b, hold_mshr_q[b]);
          ar_line_q <= hold_line_q[b];
        end
      end
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o = ar_id_q;
  assign m_axi_araddr_o = {ar_line_q, {LineOffsetBits{1'b0}}};
  assign m_axi_arlen_o = AxiLenLine;
  assign m_axi_arsize_o = AxiSizeBeat;
  assign m_axi_arburst_o = AxiBurstIncr;
  assign m_axi_arcache_o = AxiCacheModifiable;
  assign m_axi_arprot_o = 3'b000;

  // data channel, routed by id
  logic r_fire;
  logic [Banks-1:0][Mshrs-1:0] r_hit;
  logic [Banks-1:0] r_bank_hit;
  mshr_idx_t r_mshr;
  bank_idx_t r_bank;
  line_addr_t r_line;

  assign m_axi_rready_o = live_i;
  assign r_fire = m_axi_rvalid_i && live_i;

  always_comb begin
    r_mshr = '0;
    r_bank = '0;
    r_line = '0;
    for (int b = 0; b < Banks; b++) begin
      for (int m = 0; m < Mshrs; m++) begin
        r_hit[b][m] = (m_axi_rid_i == read_id(b, mshr_idx_t'(m)));
        if (r_hit[b][m]) begin
          r_mshr = r_mshr | mshr_idx_t'(m);
          r_bank = r_bank | bank_idx_t'(b);
          r_line = r_line | rd_line_q[b][m];
        end
      end
      r_bank_hit[b] = |r_hit[b];
    end
  end

  assign fill_bank_o = r_bank;
  assign fill_line_o = r_line;

  // fill register
  logic [Banks-1:0] fill_valid_q;
  mshr_idx_t fill_mshr_q;
  logic fill_last_q;
  logic [1:0] fill_resp_q;
  logic fill_poison_q;
  line_addr_t fill_line_q;
  beat_data_t fill_data_q;
  logic fill_err;
  logic burst_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q  <= '0;
      fill_mshr_q   <= '0;
      fill_last_q   <= 1'b0;
      fill_resp_q   <= '0;
      fill_poison_q <= 1'b0;
      fill_line_q   <= '0;
    end else begin
      fill_valid_q <= {Banks{r_fire}} & r_bank_hit;
      if (r_fire) begin
        fill_mshr_q   <= r_mshr;
        fill_last_q   <= m_axi_rlast_i;
        fill_resp_q   <= m_axi_rresp_i;
        fill_poison_q <= fill_failed_i;
        fill_line_q   <= r_line;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      fill_data_q <= m_axi_rdata_i;
    end
  end

  assign fill_err = (fill_resp_q == AxiRespSlvErr) || (fill_resp_q == AxiRespDecErr);

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      fill_mshr_o[b]   = fill_mshr_q;
      fill_beat_o[b]   = fill_last_q;
      fill_data_o[b]   = fill_data_q;
      fill_err_o[b]    = fill_err;
      fill_poison_o[b] = fill_poison_q;
    end
  end
  assign fill_valid_o = fill_valid_q;

  // one error event per burst, on its first failing beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_err_q <= 1'b0;
    end else if (fill_valid_q != '0) begin
      burst_err_q <= !fill_last_q && (burst_err_q || fill_err);
    end
  end

  assign err_valid_o = (fill_valid_q != '0) && fill_err && !burst_err_q;
  assign err_type_o  = (fill_resp_q == AxiRespDecErr) ? ERR_FILL_DECERR : ERR_FILL_SLVERR;
  assign err_line_o  = fill_line_q;

`ifndef SYNTHESIS
  // reads in flight, from acceptance to the last beat
  logic [Banks-1:0][Mshrs-1:0] rd_busy_q;
  logic r_in_burst_q;
  axi_id_t r_burst_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q <= '0;
      r_in_burst_q <= 1'b0;
      r_burst_id_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        for (int m = 0; m < Mshrs; m++) begin
          if (r_fire && m_axi_rlast_i && r_hit[b][m]) rd_busy_q[b][m] <= 1'b0;
          if (accept[b] && (rd_req_mshr_i[b] == mshr_idx_t'(m))) rd_busy_q[b][m] <= 1'b1;
        end
      end
      if (r_fire) begin
        r_in_burst_q <= !m_axi_rlast_i;
        r_burst_id_q <= m_axi_rid_i;
      end
    end
  end

  ar_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(
      m_axi_arid_o
  ) && $stable(
      m_axi_araddr_o
  ));

  axi_quiet_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !m_axi_arvalid_o && !m_axi_rready_o);

  // the memory answers only reads in flight, a burst at a time, second beat last
  r_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> ((r_hit & rd_busy_q) != '0));
  r_no_interleave_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire && r_in_burst_q |-> (m_axi_rid_i == r_burst_id_q));
  r_last_second_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire |-> (m_axi_rlast_i == r_in_burst_q));
  r_no_exokay_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> (m_axi_rresp_i != 2'b01));

  for (genvar b = 0; b < Banks; b++) begin : g_bank_checks
    accept_not_pending_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) accept[b] |-> !rd_pending_i[b]);
    one_read_per_mshr_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept[b] |-> !rd_busy_q[b][rd_req_mshr_i[b]]);
  end
`endif

endmodule
