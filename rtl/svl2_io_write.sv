module svl2_io_write
  import svl2_pkg::*;
  import svl2_io_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgFullIo,
    localparam int unsigned SlotBits = idx_bits(Cfg.mshrs)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic init_done_i,

    // axi write address, data and response
    input  logic [ IoAxiIdBits-1:0] s_axi_awid_i,
    input  logic [   MaxPaBits-1:0] s_axi_awaddr_i,
    input  logic [             7:0] s_axi_awlen_i,
    input  logic [             2:0] s_axi_awsize_i,
    input  logic [             1:0] s_axi_awburst_i,
    input  logic                    s_axi_awvalid_i,
    output logic                    s_axi_awready_o,
    input  logic [  IoDataBits-1:0] s_axi_wdata_i,
    input  logic [IoDataBits/8-1:0] s_axi_wstrb_i,
    input  logic                    s_axi_wlast_i,
    input  logic                    s_axi_wvalid_i,
    output logic                    s_axi_wready_o,
    output logic [ IoAxiIdBits-1:0] s_axi_bid_o,
    output logic [             1:0] s_axi_bresp_o,
    output logic                    s_axi_bvalid_o,
    input  logic                    s_axi_bready_i,

    // slot allocation, one line per cycle
    output logic                      alloc_want_o,
    output line_addr_t                alloc_line_o,
    input  logic                      alloc_i,
    input  logic       [SlotBits-1:0] free_slot_i,

    // bursts that come back to their first line
    output logic                revisit_hold_o,
    input  logic                read_hold_i,
    output logic                park_valid_o,
    output logic [SlotBits-1:0] park_slot_o,

    // w beats into the slot's line, and the slot's line complete
    output logic                   beat_o,
    output logic [   SlotBits-1:0] beat_slot_o,
    output logic [QuarterBits-1:0] beat_quarter_o,
    output logic [  BeatBytes-1:0] beat_strb_o,
    output logic                   line_ready_o,

    // lines written into the L2, index = bank
    input logic [Cfg.banks-1:0]               comp_valid_i,
    input logic [Cfg.banks-1:0][SlotBits-1:0] comp_slot_i
);

  localparam int unsigned Banks = Cfg.banks;
  localparam int unsigned Slots = Cfg.mshrs;
  localparam int unsigned WrBursts = 4;
  localparam int unsigned WrBurstBits = idx_bits(WrBursts);

  typedef logic [SlotBits-1:0] slot_t;

  logic first_revisit;

  // write bursts: aw at the tail, w walks them, b leaves from the head
  burst_t [WrBursts-1:0] wb_burst_q;
  logic [WrBursts-1:0] wb_valid_q;
  logic [WrBursts-1:0] wb_last_q;
  logic [WrBursts-1:0][LeftBits-1:0] wb_issued_q;
  logic [WrBursts-1:0][LeftBits-1:0] wb_done_q;
  logic [WrBurstBits-1:0] wb_tail_q;
  logic [WrBurstBits-1:0] wb_w_q;
  logic [WrBurstBits-1:0] wb_head_q;
  logic [Slots-1:0][WrBurstBits-1:0] slot_burst_q;
  logic aw_take;
  logic b_ready;
  logic b_take;

  function automatic logic [WrBurstBits-1:0] wb_next(logic [WrBurstBits-1:0] ptr);
    return (ptr == WrBurstBits'(WrBursts - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign s_axi_awready_o = init_done_i && !wb_valid_q[wb_tail_q];
  assign aw_take = s_axi_awvalid_i && s_axi_awready_o;
  assign b_ready = wb_valid_q[wb_head_q] && wb_last_q[wb_head_q] &&
      (wb_done_q[wb_head_q] == wb_issued_q[wb_head_q]);
  assign s_axi_bvalid_o = b_ready;
  assign s_axi_bid_o = wb_burst_q[wb_head_q].id;
  assign s_axi_bresp_o = RespOkay;
  assign b_take = b_ready && s_axi_bready_i;

  // w beats into the open line segment; the walk needs no id or length
  /* verilator lint_off UNUSEDSIGNAL */
  burst_t w_burst;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   w_started_q;
  addr_t  w_addr_q;
  addr_t  w_addr;
  addr_t  w_next;
  logic   w_seg_open_q;
  slot_t  w_seg_slot_q;
  logic   w_have_burst;
  logic   w_need_slot;
  logic   w_back;
  logic   w_park;
  logic   w_park_valid_q;
  slot_t  w_park_slot_q;
  logic   w_take;
  logic   w_seg_close;
  slot_t  w_slot;

  assign w_burst = wb_burst_q[wb_w_q];
  assign w_have_burst = wb_valid_q[wb_w_q] && !wb_last_q[wb_w_q];
  assign w_addr = w_started_q ? w_addr_q : w_burst.addr;
  assign w_next = next_beat(w_addr, w_burst.size, w_burst.wrap, w_burst.wrap_mask);
  assign w_back = w_park_valid_q && same_line(w_addr, w_burst.addr);
  assign w_need_slot = !w_seg_open_q && !w_back;
  assign first_revisit = w_have_burst && !w_started_q && revisits(w_burst);
  assign revisit_hold_o = w_have_burst && w_started_q && revisits(w_burst);
  assign alloc_want_o = init_done_i && w_have_burst && s_axi_wvalid_i && w_need_slot &&
      !(first_revisit && read_hold_i);
  assign alloc_line_o = w_addr[MaxPaBits-1:LineOffsetBits];
  assign s_axi_wready_o = init_done_i && w_have_burst && (!w_need_slot || alloc_i);
  assign w_take = s_axi_wvalid_i && s_axi_wready_o;
  assign w_slot = w_seg_open_q ? w_seg_slot_q : (w_back ? w_park_slot_q : free_slot_i);
  assign w_seg_close = w_take && (s_axi_wlast_i || !same_line(w_next, w_addr));

  // the first line of a burst that comes back to it stays in Collect until the burst ends, so
  // the line is written by one request
  assign w_park = w_seg_close && !s_axi_wlast_i && revisits(
      w_burst
  ) && same_line(
      w_addr, w_burst.addr
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_park_valid_q <= 1'b0;
      w_park_slot_q  <= '0;
    end else if (w_park) begin
      w_park_valid_q <= 1'b1;
      w_park_slot_q  <= w_slot;
    end else if (w_take && w_back && !w_seg_open_q) begin
      w_park_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_started_q <= 1'b0;
      w_addr_q <= '0;
      w_seg_open_q <= 1'b0;
      w_seg_slot_q <= '0;
    end else if (w_take) begin
      w_started_q <= !s_axi_wlast_i;
      w_addr_q <= w_next;
      w_seg_open_q <= !w_seg_close;
      w_seg_slot_q <= w_slot;
    end
  end

  assign beat_o = w_take;
  assign beat_slot_o = w_slot;
  assign beat_quarter_o = w_addr[LineOffsetBits-1:LaneBits];
  assign beat_strb_o = s_axi_wstrb_i & beat_lanes(w_addr[LaneBits-1:0], w_burst.size);
  assign line_ready_o = w_seg_close && !w_park;
  assign park_valid_o = w_park_valid_q;
  assign park_slot_o = w_park_slot_q;

  // write burst table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= '0;
      wb_last_q <= '0;
      wb_issued_q <= '0;
      wb_done_q <= '0;
      wb_tail_q <= '0;
      wb_w_q <= '0;
      wb_head_q <= '0;
      slot_burst_q <= '0;
    end else begin
      if (aw_take) begin
        wb_valid_q[wb_tail_q] <= 1'b1;
        wb_last_q[wb_tail_q] <= 1'b0;
        wb_issued_q[wb_tail_q] <= '0;
        wb_done_q[wb_tail_q] <= '0;
        wb_tail_q <= wb_next(wb_tail_q);
      end
      if (alloc_i) begin
        wb_issued_q[wb_w_q] <= wb_issued_q[wb_w_q] + 1'b1;
        slot_burst_q[free_slot_i] <= wb_w_q;
      end
      if (w_take && s_axi_wlast_i) begin
        wb_last_q[wb_w_q] <= 1'b1;
        wb_w_q <= wb_next(wb_w_q);
      end
      for (int unsigned i = 0; i < WrBursts; i++) begin
        logic [1:0] done;
        done = '0;
        for (int unsigned b = 0; b < Banks; b++) begin
          done += 2'(comp_valid_i[b] && slot_burst_q[comp_slot_i[b]] == WrBurstBits'(i));
        end
        if (done != '0) begin
          wb_done_q[i] <= wb_done_q[i] + LeftBits'(done);
        end
      end
      if (b_take) begin
        wb_valid_q[wb_head_q] <= 1'b0;
        wb_head_q <= wb_next(wb_head_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      wb_burst_q[wb_tail_q] <=
          make_burst(s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i);
    end
  end

`ifndef SYNTHESIS
  w_stable_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_wvalid_i && !s_axi_wready_o |=> s_axi_wvalid_i && $stable(
      {s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i}
  ));
  aw_stable_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_awvalid_i && !s_axi_awready_o |=> s_axi_awvalid_i && $stable(
      {s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i}
  ));
  b_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o && $stable(
      {s_axi_bid_o, s_axi_bresp_o}
  ));
  write_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid_q[wb_head_q] |-> wb_done_q[wb_head_q] <= wb_issued_q[wb_head_q]);
  alloc_wanted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> alloc_want_o);
`endif

endmodule
