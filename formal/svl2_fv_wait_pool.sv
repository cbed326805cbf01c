module svl2_fv_wait_pool (
    input logic clk_i,

    // environment choices
    input logic                       enq_valid_i,
    input logic                       enq_holder_i,
    input svl2_pkg::wait_kind_e       enq_kind_i,
    input logic                       enq_mark_i,
    input logic                 [1:0] enq_payload_i,
    input logic                       deq_valid_i,
    input logic                       deq_holder_i,
    input svl2_pkg::wait_kind_e       deq_kind_i,
    input logic                       watch_arm_i
);

  import svl2_pkg::*;

  localparam svl2_cfg_t Cfg = CfgFormal;
  localparam int unsigned Kinds = 3;
  localparam int unsigned WaitBits = idx_bits(Cfg.wait_entries);
  localparam int unsigned CountBits = $clog2(Cfg.wait_entries + 1);

  // the pool keeps any request type, so a narrow one with a mark bit stands for the request
  typedef struct packed {
    logic mark;
    logic [1:0] payload;
  } fv_req_t;

  // reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  fv_req_t enq_req;
  fv_req_t [Cfg.wait_entries-1:0] entry_req;

  assign enq_req = '{mark: enq_mark_i, payload: enq_payload_i};
  logic [Cfg.mshrs-1:0][Kinds-1:0] list_valid;
  logic [Cfg.mshrs-1:0][Kinds-1:0][WaitBits-1:0] list_head;
  logic [CountBits-1:0] free_count;

  svl2_wait_pool #(
      .Cfg  (Cfg),
      .req_t(fv_req_t)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enq_valid_i (enq_valid_i),
      .enq_holder_i(enq_holder_i),
      .enq_kind_i  (enq_kind_i),
      .enq_req_i   (enq_req),
      .deq_valid_i (deq_valid_i),
      .deq_holder_i(deq_holder_i),
      .deq_kind_i  (deq_kind_i),
      .entry_req_o (entry_req),
      .list_valid_o(list_valid),
      .list_head_o (list_head),
      .free_count_o(free_count)
  );

  // the three wait kinds only (encoding of wait_kind_e)
  assume_enq_kind :
  assume property (@(posedge clk_i) enq_kind_i != 2'd3);
  assume_deq_kind :
  assume property (@(posedge clk_i) deq_kind_i != 2'd3);

  // no operation during reset
  assume_idle_in_reset :
  assume property (@(posedge clk_i) rst_ni || (!enq_valid_i && !deq_valid_i));

  // a waiter is enqueued only with a free entry (s3 counts the pool with s4's use)
  assume_enq_room :
  assume property (@(posedge clk_i) !enq_valid_i || free_count != '0);

  // the mshr unit replays only the head of a list that holds a waiter
  assume_deq_listed :
  assume property (@(posedge clk_i) !deq_valid_i || list_valid[deq_holder_i][deq_kind_i]);

  // ghost list lengths
  logic [Cfg.mshrs-1:0][Kinds-1:0][CountBits-1:0] count_q;
  logic [CountBits:0] count_sum;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
        for (int unsigned k = 0; k < Kinds; k++) begin
          count_q[m][k] <= count_q[m][k]
              + CountBits'(enq_valid_i && enq_holder_i == 1'(m) && enq_kind_i == wait_kind_e'(k))
              - CountBits'(deq_valid_i && deq_holder_i == 1'(m) && deq_kind_i == wait_kind_e'(k));
        end
      end
    end
  end

  always_comb begin
    count_sum = '0;
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      for (int unsigned k = 0; k < Kinds; k++) begin
        count_sum = count_sum + (CountBits + 1)'(count_q[m][k]);
      end
    end
  end

  // one watched waiter, marked
  logic watch_take;
  logic watch_used_q;
  logic watch_live_q;
  logic watch_holder_q;
  wait_kind_e watch_kind_q;
  logic [CountBits-1:0] watch_pos_q;
  logic deq_watch_list;
  fv_req_t deq_head;

  assign watch_take = enq_valid_i && watch_arm_i && !watch_used_q;
  assign deq_watch_list = deq_valid_i && deq_holder_i == watch_holder_q
                          && deq_kind_i == watch_kind_q;
  assign deq_head = entry_req[list_head[deq_holder_i][deq_kind_i]];

  // only the watched enqueue carries the mark
  assume_watch_unique :
  assume property (@(posedge clk_i) !enq_valid_i || (enq_mark_i == watch_take));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_used_q <= 1'b0;
      watch_live_q <= 1'b0;
      watch_holder_q <= 1'b0;
      watch_kind_q <= WAIT_LINE;
      watch_pos_q <= '0;
    end else begin
      if (watch_live_q && deq_watch_list) begin
        if (watch_pos_q == '0) begin
          watch_live_q <= 1'b0;
        end else begin
          watch_pos_q <= watch_pos_q - 1'b1;
        end
      end
      if (watch_take) begin
        watch_used_q <= 1'b1;
        watch_live_q <= 1'b1;
        watch_holder_q <= enq_holder_i;
        watch_kind_q <= enq_kind_i;
        watch_pos_q <= count_q[enq_holder_i][enq_kind_i] - CountBits'(deq_valid_i
            && deq_holder_i == enq_holder_i && deq_kind_i == enq_kind_i);
      end
    end
  end

  // a list is non-empty exactly when it holds waiters
  list_valid_matches_a :
  assert property (@(posedge clk_i) !rst_ni || list_valid == {
      count_q[1][2] != '0, count_q[1][1] != '0, count_q[1][0] != '0,
      count_q[0][2] != '0, count_q[0][1] != '0, count_q[0][0] != '0});

  // free count consistent with the lists
  free_count_matches_a :
  assert property (@(posedge clk_i)
      !rst_ni || (CountBits + 1)'(free_count) + count_sum == (CountBits + 1)'(Cfg.wait_entries));

  // the watched waiter stays listed until it is replayed
  watch_listed_a :
  assert property (@(posedge clk_i) !rst_ni || !watch_live_q || list_valid[watch_holder_q][watch_kind_q]);

  // replayed in its turn, in arrival order
  watch_in_turn_a :
  assert property (@(posedge clk_i)
      !rst_ni || !(watch_live_q && deq_watch_list)
      || ((deq_head.mark) == (watch_pos_q == '0)));

  // never replayed from another list, and never twice
  watch_no_duplicate_a :
  assert property (@(posedge clk_i)
      !rst_ni || !deq_valid_i || (watch_live_q && deq_watch_list) || !deq_head.mark);

  // the watched waiter keeps its whole request
  fv_req_t watch_req_q;
  always_ff @(posedge clk_i) if (watch_take) watch_req_q <= enq_req;
  watch_intact_a :
  assert property (@(posedge clk_i)
      !rst_ni || !(watch_live_q && deq_watch_list && watch_pos_q == '0) || deq_head == watch_req_q);

endmodule
