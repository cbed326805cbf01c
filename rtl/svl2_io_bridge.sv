module svl2_io_bridge
  import svl2_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgFullIo,
    parameter type op_t = svl2_port_op_t,
    parameter type rsp_msg_t = svl2_rsp_msg_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     init_done_i,
    input part_id_t port_part_i,

    // axi slave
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
    input  logic [ IoAxiIdBits-1:0] s_axi_arid_i,
    input  logic [   MaxPaBits-1:0] s_axi_araddr_i,
    input  logic [             7:0] s_axi_arlen_i,
    input  logic [             2:0] s_axi_arsize_i,
    input  logic [             1:0] s_axi_arburst_i,
    input  logic                    s_axi_arvalid_i,
    output logic                    s_axi_arready_o,
    output logic [ IoAxiIdBits-1:0] s_axi_rid_o,
    output logic [  IoDataBits-1:0] s_axi_rdata_o,
    output logic [             1:0] s_axi_rresp_o,
    output logic                    s_axi_rlast_o,
    output logic                    s_axi_rvalid_o,
    input  logic                    s_axi_rready_i,

    // line requests and responses, index = bank
    output logic     [Cfg.banks-1:0] req_valid_o,
    output op_t      [Cfg.banks-1:0] req_o,
    input  logic     [Cfg.banks-1:0] req_issue_i,
    input  logic     [Cfg.banks-1:0] rsp_valid_i,
    input  rsp_msg_t [Cfg.banks-1:0] rsp_i,
    output logic     [Cfg.banks-1:0] rsp_pop_o,

    // data of a waiting write, read again for its replay
    input  txn_id_t    [Cfg.banks-1:0]                fetch_txn_i,
    output svl2_line_t [Cfg.banks-1:0]                fetch_line_o,
    output logic       [Cfg.banks-1:0][LineBytes-1:0] fetch_strb_o
);

  localparam int unsigned Banks = Cfg.banks;
  localparam int unsigned BankBits = bank_bits(Banks);
  localparam int unsigned Slots = Cfg.mshrs;
  localparam int unsigned SlotBits = idx_bits(Slots);
  localparam int unsigned RdBursts = 4;
  localparam int unsigned WrBursts = 4;
  localparam int unsigned WrBurstBits = idx_bits(WrBursts);
  localparam int unsigned BeatBytes = IoDataBits / 8;
  localparam int unsigned LaneBits = $clog2(BeatBytes);
  localparam int unsigned QuarterBits = LineOffsetBits - LaneBits;
  localparam int unsigned SegBits = LineOffsetBits + 1;
  localparam int unsigned LeftBits = 9;
  localparam int unsigned MaxSize = $clog2(BeatBytes);
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [MaxPaBits-1:0] addr_t;
  typedef logic [LineOffsetBits-1:0] offset_t;

  typedef enum logic [2:0] {
    SlotFree,
    SlotCollect,
    SlotReady,
    SlotSent,
    SlotRetry,
    SlotData
  } slot_state_e;

  // burst as accepted on AR or AW; wrap_mask is the wrap length minus one
  typedef struct packed {
    logic [IoAxiIdBits-1:0] id;
    addr_t                  addr;
    logic [7:0]             len;
    logic [2:0]             size;
    logic                   wrap;
    logic [7:0]             wrap_mask;
  } burst_t;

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

  function automatic burst_t make_burst(logic [IoAxiIdBits-1:0] id, addr_t addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst);
    burst_t b;
    b.id = id;
    b.addr = addr;
    b.len = len;
    b.size = (size > 3'(MaxSize)) ? 3'(MaxSize) : size;
    b.wrap = (burst == BurstWrap);
    b.wrap_mask = 8'((({1'b0, len} + 9'd1) << b.size) - 9'd1);
    return b;
  endfunction

  function automatic logic [7:0] size_mask(logic [2:0] size);
    return 8'((9'd1 << size) - 9'd1);
  endfunction

  // address of the next beat, within the 4 KiB page that an axi burst never leaves
  function automatic addr_t next_beat(addr_t addr, logic [2:0] size, logic wrap,
                                      logic [7:0] wrap_mask);
    logic [11:0] aligned;
    logic [11:0] step;
    addr_t next;
    aligned = addr[11:0] & ~12'(size_mask(size));
    step = aligned + (12'd1 << size);
    next = {addr[MaxPaBits-1:12], step};
    if (wrap) begin
      next = addr;
      next[7:0] = (addr[7:0] & ~wrap_mask) | (step[7:0] & wrap_mask);
    end
    return next;
  endfunction

  function automatic logic [BeatBytes-1:0] beat_lanes(logic [LaneBits-1:0] first, logic [2:0] size);
    logic [ LaneBits-1:0] base;
    logic [BeatBytes-1:0] lanes;
    base = first & ~LaneBits'(size_mask(size));
    for (int unsigned k = 0; k < BeatBytes; k++) begin
      lanes[k] = (LaneBits'(k) >= first) && ((k - 32'(base)) < (32'd1 << size));
    end
    return lanes;
  endfunction

  // the bank is the low line address bit
  /* verilator lint_off UNUSEDSIGNAL */
  // a wrap of more than one line that starts inside a line comes back to that line at its end
  function automatic logic revisits(burst_t burst);
    return burst.wrap && burst.wrap_mask >= 8'(LineBytes) && burst.addr[5:0] != '0;
  endfunction

  function automatic logic [BankBits-1:0] bank_of(line_addr_t line);
    return (Banks > 1) ? BankBits'(line) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // slots
  slot_state_e [Slots-1:0] slot_state_q;
  logic [Slots-1:0] slot_write_q;
  logic [Slots-1:0] slot_credited_q;
  line_addr_t [Slots-1:0] slot_line_q;
  part_id_t [Slots-1:0] slot_part_q;
  logic [Slots-1:0][WrBurstBits-1:0] slot_burst_q;
  svl2_line_t [Slots-1:0] slot_data_q;
  logic [Slots-1:0][LineBytes-1:0] slot_strb_q;

  // one allocation per cycle, read or write, for a line that has no slot in use
  logic [Slots-1:0] slot_free;
  logic any_free;
  slot_t free_slot;
  logic rd_alloc_want;
  logic wr_alloc_want;
  line_addr_t rd_alloc_line;
  line_addr_t wr_alloc_line;
  logic rd_alloc;
  logic wr_alloc;
  logic alloc_turn_q;

  function automatic logic line_in_use(line_addr_t line);
    logic hit;
    hit = 1'b0;
    for (int unsigned s = 0; s < Slots; s++) begin
      hit |= (slot_state_q[s] != SlotFree) && (slot_line_q[s] == line);
    end
    return hit;
  endfunction

  always_comb begin
    free_slot = '0;
    for (int s = int'(Slots) - 1; s >= 0; s--) begin
      slot_free[s] = (slot_state_q[s] == SlotFree);
      if (slot_free[s]) begin
        free_slot = slot_t'(s);
      end
    end
    any_free = (slot_free != '0);
  end

  logic rd_alloc_ok;
  logic wr_alloc_ok;

  assign rd_alloc_ok = rd_alloc_want && any_free && !line_in_use(rd_alloc_line);
  assign wr_alloc_ok = wr_alloc_want && any_free && !line_in_use(wr_alloc_line);
  assign wr_alloc = wr_alloc_ok && (!rd_alloc_ok || alloc_turn_q);
  assign rd_alloc = rd_alloc_ok && !wr_alloc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_turn_q <= 1'b0;
    end else if (rd_alloc_ok && wr_alloc_ok) begin
      alloc_turn_q <= !alloc_turn_q;
    end
  end

  // A burst that comes back to its first line holds that slot while it waits for its other
  // lines, so two such bursts, one read and one write, could each wait for a line the other
  // holds. Only one of them holds a first slot at a time; the other starts when it has done.
  logic   rd_first_revisit;
  logic   wr_first_revisit;
  logic   rd_revisit_hold;
  logic   wr_revisit_hold;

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
  ) && (split_addr[MaxPaBits-1:LineOffsetBits] == split_burst.addr[MaxPaBits-1:LineOffsetBits]);
  assign rd_reuse = !ar_empty && split_back && !order_full;
  assign rd_alloc_want = !ar_empty && !split_back && (split_active_q || !ret_full) && !order_full &&
      !(rd_first_revisit && wr_revisit_hold);
  assign rd_alloc_line = split_addr[MaxPaBits-1:LineOffsetBits];
  assign split_step = rd_alloc || rd_reuse;
  assign ar_pop = split_step && seg_last;
  assign rd_first_revisit = !split_active_q && revisits(split_burst);
  assign rd_revisit_hold = split_active_q && revisits(split_burst);
  assign order_in.slot = rd_reuse ? split_first_q : free_slot;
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
        split_first_q <= free_slot;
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
      .push_i (rd_alloc && !split_active_q),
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
  svl2_line_t ret_line;
  logic ret_poisoned;
  rbeat_t rbeat_in;
  rbeat_t rbeat_out;
  logic r_full;
  logic r_empty;

  assign ret_offset = ret_started_q ? ret_offset_q : order_head.offset;
  assign ret_left = ret_started_q ? ret_left_q : order_head.beats;
  assign ret_go = !order_empty && !ret_empty && !r_full &&
      (slot_state_q[order_head.slot] == SlotData);
  assign ret_seg_end = (ret_left == SegBits'(1));
  assign ret_next = next_beat(
      addr_t'(ret_offset), ret_burst.size, ret_burst.wrap, ret_burst.wrap_mask
  );
  assign ret_lanes = beat_lanes(ret_offset[LaneBits-1:0], ret_burst.size);
  assign ret_quarter = ret_offset[LineOffsetBits-1:LaneBits];
  assign ret_line = slot_data_q[order_head.slot];
  assign order_pop = ret_go && ret_seg_end;
  assign ret_pop = order_pop && order_head.last;

  // a beat is an error when a word that holds one of its bytes is poisoned
  always_comb begin
    ret_poisoned = 1'b0;
    for (int unsigned k = 0; k < BeatBytes; k++) begin
      if (ret_lanes[k] && ret_line.poison[{ret_quarter, k[LaneBits-1]}]) begin
        ret_poisoned = 1'b1;
      end
    end
  end

  assign rbeat_in.id   = ret_burst.id;
  assign rbeat_in.data = ret_line.data[ret_quarter*IoDataBits+:IoDataBits];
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

  // write bursts: aw at the tail, w walks them, b leaves from the head
  burst_t [WrBursts-1:0] wb_burst_q;
  logic [WrBursts-1:0] wb_valid_q;
  logic [WrBursts-1:0] wb_last_q;
  logic [WrBursts-1:0][LeftBits-1:0] wb_issued_q;
  logic [WrBursts-1:0][LeftBits-1:0] wb_done_q;
  logic [WrBurstBits-1:0] wb_tail_q;
  logic [WrBurstBits-1:0] wb_w_q;
  logic [WrBurstBits-1:0] wb_head_q;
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
  logic w_started_q;
  addr_t w_addr_q;
  addr_t w_addr;
  addr_t w_next;
  logic w_seg_open_q;
  slot_t w_seg_slot_q;
  logic w_have_burst;
  logic w_need_slot;
  logic w_back;
  logic w_park;
  logic w_park_valid_q;
  slot_t w_park_slot_q;
  logic w_take;
  logic w_seg_close;
  slot_t w_slot;
  logic [BeatBytes-1:0] w_strb;
  logic [QuarterBits-1:0] w_quarter;

  assign w_burst = wb_burst_q[wb_w_q];
  assign w_have_burst = wb_valid_q[wb_w_q] && !wb_last_q[wb_w_q];
  assign w_addr = w_started_q ? w_addr_q : w_burst.addr;
  assign w_next = next_beat(w_addr, w_burst.size, w_burst.wrap, w_burst.wrap_mask);
  assign w_back = w_park_valid_q &&
      (w_addr[MaxPaBits-1:LineOffsetBits] == w_burst.addr[MaxPaBits-1:LineOffsetBits]);
  assign w_need_slot = !w_seg_open_q && !w_back;
  assign wr_first_revisit = w_have_burst && !w_started_q && revisits(w_burst);
  assign wr_revisit_hold = w_have_burst && w_started_q && revisits(w_burst);
  assign wr_alloc_want = init_done_i && w_have_burst && s_axi_wvalid_i && w_need_slot &&
      !(wr_first_revisit && rd_revisit_hold);
  assign wr_alloc_line = w_addr[MaxPaBits-1:LineOffsetBits];
  assign s_axi_wready_o = init_done_i && w_have_burst && (!w_need_slot || wr_alloc);
  assign w_take = s_axi_wvalid_i && s_axi_wready_o;
  assign w_slot = w_seg_open_q ? w_seg_slot_q : (w_back ? w_park_slot_q : free_slot);
  assign w_seg_close = w_take && (s_axi_wlast_i ||
      (w_next[MaxPaBits-1:LineOffsetBits] != w_addr[MaxPaBits-1:LineOffsetBits]));

  // the first line of a burst that comes back to it stays in Collect until the burst ends, so
  // the line is written by one request
  assign w_park = w_seg_close && !s_axi_wlast_i && revisits(
      w_burst
  ) && (w_addr[MaxPaBits-1:LineOffsetBits] == w_burst.addr[MaxPaBits-1:LineOffsetBits]);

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
  assign w_strb = s_axi_wstrb_i & beat_lanes(w_addr[LaneBits-1:0], w_burst.size);
  assign w_quarter = w_addr[LineOffsetBits-1:LaneBits];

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

  // write burst table
  logic  [Banks-1:0] comp_valid;
  slot_t [Banks-1:0] comp_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= '0;
      wb_last_q <= '0;
      wb_issued_q <= '0;
      wb_done_q <= '0;
      wb_tail_q <= '0;
      wb_w_q <= '0;
      wb_head_q <= '0;
    end else begin
      if (aw_take) begin
        wb_valid_q[wb_tail_q] <= 1'b1;
        wb_last_q[wb_tail_q] <= 1'b0;
        wb_issued_q[wb_tail_q] <= '0;
        wb_done_q[wb_tail_q] <= '0;
        wb_tail_q <= wb_next(wb_tail_q);
      end
      if (wr_alloc) begin
        wb_issued_q[wb_w_q] <= wb_issued_q[wb_w_q] + 1'b1;
      end
      if (w_take && s_axi_wlast_i) begin
        wb_last_q[wb_w_q] <= 1'b1;
        wb_w_q <= wb_next(wb_w_q);
      end
      for (int unsigned i = 0; i < WrBursts; i++) begin
        logic [1:0] done;
        done = '0;
        for (int unsigned b = 0; b < Banks; b++) begin
          done += 2'(comp_valid[b] && slot_burst_q[comp_slot[b]] == WrBurstBits'(i));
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

  // bank heads: a ready slot is latched per bank and held until the bank takes it
  logic [Banks-1:0] head_valid_q;
  slot_t [Banks-1:0] head_slot_q;
  part_id_t [Banks-1:0] head_part_q;
  logic [Banks-1:0] head_load;
  logic [Banks-1:0][Slots-1:0] ready_req;
  logic [Banks-1:0][Slots-1:0] ready_grant;
  logic [Banks-1:0] ready_any;
  slot_t [Banks-1:0] ready_slot;

  for (genvar b = 0; b < Banks; b++) begin : gen_head
    always_comb begin
      ready_slot[b] = '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        ready_req[b][s] = (slot_state_q[s] == SlotReady) &&
            (bank_of(slot_line_q[s]) == BankBits'(b));
        if (ready_grant[b][s]) begin
          ready_slot[b] = slot_t'(s);
        end
      end
    end

    assign head_load[b] = (!head_valid_q[b] || req_issue_i[b]) && ready_any[b];

    svl2_rr_arb #(
        .Width(Slots)
    ) u_ready_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (ready_req[b]),
        .advance_i(head_load[b]),
        .grant_o  (ready_grant[b]),
        .valid_o  (ready_any[b])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q[b] <= 1'b0;
        head_slot_q[b]  <= '0;
        head_part_q[b]  <= '0;
      end else if (!head_valid_q[b] || req_issue_i[b]) begin
        head_valid_q[b] <= ready_any[b];
        head_slot_q[b] <= ready_slot[b];
        // a credited resend is charged to the partition that its retry named
        head_part_q[b] <= slot_credited_q[ready_slot[b]] ? slot_part_q[ready_slot[b]] : port_part_i;
      end
    end

    always_comb begin
      req_o[b] = '0;
      req_o[b].req.src = requester_t'(RequesterIo);
      req_o[b].req.op = slot_write_q[head_slot_q[b]] ? REQ_IO_WRITE : REQ_IO_READ;
      req_o[b].req.txn = txn_id_t'(head_slot_q[b]);
      req_o[b].req.line = slot_line_q[head_slot_q[b]];
      req_o[b].req.part = head_part_q[b];
      req_o[b].req.credited = slot_credited_q[head_slot_q[b]];
      if (slot_write_q[head_slot_q[b]]) begin
        req_o[b].strb = slot_strb_q[head_slot_q[b]];
        req_o[b].line_data.data = slot_data_q[head_slot_q[b]].data;
      end
    end

    assign req_valid_o[b] = head_valid_q[b];

    always_comb begin
      fetch_line_o[b] = '0;
      fetch_line_o[b].data = slot_data_q[slot_t'(fetch_txn_i[b])].data;
      fetch_strb_o[b] = slot_strb_q[slot_t'(fetch_txn_i[b])];
    end
  end

  // responses are taken at once
  logic [Banks-1:0] credit_valid;
  logic [Banks-1:0][Slots-1:0] credit_match;
  slot_t [Banks-1:0] credit_slot;

  assign rsp_pop_o = rsp_valid_i;

  for (genvar b = 0; b < Banks; b++) begin : gen_rsp
    assign comp_valid[b] = rsp_valid_i[b] && rsp_i[b].op == RSP_COMP;
    assign comp_slot[b] = slot_t'(rsp_i[b].txn);
    assign credit_valid[b] = rsp_valid_i[b] && rsp_i[b].op == RSP_CREDIT;

    // a credit goes to the lowest slot retried by this bank for its partition
    always_comb begin
      credit_slot[b] = '0;
      for (int s = int'(Slots) - 1; s >= 0; s--) begin
        credit_match[b][s] = (slot_state_q[s] == SlotRetry) &&
            (bank_of(slot_line_q[s]) == BankBits'(b)) && (slot_part_q[s] == rsp_i[b].part);
        if (credit_match[b][s]) begin
          credit_slot[b] = slot_t'(s);
        end
      end
    end
  end

  // slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q <= {Slots{SlotFree}};
      slot_write_q <= '0;
      slot_credited_q <= '0;
      slot_line_q <= '0;
      slot_part_q <= '0;
      slot_burst_q <= '0;
    end else begin
      if (rd_alloc) begin
        slot_state_q[free_slot] <= SlotReady;
        slot_write_q[free_slot] <= 1'b0;
        slot_credited_q[free_slot] <= 1'b0;
        slot_line_q[free_slot] <= rd_alloc_line;
      end
      if (wr_alloc) begin
        slot_state_q[free_slot] <= SlotCollect;
        slot_write_q[free_slot] <= 1'b1;
        slot_credited_q[free_slot] <= 1'b0;
        slot_line_q[free_slot] <= wr_alloc_line;
        slot_burst_q[free_slot] <= wb_w_q;
      end
      if (w_seg_close && !w_park) begin
        slot_state_q[w_slot] <= SlotReady;
      end
      for (int unsigned b = 0; b < Banks; b++) begin
        if (head_load[b]) begin
          slot_state_q[ready_slot[b]] <= SlotSent;
        end
        if (rsp_valid_i[b]) begin
          unique case (rsp_i[b].op)
            RSP_IO_DATA: slot_state_q[slot_t'(rsp_i[b].txn)] <= SlotData;
            RSP_COMP: slot_state_q[slot_t'(rsp_i[b].txn)] <= SlotFree;
            RSP_RETRY: begin
              slot_state_q[slot_t'(rsp_i[b].txn)] <= SlotRetry;
              slot_part_q[slot_t'(rsp_i[b].txn)]  <= rsp_i[b].part;
            end
            RSP_CREDIT: begin
              slot_state_q[credit_slot[b]] <= SlotReady;
              slot_credited_q[credit_slot[b]] <= 1'b1;
            end
            default: ;
          endcase
        end
      end
      if (order_pop && !order_head.keep) begin
        slot_state_q[order_head.slot] <= SlotFree;
      end
    end
  end

  // slot data: read lines from the banks, write beats from w
  always_ff @(posedge clk_i) begin
    if (wr_alloc) begin
      slot_strb_q[free_slot] <= '0;
    end
    if (w_take) begin
      for (int unsigned k = 0; k < BeatBytes; k++) begin
        if (w_strb[k]) begin
          slot_data_q[w_slot].data[(w_quarter*BeatBytes+k)*8+:8] <= s_axi_wdata_i[8*k+:8];
          slot_strb_q[w_slot][w_quarter*BeatBytes+k] <= 1'b1;
        end
      end
    end
    for (int unsigned b = 0; b < Banks; b++) begin
      if (rsp_valid_i[b] && rsp_i[b].op == RSP_IO_DATA) begin
        slot_data_q[slot_t'(rsp_i[b].txn)] <= rsp_i[b].line_data;
      end
    end
  end

`ifndef SYNTHESIS
  // axi handshakes hold until taken
  aw_stable_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_awvalid_i && !s_axi_awready_o |=> s_axi_awvalid_i && $stable(
      {s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i}
  ));
  ar_stable_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_arvalid_i && !s_axi_arready_o |=> s_axi_arvalid_i && $stable(
      {s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i}
  ));
  w_stable_a :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_wvalid_i && !s_axi_wready_o |=> s_axi_wvalid_i && $stable(
      {s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i}
  ));
  r_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_rvalid_o && !s_axi_rready_i |=> s_axi_rvalid_o && $stable(
      {s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o}
  ));
  b_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o && $stable(
      {s_axi_bid_o, s_axi_bresp_o}
  ));

  // one request per line in flight
  logic line_twice;
  always_comb begin
    line_twice = 1'b0;
    for (int unsigned s = 0; s < Slots; s++) begin
      for (int unsigned t = s + 1; t < Slots; t++) begin
        if (slot_state_q[s] != SlotFree && slot_state_q[t] != SlotFree &&
            slot_line_q[s] == slot_line_q[t]) begin
          line_twice = 1'b1;
        end
      end
    end
  end
  revisit_read_slot_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_reuse |-> slot_state_q[split_first_q] != SlotFree);
  revisit_write_slot_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_park_valid_q |-> slot_state_q[w_park_slot_q] == SlotCollect);
  one_slot_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !line_twice);
  one_revisit_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_revisit_hold && wr_revisit_hold));

  // responses name a slot that is in the bank, and credits a slot that was retried
  for (genvar b = 0; b < Banks; b++) begin : gen_rsp_asserts
    rsp_for_sent_slot_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_valid_i[b] && rsp_i[b].op != RSP_CREDIT |->
        slot_state_q[slot_t'(rsp_i[b].txn)] == SlotSent);
    rsp_kind_matches_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_valid_i[b] && rsp_i[b].op inside {RSP_IO_DATA, RSP_COMP} |->
        slot_write_q[slot_t'(rsp_i[b].txn)] == (rsp_i[b].op == RSP_COMP));
    credit_has_retry_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        credit_valid[b] |-> credit_match[b] != '0);
    rsp_known_op_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_valid_i[b] |-> rsp_i[b].op inside {RSP_IO_DATA, RSP_COMP, RSP_RETRY, RSP_CREDIT});
    head_is_sent_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        head_valid_q[b] |-> slot_state_q[head_slot_q[b]] == SlotSent &&
        bank_of(
        slot_line_q[head_slot_q[b]]
    ) == BankBits'(b));
    req_stable_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_o[b] && !req_issue_i[b] |=> req_valid_o[b] && $stable(
        req_o[b]
    ));
  end

  // the r stage returns each burst's beats in order with rlast on its last beat only
  read_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_go |-> !ret_empty && !order_empty);
  write_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid_q[wb_head_q] |-> wb_done_q[wb_head_q] <= wb_issued_q[wb_head_q]);
  no_ready_in_reset_walk_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !init_done_i |-> !s_axi_awready_o && !s_axi_wready_o && !s_axi_arready_o);
`endif

endmodule
