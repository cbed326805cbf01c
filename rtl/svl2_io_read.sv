module svl2_io_read
  import svl2_pkg::*;
  import svl2_io_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgFullIo,
    localparam int unsigned SlotBits = idx_bits(Cfg.mshrs)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic init_done_i,

    // axi read address and data
    input  logic [IoAxiIdBits-1:0] s_axi_arid_i,
    input  logic [  MaxPaBits-1:0] s_axi_araddr_i,
    input  logic [            7:0] s_axi_arlen_i,
    input  logic [            2:0] s_axi_arsize_i,
    input  logic [            1:0] s_axi_arburst_i,
    input  logic                   s_axi_arvalid_i,
    output logic                   s_axi_arready_o,
    output logic [IoAxiIdBits-1:0] s_axi_rid_o,
    output logic [ IoDataBits-1:0] s_axi_rdata_o,
    output logic [            1:0] s_axi_rresp_o,
    output logic                   s_axi_rlast_o,
    output logic                   s_axi_rvalid_o,
    input  logic                   s_axi_rready_i,

    // slot allocation, one line per cycle
    output logic                      alloc_want_o,
    output line_addr_t                alloc_line_o,
    input  logic                      alloc_i,
    input  logic       [SlotBits-1:0] free_slot_i,

    // bursts that come back to their first line
    output logic revisit_hold_o,
    input logic write_hold_i,
    output logic reuse_o,
    output logic [SlotBits-1:0] reuse_slot_o,

    // returned lines, in burst order
    output logic       [SlotBits-1:0] ret_slot_o,
    input  logic                      ret_ready_i,
    input  svl2_line_t                ret_line_i,
    output logic                      release_o
);

  localparam int unsigned Slots = Cfg.mshrs;
  localparam int unsigned RdBursts = 4;

  typedef logic [SlotBits-1:0] slot_t;

  logic first_revisit;

  // one line's run of read beats, in burst order; keep holds the slot for a later segment
  typedef struct packed {
    slot_t              slot;
    offset_t            offset;
    logic [SegBits-1:0] beats;
    logic               keep;
    logic               last;
  } segment_t;

  typedef struct packed {
    logic [IoAxiIdBits-1:0] id;
    logic [IoDataBits-1:0]  data;
    logic [1:0]             resp;
    logic                   last;
  } rbeat_t;

  // read bursts waiting to be split
  burst_t ar_burst;
  burst_t split_burst;
  logic   ar_empty;
  logic   ar_full;
  logic   ar_pop;

  assign ar_burst = make_burst(
      s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i
  );
  assign s_axi_arready_o = init_done_i && !ar_full;

  /* verilator lint_off PINCONNECTEMPTY */
  svl2_fifo #(
      .data_t(burst_t),
      .Depth (RdBursts)
  ) u_ar_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (s_axi_arvalid_i && s_axi_arready_o),
      .data_i (ar_burst),
      .pop_i  (ar_pop),
      .data_o (split_burst),
      .empty_o(ar_empty),
      .full_o (ar_full),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // read splitter, one line per cycle
  logic split_active_q;
  addr_t split_addr_q;
  logic [LeftBits-1:0] split_left_q;
  addr_t split_addr;
  logic [LeftBits-1:0] split_left;
  logic [SegBits-1:0] to_line_end;
  logic [SegBits-1:0] seg_beats;
  logic seg_last;
  addr_t seg_next;
  logic [1:0] seg_step;
  logic [LineOffsetBits-1:0] split_aligned;
  logic ret_full;
  logic order_full;
  segment_t order_in;
  slot_t split_first_q;
  logic split_back;
  logic rd_reuse;
  logic split_step;

  assign split_addr = split_active_q ? split_addr_q : split_burst.addr;
  assign split_left = split_active_q ? split_left_q : LeftBits'({1'b0, split_burst.len} + 9'd1);
  assign split_aligned = split_addr[5:0] & ~size_mask(split_burst.size) [5:0];
  assign to_line_end = (SegBits'(LineBytes) - SegBits'(split_aligned)) >> split_burst.size;

  always_comb begin
    // a wrap of one line or less stays in its line
    if ((split_burst.wrap && split_burst.wrap_mask < 8'(LineBytes)) ||
        (split_left <= LeftBits'(to_line_end))) begin
      seg_beats = SegBits'(split_left);
      seg_last  = 1'b1;
    end else begin
      seg_beats = to_line_end;
      seg_last  = 1'b0;
    end
    seg_step = split_addr[7:6] + 2'd1;
    seg_next = {split_addr[MaxPaBits-1:6] + 1'b1, 6'b0};
    if (split_burst.wrap) begin
      seg_next = split_addr;
      seg_next[7:0] = (split_addr[7:0] & ~split_burst.wrap_mask) |
          ({seg_step, 6'b0} & split_burst.wrap_mask);
    end
  end

  // the last segment of a burst that comes back to its first line reads the first slot again,
  // so the line's bytes all come from one read
  assign split_back = split_active_q && revisits(
      split_burst
  ) && same_line(
      split_addr, split_burst.addr
  );
  assign rd_reuse = !ar_empty && split_back && !order_full;
  assign alloc_want_o = !ar_empty && !split_back && (split_active_q || !ret_full) && !order_full &&
      !(first_revisit && write_hold_i);
  assign alloc_line_o = split_addr[MaxPaBits-1:LineOffsetBits];
  assign split_step = alloc_i || rd_reuse;
  assign ar_pop = split_step && seg_last;
  assign first_revisit = !split_active_q && revisits(split_burst);
  assign revisit_hold_o = split_active_q && revisits(split_burst);
  assign reuse_o = rd_reuse;
  assign reuse_slot_o = split_first_q;
  assign order_in.slot = rd_reuse ? split_first_q : free_slot_i;
  assign order_in.offset = split_addr[5:0];
  assign order_in.beats = seg_beats;
  assign order_in.keep = !split_active_q && revisits(split_burst);
  assign order_in.last = seg_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_active_q <= 1'b0;
      split_addr_q   <= '0;
      split_left_q   <= '0;
      split_first_q  <= '0;
    end else if (split_step) begin
      split_active_q <= !seg_last;
      split_addr_q   <= seg_next;
      split_left_q   <= split_left - LeftBits'(seg_beats);
      if (!split_active_q) begin
        split_first_q <= free_slot_i;
      end
    end
  end

  // bursts being returned, and their lines in order; the returner needs no address or length
  /* verilator lint_off UNUSEDSIGNAL */
  burst_t ret_burst;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ret_empty;
  logic ret_pop;
  segment_t order_head;
  logic order_empty;
  logic order_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  svl2_fifo #(
      .data_t(burst_t),
      .Depth (RdBursts)
  ) u_ret_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (alloc_i && !split_active_q),
      .data_i (split_burst),
      .pop_i  (ret_pop),
      .data_o (ret_burst),
      .empty_o(ret_empty),
      .full_o (ret_full),
      .count_o()
  );

  svl2_fifo #(
      .data_t(segment_t),
      .Depth (Slots)
  ) u_order_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (split_step),
      .data_i (order_in),
      .pop_i  (order_pop),
      .data_o (order_head),
      .empty_o(order_empty),
      .full_o (order_full),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // read data returner, one beat per cycle into the r stage
  logic ret_started_q;
  offset_t ret_offset_q;
  logic [SegBits-1:0] ret_left_q;
  offset_t ret_offset;
  logic [SegBits-1:0] ret_left;
  logic ret_go;
  logic ret_seg_end;
  // a segment stays within its line
  /* verilator lint_off UNUSEDSIGNAL */
  addr_t ret_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BeatBytes-1:0] ret_lanes;
  logic [QuarterBits-1:0] ret_quarter;
  logic ret_poisoned;
  rbeat_t rbeat_in;
  rbeat_t rbeat_out;
  logic r_full;
  logic r_empty;

  assign ret_slot_o = order_head.slot;
  assign ret_offset = ret_started_q ? ret_offset_q : order_head.offset;
  assign ret_left = ret_started_q ? ret_left_q : order_head.beats;
  assign ret_go = !order_empty && !ret_empty && !r_full && ret_ready_i;
  assign ret_seg_end = (ret_left == SegBits'(1));
  assign ret_next = next_beat(
      addr_t'(ret_offset), ret_burst.size, ret_burst.wrap, ret_burst.wrap_mask
  );
  assign ret_lanes = beat_lanes(ret_offset[LaneBits-1:0], ret_burst.size);
  assign ret_quarter = ret_offset[LineOffsetBits-1:LaneBits];
  assign order_pop = ret_go && ret_seg_end;
  assign ret_pop = order_pop && order_head.last;
  assign release_o = order_pop && !order_head.keep;

  // a beat is an error when a word that holds one of its bytes is poisoned
  always_comb begin
    ret_poisoned = 1'b0;
    for (int unsigned k = 0; k < BeatBytes; k++) begin
      if (ret_lanes[k] && ret_line_i.poison[{ret_quarter, k[LaneBits-1]}]) begin
        ret_poisoned = 1'b1;
      end
    end
  end

  assign rbeat_in.id   = ret_burst.id;
  assign rbeat_in.data = ret_line_i.data[ret_quarter*IoDataBits+:IoDataBits];
  assign rbeat_in.resp = ret_poisoned ? RespSlvErr : RespOkay;
  assign rbeat_in.last = ret_seg_end && order_head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_started_q <= 1'b0;
      ret_offset_q <= '0;
      ret_left_q <= '0;
    end else if (ret_go) begin
      ret_started_q <= !ret_seg_end;
      ret_offset_q <= ret_next[5:0];
      ret_left_q <= ret_left - 1'b1;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  svl2_fifo #(
      .data_t(rbeat_t),
      .Depth (2)
  ) u_r_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ret_go),
      .data_i (rbeat_in),
      .pop_i  (s_axi_rvalid_o && s_axi_rready_i),
      .data_o (rbeat_out),
      .empty_o(r_empty),
      .full_o (r_full),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign s_axi_rvalid_o = !r_empty;
  assign s_axi_rid_o = rbeat_out.id;
  assign s_axi_rdata_o = rbeat_out.data;
  assign s_axi_rresp_o = rbeat_out.resp;
  assign s_axi_rlast_o = rbeat_out.last;

`ifndef SYNTHESIS
  ar_stable_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_arvalid_i && !s_axi_arready_o |=> s_axi_arvalid_i && $stable(
      {s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i}
  ));
  r_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_rvalid_o && !s_axi_rready_i |=> s_axi_rvalid_o && $stable(
      {s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o}
  ));

  // the r stage returns each burst's beats in order with rlast on its last beat only
  read_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_go |-> !ret_empty && !order_empty);
  alloc_wanted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> alloc_want_o);
`endif

endmodule
