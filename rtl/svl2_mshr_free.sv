module svl2_mshr_free #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgDefault,
    localparam int unsigned MshrBits = svl2_pkg::idx_bits(Cfg.mshrs),
    localparam int unsigned MshrCountBits = $clog2(Cfg.mshrs + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // entry state, and the s4 command of this cycle
    input logic [Cfg.mshrs-1:0] idle_i,
    input logic [Cfg.mshrs-1:0] start_i,
    input logic [Cfg.mshrs-1:0] wait_here_i,
    input logic [Cfg.mshrs-1:0] waiters_i,
    input logic [Cfg.mshrs-1:0] done_pend_i,

    // free entries, registered
    output logic [    Cfg.mshrs-1:0] free_o,
    output logic [MshrCountBits-1:0] free_count_o,
    output logic [     MshrBits-1:0] alloc_idx_o,

    // age order, older_o[m][k] set when k was allocated before m
    output logic [Cfg.mshrs-1:0][Cfg.mshrs-1:0] older_o
);


  logic [    Cfg.mshrs-1:0]                idle_prev_q;
  logic [    Cfg.mshrs-1:0][Cfg.mshrs-1:0] older_q;
  logic [    Cfg.mshrs-1:0]                free_q;
  logic [MshrCountBits-1:0]                free_count_q;
  logic [     MshrBits-1:0]                alloc_idx_q;

  // age order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_prev_q <= '1;
      older_q <= '0;
    end else begin
      for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
        idle_prev_q[m] <= idle_i[m];
        if (start_i[m]) begin
          older_q[m] <= '0;
          for (int unsigned k = 0; k < Cfg.mshrs; k++) begin
            older_q[m][k] <= (k != m) && !idle_i[k];
          end
        end
        for (int unsigned k = 0; k < Cfg.mshrs; k++) begin
          if (start_i[k] && k != m) begin
            older_q[m][k] <= 1'b0;
          end
        end
      end
    end
  end

  assign older_o = older_q;

  // free entries
  // an entry is offered for allocation only from its second idle cycle, because a waiter
  // enqueued in s4 on a lock or pin seen in s2 or s3 may still arrive for it
  logic [    Cfg.mshrs-1:0] free_d;
  logic [MshrCountBits-1:0] free_count_d;
  logic [     MshrBits-1:0] alloc_idx_d;

  always_comb begin
    free_count_d = '0;
    alloc_idx_d  = '0;
    for (int m = int'(Cfg.mshrs) - 1; m >= 0; m--) begin
      free_d[m] = idle_i[m] && idle_prev_q[m] && !start_i[m] && !wait_here_i[m] && !waiters_i[m]
                  && !done_pend_i[m];
      free_count_d = free_count_d + MshrCountBits'(free_d[m]);
      if (free_d[m]) begin
        alloc_idx_d = MshrBits'(m);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      free_count_q <= MshrCountBits'(Cfg.mshrs);
      alloc_idx_q <= '0;
    end else begin
      free_q <= free_d;
      free_count_q <= free_count_d;
      alloc_idx_q <= alloc_idx_d;
    end
  end

  assign free_o = free_q;
  assign free_count_o = free_count_q;
  assign alloc_idx_o = alloc_idx_q;

`ifndef SYNTHESIS
  free_count_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count_q == MshrCountBits'($countones(
      free_q
  )) && (free_count_q == '0 || free_q[alloc_idx_q]));

  // no entry is older than itself, and of two entries at most one is the older
  logic age_conflict;
  always_comb begin
    age_conflict = 1'b0;
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      age_conflict |= older_q[m][m];
      for (int unsigned k = 0; k < Cfg.mshrs; k++) begin
        age_conflict |= older_q[m][k] && older_q[k][m];
      end
    end
  end

  age_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !age_conflict);
`endif

endmodule
