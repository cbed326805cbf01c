module svl2_wait_pool #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgFull,
    parameter type req_t = svl2_pkg::svl2_bank_req_t,
    localparam int unsigned Kinds = 3,
    localparam int unsigned MshrBits = svl2_pkg::idx_bits(Cfg.mshrs),
    localparam int unsigned WaitBits = svl2_pkg::idx_bits(Cfg.wait_entries),
    localparam int unsigned WaitCountBits = $clog2(Cfg.wait_entries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // enqueue at the tail of a holder's list
    input logic                                enq_valid_i,
    input logic                 [MshrBits-1:0] enq_holder_i,
    input svl2_pkg::wait_kind_e                enq_kind_i,
    input req_t                                enq_req_i,

    // dequeue the head of a holder's list
    input logic                                deq_valid_i,
    input logic                 [MshrBits-1:0] deq_holder_i,
    input svl2_pkg::wait_kind_e                deq_kind_i,

    // list heads and entry contents
    output req_t [Cfg.wait_entries-1:0]                          entry_req_o,
    output logic [       Cfg.mshrs-1:0][Kinds-1:0]               list_valid_o,
    output logic [       Cfg.mshrs-1:0][Kinds-1:0][WaitBits-1:0] list_head_o,
    output logic [   WaitCountBits-1:0]                          free_count_o
);

  logic [Cfg.wait_entries-1:0] entry_valid_q;
  req_t [Cfg.wait_entries-1:0] entry_req_q;
  logic [Cfg.wait_entries-1:0][WaitBits-1:0] entry_next_q;
  logic [Cfg.mshrs-1:0][Kinds-1:0] list_valid_q;
  logic [Cfg.mshrs-1:0][Kinds-1:0][WaitBits-1:0] list_head_q;
  logic [Cfg.mshrs-1:0][Kinds-1:0][WaitBits-1:0] list_tail_q;
  logic [WaitCountBits-1:0] free_count_q;

  logic [WaitBits-1:0] enq_idx;
  logic enq_found;
  logic [WaitBits-1:0] deq_idx;
  logic deq_last;
  logic same_list;
  logic [Kinds-1:0] enq_kind_onehot;
  logic [Kinds-1:0] deq_kind_onehot;

  // lowest free entry
  always_comb begin
    enq_idx   = '0;
    enq_found = 1'b0;
    for (int unsigned w = 0; w < Cfg.wait_entries; w++) begin
      if (!entry_valid_q[w] && !enq_found) begin
        enq_idx   = WaitBits'(w);
        enq_found = 1'b1;
      end
    end
  end

  assign enq_kind_onehot = Kinds'(1) << enq_kind_i;
  assign deq_kind_onehot = Kinds'(1) << deq_kind_i;
  assign deq_idx = list_head_q[deq_holder_i][deq_kind_i];
  assign deq_last = (list_head_q[deq_holder_i][deq_kind_i]
                     == list_tail_q[deq_holder_i][deq_kind_i]);
  assign same_list = enq_valid_i && deq_valid_i && (enq_holder_i == deq_holder_i)
                     && (enq_kind_i == deq_kind_i);

  // list pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid_q <= '0;
      list_head_q  <= '0;
      list_tail_q  <= '0;
    end else begin
      for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
        for (int unsigned k = 0; k < Kinds; k++) begin
          logic deq_here;
          logic enq_here;
          deq_here = deq_valid_i && (deq_holder_i == MshrBits'(m)) && deq_kind_onehot[k];
          enq_here = enq_valid_i && (enq_holder_i == MshrBits'(m)) && enq_kind_onehot[k];
          if (deq_here) begin
            if (deq_last) begin
              list_valid_q[m][k] <= 1'b0;
            end else begin
              list_head_q[m][k] <= entry_next_q[deq_idx];
            end
          end
          if (enq_here) begin
            list_tail_q[m][k]  <= enq_idx;
            list_valid_q[m][k] <= 1'b1;
            if (!list_valid_q[m][k] || (deq_here && deq_last)) begin
              list_head_q[m][k] <= enq_idx;
            end
          end
        end
      end
    end
  end

  // entry valid bits and free count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      free_count_q  <= WaitCountBits'(Cfg.wait_entries);
    end else begin
      if (deq_valid_i) begin
        entry_valid_q[deq_idx] <= 1'b0;
      end
      if (enq_valid_i) begin
        entry_valid_q[enq_idx] <= 1'b1;
      end
      case ({
        enq_valid_i, deq_valid_i
      })
        2'b10:   free_count_q <= free_count_q - 1'b1;
        2'b01:   free_count_q <= free_count_q + 1'b1;
        default: free_count_q <= free_count_q;
      endcase
    end
  end

  // payload and links need no reset
  always_ff @(posedge clk_i) begin
    if (enq_valid_i) begin
      entry_req_q[enq_idx] <= enq_req_i;
      if (list_valid_q[enq_holder_i][enq_kind_i] && !(same_list && deq_last)) begin
        entry_next_q[list_tail_q[enq_holder_i][enq_kind_i]] <= enq_idx;
      end
    end
  end

  assign entry_req_o  = entry_req_q;
  assign list_valid_o = list_valid_q;
  assign list_head_o  = list_head_q;
  assign free_count_o = free_count_q;

`ifndef SYNTHESIS
  logic [WaitCountBits-1:0] valid_count;
  always_comb begin
    valid_count = '0;
    for (int unsigned w = 0; w < Cfg.wait_entries; w++) begin
      valid_count = valid_count + WaitCountBits'(entry_valid_q[w]);
    end
  end

  enq_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_valid_i |-> enq_found);
  deq_from_list_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      deq_valid_i |-> list_valid_q[deq_holder_i][deq_kind_i] && entry_valid_q[deq_idx]);
  kind_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (enq_valid_i |-> enq_kind_i != 2'd3) and (deq_valid_i |-> deq_kind_i != 2'd3));
  count_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_count_q == WaitCountBits'(Cfg.wait_entries) - valid_count);

  // list lengths, so that no waiter is lost or counted twice
  logic [Cfg.mshrs-1:0][Kinds-1:0][WaitCountBits-1:0] list_len_q;
  logic [WaitCountBits:0] listed_count;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_len_q <= '0;
    end else begin
      for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
        for (int unsigned k = 0; k < Kinds; k++) begin
          list_len_q[m][k] <= list_len_q[m][k]
              + WaitCountBits'(enq_valid_i && enq_holder_i == MshrBits'(m) && enq_kind_onehot[k])
              - WaitCountBits'(deq_valid_i && deq_holder_i == MshrBits'(m) && deq_kind_onehot[k]);
        end
      end
    end
  end
  always_comb begin
    listed_count = '0;
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      for (int unsigned k = 0; k < Kinds; k++) begin
        listed_count = listed_count + (WaitCountBits + 1)'(list_len_q[m][k]);
      end
    end
  end
  for (genvar m = 0; m < Cfg.mshrs; m++) begin : gen_list_a
    for (genvar k = 0; k < Kinds; k++) begin : gen_kind_a
      list_valid_len_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          list_valid_q[m][k] == (list_len_q[m][k] != '0));
    end
  end
  listed_matches_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      listed_count == (WaitCountBits + 1)'(valid_count));
`endif

endmodule
