module svl2_port_link
  import svl2_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgDefault,
    parameter type req_t = svl2_req_t,
    parameter type rsp_t = svl2_rsp_t,
    parameter type snp_t = svl2_snp_t,
    parameter type snprsp_t = svl2_snprsp_t,
    parameter type ack_t = svl2_ack_t,
    parameter int unsigned Core = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     init_done_i,
    input part_id_t port_part_i,

    // core channels
    input  logic    req_valid_i,
    input  req_t    req_i,
    output logic    req_rd_credit_o,
    output logic    req_wr_credit_o,
    output logic    rsp_valid_o,
    output rsp_t    rsp_o,
    input  logic    rsp_credit_i,
    output logic    snp_valid_o,
    output snp_t    snp_o,
    input  logic    snp_credit_i,
    input  logic    snprsp_valid_i,
    input  snprsp_t snprsp_i,
    output logic    snprsp_credit_o,
    input  logic    ack_valid_i,
    input  ack_t    ack_i,
    output logic    ack_credit_o,

    // read heads, index = bank
    output logic           [Cfg.banks-1:0] rd_head_valid_o,
    output svl2_bank_req_t [Cfg.banks-1:0] rd_head_o,
    output logic           [Cfg.banks-1:0] rd_next_valid_o,
    output svl2_bank_req_t [Cfg.banks-1:0] rd_next_o,
    input  logic           [Cfg.banks-1:0] rd_pop_i,

    // write heads, index = bank
    output logic          [Cfg.banks-1:0] wr_head_valid_o,
    output svl2_port_op_t [Cfg.banks-1:0] wr_head_o,
    input  logic          [Cfg.banks-1:0] wr_issue_i,
    input  logic          [Cfg.banks-1:0] wr_outcome_valid_i,
    input  wr_outcome_e   [Cfg.banks-1:0] wr_outcome_i,
    input  logic          [Cfg.banks-1:0] snprsp_seen_i,

    // response and snoop heads of the banks for this core
    input  logic          [Cfg.banks-1:0] rsp_head_valid_i,
    input  svl2_rsp_msg_t [Cfg.banks-1:0] rsp_head_i,
    output logic          [Cfg.banks-1:0] rsp_pop_o,
    input  logic          [Cfg.banks-1:0] snp_head_valid_i,
    input  snp_t          [Cfg.banks-1:0] snp_head_i,
    output logic          [Cfg.banks-1:0] snp_pop_o,

    // whole snoop responses and acks towards the banks
    output logic             snprsp_head_valid_o,
    output svl2_snprsp_msg_t snprsp_head_o,
    input  logic             snprsp_pop_i,
    output logic             ack_head_valid_o,
    output ack_t             ack_head_o,
    input  logic             ack_pop_i
);

  localparam int unsigned RdSlots = Cfg.rd_req_slots;
  localparam int unsigned WrSlots = Cfg.wr_req_slots;
  localparam int unsigned SnprspSlots = Cfg.snprsp_slots;
  localparam int unsigned AckSlots = Cfg.ack_slots;
  localparam int unsigned SnprspSlotBits = idx_bits(SnprspSlots);
  localparam int unsigned RdCreditBits = $clog2(RdSlots + 1);
  localparam int unsigned WrCreditBits = $clog2(WrSlots + 1);
  localparam int unsigned SnprspCreditBits = $clog2(SnprspSlots + 1);
  localparam int unsigned AckCreditBits = $clog2(AckSlots + 1);
  localparam int unsigned BankIdxBits = idx_bits(Cfg.banks);

  typedef logic [SnprspSlotBits-1:0] snprsp_slot_t;

  // request flit decode
  logic flit_read;
  logic flit_write;
  logic flit_write_data;
  logic [BankIdxBits-1:0] flit_bank;
  svl2_bank_req_t flit_req;

  assign flit_read = (req_i.op == REQ_READ_SHARED) || (req_i.op == REQ_READ_UNIQUE) ||
                     (req_i.op == REQ_CLEAN_UNIQUE);
  assign flit_write_data = (req_i.op == REQ_WRITE_BACK);
  assign flit_write = flit_write_data || (req_i.op == REQ_EVICT);
  assign flit_bank = (Cfg.banks > 1) ? BankIdxBits'(req_i.line[0]) : '0;

  always_comb begin
    flit_req.src = requester_t'(Core);
    flit_req.op = req_i.op;
    flit_req.txn = req_i.txn;
    flit_req.line = req_i.line;
    flit_req.part = req_i.part_valid ? req_i.part : port_part_i;
    flit_req.credited = req_i.credited;
  end

  // read queues, two fifos per bank filled in turn to show the entry behind the head
  localparam int unsigned RdEvenDepth = (RdSlots + 1) / 2;
  localparam int unsigned RdOddDepth = (RdSlots > 1) ? RdSlots / 2 : 1;
  localparam int unsigned RdCountBits = $clog2(RdSlots + 1);

  logic [Cfg.banks-1:0] rd_push;
  logic [Cfg.banks-1:0] rd_push_side_q;
  logic [Cfg.banks-1:0] rd_pop_side_q;
  logic [Cfg.banks-1:0][1:0] rd_side_push;
  logic [Cfg.banks-1:0][1:0] rd_side_pop;
  logic [Cfg.banks-1:0][1:0] rd_side_empty;
  svl2_bank_req_t [Cfg.banks-1:0][1:0] rd_side_data;
  logic [Cfg.banks-1:0][RdCountBits-1:0] rd_count;

  for (genvar b = 0; b < Cfg.banks; b++) begin : gen_rd_queue
    logic [$clog2(RdEvenDepth+1)-1:0] even_count;
    logic [$clog2(RdOddDepth+1)-1:0] odd_count;
    logic unused_even_full;
    logic unused_odd_full;

    assign rd_push[b] = req_valid_i && flit_read && (flit_bank == BankIdxBits'(b));
    assign rd_side_push[b][0] = rd_push[b] && !rd_push_side_q[b];
    assign rd_side_push[b][1] = rd_push[b] && rd_push_side_q[b];
    assign rd_side_pop[b][0] = rd_pop_i[b] && !rd_pop_side_q[b];
    assign rd_side_pop[b][1] = rd_pop_i[b] && rd_pop_side_q[b];

    svl2_fifo #(
        .data_t(svl2_bank_req_t),
        .Depth (RdEvenDepth)
    ) u_rd_even_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (rd_side_push[b][0]),
        .data_i (flit_req),
        .pop_i  (rd_side_pop[b][0]),
        .data_o (rd_side_data[b][0]),
        .empty_o(rd_side_empty[b][0]),
        .full_o (unused_even_full),
        .count_o(even_count)
    );

    svl2_fifo #(
        .data_t(svl2_bank_req_t),
        .Depth (RdOddDepth)
    ) u_rd_odd_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (rd_side_push[b][1]),
        .data_i (flit_req),
        .pop_i  (rd_side_pop[b][1]),
        .data_o (rd_side_data[b][1]),
        .empty_o(rd_side_empty[b][1]),
        .full_o (unused_odd_full),
        .count_o(odd_count)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_push_side_q[b] <= 1'b0;
        rd_pop_side_q[b]  <= 1'b0;
      end else begin
        rd_push_side_q[b] <= rd_push_side_q[b] ^ rd_push[b];
        rd_pop_side_q[b]  <= rd_pop_side_q[b] ^ rd_pop_i[b];
      end
    end

    assign rd_count[b] = RdCountBits'(even_count) + RdCountBits'(odd_count);
    assign rd_head_valid_o[b] = !rd_side_empty[b][rd_pop_side_q[b]];
    assign rd_head_o[b] = rd_side_data[b][rd_pop_side_q[b]];
    assign rd_next_valid_o[b] = !rd_side_empty[b][!rd_pop_side_q[b]];
    assign rd_next_o[b] = rd_side_data[b][!rd_pop_side_q[b]];
  end

  // write line slots
  logic wr_first;
  logic [Cfg.banks-1:0] wr_done;
  logic [WrSlots-1:0] wr_slot_busy;

  svl2_port_link_write #(
      .Cfg  (Cfg),
      .req_t(req_t)
  ) u_write (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_valid_i       (req_valid_i),
      .req_i             (req_i),
      .write_i           (flit_write),
      .write_back_i      (flit_write_data),
      .bank_i            (flit_bank),
      .bank_req_i        (flit_req),
      .wr_head_valid_o   (wr_head_valid_o),
      .wr_head_o         (wr_head_o),
      .wr_issue_i        (wr_issue_i),
      .wr_outcome_valid_i(wr_outcome_valid_i),
      .wr_outcome_i      (wr_outcome_i),
      .snprsp_seen_i     (snprsp_seen_i),
      .first_o           (wr_first),
      .done_o            (wr_done),
      .slot_busy_o       (wr_slot_busy)
  );

  // snoop response slots
  svl2_snprsp_msg_t snprsp_slot_q[SnprspSlots];
  logic [SnprspSlots-1:0] snprsp_slot_busy_q;
  logic snprsp_open_q;
  snprsp_slot_t snprsp_open_slot_q;
  logic snprsp_first;
  logic snprsp_second;
  snprsp_slot_t snprsp_alloc;
  logic snprsp_idx_push;
  snprsp_slot_t snprsp_idx_push_data;
  logic snprsp_idx_empty;
  snprsp_slot_t snprsp_head_slot;
  logic unused_snprsp_idx_full;
  logic [$clog2(SnprspSlots+1)-1:0] unused_snprsp_idx_count;

  assign snprsp_first = snprsp_valid_i && !snprsp_open_q;
  assign snprsp_second = snprsp_valid_i && snprsp_open_q;
  assign snprsp_idx_push = snprsp_second || (snprsp_first && snprsp_i.last);
  assign snprsp_idx_push_data = snprsp_second ? snprsp_open_slot_q : snprsp_alloc;

  always_comb begin
    snprsp_alloc = '0;
    for (int s = SnprspSlots - 1; s >= 0; s--) begin
      if (!snprsp_slot_busy_q[s]) begin
        snprsp_alloc = snprsp_slot_t'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snprsp_slot_busy_q <= '0;
      snprsp_open_q <= 1'b0;
      snprsp_open_slot_q <= '0;
    end else begin
      if (snprsp_pop_i) begin
        snprsp_slot_busy_q[snprsp_head_slot] <= 1'b0;
      end
      if (snprsp_first) begin
        snprsp_slot_busy_q[snprsp_alloc] <= 1'b1;
      end
      if (snprsp_first && !snprsp_i.last) begin
        snprsp_open_q <= 1'b1;
        snprsp_open_slot_q <= snprsp_alloc;
      end else if (snprsp_second) begin
        snprsp_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (snprsp_first) begin
      snprsp_slot_q[snprsp_alloc].core <= 2'(Core);
      snprsp_slot_q[snprsp_alloc].id <= snprsp_i.id;
      snprsp_slot_q[snprsp_alloc].final_state <= snprsp_i.final_state;
      snprsp_slot_q[snprsp_alloc].dirty <= snprsp_i.dirty;
      snprsp_slot_q[snprsp_alloc].line_data.data[BeatBits-1:0] <= snprsp_i.data;
      snprsp_slot_q[snprsp_alloc].line_data.poison[WordsPerBeat-1:0] <= snprsp_i.poison;
    end
    if (snprsp_second) begin
      snprsp_slot_q[snprsp_open_slot_q].line_data.data[LineBits-1:BeatBits] <= snprsp_i.data;
      snprsp_slot_q[snprsp_open_slot_q].line_data.poison[WordsPerLine-1:WordsPerBeat] <=
          snprsp_i.poison;
    end
  end

  svl2_fifo #(
      .data_t(snprsp_slot_t),
      .Depth (SnprspSlots)
  ) u_snprsp_idx_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (snprsp_idx_push),
      .data_i (snprsp_idx_push_data),
      .pop_i  (snprsp_pop_i),
      .data_o (snprsp_head_slot),
      .empty_o(snprsp_idx_empty),
      .full_o (unused_snprsp_idx_full),
      .count_o(unused_snprsp_idx_count)
  );

  assign snprsp_head_valid_o = !snprsp_idx_empty;
  assign snprsp_head_o = snprsp_slot_q[snprsp_head_slot];

  // ack fifo
  logic ack_empty;
  logic [$clog2(AckSlots+1)-1:0] ack_count;
  logic unused_ack_full;

  svl2_fifo #(
      .data_t(ack_t),
      .Depth (AckSlots)
  ) u_ack_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ack_valid_i),
      .data_i (ack_i),
      .pop_i  (ack_pop_i),
      .data_o (ack_head_o),
      .empty_o(ack_empty),
      .full_o (unused_ack_full),
      .count_o(ack_count)
  );

  assign ack_head_valid_o = !ack_empty;

  // credits owed to the l1
  logic [RdCreditBits-1:0] rd_owed_q;
  logic [WrCreditBits-1:0] wr_owed_q;
  logic [SnprspCreditBits-1:0] snprsp_owed_q;
  logic [AckCreditBits-1:0] ack_owed_q;
  logic [RdCreditBits-1:0] rd_returned;
  logic [WrCreditBits-1:0] wr_returned;
  logic rd_credit;
  logic wr_credit;
  logic snprsp_credit;
  logic ack_credit;

  always_comb begin
    rd_returned = '0;
    wr_returned = '0;
    for (int unsigned b = 0; b < Cfg.banks; b++) begin
      rd_returned = rd_returned + RdCreditBits'(rd_pop_i[b]);
      wr_returned = wr_returned + WrCreditBits'(wr_done[b]);
    end
  end

  assign rd_credit = init_done_i && (rd_owed_q != '0);
  assign wr_credit = init_done_i && (wr_owed_q != '0);
  assign snprsp_credit = init_done_i && (snprsp_owed_q != '0);
  assign ack_credit = init_done_i && (ack_owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_owed_q <= RdCreditBits'(RdSlots);
      wr_owed_q <= WrCreditBits'(WrSlots);
      snprsp_owed_q <= SnprspCreditBits'(SnprspSlots);
      ack_owed_q <= AckCreditBits'(AckSlots);
      req_rd_credit_o <= 1'b0;
      req_wr_credit_o <= 1'b0;
      snprsp_credit_o <= 1'b0;
      ack_credit_o <= 1'b0;
    end else begin
      rd_owed_q <= rd_owed_q + rd_returned - RdCreditBits'(rd_credit);
      wr_owed_q <= wr_owed_q + wr_returned - WrCreditBits'(wr_credit);
      snprsp_owed_q <= snprsp_owed_q + SnprspCreditBits'(snprsp_pop_i) -
          SnprspCreditBits'(snprsp_credit);
      ack_owed_q <= ack_owed_q + AckCreditBits'(ack_pop_i) - AckCreditBits'(ack_credit);
      req_rd_credit_o <= rd_credit;
      req_wr_credit_o <= wr_credit;
      snprsp_credit_o <= snprsp_credit;
      ack_credit_o <= ack_credit;
    end
  end

  // response and snoop muxes
  svl2_port_link_mux #(
      .Cfg  (Cfg),
      .rsp_t(rsp_t),
      .snp_t(snp_t)
  ) u_mux (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_o           (rsp_o),
      .rsp_credit_i    (rsp_credit_i),
      .snp_valid_o     (snp_valid_o),
      .snp_o           (snp_o),
      .snp_credit_i    (snp_credit_i),
      .rsp_head_valid_i(rsp_head_valid_i),
      .rsp_head_i      (rsp_head_i),
      .rsp_pop_o       (rsp_pop_o),
      .snp_head_valid_i(snp_head_valid_i),
      .snp_head_i      (snp_head_i),
      .snp_pop_o       (snp_pop_o)
  );

`ifndef SYNTHESIS
  // credits held by the l1, rebuilt from the pulses
  logic [RdCreditBits-1:0] l1_rd_q;
  logic [WrCreditBits-1:0] l1_wr_q;
  logic [SnprspCreditBits-1:0] l1_snprsp_q;
  logic [AckCreditBits-1:0] l1_ack_q;
  logic [RdCreditBits:0] rd_total;
  logic [WrCreditBits:0] wr_total;
  logic [SnprspCreditBits:0] snprsp_total;
  logic [AckCreditBits:0] ack_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_rd_q <= '0;
      l1_wr_q <= '0;
      l1_snprsp_q <= '0;
      l1_ack_q <= '0;
    end else begin
      l1_rd_q <= l1_rd_q + RdCreditBits'(req_rd_credit_o) - RdCreditBits'(req_valid_i && flit_read);
      l1_wr_q <= l1_wr_q + WrCreditBits'(req_wr_credit_o) - WrCreditBits'(wr_first);
      l1_snprsp_q <= l1_snprsp_q + SnprspCreditBits'(snprsp_credit_o) -
          SnprspCreditBits'(snprsp_first);
      l1_ack_q <= l1_ack_q + AckCreditBits'(ack_credit_o) - AckCreditBits'(ack_valid_i);
    end
  end

  always_comb begin
    rd_total = (RdCreditBits + 1)'(l1_rd_q) + (RdCreditBits + 1)'(req_rd_credit_o) +
        (RdCreditBits + 1)'(rd_owed_q);
    for (int unsigned b = 0; b < Cfg.banks; b++) begin
      rd_total = rd_total + (RdCreditBits + 1)'(rd_count[b]);
    end
    wr_total = (WrCreditBits + 1)'(l1_wr_q) + (WrCreditBits + 1)'(req_wr_credit_o) +
        (WrCreditBits + 1)'(wr_owed_q) + (WrCreditBits + 1)'($countones(wr_slot_busy));
    snprsp_total = (SnprspCreditBits + 1)'(l1_snprsp_q) +
        (SnprspCreditBits + 1)'(snprsp_credit_o) + (SnprspCreditBits + 1)'(snprsp_owed_q) +
        (SnprspCreditBits + 1)'($countones(snprsp_slot_busy_q));
    ack_total = (AckCreditBits + 1)'(l1_ack_q) + (AckCreditBits + 1)'(ack_credit_o) +
        (AckCreditBits + 1)'(ack_owed_q) + (AckCreditBits + 1)'(ack_count);
  end

  // the l1 sends only with a credit in hand
  rd_flit_has_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && flit_read |-> l1_rd_q != '0);
  wr_flit_has_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_first |-> l1_wr_q != '0);
  snprsp_flit_has_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snprsp_first |-> l1_snprsp_q != '0);
  ack_flit_has_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_valid_i |-> l1_ack_q != '0);

  // every credit is in exactly one place
  rd_credits_conserved_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_total == (RdCreditBits + 1)'(RdSlots));
  wr_credits_conserved_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_total == (WrCreditBits + 1)'(WrSlots));
  snprsp_credits_conserved_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snprsp_total == (SnprspCreditBits + 1)'(SnprspSlots));
  ack_credits_conserved_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_total == (AckCreditBits + 1)'(AckSlots));
  no_credit_before_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !init_done_i |-> !rd_credit && !wr_credit && !snprsp_credit && !ack_credit);


  // flit framing
  only_core_ops_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> flit_read || flit_write);
  snprsp_single_flit_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snprsp_first |-> snprsp_i.last == !snprsp_i.dirty);
  snprsp_second_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snprsp_second |-> snprsp_i.last && (snprsp_i.id == snprsp_slot_q[snprsp_open_slot_q].id));
  snprsp_slot_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snprsp_first |-> !snprsp_slot_busy_q[snprsp_alloc]);
  snprsp_pop_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snprsp_pop_i |-> snprsp_head_valid_o);
  ack_pop_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_pop_i |-> ack_head_valid_o);

  // read heads
  for (genvar b = 0; b < Cfg.banks; b++) begin : gen_rd_asserts
    rd_pop_valid_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_pop_i[b] |-> rd_head_valid_o[b]);
  end
`endif

endmodule
