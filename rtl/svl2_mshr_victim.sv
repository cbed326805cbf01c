module svl2_mshr_victim #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgDefault,
    parameter type mshr_cmd_t = svl2_pkg::svl2_mshr_cmd_t,
    localparam int unsigned MshrBits = svl2_pkg::idx_bits(Cfg.mshrs),
    localparam int unsigned WbufBits = svl2_pkg::idx_bits(Cfg.wbufs)
) (
    input logic clk_i,
    input logic rst_ni,

    // a new transaction takes the victim record of its command
    input logic      [Cfg.mshrs-1:0] start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_cmd_t                 cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // entry state; a maintenance entry releases its line only once it holds
    input logic               [Cfg.mshrs-1:0]                cmo_i,
    input logic               [Cfg.mshrs-1:0]                hold_i,
    input svl2_pkg::part_id_t [Cfg.mshrs-1:0]                part_i,
    input logic               [Cfg.mshrs-1:0][Cfg.mshrs-1:0] older_i,
    input logic               [Cfg.mshrs-1:0]                vread_taken_i,

    // request snoop completion of a maintenance entry, and victim snoop completion
    input logic                req_done_valid_i,
    input logic [MshrBits-1:0] req_done_mshr_i,
    input logic                req_done_dirty_i,
    input logic                victim_done_valid_i,
    input logic [MshrBits-1:0] victim_done_mshr_i,
    input logic                victim_done_l1_dirty_i,

    // victim records
    output logic                 [Cfg.mshrs-1:0]               lock_o,
    output svl2_pkg::line_addr_t [Cfg.mshrs-1:0]               line_o,
    output logic                 [Cfg.mshrs-1:0]               snoop_o,
    output logic                 [Cfg.mshrs-1:0]               wbuf_need_o,
    output logic                 [Cfg.mshrs-1:0]               wbuf_held_o,
    output logic                 [Cfg.mshrs-1:0][WbufBits-1:0] wbuf_o,
    output logic                 [Cfg.mshrs-1:0]               l2_dirty_o,
    output logic                 [Cfg.mshrs-1:0]               vread_issued_o,
    output logic                 [Cfg.mshrs-1:0]               done_pend_o,
    output logic                 [Cfg.mshrs-1:0]               go_o,

    // write-back buffers
    output logic                                wbuf_req_valid_o,
    output svl2_pkg::line_addr_t                wbuf_req_line_o,
    output svl2_pkg::part_id_t                  wbuf_req_part_o,
    output logic                                wbuf_req_cmo_o,
    input  logic                                wbuf_gnt_valid_i,
    input  logic                 [WbufBits-1:0] wbuf_gnt_idx_i,
    input  logic                                wbuf_l2_valid_i,
    input  logic                 [WbufBits-1:0] wbuf_l2_idx_i,
    output logic                                wbuf_done_valid_o,
    output logic                 [WbufBits-1:0] wbuf_done_idx_o,
    output logic                                wbuf_done_dirty_o,
    output logic                 [MshrBits-1:0] wbuf_req_mshr_o,
    output logic                 [MshrBits-1:0] wbuf_done_mshr_o
);


  import svl2_pkg::*;

  logic       [Cfg.mshrs-1:0]               vic_lock_q;
  line_addr_t [Cfg.mshrs-1:0]               vic_line_q;
  logic       [Cfg.mshrs-1:0]               wbuf_need_q;
  logic       [Cfg.mshrs-1:0]               wbuf_held_q;
  logic       [Cfg.mshrs-1:0][WbufBits-1:0] wbuf_q;
  logic       [Cfg.mshrs-1:0]               l2_dirty_q;
  logic       [Cfg.mshrs-1:0]               vread_issued_q;
  logic       [Cfg.mshrs-1:0]               vread_landed_q;
  logic       [Cfg.mshrs-1:0]               vic_snoop_q;
  logic       [Cfg.mshrs-1:0]               l1_dirty_q;
  part_id_t   [Cfg.mshrs-1:0]               cmo_part_q;

  // write-back buffer completions not yet sent
  logic       [Cfg.mshrs-1:0]               done_pend_q;
  logic       [Cfg.mshrs-1:0][WbufBits-1:0] done_idx_q;
  logic       [Cfg.mshrs-1:0]               done_dirty_q;

  // lock release
  logic       [Cfg.mshrs-1:0]               vic_release;

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      vic_release[m] = vic_lock_q[m] && (!wbuf_need_q[m] || wbuf_held_q[m])
                       && (!l2_dirty_q[m] || vread_landed_q[m]) && !vic_snoop_q[m]
                       && !done_pend_q[m] && (!cmo_i[m] || hold_i[m]);
    end
  end

  assign go_o = vic_lock_q & (~wbuf_need_q | wbuf_held_q);

  // write-back buffer requests, oldest first, held until granted
  logic [Cfg.mshrs-1:0] wb_want;
  logic [Cfg.mshrs-1:0] wb_pick;
  logic                 wb_owner_valid_q;
  logic [ MshrBits-1:0] wb_owner_q;
  logic [ MshrBits-1:0] wb_pick_idx;
  logic [ MshrBits-1:0] wb_idx;
  logic [Cfg.mshrs-1:0] wb_granted;

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      wb_want[m] = vic_lock_q[m] && wbuf_need_q[m] && !wbuf_held_q[m];
    end
    wb_pick_idx = '0;
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      wb_pick[m] = wb_want[m] && ((wb_want & older_i[m]) == '0);
      if (wb_pick[m]) begin
        wb_pick_idx = MshrBits'(m);
      end
    end
  end

  assign wb_idx = wb_owner_valid_q ? wb_owner_q : wb_pick_idx;
  assign wbuf_req_valid_o = wb_owner_valid_q || (wb_want != '0);
  assign wbuf_req_line_o = vic_line_q[wb_idx];
  // the write-back is charged to the miss that evicts the victim, or for maintenance to the
  // line's own partition
  assign wbuf_req_part_o = cmo_i[wb_idx] ? cmo_part_q[wb_idx] : part_i[wb_idx];
  assign wbuf_req_cmo_o = cmo_i[wb_idx];

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      wb_granted[m] = wbuf_req_valid_o && wbuf_gnt_valid_i && wb_idx == MshrBits'(m);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_owner_valid_q <= 1'b0;
      wb_owner_q <= '0;
    end else if (wbuf_req_valid_o) begin
      wb_owner_valid_q <= !wbuf_gnt_valid_i;
      wb_owner_q <= wb_idx;
    end
  end

  // write-back buffer completions, one per cycle
  logic [MshrBits-1:0] done_idx;

  always_comb begin
    done_idx = '0;
    for (int m = int'(Cfg.mshrs) - 1; m >= 0; m--) begin
      if (done_pend_q[m]) begin
        done_idx = MshrBits'(m);
      end
    end
  end

  assign wbuf_done_valid_o = |done_pend_q;
  assign wbuf_done_idx_o   = done_idx_q[done_idx];
  assign wbuf_done_dirty_o = done_dirty_q[done_idx];
  assign wbuf_req_mshr_o   = wb_idx;
  assign wbuf_done_mshr_o  = done_idx;

  // record updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vic_lock_q <= '0;
      wbuf_need_q <= '0;
      wbuf_held_q <= '0;
      l2_dirty_q <= '0;
      vread_issued_q <= '0;
      vread_landed_q <= '0;
      vic_snoop_q <= '0;
      l1_dirty_q <= '0;
      done_pend_q <= '0;
    end else begin
      for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
        // a CLEAN writes the owner's dirty data into the L2 first and then reads it out
        if (req_done_valid_i && req_done_mshr_i == MshrBits'(m) && cmo_i[m]) begin
          l2_dirty_q[m] <= l2_dirty_q[m] || req_done_dirty_i;
        end

        // victim progress
        if (wb_granted[m]) begin
          wbuf_held_q[m] <= 1'b1;
        end
        if (vread_taken_i[m]) begin
          vread_issued_q[m] <= 1'b1;
        end
        if (wbuf_l2_valid_i && vic_lock_q[m] && wbuf_held_q[m] && vread_issued_q[m]
            && wbuf_q[m] == wbuf_l2_idx_i) begin
          vread_landed_q[m] <= 1'b1;
        end
        if (victim_done_valid_i && victim_done_mshr_i == MshrBits'(m)) begin
          vic_snoop_q[m] <= 1'b0;
          l1_dirty_q[m]  <= victim_done_l1_dirty_i;
        end
        if (vic_release[m]) begin
          vic_lock_q[m]  <= 1'b0;
          done_pend_q[m] <= wbuf_need_q[m];
        end
        if (done_pend_q[m] && done_idx == MshrBits'(m)) begin
          done_pend_q[m] <= 1'b0;
        end

        // a new transaction
        if (start_i[m]) begin
          vic_lock_q[m] <= cmd_i.victim_valid;
          wbuf_need_q[m] <= cmd_i.victim_valid && cmd_i.victim_needs_wbuf;
          wbuf_held_q[m] <= 1'b0;
          l2_dirty_q[m] <= cmd_i.victim_valid && cmd_i.victim_dirty;
          vread_issued_q[m] <= 1'b0;
          vread_landed_q[m] <= 1'b0;
          vic_snoop_q[m] <= cmd_i.victim_valid && cmd_i.victim_needs_snoop;
          l1_dirty_q[m] <= 1'b0;
        end
      end
    end
  end

  // payload registers need no reset
  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      if (start_i[m]) begin
        if (cmd_i.victim_valid) begin
          vic_line_q[m] <= cmd_i.victim_line;
        end
        cmo_part_q[m] <= cmd_i.victim_part;
      end
      if (wb_granted[m]) begin
        wbuf_q[m] <= wbuf_gnt_idx_i;
      end
      if (vic_release[m]) begin
        done_idx_q[m]   <= wbuf_q[m];
        done_dirty_q[m] <= l2_dirty_q[m] || l1_dirty_q[m];
      end
    end
  end

  assign lock_o = vic_lock_q;
  assign line_o = vic_line_q;
  assign snoop_o = vic_snoop_q;
  assign wbuf_need_o = wbuf_need_q;
  assign wbuf_held_o = wbuf_held_q;
  assign wbuf_o = wbuf_q;
  assign l2_dirty_o = l2_dirty_q;
  assign vread_issued_o = vread_issued_q;
  assign done_pend_o = done_pend_q;

`ifndef SYNTHESIS
  logic [Cfg.mshrs-1:0] done_unheld;
  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      done_unheld[m] = done_pend_q[m] && !(wbuf_need_q[m] && wbuf_held_q[m]);
    end
  end

  victim_done_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_done_valid_i |-> vic_lock_q[victim_done_mshr_i] && vic_snoop_q[victim_done_mshr_i]
                              && go_o[victim_done_mshr_i]);
  victim_l1_dirty_has_wbuf_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_done_valid_i && victim_done_l1_dirty_i
      |-> wbuf_need_q[victim_done_mshr_i] || cmo_i[victim_done_mshr_i]);
  wbuf_req_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wbuf_req_valid_o && !wbuf_gnt_valid_i |=> wbuf_req_valid_o && $stable(
      wb_idx
  ));
  wbuf_gnt_requested_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wbuf_gnt_valid_i |-> wbuf_req_valid_o);
  snoop_under_lock_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (vic_snoop_q & ~vic_lock_q) == '0);
  done_has_wbuf_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_unheld == '0);
`endif

endmodule
