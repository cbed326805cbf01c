module svl2_tokens #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgDefault,
    localparam int unsigned WbufBits = svl2_pkg::idx_bits(Cfg.wbufs)
) (
    input logic clk_i,
    input logic rst_ni,

    // register file
    input  logic [svl2_pkg::NumParts-1:0][ 8:0] part_bw_tokens_i,
    input  logic [svl2_pkg::NumParts-1:0][15:0] part_bw_burst_i,
    output logic [svl2_pkg::NumParts-1:0]       bw_stall_o,

    // per bank: what s4 and s3 take, credit reservations and pending retries
    input svl2_pkg::svl2_adm_event_t [Cfg.banks-1:0]                     adm_s4_i,
    input svl2_pkg::svl2_adm_hint_t  [Cfg.banks-1:0]                     adm_s3_i,
    input logic                      [Cfg.banks-1:0]                     rsv_valid_i,
    input logic                      [Cfg.banks-1:0]                     rsv_token_i,
    input svl2_pkg::part_id_t        [Cfg.banks-1:0]                     rsv_part_i,
    input logic                      [Cfg.banks-1:0][Cfg.partitions-1:0] pending_i,

    // per bank: write-back buffers, to charge victim write-backs
    input logic               [Cfg.banks-1:0]               wbuf_req_valid_i,
    input svl2_pkg::part_id_t [Cfg.banks-1:0]               wbuf_req_part_i,
    input logic               [Cfg.banks-1:0]               wbuf_gnt_valid_i,
    input logic               [Cfg.banks-1:0][WbufBits-1:0] wbuf_gnt_idx_i,
    input logic               [Cfg.banks-1:0]               wbuf_done_valid_i,
    input logic               [Cfg.banks-1:0][WbufBits-1:0] wbuf_done_idx_i,
    input logic               [Cfg.banks-1:0]               wbuf_done_dirty_i,

    // a token is available per bank and partition, for s3 and for the credit arbiter
    output logic [Cfg.banks-1:0][Cfg.partitions-1:0] token_ok_o,
    output logic [Cfg.banks-1:0][Cfg.partitions-1:0] arb_token_ok_o
);

  import svl2_pkg::*;

  localparam int unsigned Parts = Cfg.partitions;
  localparam int unsigned PartBits = idx_bits(Parts);
  localparam int unsigned FracBits = 8;
  localparam int unsigned BalanceBits = 16 + FracBits + 2;
  // an arbiter counts one token for itself, two s4 takes, two s3 hints and the other bank
  localparam int unsigned Levels = 6;
  localparam int unsigned LevelBits = 3;

  typedef logic signed [BalanceBits-1:0] balance_t;

  // a build with fewer than eight partitions folds the upper partition bits away, as the tag
  // pipe does
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PartBits-1:0] pidx(part_id_t part);
    return part[PartBits-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // balance in 1/256 of a line, and its whole-token levels
  balance_t [Parts-1:0] balance_q;
  logic [Parts-1:0][Levels:1] level_q;
  logic prio_q;

  // partition charged for each write-back buffer
  part_id_t [Cfg.banks-1:0][Cfg.wbufs-1:0] wb_part_q;

  // lines taken and given back in this cycle
  logic [Cfg.banks-1:0][Parts-1:0] s4_take;
  logic [Cfg.banks-1:0][Parts-1:0] s3_take;
  logic [Cfg.banks-1:0][Parts-1:0] rsv_take;
  logic [Cfg.banks-1:0][Parts-1:0] give_back;
  logic [Cfg.banks-1:0][Parts-1:0] wb_charge;

  always_comb begin
    for (int unsigned b = 0; b < Cfg.banks; b++) begin
      for (int unsigned p = 0; p < Parts; p++) begin
        logic s4_here;
        s4_here = pidx(adm_s4_i[b].part) == PartBits'(p);
        s4_take[b][p] = s4_here && adm_s4_i[b].fill && !adm_s4_i[b].credited;
        give_back[b][p] = s4_here && adm_s4_i[b].credited && !adm_s4_i[b].fill &&
            !adm_s4_i[b].wait_entry && !adm_s4_i[b].no_token;
        s3_take[b][p] = adm_s3_i[b].fill && pidx(adm_s3_i[b].part) == PartBits'(p);
        rsv_take[b][p] = rsv_valid_i[b] && rsv_token_i[b] && pidx(rsv_part_i[b]) == PartBits'(p);
        wb_charge[b][p] = wbuf_done_valid_i[b] && wbuf_done_dirty_i[b] &&
            pidx(wb_part_q[b][wbuf_done_idx_i[b]]) == PartBits'(p);
      end
    end
  end

  // refill, takes, write-back charges, then the limits of plus and minus burst
  balance_t [Parts-1:0] balance_d;
  logic [Parts-1:0][Levels:1] level_d;

  always_comb begin
    for (int unsigned p = 0; p < Parts; p++) begin
      balance_t sum;
      balance_t cap;
      logic signed [LevelBits+1:0] lines;
      lines = '0;
      for (int unsigned b = 0; b < Cfg.banks; b++) begin
        lines = lines + (LevelBits + 2)'(give_back[b][p]) - (LevelBits + 2)'(s4_take[b][p]) -
            (LevelBits + 2)'(rsv_take[b][p]) - (LevelBits + 2)'(wb_charge[b][p]);
      end
      cap = balance_t'({part_bw_burst_i[p], FracBits'(0)});
      sum = balance_q[p] + balance_t'(part_bw_tokens_i[p]) + (balance_t'(lines) <<< FracBits);
      if (sum > cap) begin
        balance_d[p] = cap;
      end else if (sum < -cap) begin
        balance_d[p] = -cap;
      end else begin
        balance_d[p] = sum;
      end
      for (int unsigned k = 1; k <= Levels; k++) begin
        level_d[p][k] = balance_d[p] >= balance_t'(k << FracBits);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balance_q <= '0;
      level_q <= '0;
      prio_q <= 1'b0;
      wb_part_q <= '0;
    end else begin
      balance_q <= balance_d;
      level_q <= level_d;
      prio_q <= !prio_q;
      for (int unsigned b = 0; b < Cfg.banks; b++) begin
        if (wbuf_req_valid_i[b] && wbuf_gnt_valid_i[b]) begin
          wb_part_q[b][wbuf_gnt_idx_i[b]] <= wbuf_req_part_i[b];
        end
      end
    end
  end

  // the banks take turns at priority, in s3 and in the credit arbiters
  function automatic logic level_ok(logic [Levels:1] level, int unsigned need);
    logic ok;
    ok = 1'b0;
    for (int unsigned k = 1; k <= Levels; k++) begin
      if (need == k) begin
        ok = level[k];
      end
    end
    return ok;
  endfunction

  always_comb begin
    for (int unsigned b = 0; b < Cfg.banks; b++) begin
      for (int unsigned p = 0; p < Parts; p++) begin
        int unsigned s4_need;
        int unsigned s3_need;
        int unsigned rival_s3_need;
        int unsigned rival_need;
        s4_need = 0;
        s3_need = 0;
        rival_s3_need = 0;
        rival_need = 0;
        for (int unsigned o = 0; o < Cfg.banks; o++) begin
          s4_need += 32'(s4_take[o][p]);
          s3_need += 32'(s3_take[o][p]);
          if (o != b && prio_q == (o != 0)) begin
            rival_s3_need += 32'(s3_take[o][p]);
            rival_need += 32'(pending_i[o][p]);
          end
        end
        token_ok_o[b][p] = level_ok(level_q[p], 1 + s4_need + rival_s3_need);
        arb_token_ok_o[b][p] = level_ok(level_q[p], 1 + s4_need + s3_need + rival_need);
      end
    end
  end

  // a retry waits for a token while the partition has less than one
  always_comb begin
    bw_stall_o = '0;
    for (int unsigned p = 0; p < Parts; p++) begin
      logic pending;
      pending = 1'b0;
      for (int unsigned b = 0; b < Cfg.banks; b++) begin
        pending |= pending_i[b][p];
      end
      bw_stall_o[p] = pending && !level_q[p][1];
    end
  end

`ifndef SYNTHESIS
  // A miss or a reservation never takes the balance below zero. A write-back can, and one
  // charged in the cycle of a miss's s3 check is not seen by that check.
  for (genvar p = 0; p < Parts; p++) begin : gen_part_a
    logic wb_any;
    logic wb_prev_q;
    always_comb begin
      wb_any = 1'b0;
      for (int unsigned b = 0; b < Cfg.banks; b++) begin
        wb_any |= wb_charge[b][p];
      end
    end
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wb_prev_q <= 1'b0;
      end else begin
        wb_prev_q <= wb_any;
      end
    end
    take_keeps_balance_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        balance_d[p] >= balance_t'(0) || balance_q[p] < balance_t'(0) || wb_any || wb_prev_q);
  end
`endif

endmodule
