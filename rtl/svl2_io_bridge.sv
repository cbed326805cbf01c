module svl2_io_bridge
  import svl2_pkg::*;
  import svl2_io_pkg::*;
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

    // data of a waiting write, read again for its replay and its install, a cycle later
    input  txn_id_t    [Cfg.banks-1:0]                fetch_txn_i,
    output svl2_line_t [Cfg.banks-1:0]                fetch_line_o,
    output logic       [Cfg.banks-1:0][LineBytes-1:0] fetch_strb_o
);

  localparam int unsigned Banks = Cfg.banks;
  localparam int unsigned BankBits = bank_bits(Banks);
  localparam int unsigned Slots = Cfg.mshrs;
  localparam int unsigned SlotBits = idx_bits(Slots);

  typedef logic [SlotBits-1:0] slot_t;

  typedef enum logic [2:0] {
    SlotFree,
    SlotCollect,
    SlotReady,
    SlotSent,
    SlotRetry,
    SlotData
  } slot_state_e;

  // the bank is the low line address bit
  /* verilator lint_off UNUSEDSIGNAL */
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
  logic  rd_revisit_hold;
  logic  wr_revisit_hold;

  // read bursts: address split and data return
  logic  rd_reuse;
  slot_t rd_reuse_slot;
  slot_t ret_slot;
  logic  ret_release;

  svl2_io_read #(
      .Cfg(Cfg)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_i),
      .s_axi_arid_i   (s_axi_arid_i),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arlen_i  (s_axi_arlen_i),
      .s_axi_arsize_i (s_axi_arsize_i),
      .s_axi_arburst_i(s_axi_arburst_i),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_rid_o    (s_axi_rid_o),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .s_axi_rlast_o  (s_axi_rlast_o),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .alloc_want_o   (rd_alloc_want),
      .alloc_line_o   (rd_alloc_line),
      .alloc_i        (rd_alloc),
      .free_slot_i    (free_slot),
      .revisit_hold_o (rd_revisit_hold),
      .write_hold_i   (wr_revisit_hold),
      .reuse_o        (rd_reuse),
      .reuse_slot_o   (rd_reuse_slot),
      .ret_slot_o     (ret_slot),
      .ret_ready_i    (slot_state_q[ret_slot] == SlotData),
      .ret_line_i     (slot_data_q[ret_slot]),
      .release_o      (ret_release)
  );

  // write bursts: w beats into slots and b responses
  logic w_beat;
  slot_t w_slot;
  logic [QuarterBits-1:0] w_quarter;
  logic [BeatBytes-1:0] w_strb;
  logic w_line_ready;
  logic w_park_valid;
  slot_t w_park_slot;
  logic [Banks-1:0] comp_valid;
  slot_t [Banks-1:0] comp_slot;

  svl2_io_write #(
      .Cfg(Cfg)
  ) u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_i),
      .s_axi_awid_i   (s_axi_awid_i),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awlen_i  (s_axi_awlen_i),
      .s_axi_awsize_i (s_axi_awsize_i),
      .s_axi_awburst_i(s_axi_awburst_i),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_wlast_i  (s_axi_wlast_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_bid_o    (s_axi_bid_o),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .alloc_want_o   (wr_alloc_want),
      .alloc_line_o   (wr_alloc_line),
      .alloc_i        (wr_alloc),
      .free_slot_i    (free_slot),
      .revisit_hold_o (wr_revisit_hold),
      .read_hold_i    (rd_revisit_hold),
      .park_valid_o   (w_park_valid),
      .park_slot_o    (w_park_slot),
      .beat_o         (w_beat),
      .beat_slot_o    (w_slot),
      .beat_quarter_o (w_quarter),
      .beat_strb_o    (w_strb),
      .line_ready_o   (w_line_ready),
      .comp_valid_i   (comp_valid),
      .comp_slot_i    (comp_slot)
  );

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

    // registered, so that the slot mux and the bank's s2 sit in separate cycles
    always_ff @(posedge clk_i) begin
      fetch_line_o[b].poison <= '0;
      fetch_line_o[b].data <= slot_data_q[slot_t'(fetch_txn_i[b])].data;
      fetch_strb_o[b] <= slot_strb_q[slot_t'(fetch_txn_i[b])];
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
      end
      if (w_line_ready) begin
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
      if (ret_release) begin
        slot_state_q[ret_slot] <= SlotFree;
      end
    end
  end

  // slot data: read lines from the banks, write beats from w
  always_ff @(posedge clk_i) begin
    if (wr_alloc) begin
      slot_strb_q[free_slot] <= '0;
    end
    if (w_beat) begin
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
      rd_reuse |-> slot_state_q[rd_reuse_slot] != SlotFree);
  revisit_write_slot_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_park_valid |-> slot_state_q[w_park_slot] == SlotCollect);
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

  no_ready_in_reset_walk_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !init_done_i |-> !s_axi_awready_o && !s_axi_wready_o && !s_axi_arready_o);
`endif

endmodule
