module svl2_port_bank_arb
  import svl2_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Cfg.cores+Cfg.io_enable-1:0][3:0] weight_i,

    // read heads, index = core
    input  logic           [Cfg.cores-1:0] rd_valid_i,
    input  svl2_bank_req_t [Cfg.cores-1:0] rd_req_i,
    output logic           [Cfg.cores-1:0] rd_pop_o,

    // write heads, index = core
    input  logic          [Cfg.cores-1:0] wr_valid_i,
    input  svl2_port_op_t [Cfg.cores-1:0] wr_op_i,
    output logic          [Cfg.cores-1:0] wr_issue_o,

    // bank state: the sets of s1 to s3, grant entries and response slots
    input logic [          2:0]       busy_set_valid_i,
    input logic [          2:0][15:0] busy_set_i,
    input logic [Cfg.cores-1:0]       grant_ok_i,
    input logic [Cfg.cores-1:0]       rsp_ok_i,

    // io, one read-class candidate with its line and strobes
    input  logic          io_valid_i,
    input  svl2_port_op_t io_op_i,
    output logic          io_issue_o,
    input  logic          io_rsp_ok_i,

    // op to the tag pipe, picked in the cycle that the tag pipe chooses its s1 op; ready does
    // not depend on valid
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
  localparam int unsigned SetBits = idx_bits(Cfg.sets);
  localparam int unsigned BankBits = bank_bits(Cfg.banks);
  localparam int unsigned BusySlots = 3;
  // a head waiting longer than this goes ahead of the weighted order
  localparam int unsigned AgeLimit = 32;
  localparam int unsigned WaitBits = $clog2(AgeLimit + 2);

  typedef logic [SetBits-1:0] set_t;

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

  // candidates and their eligibility
  logic [Cands-1:0] op_ok;
  logic [Cands-1:0] head_valid;
  set_t [Cands-1:0] head_set;
  logic [Cands-1:0] elig;
  logic accept;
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

  for (genvar c = 0; c < Cores; c++) begin : gen_cand
    assign head_valid[c] = wr_valid_i[c];
    assign head_set[c] = set_of(wr_op_i[c].req.line);
    assign head_valid[Cores+c] = rd_valid_i[c];
    assign head_set[Cores+c] = set_of(rd_req_i[c].line);
  end

  if (Io != 0) begin : gen_io_cand
    assign head_valid[IoCand] = io_valid_i;
    assign head_set[IoCand]   = set_of(io_op_i.req.line);
  end else begin : gen_no_io
    logic unused_io;
    assign unused_io = ^{io_valid_i, io_op_i, io_rsp_ok_i};
  end

  always_comb begin
    for (int unsigned i = 0; i < Cands; i++) begin
      elig[i] = head_valid[i] && op_ok[i] && !set_busy(head_set[i]);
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
      aged[i]  = (wait_q[i] > WaitBits'(AgeLimit));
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

  // aged heads
  logic [Cands-1:0] aged_elig;
  logic age_pick;

  assign aged_elig = elig & aged;
  assign age_pick  = (aged_elig != '0);

  // weighted round robin, writes before reads; the io bridge is the last read requester
  logic [Reqs-1:0] wr_elig;
  logic [Reqs-1:0] rd_elig;
  logic [Reqs-1:0] class_req;
  logic class_write;
  logic [Reqs-1:0][3:0] budget_q;
  logic [Reqs-1:0] has_budget;
  logic [Reqs-1:0] last_q;
  logic [Reqs-1:0] after_last;
  logic [Reqs-1:0][Reqs-1:0] req_ahead;
  logic refill;
  logic [Reqs-1:0] wrr_req;
  logic [Reqs-1:0] wr_grant;
  logic [Reqs-1:0] rd_grant;
  logic [Reqs-1:0] wrr_grant;
  logic wrr_valid;
  logic wrr_advance;

  assign wr_elig = Reqs'(elig[Cores-1:0]);
  assign rd_elig = elig[Cands-1:Cores];
  assign class_write = (wr_elig != '0);
  assign class_req = class_write ? wr_elig : rd_elig;

  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      has_budget[r] = (budget_q[r] != '0);
    end
  end

  // a new round starts when no eligible core of the class has budget left
  assign refill = ((class_req & has_budget) == '0);
  assign wrr_req = refill ? class_req : (class_req & has_budget);

  // requesters above the last grant go first, then from the bottom
  always_comb begin
    after_last = '0;
    for (int unsigned r = 1; r < Reqs; r++) begin
      after_last[r] = after_last[r-1] | last_q[r-1];
    end
  end

  // req_ahead[a][b]: requester b is granted before requester a when both request. It is taken
  // from the flops alone, so the requests only meet it in the grant: requesters with budget
  // left go first, and a requester without budget is granted only in a new round.
  always_comb begin
    for (int unsigned a = 0; a < Reqs; a++) begin
      for (int unsigned b = 0; b < Reqs; b++) begin
        logic rr_first;
        rr_first = after_last[a] ? (after_last[b] && (b < a)) : (after_last[b] || (b < a));
        if (a == b) begin
          req_ahead[a][b] = 1'b0;
        end else if (has_budget[a]) begin
          req_ahead[a][b] = has_budget[b] && rr_first;
        end else begin
          req_ahead[a][b] = has_budget[b] || rr_first;
        end
      end
    end
  end

  // grants of both classes side by side
  always_comb begin
    for (int unsigned r = 0; r < Reqs; r++) begin
      wr_grant[r] = wr_elig[r] && ((wr_elig & req_ahead[r]) == '0);
      rd_grant[r] = rd_elig[r] && ((rd_elig & req_ahead[r]) == '0);
    end
  end

  assign wrr_grant = class_write ? wr_grant : rd_grant;
  assign wrr_valid = (class_req != '0);
  assign wrr_advance = accept && !age_pick && wrr_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= Reqs'(1) << (Reqs - 1);
    end else if (wrr_advance) begin
      last_q <= wrr_grant;
    end
  end

  function automatic logic [3:0] weight_of(logic [3:0] weight);
    return (weight == '0) ? 4'd1 : weight;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= '0;
    end else if (wrr_advance) begin
      for (int unsigned r = 0; r < Reqs; r++) begin
        if (wrr_grant[r]) begin
          budget_q[r] <= (refill ? weight_of(weight_i[r]) : budget_q[r]) - 4'd1;
        end else if (refill) begin
          budget_q[r] <= weight_of(weight_i[r]);
        end
      end
    end
  end

  // cand_ahead[i][j]: candidate j is picked before candidate i when both are eligible. An aged
  // head goes by age alone and ahead of every other head, then writes go before reads and
  // each class by the weighted order.
  logic [Cands-1:0][Cands-1:0] cand_ahead;

  function automatic int unsigned req_of(int unsigned cand);
    return (cand < Cores) ? cand : cand - Cores;
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < Cands; i++) begin
      for (int unsigned j = 0; j < Cands; j++) begin
        if (i == j) begin
          cand_ahead[i][j] = 1'b0;
        end else if (aged[i]) begin
          cand_ahead[i][j] = aged[j] && older_q[j][i];
        end else if (aged[j]) begin
          cand_ahead[i][j] = 1'b1;
        end else if ((i < Cores) != (j < Cores)) begin
          cand_ahead[i][j] = (j < Cores);
        end else begin
          cand_ahead[i][j] = req_ahead[req_of(i)][req_of(j)];
        end
      end
    end
  end

  // winner and its op. The eligibility carries the late set compare, so the winner takes it
  // through one and-or level against the masks above rather than through the class choice,
  // the budget refill and the round robin.
  logic [Cands-1:0] winner;
  logic pick_valid;
  svl2_port_op_t winner_op;

  always_comb begin
    for (int unsigned i = 0; i < Cands; i++) begin
      winner[i] = elig[i] && ((elig & cand_ahead[i]) == '0);
    end
  end

  assign pick_valid = (elig != '0);

  always_comb begin
    winner_op = '0;
    for (int unsigned c = 0; c < Cores; c++) begin
      if (winner[c]) begin
        winner_op = winner_op | wr_op_i[c];
      end
      if (winner[Cores+c]) begin
        winner_op.req = winner_op.req | rd_req_i[c];
      end
    end
    if ((Io != 0) && winner[Cands-1]) begin
      winner_op = io_op_i;
    end
  end

  assign op_valid_o = pick_valid;
  assign op_o = winner_op;
  assign accept = pick_valid && op_ready_i;

  always_comb begin
    for (int unsigned i = 0; i < Cands; i++) begin
      taken[i] = accept && winner[i];
    end
    for (int unsigned c = 0; c < Cores; c++) begin
      wr_issue_o[c] = taken[c];
      rd_pop_o[c]   = taken[Cores+c];
    end
    io_issue_o = (Io != 0) && taken[Cands-1];
  end

`ifndef SYNTHESIS
  // others taken ahead of an aged head that stays eligible
  localparam int unsigned PassLimit = Cands;
  // cycles an eligible head waits while the bank takes an op every cycle
  localparam int unsigned WaitLimit = AgeLimit + 2 * Cands + 4;

  logic [Cands-1:0] waiting;
  logic [Cands-1:0][7:0] passed_q;
  logic [Cands-1:0][7:0] ready_wait_q;

  assign waiting = elig;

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
        end else if (op_ready_i) begin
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
  // the offered op is the head of its queue
  for (genvar c = 0; c < Cores; c++) begin : gen_head_asserts
    offered_write_is_head_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        winner[c] |-> wr_valid_i[c] && (op_o == wr_op_i[c]));
    offered_read_is_head_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        winner[Cores+c] |-> rd_valid_i[c] && (op_o.req == rd_req_i[c]));
    read_offer_has_reservation_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        winner[Cores+c] |-> grant_ok_i[c] && rsp_ok_i[c] && op_o.req.src == requester_t'(c));
    write_offer_has_slot_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        winner[c] |-> rsp_ok_i[c] && op_o.req.src == requester_t'(c));
  end
  // a round-robin grant moves only when its pick is taken
  wrr_held_until_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_o && !op_ready_i && !age_pick |=> $stable(
      wrr_grant
  ) || !$stable(
      wrr_req
  ));

  // io
  if (Io != 0) begin : gen_io_asserts
    io_offer_is_head_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        winner[IoCand] |-> io_valid_i && (op_o == io_op_i));
    io_offer_has_slot_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) winner[IoCand] |-> io_rsp_ok_i);
    io_offer_is_io_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        winner[IoCand] |-> op_o.req.src == requester_t'(RequesterIo));
  end
`endif

endmodule
