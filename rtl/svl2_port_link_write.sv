module svl2_port_link_write
  import svl2_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgDefault,
    parameter type req_t = svl2_req_t,
    localparam int unsigned WrSlots = Cfg.wr_req_slots,
    localparam int unsigned BankIdxBits = idx_bits(Cfg.banks)
) (
    input logic clk_i,
    input logic rst_ni,

    // decoded request flit
    input logic                             req_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input req_t                             req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             write_i,
    input logic                             write_back_i,
    input logic           [BankIdxBits-1:0] bank_i,
    input svl2_bank_req_t                   bank_req_i,

    // write heads, index = bank
    output logic          [Cfg.banks-1:0] wr_head_valid_o,
    output svl2_port_op_t [Cfg.banks-1:0] wr_head_o,
    input  logic          [Cfg.banks-1:0] wr_issue_i,
    input  logic          [Cfg.banks-1:0] wr_outcome_valid_i,
    input  wr_outcome_e   [Cfg.banks-1:0] wr_outcome_i,
    input  logic          [Cfg.banks-1:0] snprsp_seen_i,

    // slot use, for the credit counts
    output logic                 first_o,
    output logic [Cfg.banks-1:0] done_o,
    output logic [  WrSlots-1:0] slot_busy_o
);

  localparam int unsigned WrSlotBits = idx_bits(WrSlots);

  typedef logic [WrSlotBits-1:0] wr_slot_t;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_FLIGHT,
    WR_PARKED
  } wr_state_e;

  // write line slots
  svl2_bank_req_t wr_slot_req_q[WrSlots];
  svl2_line_t wr_slot_line_q[WrSlots];
  logic [WrSlots-1:0] wr_slot_busy_q;
  logic [WrSlots-1:0] wr_slot_free;
  logic wr_open_q;
  wr_slot_t wr_open_slot_q;
  logic [BankIdxBits-1:0] wr_open_bank_q;
  logic wr_first;
  logic wr_second;
  wr_slot_t wr_alloc;
  logic [Cfg.banks-1:0] wr_idx_push;
  wr_slot_t wr_idx_push_data;
  logic [Cfg.banks-1:0] wr_idx_empty;
  wr_slot_t [Cfg.banks-1:0] wr_head_slot;
  wr_state_e [Cfg.banks-1:0] wr_state_q;
  logic [Cfg.banks-1:0] wr_seen_q;
  logic [Cfg.banks-1:0] wr_done;
  logic [Cfg.banks-1:0] unused_wr_idx_full;
  logic [Cfg.banks-1:0][$clog2(WrSlots+1)-1:0] unused_wr_idx_count;

  assign wr_first  = req_valid_i && write_i && !wr_open_q;
  assign wr_second = req_valid_i && wr_open_q;

  always_comb begin
    wr_slot_free = '0;
    for (int unsigned b = 0; b < Cfg.banks; b++) begin
      if (wr_done[b]) begin
        wr_slot_free[wr_head_slot[b]] = 1'b1;
      end
    end
  end

  always_comb begin
    wr_alloc = '0;
    for (int s = WrSlots - 1; s >= 0; s--) begin
      if (!wr_slot_busy_q[s]) begin
        wr_alloc = wr_slot_t'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_slot_busy_q <= '0;
      wr_open_q <= 1'b0;
      wr_open_slot_q <= '0;
      wr_open_bank_q <= '0;
    end else begin
      wr_slot_busy_q <= wr_slot_busy_q & ~wr_slot_free;
      if (wr_first) begin
        wr_slot_busy_q[wr_alloc] <= 1'b1;
      end
      if (wr_first && !req_i.last) begin
        wr_open_q <= 1'b1;
        wr_open_slot_q <= wr_alloc;
        wr_open_bank_q <= bank_i;
      end else if (wr_second) begin
        wr_open_q <= 1'b0;
      end
    end
  end

  // beat 0 is the low half of the line
  always_ff @(posedge clk_i) begin
    if (wr_first) begin
      wr_slot_req_q[wr_alloc] <= bank_req_i;
      wr_slot_line_q[wr_alloc].data[BeatBits-1:0] <= req_i.data;
      wr_slot_line_q[wr_alloc].poison[WordsPerBeat-1:0] <= req_i.poison;
    end
    if (wr_second) begin
      wr_slot_line_q[wr_open_slot_q].data[LineBits-1:BeatBits] <= req_i.data;
      wr_slot_line_q[wr_open_slot_q].poison[WordsPerLine-1:WordsPerBeat] <= req_i.poison;
    end
  end

  always_comb begin
    wr_idx_push = '0;
    wr_idx_push_data = wr_open_slot_q;
    if (wr_second) begin
      wr_idx_push[wr_open_bank_q] = 1'b1;
    end else if (wr_first && req_i.last) begin
      wr_idx_push[bank_i] = 1'b1;
      wr_idx_push_data = wr_alloc;
    end
  end

  for (genvar b = 0; b < Cfg.banks; b++) begin : gen_wr_queue
    assign wr_done[b] = wr_outcome_valid_i[b] && (wr_outcome_i[b] == WR_DONE);

    svl2_fifo #(
        .data_t(wr_slot_t),
        .Depth (WrSlots)
    ) u_wr_idx_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (wr_idx_push[b]),
        .data_i (wr_idx_push_data),
        .pop_i  (wr_done[b]),
        .data_o (wr_head_slot[b]),
        .empty_o(wr_idx_empty[b]),
        .full_o (unused_wr_idx_full[b]),
        .count_o(unused_wr_idx_count[b])
    );

    // a snoop response seen while the write is in the pipe may be the one that parked it
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_state_q[b] <= WR_IDLE;
        wr_seen_q[b]  <= 1'b0;
      end else begin
        unique case (wr_state_q[b])
          WR_IDLE: begin
            if (wr_issue_i[b]) begin
              wr_state_q[b] <= WR_FLIGHT;
              wr_seen_q[b]  <= snprsp_seen_i[b];
            end
          end
          WR_FLIGHT: begin
            wr_seen_q[b] <= wr_seen_q[b] || snprsp_seen_i[b];
            if (wr_outcome_valid_i[b]) begin
              if (wr_done[b] || wr_seen_q[b] || snprsp_seen_i[b]) begin
                wr_state_q[b] <= WR_IDLE;
              end else begin
                wr_state_q[b] <= WR_PARKED;
              end
            end
          end
          WR_PARKED: begin
            if (snprsp_seen_i[b]) begin
              wr_state_q[b] <= WR_IDLE;
            end
          end
          default: wr_state_q[b] <= WR_IDLE;
        endcase
      end
    end

    assign wr_head_valid_o[b] = !wr_idx_empty[b] && (wr_state_q[b] == WR_IDLE);
    assign wr_head_o[b].req = wr_slot_req_q[wr_head_slot[b]];
    assign wr_head_o[b].strb = '0;
    assign wr_head_o[b].line_data = wr_slot_line_q[wr_head_slot[b]];
  end

  assign first_o = wr_first;
  assign done_o = wr_done;
  assign slot_busy_o = wr_slot_busy_q;

`ifndef SYNTHESIS
  // flit framing
  single_flit_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !wr_open_q |-> req_i.last == !write_back_i);
  write_back_second_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_second |-> write_back_i && req_i.last && (req_i.txn == wr_slot_req_q[wr_open_slot_q].txn)
      && (req_i.line == wr_slot_req_q[wr_open_slot_q].line));
  write_slot_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_first |-> !wr_slot_busy_q[wr_alloc]);

  // write heads
  for (genvar b = 0; b < Cfg.banks; b++) begin : gen_wr_asserts
    issue_idle_head_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_issue_i[b] |-> wr_head_valid_o[b]);
    outcome_in_flight_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_outcome_valid_i[b] |-> wr_state_q[b] == WR_FLIGHT);
  end
`endif

endmodule
