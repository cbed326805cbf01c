module svl2_port_link_mux
  import svl2_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgDefault,
    parameter type rsp_t = svl2_rsp_t,
    parameter type snp_t = svl2_snp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // core channels
    output logic rsp_valid_o,
    output rsp_t rsp_o,
    input  logic rsp_credit_i,
    output logic snp_valid_o,
    output snp_t snp_o,
    input  logic snp_credit_i,

    // response and snoop heads of the banks for this core
    input  logic          [Cfg.banks-1:0] rsp_head_valid_i,
    input  svl2_rsp_msg_t [Cfg.banks-1:0] rsp_head_i,
    output logic          [Cfg.banks-1:0] rsp_pop_o,
    input  logic          [Cfg.banks-1:0] snp_head_valid_i,
    input  snp_t          [Cfg.banks-1:0] snp_head_i,
    output logic          [Cfg.banks-1:0] snp_pop_o
);

  localparam int unsigned BankIdxBits = idx_bits(Cfg.banks);
  // the l1 may hold at most 15 rsp and 15 snp credits of this port
  localparam int unsigned L1CreditBits = 4;

  // response mux, whole messages
  logic [L1CreditBits-1:0] rsp_credits_q;
  logic rsp_second_q;
  logic [BankIdxBits-1:0] rsp_bank_q;
  logic rsp_start;
  logic [Cfg.banks-1:0] rsp_grant;
  logic [BankIdxBits-1:0] rsp_grant_bank;
  logic rsp_grant_valid;
  logic [Cfg.banks-1:0] rsp_req;
  svl2_rsp_msg_t rsp_msg;
  logic rsp_beat;
  logic rsp_last;
  logic [BankIdxBits-1:0] rsp_bank;

  assign rsp_req = (!rsp_second_q && (rsp_credits_q != '0)) ? rsp_head_valid_i : '0;

  svl2_rr_arb #(
      .Width(Cfg.banks)
  ) u_rsp_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rsp_req),
      .advance_i(rsp_start),
      .grant_o  (rsp_grant),
      .valid_o  (rsp_grant_valid)
  );

  always_comb begin
    rsp_grant_bank = '0;
    for (int unsigned b = 0; b < Cfg.banks; b++) begin
      if (rsp_grant[b]) begin
        rsp_grant_bank = BankIdxBits'(b);
      end
    end
  end

  assign rsp_start = rsp_grant_valid;
  assign rsp_bank  = rsp_second_q ? rsp_bank_q : rsp_grant_bank;
  assign rsp_msg   = rsp_head_i[rsp_bank];
  assign rsp_beat  = rsp_second_q;
  assign rsp_last  = rsp_second_q || !rsp_msg.has_data;

  always_comb begin
    rsp_pop_o = '0;
    if ((rsp_start || rsp_second_q) && rsp_last) begin
      rsp_pop_o[rsp_bank] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_credits_q <= '0;
      rsp_second_q <= 1'b0;
      rsp_bank_q <= '0;
      rsp_valid_o <= 1'b0;
    end else begin
      rsp_credits_q <= rsp_credits_q + L1CreditBits'(rsp_credit_i) - L1CreditBits'(rsp_start);
      rsp_second_q  <= rsp_start && !rsp_last;
      if (rsp_start) begin
        rsp_bank_q <= rsp_grant_bank;
      end
      rsp_valid_o <= rsp_start || rsp_second_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_start || rsp_second_q) begin
      rsp_o.op <= rsp_msg.op;
      rsp_o.txn <= rsp_msg.txn;
      rsp_o.grant <= rsp_msg.grant;
      rsp_o.part <= rsp_msg.part;
      rsp_o.bank <= 1'(rsp_bank);
      rsp_o.beat <= rsp_beat;
      rsp_o.last <= rsp_last;
      if (rsp_beat) begin
        rsp_o.poison <= rsp_msg.line_data.poison[WordsPerLine-1:WordsPerBeat];
        rsp_o.data   <= rsp_msg.line_data.data[LineBits-1:BeatBits];
      end else begin
        rsp_o.poison <= rsp_msg.has_data ? rsp_msg.line_data.poison[WordsPerBeat-1:0] : '0;
        rsp_o.data   <= rsp_msg.line_data.data[BeatBits-1:0];
      end
    end
  end

  // snoop mux
  logic [L1CreditBits-1:0] snp_credits_q;
  logic [Cfg.banks-1:0] snp_req;
  logic [Cfg.banks-1:0] snp_grant;
  logic snp_start;
  snp_t snp_sel;

  assign snp_req = (snp_credits_q != '0) ? snp_head_valid_i : '0;

  svl2_rr_arb #(
      .Width(Cfg.banks)
  ) u_snp_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (snp_req),
      .advance_i(snp_start),
      .grant_o  (snp_grant),
      .valid_o  (snp_start)
  );

  assign snp_pop_o = snp_grant;

  always_comb begin
    snp_sel = snp_head_i[0];
    for (int unsigned b = 1; b < Cfg.banks; b++) begin
      if (snp_grant[b]) begin
        snp_sel = snp_head_i[b];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_credits_q <= '0;
      snp_valid_o   <= 1'b0;
    end else begin
      snp_credits_q <= snp_credits_q + L1CreditBits'(snp_credit_i) - L1CreditBits'(snp_start);
      snp_valid_o   <= snp_start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snp_start) begin
      snp_o <= snp_sel;
    end
  end

`ifndef SYNTHESIS
  for (genvar b = 0; b < Cfg.banks; b++) begin : gen_pop_asserts
    rsp_pop_valid_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_pop_o[b] |-> rsp_head_valid_i[b]);
  end

  // rsp and snp credits from the l1
  rsp_credit_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_credit_i |-> (rsp_credits_q != '1) || rsp_start);
  snp_credit_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snp_credit_i |-> (snp_credits_q != '1) || snp_start);
  rsp_start_has_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_start |-> rsp_credits_q != '0);
  snp_start_has_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_start |-> snp_credits_q != '0);

  // a data message leaves as two back-to-back beats of one message
  rsp_second_beat_follows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_o.last |=> rsp_valid_o && rsp_o.beat && rsp_o.last &&
      (rsp_o.txn == $past(
      rsp_o.txn
  )) && (rsp_o.op == $past(
      rsp_o.op
  )) && (rsp_o.bank == $past(
      rsp_o.bank
  )));
  rsp_first_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o && !rsp_o.beat |-> !$past(
      rsp_valid_o && !rsp_o.last
  ));
  svl2_rsp_msg_t rsp_first_msg_q;

  always_ff @(posedge clk_i) begin
    if (rsp_start) begin
      rsp_first_msg_q <= rsp_msg;
    end
  end

  rsp_head_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_second_q |-> rsp_head_valid_i[rsp_bank_q] && (rsp_msg == rsp_first_msg_q));
`endif

endmodule
