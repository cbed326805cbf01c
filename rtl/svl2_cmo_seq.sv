module svl2_cmo_seq
  import svl2_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgDefault,
    parameter type step_t = svl2_cmo_step_t,
    parameter type rsp_t = svl2_cmo_rsp_t,
    localparam int unsigned PendEntries = 2 * Cfg.wbufs
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // register file
    input  logic            cmd_valid_i,
    input  cmo_op_e         cmd_op_i,
    input  cmo_by_e         cmd_by_i,
    input  part_id_t        cmd_part_i,
    input  logic     [31:0] cmd_addr_lo_i,
    input  logic     [ 7:0] cmd_addr_hi_i,
    input  logic            clear_done_i,
    input  logic            clear_error_i,
    output logic            busy_o,
    output logic            done_o,
    output logic            error_o,
    output logic            err_event_o,

    // banks
    output logic [Cfg.banks-1:0] step_valid_o,
    output step_t [Cfg.banks-1:0] step_o,
    input logic [Cfg.banks-1:0] step_ready_i,
    input logic [Cfg.banks-1:0] rsp_valid_i,
    input rsp_t [Cfg.banks-1:0] rsp_i,
    input logic [Cfg.banks-1:0] active_i,
    input logic [Cfg.banks-1:0][Cfg.mshrs-1:0] victim_wb_i,

    // memory unit
    input logic [Cfg.banks-1:0][PendEntries-1:0] pend_valid_i,
    input logic                                  wr_resp_err_i
);

  localparam int unsigned Banks = Cfg.banks;
  localparam int unsigned SetBits = idx_bits(Cfg.sets);
  localparam int unsigned WayBits = idx_bits(Cfg.ways);
  localparam int unsigned PaLineBits = Cfg.pa_bits - LineOffsetBits;
  localparam int unsigned StepGap = 8;
  localparam int unsigned GapBits = $clog2(StepGap);
  // steps of a bank sent and not yet answered COMP; this also bounds the refused steps kept
  // for their resend
  localparam int unsigned MaxOpen = 4;
  localparam int unsigned OpenBits = $clog2(MaxOpen + 1);
  localparam line_addr_t PaLineMask = line_addr_t'((64'd1 << PaLineBits) - 1);

  typedef enum logic [1:0] {
    StIdle,
    StInit,
    StWalk,
    StFlush
  } state_e;

  typedef struct packed {
    cmo_op_e    op;
    line_addr_t line;
  } retry_t;

  state_e state_q;
  logic busy_q;
  logic done_q;
  logic error_q;
  cmo_op_e op_q;
  logic by_way_q;
  part_id_t part_q;
  line_addr_t line_q;
  logic wr_err_q;
  logic [Banks-1:0][PendEntries-1:0] snap_q;
  logic [Banks-1:0][Cfg.mshrs-1:0] victim_snap_q;

  // per bank walk and handshake state
  logic [Banks-1:0] todo_q;
  logic [Banks-1:0] walk_all_q;
  logic [Banks-1:0][SetBits-1:0] set_q;
  logic [Banks-1:0][WayBits-1:0] way_q;
  logic [Banks-1:0] step_valid_q;
  step_t [Banks-1:0] step_q;
  logic [Banks-1:0][GapBits-1:0] gap_q;
  logic [Banks-1:0][OpenBits-1:0] open_q;
  logic [Banks-1:0][OpenBits-1:0] credit_q;
  logic [Banks-1:0] rsp_valid_q;
  rsp_t [Banks-1:0] rsp_q;
  logic [Banks-1:0] active_q;

  // command decode
  line_addr_t cmd_line;
  logic [15:0] cmd_set;
  logic [7:0] cmd_way;
  logic cmd_bank;
  logic cmd_in_range;
  logic cmd_accept;
  logic cmd_refuse;

  assign cmd_line = {cmd_addr_hi_i, cmd_addr_lo_i[31:LineOffsetBits]};
  assign cmd_set  = cmd_addr_lo_i[15:0];
  assign cmd_way  = cmd_addr_lo_i[23:16];
  assign cmd_bank = cmd_addr_lo_i[24];

  always_comb begin
    unique case (cmd_by_i)
      CMO_BY_ADDR: cmd_in_range = (cmd_line & ~PaLineMask) == '0;
      CMO_BY_SET_WAY:
      cmd_in_range = (32'(cmd_set) < Cfg.sets) && (32'(cmd_way) < Cfg.ways) &&
          (32'(cmd_bank) < Cfg.banks);
      default: cmd_in_range = 1'b1;
    endcase
  end

  assign cmd_accept = cmd_valid_i && !busy_q && cmd_in_range;
  assign cmd_refuse = cmd_valid_i && (busy_q || !cmd_in_range);

  // banks that take steps; line address bit 0 selects the bank when there are two
  function automatic logic [Banks-1:0] bank_mask(logic bank);
    logic [Banks-1:0] mask;
    for (int unsigned b = 0; b < Banks; b++) begin
      mask[b] = (Banks == 1) || (32'(bank) == b);
    end
    return mask;
  endfunction

  logic [Banks-1:0] cmd_banks;

  always_comb begin
    unique case (cmd_by_i)
      CMO_BY_ADDR: cmd_banks = bank_mask(cmd_line[0]);
      CMO_BY_SET_WAY: cmd_banks = bank_mask(cmd_bank);
      default: cmd_banks = '1;
    endcase
  end

  // responses and activity, registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      active_q <= '0;
      wr_err_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_i;
      active_q <= active_i;
      wr_err_q <= wr_resp_err_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < Banks; b++) begin
      if (rsp_valid_i[b]) begin
        rsp_q[b] <= rsp_i[b];
      end
    end
  end

  // refused steps wait for their credit
  logic [Banks-1:0] retry_push;
  logic [Banks-1:0] retry_pop;
  retry_t [Banks-1:0] retry_in;
  retry_t [Banks-1:0] retry_head;
  logic [Banks-1:0] retry_empty;
  logic [Banks-1:0][OpenBits-1:0] retry_count;

  for (genvar b = 0; b < Banks; b++) begin : g_retry
    assign retry_push[b] = rsp_valid_q[b] && rsp_q[b].op == RSP_RETRY;
    assign retry_in[b].op = rsp_q[b].cmo;
    assign retry_in[b].line = rsp_q[b].line;

    // the queue never fills, because it holds only steps counted in open_q
    /* verilator lint_off PINCONNECTEMPTY */
    svl2_fifo #(
        .data_t(retry_t),
        .Depth (MaxOpen)
    ) u_retry (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (retry_push[b]),
        .data_i (retry_in[b]),
        .pop_i  (retry_pop[b]),
        .data_o (retry_head[b]),
        .empty_o(retry_empty[b]),
        .full_o (),
        .count_o(retry_count[b])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // step issue, one per bank in StepGap cycles; a resend goes before a new step
  logic running;
  logic [Banks-1:0] accepted;
  logic [Banks-1:0] issue_new;
  logic [Banks-1:0] issue_resend;
  logic [Banks-1:0] got_comp;
  logic [Banks-1:0] got_credit;
  logic [Banks-1:0] last_step;

  assign running = (state_q == StWalk);

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      logic free;
      accepted[b] = step_valid_q[b] && step_ready_i[b];
      free = running && !step_valid_q[b] && gap_q[b] == '0;
      issue_resend[b] = free && credit_q[b] != '0 && !retry_empty[b];
      issue_new[b] = free && !issue_resend[b] && todo_q[b] && open_q[b] < OpenBits'(MaxOpen);
      retry_pop[b] = issue_resend[b];
      got_comp[b] = rsp_valid_q[b] && rsp_q[b].op == RSP_COMP;
      got_credit[b] = rsp_valid_q[b] && rsp_q[b].op == RSP_CREDIT;
      last_step[b] = !walk_all_q[b] || (set_q[b] == SetBits'(Cfg.sets - 1) &&
          way_q[b] == WayBits'(Cfg.ways - 1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      todo_q <= '0;
      walk_all_q <= '0;
      set_q <= '0;
      way_q <= '0;
      step_valid_q <= '0;
      gap_q <= '0;
      open_q <= '0;
      credit_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        if (accepted[b]) begin
          step_valid_q[b] <= 1'b0;
          gap_q[b] <= GapBits'(StepGap - 2);
        end else if (gap_q[b] != '0) begin
          gap_q[b] <= gap_q[b] - 1'b1;
        end
        if (issue_new[b] || issue_resend[b]) begin
          step_valid_q[b] <= 1'b1;
        end
        open_q[b]   <= open_q[b] + OpenBits'(issue_new[b]) - OpenBits'(got_comp[b]);
        credit_q[b] <= credit_q[b] + OpenBits'(got_credit[b]) - OpenBits'(issue_resend[b]);

        // walk
        if (cmd_accept) begin
          todo_q[b] <= cmd_banks[b];
          walk_all_q[b] <= (cmd_by_i == CMO_BY_ALL);
          set_q[b] <= (cmd_by_i == CMO_BY_SET_WAY) ? SetBits'(cmd_set) : '0;
          way_q[b] <= (cmd_by_i == CMO_BY_SET_WAY) ? WayBits'(cmd_way) : '0;
        end else if (issue_new[b]) begin
          if (last_step[b]) begin
            todo_q[b] <= 1'b0;
          end else if (way_q[b] == WayBits'(Cfg.ways - 1)) begin
            way_q[b] <= '0;
            set_q[b] <= set_q[b] + 1'b1;
          end else begin
            way_q[b] <= way_q[b] + 1'b1;
          end
        end
      end
    end
  end

  // step payload
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < Banks; b++) begin
      if (issue_resend[b]) begin
        step_q[b] <= '0;
        step_q[b].op <= retry_head[b].op;
        step_q[b].line <= retry_head[b].line;
        step_q[b].part <= part_q;
        step_q[b].credited <= 1'b1;
      end else if (issue_new[b]) begin
        step_q[b] <= '0;
        step_q[b].op <= op_q;
        step_q[b].by_way <= by_way_q;
        step_q[b].line <= line_q;
        step_q[b].set <= 16'(set_q[b]);
        step_q[b].way <= 8'(way_q[b]);
        step_q[b].part <= part_q;
      end
    end
  end

  assign step_valid_o = step_valid_q;
  assign step_o = step_q;

  // end of the operation: every step answered and no maintenance entry working, then the
  // write-backs pending at that moment are waited out
  // A step finds a line whose eviction has started invalid, while its dirty victim may still
  // wait for a write-back buffer and so be missing from the pending table. Copy the table
  // again until the victims locked at the end have released, each into its pending entry.
  logic quiet;
  logic [Banks-1:0][PendEntries-1:0] snap_left;
  logic [Banks-1:0][Cfg.mshrs-1:0] victims_left;
  logic flush_end;

  always_comb begin
    quiet = 1'b1;
    for (int unsigned b = 0; b < Banks; b++) begin
      quiet &= !todo_q[b] && !step_valid_q[b] && open_q[b] == '0 && !rsp_valid_q[b] && !active_q[b];
    end
  end

  assign snap_left = snap_q & pend_valid_i;
  assign victims_left = victim_snap_q & victim_wb_i;
  assign flush_end = victims_left == '0 && snap_left == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      busy_q <= 1'b0;
      done_q <= 1'b0;
      error_q <= 1'b0;
      snap_q <= '0;
      victim_snap_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (cmd_accept) begin
            state_q <= init_done_i ? StWalk : StInit;
          end
        end
        StInit: begin
          if (init_done_i) begin
            state_q <= StWalk;
          end
        end
        StWalk: begin
          if (quiet) begin
            state_q <= StFlush;
            snap_q <= pend_valid_i;
            victim_snap_q <= victim_wb_i;
          end
        end
        StFlush: begin
          victim_snap_q <= victims_left;
          snap_q <= (victims_left != '0) ? pend_valid_i : snap_left;
          if (flush_end) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase

      if (cmd_accept) begin
        busy_q <= 1'b1;
      end else if (state_q == StFlush && flush_end) begin
        busy_q <= 1'b0;
      end

      if (cmd_accept) begin
        done_q <= 1'b0;
      end else if ((state_q == StFlush && flush_end) || (cmd_valid_i && !busy_q &&
                                                               !cmd_in_range)) begin
        done_q <= 1'b1;
      end else if (clear_done_i) begin
        done_q <= 1'b0;
      end

      if (err_event_o) begin
        error_q <= 1'b1;
      end else if (clear_error_i) begin
        error_q <= 1'b0;
      end
    end
  end

  // the command's fields are payload
  always_ff @(posedge clk_i) begin
    if (cmd_accept) begin
      op_q <= cmd_op_i;
      by_way_q <= (cmd_by_i != CMO_BY_ADDR);
      part_q <= cmd_part_i;
      line_q <= cmd_line;
    end
  end

  assign err_event_o = cmd_refuse || (busy_q && wr_err_q);
  assign busy_o = busy_q;
  assign done_o = done_q;
  assign error_o = error_q;

`ifndef SYNTHESIS
  logic [Banks-1:0] open_full_a;
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      open_full_a[b] = open_q[b] > OpenBits'(MaxOpen) || credit_q[b] > retry_count[b] ||
          retry_count[b] > open_q[b];
    end
  end

  open_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_full_a == '0);
  idle_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !busy_q |-> open_q == '0 && step_valid_q == '0 && todo_q == '0 && active_i == '0);
  busy_drops_clean_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      busy_q
  ) |-> $past(
      quiet && state_q == StFlush && flush_end
  ));
  for (genvar b = 0; b < Banks; b++) begin : g_bank_a
    step_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        step_valid_o[b] && !step_ready_i[b] |=> step_valid_o[b] && $stable(
        step_o[b]
    ));
    step_gap_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        step_valid_o[b] && step_ready_i[b] |=> !step_valid_o[b] [* (StepGap - 1)]);
    comp_expected_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_valid_q[b] && rsp_q[b].op != RSP_CREDIT |-> open_q[b] != '0);
    credit_expected_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_valid_q[b] && rsp_q[b].op == RSP_CREDIT |-> credit_q[b] < retry_count[b]);
    rsp_partition_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_valid_q[b] && rsp_q[b].op != RSP_COMP |-> rsp_q[b].part == part_q);
    rsp_in_operation_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_q[b] |-> busy_q);
  end
`endif

endmodule
