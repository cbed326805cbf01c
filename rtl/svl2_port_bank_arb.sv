module svl2_port_bank_arb
  import svl2_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Cfg.cores+Cfg.io_enable-1:0][3:0] weight_i,

    // read queues, head and the entry behind it, index = core
    input  logic           [Cfg.cores-1:0] rd_valid_i,
    input  svl2_bank_req_t [Cfg.cores-1:0] rd_req_i,
    input  logic           [Cfg.cores-1:0] rd_next_valid_i,
    input  svl2_bank_req_t [Cfg.cores-1:0] rd_next_i,
    output logic           [Cfg.cores-1:0] rd_pop_o,

    // write heads, index = core
    input  logic          [Cfg.cores-1:0] wr_valid_i,
    input  svl2_port_op_t [Cfg.cores-1:0] wr_op_i,
    output logic          [Cfg.cores-1:0] wr_issue_o,

    // bank state
    input logic [          3:0]       busy_set_valid_i,
    input logic [          3:0][15:0] busy_set_i,
    input logic [Cfg.cores-1:0]       grant_ok_i,
    input logic [Cfg.cores-1:0]       rsp_ok_i,

    // io, one read-class candidate with its line and strobes
    input  logic          io_valid_i,
    input  svl2_port_op_t io_op_i,
    output logic          io_issue_o,
    input  logic          io_rsp_ok_i,

    // op to the tag pipe
    output logic          op_valid_o,
    output svl2_port_op_t op_o,
    input  logic          op_ready_i
);

  // candidates: writes of cores 0..n-1, then reads, then the io bridge in the io build
  localparam int unsigned Cores = Cfg.cores;
  localparam int unsigned Io = (Cfg.io_enable != 0) ? 1 : 0;
  localparam int unsigned Reqs = Cores + Io;
  localparam int unsigned Cands = 2 * Cores + Io;
  localparam int unsigned IoCand = 2 * Cores;
  localparam int unsigned CandBits = idx_bits(Cands);
  localparam int unsigned CoreBits = idx_bits(Cores);
  localparam int unsigned SetBits = idx_bits(Cfg.sets);
  localparam int unsigned BankBits = bank_bits(Cfg.banks);
  localparam int unsigned BusySlots = 4;
  // a head waiting longer than this goes ahead of the weighted order
  localparam int unsigned AgeLimit = 32;
  localparam int unsigned WaitBits = $clog2(AgeLimit + 2);

  typedef logic [SetBits-1:0] set_t;
  typedef logic [CandBits-1:0] cand_t;

  function automatic set_t set_of(line_addr_t line);
    return set_t'(line >> BankBits);
  endfunction

  function automatic logic set_busy(set_t set);
    logic hit;
    hit = 1'b0;
    for (int unsigned k = 0; k < BusySlots; k++) begin
      hit |= busy_set_valid_i[k] && (set_t'(busy_set_i[k]) == set);
    end
    return hit;
  endfunction

  // offered op
  logic op_valid_q;
  svl2_port_op_t op_q;
  cand_t op_cand_q;
  set_t op_set_q;
  logic [Cands-1:0] op_ok;
  logic op_eligible;
  logic accept;
  logic load;
  logic [Cands-1:0] in_reg;
  logic [Cands-1:0] taken;

  always_comb begin
    for (int unsigned c = 0; c < Cores; c++) begin
      op_ok[c] = rsp_ok_i[c];
      op_ok[Cores+c] = grant_ok_i[c] && rsp_ok_i[c];
    end
    if (Io != 0) begin
      op_ok[Cands-1] = io_rsp_ok_i;
    end
  end

  assign op_eligible = op_valid_q && op_ok[op_cand_q] && !set_busy(op_set_q);
  assign op_valid_o = op_eligible;
  assign op_o = op_q;
  assign accept = op_eligible && op_ready_i;

  // hold an eligible op until taken; replace it as soon as it is no longer eligible
  assign load = !op_eligible || op_ready_i;

  always_comb begin
    for (int unsigned i = 0; i < Cands; i++) begin
      in_reg[i] = op_valid_q && (op_cand_q == cand_t'(i));
      taken[i]  = accept && in_reg[i];
    end
    for (int unsigned c = 0; c < Cores; c++) begin
      wr_issue_o[c] = taken[c];
      rd_pop_o[c]   = taken[Cores+c];
    end
    io_issue_o = (Io != 0) && taken[Cands-1];
  end

  // candidate view
  //
  // while a core's read is offered, its candidate is the entry behind it, so the core can go
  // again in the cycle its offered read is taken. if the offered read is dropped instead, the
  // core sits this pick out to keep its reads in order.
  logic [Cands-1:0] head_valid;
  set_t [Cands-1:0] head_set;
  logic [Cands-1:0] cand_valid;
  set_t [Cands-1:0] cand_set;
  svl2_bank_req_t [Cores-1:0] rd_cand;
  logic [Cands-1:0] elig;

  for (genvar c = 0; c < Cores; c++) begin : gen_cand
    assign head_valid[c] = wr_valid_i[c];
    assign head_set[c] = set_of(wr_op_i[c].req.line);
    assign cand_valid[c] = wr_valid_i[c] && !in_reg[c];
    assign cand_set[c] = head_set[c];

    assign head_valid[Cores+c] = rd_valid_i[c];
    assign head_set[Cores+c] = set_of(rd_req_i[c].line);
    assign rd_cand[c] = in_reg[Cores+c] ? rd_next_i[c] : rd_req_i[c];
    assign cand_valid[Cores+c] = in_reg[Cores+c] ? (op_eligible && rd_next_valid_i[c]) :
        rd_valid_i[c];
    assign cand_set[Cores+c] = set_of(rd_cand[c].line);
  end

  // io sits out while its op is offered, as a write does
  if (Io != 0) begin : gen_io_cand
    assign head_valid[IoCand] = io_valid_i;
    assign head_set[IoCand]   = set_of(io_op_i.req.line);
    assign cand_valid[IoCand] = io_valid_i && !in_reg[IoCand];
    assign cand_set[IoCand]   = head_set[IoCand];
  end else begin : gen_no_io
    logic unused_io;
    assign unused_io = ^{io_valid_i, io_op_i, io_rsp_ok_i};
  end

  // an op taken now puts its set in s1, so that set is left out of this pick
  always_comb begin
    for (int unsigned i = 0; i < Cands; i++) begin
      elig[i] = cand_valid[i] && op_ok[i] && !set_busy(cand_set[i]) &&
          !(op_eligible && (op_set_q == cand_set[i]));
    end
  end

  // waiting time and age order of the heads
  logic [Cands-1:0][WaitBits-1:0] wait_q;
  logic [Cands-1:0][Cands-1:0] older_q;
  logic [Cands-1:0] fresh;
  logic [Cands-1:0] aged;

  always_comb begin
    for (int unsigned i = 0; i < Cands; i++) begin
      fresh[i] = head_valid[i] && (wait_q[i] == '0);
      aged[i]  = (wait_q[i] > WaitBits'(AgeLimit)) && !in_reg[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Cands; i++) begin
        if (!head_valid[i] || taken[i]) begin
          wait_q[i] <= '0;
        end else if (wait_q[i] <= WaitBits'(AgeLimit)) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end

  // older_q[i][j]: head i has waited longer than head j; ties go to the lower index
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Cands; i++) begin
        for (int unsigned j = 0; j < Cands; j++) begin
          if (i != j) begin
            if (fresh[i] && fresh[j]) begin
              older_q[i][j] <= (i < j);
            end else if (fresh[i]) begin
              older_q[i][j] <= !head_valid[j];
            end else if (fresh[j]) begin
              older_q[i][j] <= head_valid[i];
            end
          end
        end
      end
    end
  end

  // oldest aged head
  logic [Cands-1:0] aged_elig;
  logic [Cands-1:0] oldest;
  logic age_pick;

  assign aged_elig = elig & aged;
  assign age_pick  = (aged_elig != '0);

  always_comb begin
    for (int unsigned i = 0; i < Cands; i++) begin
      oldest[i] = aged_elig[i];
      for (int unsigned j = 0; j < Cands; j++) begin
        if ((i != j) && aged_elig[j] && older_q[j][i]) begin
          oldest[i] = 1'b0;
        end
      end
    end
  end

  // weighted round robin, writes before reads; the io bridge is the last read requester
  logic [Reqs-1:0] wr_elig;
  logic [Reqs-1:0] rd_elig;
  logic [Reqs-1:0] class_req;
  logic class_write;
  logic [Reqs-1:0][3:0] budget_q;
  logic [Reqs-1:0] has_budget;
  logic refill;
  logic [Reqs-1:0] wrr_req;
  logic [Reqs-1:0] wrr_grant;
  logic wrr_valid;
  logic wrr_advance;

  assign wr_elig = Reqs'(elig[Cores-1:0]);
  assign rd_elig = elig[Cands-1:Cores];
  assign class_write = (wr_elig != '0);
  assign class_req = class_write ? wr_elig : rd_elig;

  always_comb begin
    for (int unsigned c = 0; c < Reqs; c++) begin
      has_budget[c] = (budget_q[c] != '0);
    end
  end

  // a new round starts when no eligible core of the class has budget left
  assign refill = ((class_req & has_budget) == '0);
  assign wrr_req = refill ? class_req : (class_req & has_budget);
  assign wrr_advance = load && !age_pick && wrr_valid;

  svl2_rr_arb #(
      .Width(Reqs)
  ) u_wrr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wrr_req),
      .advance_i(wrr_advance),
      .grant_o  (wrr_grant),
      .valid_o  (wrr_valid)
  );

  function automatic logic [3:0] weight_of(logic [3:0] weight);
    return (weight == '0) ? 4'd1 : weight;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= '0;
    end else if (wrr_advance) begin
      for (int unsigned c = 0; c < Reqs; c++) begin
        if (wrr_grant[c]) begin
          budget_q[c] <= (refill ? weight_of(weight_i[c]) : budget_q[c]) - 4'd1;
        end else if (refill) begin
          budget_q[c] <= weight_of(weight_i[c]);
        end
      end
    end
  end

  // winner and its op
  logic [Cands-1:0] winner;
  logic pick_valid;
  cand_t winner_idx;
  svl2_port_op_t winner_op;

  always_comb begin
    winner = '0;
    if (age_pick) begin
      winner = oldest;
    end else if (class_write) begin
      winner[Cores-1:0] = wrr_grant[Cores-1:0];
    end else begin
      winner[Cands-1:Cores] = wrr_grant;
    end
  end

  assign pick_valid = (elig != '0);

  always_comb begin
    winner_idx = '0;
    winner_op  = '0;
    for (int unsigned c = 0; c < Cores; c++) begin
      if (winner[c]) begin
        winner_idx = cand_t'(c);
        winner_op  = winner_op | wr_op_i[c];
      end
      if (winner[Cores+c]) begin
        winner_idx = cand_t'(Cores + c);
        winner_op.req = winner_op.req | rd_cand[c];
      end
    end
    if ((Io != 0) && winner[Cands-1]) begin
      winner_idx = cand_t'(IoCand);
      winner_op  = io_op_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      op_cand_q  <= '0;
      op_set_q   <= '0;
    end else if (load) begin
      op_valid_q <= pick_valid;
      op_cand_q  <= winner_idx;
      op_set_q   <= set_of(winner_op.req.line);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      op_q <= winner_op;
    end
  end

`ifndef SYNTHESIS
  // others taken ahead of an aged head that stays eligible
  localparam int unsigned PassLimit = Cands;
  // cycles an eligible head waits while the bank takes an op every cycle
  localparam int unsigned WaitLimit = AgeLimit + 2 * Cands + 4;

  logic [Cands-1:0] waiting;
  logic [Cands-1:0][7:0] passed_q;
  logic [Cands-1:0][7:0] ready_wait_q;
  logic withdrawn;

  always_comb begin
    for (int unsigned i = 0; i < Cands; i++) begin
      waiting[i] = head_valid[i] && op_ok[i] && !set_busy(head_set[i]);
    end
  end

  // an offered op that lost its eligibility was withdrawn by the bank
  assign withdrawn = op_valid_q && !op_eligible;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
      ready_wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Cands; i++) begin
        if (!(waiting[i] && aged[i]) || taken[i]) begin
          passed_q[i] <= '0;
        end else if (accept) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
        if (!waiting[i] || taken[i]) begin
          ready_wait_q[i] <= '0;
        end else if (op_ready_i && !withdrawn) begin
          ready_wait_q[i] <= ready_wait_q[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < Cands; i++) begin : gen_bound_asserts
    aged_head_passed_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) passed_q[i] <= 8'(PassLimit));
    eligible_head_wait_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ready_wait_q[i] <= 8'(WaitLimit));
  end

  // the age order is a strict order over waiting heads
  for (genvar i = 0; i < Cands; i++) begin : gen_order_asserts
    for (genvar j = i + 1; j < Cands; j++) begin : gen_pair
      age_order_antisymmetric_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          head_valid[i] && head_valid[j] && !fresh[i] && !fresh[j] |->
          older_q[i][j] != older_q[j][i]);
    end
  end

  winner_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(winner));
  winner_eligible_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (winner & ~elig) == '0);
  winner_when_eligible_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid |-> winner != '0);
  offered_not_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_o |-> !set_busy(
      set_of(op_o.req.line)
  ));
  offered_set_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_q |-> op_set_q == set_of(
      op_q.req.line
  ));
  // the offered op is the head of its queue
  offered_write_is_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_q && (op_cand_q < cand_t'(Cores)) |->
      wr_valid_i[CoreBits'(op_cand_q)] && (op_q == wr_op_i[CoreBits'(op_cand_q)]));
  offered_read_is_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_q && (op_cand_q >= cand_t'(Cores)) && (int'(op_cand_q) < 2 * Cores) |->
      rd_valid_i[CoreBits'(op_cand_q-cand_t'(Cores))] &&
      (op_q.req == rd_req_i[CoreBits'(op_cand_q-cand_t'(Cores))]));
  // a held op stays exactly as offered
  held_op_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_o && !op_ready_i |=> op_q == $past(
      op_q
  ));
  read_offer_has_reservation_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_o && (op_cand_q >= cand_t'(Cores)) && (int'(op_cand_q) < 2 * Cores) |->
      grant_ok_i[op_o.req.src[CoreBits-1:0]] && rsp_ok_i[op_o.req.src[CoreBits-1:0]]);
  write_offer_has_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_o && (op_cand_q < cand_t'(Cores)) |-> rsp_ok_i[op_o.req.src[CoreBits-1:0]]);

  // io
  if (Io != 0) begin : gen_io_asserts
    io_offer_is_head_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        op_valid_q && (op_cand_q == cand_t'(IoCand)) |-> io_valid_i && (op_q == io_op_i));
    io_offer_has_slot_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        op_valid_o && (op_cand_q == cand_t'(IoCand)) |-> io_rsp_ok_i);
    io_offer_is_io_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        op_valid_o && (op_cand_q == cand_t'(IoCand)) |-> op_o.req.src == requester_t'(RequesterIo));
  end
`endif

endmodule
