module svl2_fv_port_link (
    input logic clk_i,

    // core channels, with the request built from a few free bits
    input logic              init_done_i,
    input logic              req_valid_i,
    input svl2_pkg::req_op_e req_op_i,
    input logic              req_last_i,
    input logic              req_mark_i,
    input logic              rsp_credit_i,
    input logic              snp_credit_i,
    input logic              snprsp_valid_i,
    input logic              snprsp_dirty_i,
    input logic              snprsp_last_i,
    input logic              ack_valid_i,

    // bank side
    input logic                  rd_pop_i,
    input logic                  wr_issue_i,
    input logic                  wr_outcome_valid_i,
    input svl2_pkg::wr_outcome_e wr_outcome_i,
    input logic                  snprsp_seen_i,
    input logic                  rsp_head_valid_i,
    input svl2_pkg::rsp_op_e     rsp_head_op_i,
    input logic                  rsp_head_has_data_i,
    input logic                  rsp_head_mark_i,
    input logic                  snp_head_valid_i,
    input logic                  snp_head_mark_i,
    input logic                  snprsp_pop_i,
    input logic                  ack_pop_i
);

  import svl2_pkg::*;

  localparam svl2_cfg_t Cfg = CfgFormal;
  localparam int unsigned RdSlots = Cfg.rd_req_slots;
  localparam int unsigned WrSlots = Cfg.wr_req_slots;
  localparam int unsigned SnprspSlots = Cfg.snprsp_slots;
  localparam int unsigned AckSlots = Cfg.ack_slots;
  // credits that the modelled l1 gives on rsp and snp
  localparam int unsigned L1RspCredits = 2;
  localparam int unsigned L1SnpCredits = 2;

  // reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // the low transaction id bit marks a watched message; payloads carry no meaning here
  svl2_req_t req;
  svl2_snprsp_t snprsp;
  svl2_ack_t ack;
  svl2_rsp_msg_t [0:0] rsp_head;
  svl2_snp_t [0:0] snp_head;

  always_comb begin
    req = '0;
    req.op = req_op_i;
    req.last = req_last_i;
    req.txn = txn_id_t'(req_mark_i);
    snprsp = '0;
    snprsp.dirty = snprsp_dirty_i;
    snprsp.last = snprsp_last_i;
    ack = '0;
    rsp_head = '0;
    rsp_head[0].op = rsp_head_op_i;
    rsp_head[0].has_data = rsp_head_has_data_i;
    rsp_head[0].txn = txn_id_t'(rsp_head_mark_i);
    snp_head = '0;
    snp_head[0].id.mshr = MaxMshrIdBits'(snp_head_mark_i);
  end

  logic rd_credit;
  logic wr_credit;
  logic rsp_valid;
  svl2_rsp_t rsp;
  logic snp_valid;
  svl2_snp_t snp;
  logic snprsp_credit;
  logic ack_credit;
  logic [0:0] rd_head_valid;
  svl2_bank_req_t [0:0] rd_head;
  logic [0:0] rd_next_valid;
  svl2_bank_req_t [0:0] rd_next;
  logic [0:0] wr_head_valid;
  svl2_port_op_t [0:0] wr_head;
  logic [0:0] rsp_pop;
  logic [0:0] snp_pop;
  logic snprsp_head_valid;
  svl2_snprsp_msg_t snprsp_head;
  logic ack_head_valid;
  svl2_ack_t ack_head;

  svl2_port_link #(
      .Cfg (Cfg),
      .Core(0)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done_i),
      .port_part_i        ('0),
      .req_valid_i        (req_valid_i),
      .req_i              (req),
      .req_rd_credit_o    (rd_credit),
      .req_wr_credit_o    (wr_credit),
      .rsp_valid_o        (rsp_valid),
      .rsp_o              (rsp),
      .rsp_credit_i       (rsp_credit_i),
      .snp_valid_o        (snp_valid),
      .snp_o              (snp),
      .snp_credit_i       (snp_credit_i),
      .snprsp_valid_i     (snprsp_valid_i),
      .snprsp_i           (snprsp),
      .snprsp_credit_o    (snprsp_credit),
      .ack_valid_i        (ack_valid_i),
      .ack_i              (ack),
      .ack_credit_o       (ack_credit),
      .rd_head_valid_o    (rd_head_valid),
      .rd_head_o          (rd_head),
      .rd_next_valid_o    (rd_next_valid),
      .rd_next_o          (rd_next),
      .rd_pop_i           (rd_pop_i),
      .wr_head_valid_o    (wr_head_valid),
      .wr_head_o          (wr_head),
      .wr_issue_i         (wr_issue_i),
      .wr_outcome_valid_i (wr_outcome_valid_i),
      .wr_outcome_i       (wr_outcome_i),
      .snprsp_seen_i      (snprsp_seen_i),
      .rsp_head_valid_i   (rsp_head_valid_i),
      .rsp_head_i         (rsp_head),
      .rsp_pop_o          (rsp_pop),
      .snp_head_valid_i   (snp_head_valid_i),
      .snp_head_i         (snp_head),
      .snp_pop_o          (snp_pop),
      .snprsp_head_valid_o(snprsp_head_valid),
      .snprsp_head_o      (snprsp_head),
      .snprsp_pop_i       (snprsp_pop_i),
      .ack_head_valid_o   (ack_head_valid),
      .ack_head_o         (ack_head),
      .ack_pop_i          (ack_pop_i)
  );

  // flit decode
  logic rd_flit;
  logic wr_flit;
  logic wr_open_q;
  logic wr_first;
  logic wr_msg_end;
  logic snprsp_open_q;
  logic snprsp_first;
  logic snprsp_msg_end;

  assign rd_flit = req_valid_i && !wr_open_q
                   && req_op_i inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE};
  assign wr_first = req_valid_i && !wr_open_q && req_op_i inside {REQ_WRITE_BACK, REQ_EVICT};
  assign wr_msg_end = req_valid_i && (wr_open_q || (wr_first && req_last_i));
  assign snprsp_first = snprsp_valid_i && !snprsp_open_q;
  assign snprsp_msg_end = snprsp_valid_i && (snprsp_open_q || snprsp_last_i);

  // the l1's credits in hand, rebuilt from the pulses
  logic [1:0] l1_rd_q;
  logic [1:0] l1_wr_q;
  logic [1:0] l1_snprsp_q;
  logic [1:0] l1_ack_q;
  logic [2:0] l1_rsp_owed_q;
  logic [2:0] l1_snp_owed_q;
  logic [2:0] l2_rsp_credits_q;
  logic [2:0] l2_snp_credits_q;
  logic rsp_second_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_open_q <= 1'b0;
      snprsp_open_q <= 1'b0;
      l1_rd_q <= '0;
      l1_wr_q <= '0;
      l1_snprsp_q <= '0;
      l1_ack_q <= '0;
      l1_rsp_owed_q <= 3'(L1RspCredits);
      l1_snp_owed_q <= 3'(L1SnpCredits);
      l2_rsp_credits_q <= '0;
      l2_snp_credits_q <= '0;
      rsp_second_q <= 1'b0;
    end else begin
      if (wr_first && !req_last_i) wr_open_q <= 1'b1;
      else if (req_valid_i && wr_open_q) wr_open_q <= 1'b0;
      if (snprsp_first && !snprsp_last_i) snprsp_open_q <= 1'b1;
      else if (snprsp_valid_i && snprsp_open_q) snprsp_open_q <= 1'b0;
      l1_rd_q <= l1_rd_q + 2'(rd_credit) - 2'(rd_flit);
      l1_wr_q <= l1_wr_q + 2'(wr_credit) - 2'(wr_first);
      l1_snprsp_q <= l1_snprsp_q + 2'(snprsp_credit) - 2'(snprsp_first);
      l1_ack_q <= l1_ack_q + 2'(ack_credit) - 2'(ack_valid_i);
      // the l1 returns an rsp or snp credit once it has taken the whole message
      l1_rsp_owed_q <= l1_rsp_owed_q - 3'(rsp_credit_i) + 3'(rsp_valid && rsp.last);
      l1_snp_owed_q <= l1_snp_owed_q - 3'(snp_credit_i) + 3'(snp_valid);
      l2_rsp_credits_q <= l2_rsp_credits_q + 3'(rsp_credit_i) - 3'(rsp_valid && !rsp_second_q);
      l2_snp_credits_q <= l2_snp_credits_q + 3'(snp_credit_i) - 3'(snp_valid);
      rsp_second_q <= rsp_valid && !rsp.last;
    end
  end

  // environment: nothing arrives during reset
  assume_idle_in_reset :
  assume property (@(posedge clk_i) rst_ni || (!req_valid_i && !snprsp_valid_i && !ack_valid_i
      && !rsp_credit_i && !snp_credit_i && !rd_pop_i && !wr_issue_i && !wr_outcome_valid_i
      && !snprsp_pop_i && !ack_pop_i && !rsp_head_valid_i && !snp_head_valid_i));

  // the invalidation walk ends once
  logic init_seen_q;
  always_ff @(posedge clk_i) init_seen_q <= rst_ni && (init_seen_q || init_done_i);
  assume_init_stays :
  assume property (@(posedge clk_i) !init_seen_q || init_done_i);

  // a sender sends only while it holds a credit (core port, credits), core opcodes only
  // (rule 8), framed as two beats for data messages (flits and beats)
  assume_rd_credit :
  assume property (@(posedge clk_i) !rd_flit || l1_rd_q != '0);
  assume_wr_credit :
  assume property (@(posedge clk_i) !wr_first || l1_wr_q != '0);
  assume_snprsp_credit :
  assume property (@(posedge clk_i) !snprsp_first || l1_snprsp_q != '0);
  assume_ack_credit :
  assume property (@(posedge clk_i) !ack_valid_i || l1_ack_q != '0);
  assume_req_framing :
  assume property (@(posedge clk_i) !req_valid_i || (wr_open_q
      ? (req_op_i == REQ_WRITE_BACK && req_last_i)
      : (req_op_i inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_WRITE_BACK,
                          REQ_EVICT} && req_last_i == (req_op_i != REQ_WRITE_BACK))));
  assume_snprsp_framing :
  assume property (@(posedge clk_i) !snprsp_valid_i || (snprsp_open_q
      ? (snprsp_dirty_i && snprsp_last_i) : (snprsp_last_i == !snprsp_dirty_i)));

  // the l1 returns rsp and snp credits only for messages it has taken
  assume_rsp_credit_owed :
  assume property (@(posedge clk_i) !rsp_credit_i || l1_rsp_owed_q != '0);
  assume_snp_credit_owed :
  assume property (@(posedge clk_i) !snp_credit_i || l1_snp_owed_q != '0);

  // the bank takes only heads that are offered; a write outcome answers the issued write
  logic wr_flight_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) wr_flight_q <= 1'b0;
    else if (wr_issue_i) wr_flight_q <= 1'b1;
    else if (wr_outcome_valid_i) wr_flight_q <= 1'b0;
  end
  assume_rd_pop :
  assume property (@(posedge clk_i) !rd_pop_i || rd_head_valid[0]);
  assume_wr_issue :
  assume property (@(posedge clk_i) !wr_issue_i || (wr_head_valid[0] && !wr_flight_q));
  assume_wr_outcome :
  assume property (@(posedge clk_i) !wr_outcome_valid_i || (wr_flight_q && !wr_issue_i
      && wr_outcome_i inside {WR_DONE, WR_PARK}));
  assume_snprsp_pop :
  assume property (@(posedge clk_i) !snprsp_pop_i || snprsp_head_valid);
  assume_ack_pop :
  assume property (@(posedge clk_i) !ack_pop_i || ack_head_valid);

  // the bank's response and snoop heads stay until popped
  logic rsp_head_valid_q;
  logic [4:0] rsp_head_q;
  logic snp_head_valid_q;
  logic snp_head_mark_q;
  always_ff @(posedge clk_i) begin
    rsp_head_valid_q <= rst_ni && rsp_head_valid_i && !rsp_pop[0];
    rsp_head_q <= {rsp_head_op_i, rsp_head_has_data_i, rsp_head_mark_i};
    snp_head_valid_q <= rst_ni && snp_head_valid_i && !snp_pop[0];
    snp_head_mark_q <= snp_head_mark_i;
  end
  assume_rsp_head_held :
  assume property (@(posedge clk_i) !rsp_head_valid_q || (rsp_head_valid_i
      && {rsp_head_op_i, rsp_head_has_data_i, rsp_head_mark_i} == rsp_head_q));
  assume_snp_head_held :
  assume property (@(posedge clk_i) !snp_head_valid_q || (snp_head_valid_i
      && snp_head_mark_i == snp_head_mark_q));

  // every credit is in exactly one place: with the l1, on its way back, or behind a message
  logic [1:0] rd_queued;
  assign rd_queued = 2'(u_dut.rd_count[0]);
  rd_credits_conserved_a :
  assert property (@(posedge clk_i) !rst_ni || 3'(l1_rd_q) + 3'(rd_credit)
      + 3'(u_dut.rd_owed_q) + 3'(rd_queued) == 3'(RdSlots));
  wr_credits_conserved_a :
  assert property (@(posedge clk_i) !rst_ni || 3'(l1_wr_q) + 3'(wr_credit)
      + 3'(u_dut.wr_owed_q) + 3'(u_dut.u_write.wr_slot_busy_q) == 3'(WrSlots));
  snprsp_credits_conserved_a :
  assert property (@(posedge clk_i) !rst_ni || 3'(l1_snprsp_q) + 3'(snprsp_credit)
      + 3'(u_dut.snprsp_owed_q) + 3'(u_dut.snprsp_slot_busy_q) == 3'(SnprspSlots));
  ack_credits_conserved_a :
  assert property (@(posedge clk_i) !rst_ni || 3'(l1_ack_q) + 3'(ack_credit)
      + 3'(u_dut.ack_owed_q) + 3'(u_dut.ack_count) == 3'(AckSlots));

  // the l2 starts an rsp or snp message only with a credit of the l1
  rsp_needs_credit_a :
  assert property (@(posedge clk_i) !rst_ni || !(rsp_valid && !rsp_second_q)
      || l2_rsp_credits_q != '0);
  snp_needs_credit_a :
  assert property (@(posedge clk_i) !rst_ni || !snp_valid || l2_snp_credits_q != '0);

  // nothing lost or duplicated between link and bank: messages in equal messages out plus
  // those held
  logic [2:0] rd_in_q;
  logic [2:0] rd_out_q;
  logic [2:0] wr_in_q;
  logic [2:0] wr_out_q;
  logic [2:0] snprsp_in_q;
  logic [2:0] snprsp_out_q;
  logic [2:0] ack_in_q;
  logic [2:0] ack_out_q;
  logic [2:0] rsp_in_q;
  logic [2:0] rsp_out_q;
  logic [2:0] snp_in_q;
  logic [2:0] snp_out_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      {rd_in_q, rd_out_q, wr_in_q, wr_out_q, snprsp_in_q, snprsp_out_q} <= '0;
      {ack_in_q, ack_out_q, rsp_in_q, rsp_out_q, snp_in_q, snp_out_q}   <= '0;
    end else begin
      rd_in_q <= rd_in_q + 3'(rd_flit);
      rd_out_q <= rd_out_q + 3'(rd_pop_i);
      wr_in_q <= wr_in_q + 3'(wr_msg_end);
      wr_out_q <= wr_out_q + 3'(wr_outcome_valid_i && wr_outcome_i == WR_DONE);
      snprsp_in_q <= snprsp_in_q + 3'(snprsp_msg_end);
      snprsp_out_q <= snprsp_out_q + 3'(snprsp_pop_i);
      ack_in_q <= ack_in_q + 3'(ack_valid_i);
      ack_out_q <= ack_out_q + 3'(ack_pop_i);
      rsp_in_q <= rsp_in_q + 3'(rsp_pop[0]);
      rsp_out_q <= rsp_out_q + 3'(rsp_valid && rsp.last);
      snp_in_q <= snp_in_q + 3'(snp_pop[0]);
      snp_out_q <= snp_out_q + 3'(snp_valid);
    end
  end

  rd_count_a :
  assert property (@(posedge clk_i) !rst_ni || rd_in_q - rd_out_q == 3'(rd_queued));
  wr_count_a :
  assert property (@(posedge clk_i) !rst_ni
      || wr_in_q - wr_out_q == 3'(!u_dut.u_write.gen_wr_queue[0].u_wr_idx_fifo.empty_o));
  snprsp_count_a :
  assert property (@(posedge clk_i) !rst_ni || snprsp_in_q - snprsp_out_q == 3'(snprsp_head_valid));
  ack_count_a :
  assert property (@(posedge clk_i) !rst_ni || ack_in_q - ack_out_q == 3'(ack_head_valid));
  rsp_count_a :
  assert property (@(posedge clk_i) !rst_ni || rsp_in_q - rsp_out_q == 3'(rsp_valid && rsp.last));
  snp_count_a :
  assert property (@(posedge clk_i) !rst_ni || snp_in_q - snp_out_q == 3'(snp_valid));

  // a marked message keeps its identity through the link
  logic rd_mark_q;
  logic rsp_mark_q;
  logic rsp_data_q;
  always_ff @(posedge clk_i) begin
    if (rd_flit) rd_mark_q <= req_mark_i;
    if (u_dut.u_mux.rsp_start) begin
      rsp_mark_q <= rsp_head_mark_i;
      rsp_data_q <= rsp_head_has_data_i;
    end
  end

  // a message with data leaves as two back-to-back beats, any other as one
  rsp_framing_a :
  assert property (@(posedge clk_i) !rst_ni || (rsp_second_q
      ? (rsp_valid && rsp.beat && rsp.last)
      : (!rsp_valid || (!rsp.beat && rsp.last == !rsp_data_q))));
  rd_head_intact_a :
  assert property (@(posedge clk_i) !rst_ni || !rd_head_valid[0] || rd_head[0].txn[0] == rd_mark_q);
  rsp_intact_a :
  assert property (@(posedge clk_i) !rst_ni || !rsp_valid || rsp.txn[0] == rsp_mark_q);

endmodule
