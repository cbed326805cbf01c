module svl2_fv_bank (
    input logic clk_i,

    // l1 choices, per core
    input logic [1:0][1:0] l1_act_i,
    input logic [1:0][2:0] l1_line_i,
    input logic [1:0]      l1_unique_i,
    input logic [1:0]      l1_part_i,
    input logic [1:0]      rsp_pop_i,
    input logic [1:0]      snp_pop_i,
    input logic [1:0]      snp_shared_keep_i,

    // port choices
    input logic offer_valid_i,
    input logic offer_core_i,
    input logic offer_write_i,
    input logic snprsp_send_i,
    input logic snprsp_core_i,
    input logic snprsp_slot_i,
    input logic ack_send_i,
    input logic ack_core_i,

    // memory choices
    input logic fill_valid_i,
    input logic fill_mshr_i,
    input logic fill_beat_i,
    input logic fill_err_i,
    input logic wbuf_gnt_i,
    input logic [1:0] token_ok_i,
    input logic [1:0] arb_token_ok_i,
    input logic [1:0][1:0] part_max_i
);

  import svl2_pkg::*;

  localparam svl2_cfg_t Cfg = CfgFormal;
  localparam int unsigned Cores = Cfg.cores;
  localparam int unsigned Mshrs = Cfg.mshrs;
  localparam int unsigned Lines = 6;

  // l1 line states
  localparam logic [1:0] StI = 2'd0;
  localparam logic [1:0] StS = 2'd1;
  localparam logic [1:0] StE = 2'd2;
  localparam logic [1:0] StM = 2'd3;

  // open read and write, as the l1 and its port queue see them
  localparam logic [1:0] RdIdle = 2'd0;
  localparam logic [1:0] RdQueued = 2'd1;
  localparam logic [1:0] RdInBank = 2'd2;
  localparam logic [1:0] RdRetried = 2'd3;
  localparam logic [2:0] WrIdle = 3'd0;
  localparam logic [2:0] WrQueued = 3'd1;
  localparam logic [2:0] WrInBank = 3'd2;
  localparam logic [2:0] WrParked = 3'd3;
  localparam logic [2:0] WrDone = 3'd4;

  // reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // bank
  logic [1:0] rsp_take;
  logic [1:0] snp_take;
  logic init_done;
  logic port_op_valid;
  svl2_port_op_t port_op;
  logic port_op_ready;
  logic [2:0] busy_set_valid;
  logic [2:0][15:0] busy_set;
  logic [Cores-1:0] grant_ok;
  logic [Cores-1:0] rsp_ok;
  logic wr_outcome_valid;
  wr_outcome_e wr_outcome;
  logic [1:0] wr_outcome_core;
  logic [Cores-1:0] snprsp_seen;
  logic snprsp_hold;
  logic [Cores-1:0] rsp_valid;
  svl2_rsp_msg_t [Cores-1:0] rsp;
  logic [Cores-1:0] snp_valid;
  svl2_snp_t [Cores-1:0] snp;
  logic snprsp_valid;
  svl2_snprsp_msg_t snprsp;
  logic ack_valid;
  logic [1:0] ack_core;
  logic rd_req_valid;
  logic rd_req_mshr;
  line_addr_t rd_req_line;
  logic wbuf_req_valid;
  line_addr_t wbuf_req_line;
  part_id_t wbuf_req_part;
  logic wbuf_l2_valid;
  logic [0:0] wbuf_l2_idx;
  svl2_line_t wbuf_l2_data;
  logic wbuf_snp_valid;
  logic [0:0] wbuf_snp_idx;
  svl2_line_t wbuf_snp_data;
  logic wbuf_done_valid;
  logic [0:0] wbuf_done_idx;
  logic wbuf_done_dirty;
  logic [NumParts-1:0][15:0] part_ways;
  logic [NumParts-1:0][15:0] part_occ;
  logic [NumParts-1:0][7:0] part_mshr_min;
  logic [NumParts-1:0][7:0] part_mshr_max;
  logic miss_valid;
  part_id_t miss_part;
  logic retry_valid;
  part_id_t retry_part;
  logic corr_err;
  logic scrub_drop;
  logic err_valid;
  line_addr_t err_line;
  svl2_adm_event_t adm_s4;
  svl2_adm_hint_t adm_s3;
  logic rsv_valid;
  part_id_t rsv_part;
  logic [Cfg.partitions-1:0] retry_pending;

  always_comb begin
    part_ways = '0;
    part_mshr_min = '0;
    part_mshr_max = '0;
    for (int unsigned p = 0; p < Cfg.partitions; p++) begin
      part_ways[p] = 16'h3;
      part_mshr_max[p] = 8'(part_max_i[p]);
    end
  end

  svl2_bank #(
      .Cfg (Cfg),
      .Bank(0)
  ) u_bank (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (init_done),
      .port_op_valid_i   (port_op_valid),
      .port_op_i         (port_op),
      .port_op_ready_o   (port_op_ready),
      .busy_set_valid_o  (busy_set_valid),
      .busy_set_o        (busy_set),
      .grant_ok_o        (grant_ok),
      .rsp_ok_o          (rsp_ok),
      .wr_outcome_valid_o(wr_outcome_valid),
      .wr_outcome_o      (wr_outcome),
      .wr_outcome_core_o (wr_outcome_core),
      .snprsp_seen_o     (snprsp_seen),
      .rsp_valid_o       (rsp_valid),
      .rsp_o             (rsp),
      .rsp_pop_i         (rsp_take),
      .snp_valid_o       (snp_valid),
      .snp_o             (snp),
      .snp_pop_i         (snp_take),
      .snprsp_valid_i    (snprsp_valid),
      .snprsp_i          (snprsp),
      .ack_valid_i       (ack_valid),
      .ack_core_i        (ack_core),
      .ack_entry_i       ('0),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_mshr_o     (rd_req_mshr),
      .rd_req_line_o     (rd_req_line),
      .rd_req_ready_i    (1'b1),
      .fill_valid_i      (fill_valid_i),
      .fill_mshr_i       (fill_mshr_i),
      .fill_beat_i       (fill_beat_i),
      .fill_data_i       ('0),
      .fill_err_i        (fill_err_i),
      .fill_poison_i     (1'b0),
      .wbuf_req_valid_o  (wbuf_req_valid),
      .wbuf_req_line_o   (wbuf_req_line),
      .wbuf_req_part_o   (wbuf_req_part),
      .wbuf_req_cmo_o    (),
      .wbuf_gnt_valid_i  (wbuf_gnt_i),
      .wbuf_gnt_idx_i    (1'b0),
      .snprsp_hold_o     (snprsp_hold),
      .wbuf_l2_valid_o   (wbuf_l2_valid),
      .wbuf_l2_idx_o     (wbuf_l2_idx),
      .wbuf_l2_data_o    (wbuf_l2_data),
      .wbuf_snp_valid_o  (wbuf_snp_valid),
      .wbuf_snp_idx_o    (wbuf_snp_idx),
      .wbuf_snp_data_o   (wbuf_snp_data),
      .wbuf_done_valid_o (wbuf_done_valid),
      .wbuf_done_idx_o   (wbuf_done_idx),
      .wbuf_done_dirty_o (wbuf_done_dirty),
      .part_ways_i       (part_ways),
      .part_occ_o        (part_occ),
      .miss_valid_o      (miss_valid),
      .miss_part_o       (miss_part),
      .retry_valid_o     (retry_valid),
      .retry_part_o      (retry_part),
      .part_mshr_min_i   (part_mshr_min),
      .part_mshr_max_i   (part_mshr_max),
      .part_mshr_wr_i    (1'b0),
      .corr_err_o        (corr_err),
      .scrub_drop_o      (scrub_drop),
      .err_valid_o       (err_valid),
      .err_line_o        (err_line),
      .ecc_inject_i      ('0),
      .ecc_inject_done_o (),
      .adm_s4_o          (adm_s4),
      .adm_s3_o          (adm_s3),
      .rsv_valid_o       (rsv_valid),
      .rsv_token_o       (),
      .rsv_part_o        (rsv_part),
      .retry_pending_o   (retry_pending),
      .token_ok_i        (token_ok_i),
      .arb_token_ok_i    (arb_token_ok_i),
      .cmo_step_valid_i  (1'b0),
      .cmo_step_i        ('0),
      .cmo_step_ready_o  (),
      .cmo_rsp_valid_o   (),
      .cmo_rsp_o         (),
      .cmo_active_o      (),
      .cmo_victim_wb_o   (),
      .io_rsp_ok_o       (),
      .io_rsp_valid_o    (),
      .io_rsp_o          (),
      .io_rsp_pop_i      (1'b0),
      .io_fetch_txn_o    (),
      .io_fetch_line_i   ('0),
      .io_fetch_strb_i   ('0)
  );

  // Two abstract l1s with their port queues. Lines are drawn from six addresses, three per
  // set, so that two ways overflow. Each l1 keeps at most one read-class and one write
  // transaction open.
  logic [Cores-1:0][Lines-1:0][1:0] st_q;
  logic [Cores-1:0][1:0] rd_state_q;
  logic [Cores-1:0][2:0] rd_line_q;
  req_op_e [Cores-1:0] rd_op_q;
  logic [Cores-1:0] rd_part_q;
  logic [Cores-1:0] rd_credited_q;
  logic [Cores-1:0][2:0] wr_state_q;
  logic [Cores-1:0][2:0] wr_line_q;
  req_op_e [Cores-1:0] wr_op_q;
  logic [Cores-1:0] wr_seen_q;
  logic [Cores-1:0] ack_owed_q;
  // snoop answers not yet sent, two per core: mshr, victim, final state, dirty
  logic [Cores-1:0][1:0] ans_valid_q;
  logic [Cores-1:0][1:0][3:0] ans_q;

  // transaction ids name the line and the class: txn[3] is set for writes
  function automatic txn_id_t txn_of(logic write, logic [2:0] line);
    return txn_id_t'({write, line});
  endfunction

  function automatic logic [2:0] line_id(line_addr_t line);
    return line[2:0];
  endfunction

  // the offered op
  logic [Cores-1:0] rd_can_offer;
  logic [Cores-1:0] wr_can_offer;
  logic offer_read_ok;
  logic offer_write_ok;
  logic [0:0] offer_set;

  always_comb begin
    for (int unsigned c = 0; c < Cores; c++) begin
      rd_can_offer[c] = rd_state_q[c] == RdQueued && grant_ok[c] && rsp_ok[c];
      wr_can_offer[c] = wr_state_q[c] == WrQueued && rsp_ok[c];
    end
    port_op = '0;
    port_op.req.src = requester_t'(offer_core_i);
    if (offer_write_i) begin
      port_op.req.op = wr_op_q[offer_core_i];
      port_op.req.txn = txn_of(1'b1, wr_line_q[offer_core_i]);
      port_op.req.line = line_addr_t'(wr_line_q[offer_core_i]);
      offer_set = wr_line_q[offer_core_i][0];
    end else begin
      port_op.req.op = rd_op_q[offer_core_i];
      port_op.req.txn = txn_of(1'b0, rd_line_q[offer_core_i]);
      port_op.req.line = line_addr_t'(rd_line_q[offer_core_i]);
      port_op.req.part = part_id_t'(rd_part_q[offer_core_i]);
      port_op.req.credited = rd_credited_q[offer_core_i];
      offer_set = rd_line_q[offer_core_i][0];
    end
    offer_read_ok  = !offer_write_i && rd_can_offer[offer_core_i];
    offer_write_ok = offer_write_i && wr_can_offer[offer_core_i];
  end

  // the port offers no op on a set in the pipe (busy sets), a read only with a free grant
  // entry and response slot, a write only with a free response slot
  logic offer_set_busy;
  always_comb begin
    offer_set_busy = 1'b0;
    for (int unsigned s = 0; s < 3; s++) begin
      if (busy_set_valid[s] && busy_set[s][0] == offer_set) offer_set_busy = 1'b1;
    end
  end
  assign port_op_valid = rst_ni && offer_valid_i && (offer_read_ok || offer_write_ok)
                         && !offer_set_busy;

  logic port_take;
  assign port_take = port_op_valid && port_op_ready;

  // The port registers the snoop answer it picks, and it picks no dirty answer in a cycle of
  // snprsp_hold, so a dirty answer reaches the bank only after a cycle with the hold low.
  logic snprsp_hold_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      snprsp_hold_q <= 1'b0;
    end else begin
      snprsp_hold_q <= snprsp_hold;
    end
  end

  // snoop answers and acks toward the bank, one of each per cycle
  assign snprsp_valid = rst_ni && snprsp_send_i && ans_valid_q[snprsp_core_i][snprsp_slot_i]
                        && !(snprsp.dirty && snprsp_hold_q);
  always_comb begin
    logic [3:0] ans;
    ans = ans_q[snprsp_core_i][snprsp_slot_i];
    snprsp = '0;
    snprsp.core = 2'(snprsp_core_i);
    snprsp.id.mshr = MaxMshrIdBits'(ans[3]);
    snprsp.id.victim = ans[2];
    snprsp.final_state = snp_final_e'(ans[1]);
    snprsp.dirty = ans[0];
  end
  assign ack_valid = rst_ni && ack_send_i && ack_owed_q[ack_core_i];
  assign ack_core  = 2'(ack_core_i);

  // l1 events of this cycle
  assign rsp_take  = rsp_pop_i & rsp_valid;
  assign snp_take  = snp_pop_i & snp_valid & {!(&ans_valid_q[1]), !(&ans_valid_q[0])};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st_q <= '0;
      rd_state_q <= '0;
      rd_line_q <= '0;
      rd_op_q <= {Cores{REQ_READ_SHARED}};
      wr_line_q <= '0;
      wr_op_q <= {Cores{REQ_EVICT}};
      rd_credited_q <= '0;
      wr_state_q <= '0;
      wr_seen_q <= '0;
      ack_owed_q <= '0;
      ans_valid_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Cores; c++) begin
        logic [2:0] line;
        logic read_busy;
        logic write_busy;
        line = l1_line_i[c];
        read_busy = rd_state_q[c] != RdIdle;
        write_busy = wr_state_q[c] != WrIdle;

        // the l1 acts on its own: a read (rule 2), a write-back or evict (rule 4), a silent
        // drop of a clean line or a silent write of an exclusive one
        unique case (l1_act_i[c])
          2'd1: begin
            if (!read_busy && !(write_busy && wr_line_q[c] == line)) begin
              if (st_q[c][line] == StI) begin
                rd_state_q[c] <= RdQueued;
                rd_line_q[c] <= line;
                rd_op_q[c] <= l1_unique_i[c] ? REQ_READ_UNIQUE : REQ_READ_SHARED;
                rd_part_q[c] <= l1_part_i[c];
                rd_credited_q[c] <= 1'b0;
              end else if (st_q[c][line] == StS && l1_unique_i[c]) begin
                rd_state_q[c] <= RdQueued;
                rd_line_q[c] <= line;
                rd_op_q[c] <= REQ_CLEAN_UNIQUE;
                rd_part_q[c] <= l1_part_i[c];
                rd_credited_q[c] <= 1'b0;
              end
            end
          end
          2'd2: begin
            if (!write_busy && !(read_busy && rd_line_q[c] == line) && st_q[c][line] != StI
                && !(snp_take[c] && line_id(
                    snp[c].line
                ) == line)) begin
              wr_state_q[c] <= WrQueued;
              wr_line_q[c] <= line;
              wr_op_q[c] <= (st_q[c][line] == StM) ? REQ_WRITE_BACK : REQ_EVICT;
              st_q[c][line] <= StI;
            end
          end
          2'd3: begin
            if (!(read_busy && rd_line_q[c] == line) && !(snp_take[c] && line_id(
                    snp[c].line
                ) == line)) begin
              if (st_q[c][line] == StE && l1_unique_i[c]) st_q[c][line] <= StM;
              else if (st_q[c][line] == StS || st_q[c][line] == StE) st_q[c][line] <= StI;
            end
          end
          default: ;
        endcase

        // the port takes the offered op into the bank
        if (port_take && offer_core_i == 1'(c)) begin
          if (offer_write_i) begin
            wr_state_q[c] <= WrInBank;
            wr_seen_q[c]  <= snprsp_seen[c];
          end else begin
            rd_state_q[c] <= RdInBank;
          end
        end
        if (wr_state_q[c] == WrInBank && snprsp_seen[c]) wr_seen_q[c] <= 1'b1;

        // write outcome of the bank, and the wake-up of a parked write; a snoop answer taken
        // while the write was in the pipe may be the one that parked it, as in the port
        if (wr_outcome_valid && wr_outcome_core == 2'(c)) begin
          wr_state_q[c] <= (wr_outcome == WR_DONE) ? WrDone
              : ((snprsp_seen[c] || wr_seen_q[c]) ? WrQueued : WrParked);
        end else if (wr_state_q[c] == WrParked && snprsp_seen[c]) begin
          wr_state_q[c] <= WrQueued;
        end

        // responses, taken whole; every grant is acknowledged (rule 5)
        if (rsp_take[c]) begin
          unique case (rsp[c].op)
            RSP_GRANT_S: begin
              st_q[c][rd_line_q[c]] <= StS;
              rd_state_q[c] <= RdIdle;
              ack_owed_q[c] <= 1'b1;
            end
            RSP_GRANT_E, RSP_GRANT_E_DATALESS: begin
              st_q[c][rd_line_q[c]] <= StE;
              rd_state_q[c] <= RdIdle;
              ack_owed_q[c] <= 1'b1;
            end
            RSP_RETRY: begin
              rd_state_q[c] <= RdRetried;
              rd_part_q[c]  <= rsp[c].part[0];
            end
            RSP_CREDIT: begin
              rd_state_q[c] <= RdQueued;
              rd_credited_q[c] <= 1'b1;
            end
            RSP_COMP: wr_state_q[c] <= WrIdle;
            default:  ;
          endcase
        end
        if (ack_valid && ack_core_i == 1'(c)) ack_owed_q[c] <= 1'b0;

        // snoops are answered from the line's state, a write-back in flight counts as
        // modified (rule 3)
        if (snprsp_valid && snprsp_core_i == 1'(c)) ans_valid_q[c][snprsp_slot_i] <= 1'b0;
        if (snp_take[c]) begin
          logic [2:0] sl;
          logic dirty;
          logic keep;
          logic slot;
          sl = line_id(snp[c].line);
          dirty = st_q[c][sl] == StM || (wr_state_q[c] != WrIdle && wr_line_q[c] == sl
              && wr_op_q[c] == REQ_WRITE_BACK);
          keep = snp[c].op == SNP_SHARED && st_q[c][sl] != StI && snp_shared_keep_i[c];
          slot = ans_valid_q[c][0];
          ans_valid_q[c][slot] <= 1'b1;
          ans_q[c][slot] <= {snp[c].id.mshr[0], snp[c].id.victim, keep, dirty};
          st_q[c][sl] <= keep ? StS : StI;
        end
      end
    end
  end

  // abstract memory: reads taken at once and answered with two beats, one write-back buffer
  // that is free again once completed
  logic [Mshrs-1:0] rd_open_q;
  logic [Mshrs-1:0][1:0] beat_q;
  logic buf_busy_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_open_q <= '0;
      beat_q <= '0;
      buf_busy_q <= 1'b0;
    end else begin
      if (rd_req_valid) begin
        rd_open_q[rd_req_mshr] <= 1'b1;
        beat_q[rd_req_mshr] <= '0;
      end
      if (fill_valid_i) begin
        beat_q[fill_mshr_i][fill_beat_i] <= 1'b1;
        if (beat_q[fill_mshr_i][!fill_beat_i]) rd_open_q[fill_mshr_i] <= 1'b0;
      end
      if (wbuf_req_valid && wbuf_gnt_i) buf_busy_q <= 1'b1;
      if (wbuf_done_valid) buf_busy_q <= 1'b0;
    end
  end

  // six lines
  assume_lines :
  assume property (@(posedge clk_i) l1_line_i[0] < 3'(Lines) && l1_line_i[1] < 3'(Lines));

  // nothing arrives during reset
  assume_idle_in_reset :
  assume property (@(posedge clk_i) rst_ni || (!fill_valid_i && !wbuf_gnt_i));
  assume_err_on_fill :
  assume property (@(posedge clk_i) fill_valid_i || !fill_err_i);

  // the memory answers only reads it took, a beat of each number, and grants its one buffer
  // only while it is free
  assume_fill :
  assume property (@(posedge clk_i) !fill_valid_i || (rd_open_q[fill_mshr_i]
      && !beat_q[fill_mshr_i][fill_beat_i]));
  assume_wbuf_grant :
  assume property (@(posedge clk_i) !wbuf_gnt_i || (wbuf_req_valid && !buf_busy_q));

  // the data ram holds no bit errors, so no scrub is queued (the scrub path is cut in the
  // proof script)
  assume_no_scrub :
  assume property (@(posedge clk_i) !u_bank.u_data.d2_scrub_q);

`ifdef SVL2_FV_PROMPT
  // Prompt l1s. Each l1 takes every response and snoop in the cycle of its offer and sends its
  // snoop answers and acks as soon as the port can carry them. Only the l1s' own choices, the
  // port's offers, the memory, tokens and ceilings stay free.
  assume_prompt_l1 :
  assume property (@(posedge clk_i) rsp_pop_i == '1 && snp_pop_i == '1
      && snprsp_send_i == (ans_valid_q != '0) && ack_send_i == (ack_owed_q != '0));
  assume_prompt_answer :
  assume property (@(posedge clk_i) ans_valid_q == '0
      || ans_valid_q[snprsp_core_i][snprsp_slot_i]);
  assume_prompt_ack :
  assume property (@(posedge clk_i) ack_owed_q == '0 || ack_owed_q[ack_core_i]);
`endif

`ifdef SVL2_FV_PROMPT_MEMORY
  // prompt memory: the beats of a read in order from the cycle after the request, and the
  // write-back buffer granted as soon as it is free
  assume_prompt_memory :
  assume property (@(posedge clk_i) !rst_ni || (fill_valid_i == (rd_open_q != '0)
      && fill_beat_i == beat_q[fill_mshr_i][0]
      && wbuf_gnt_i == (wbuf_req_valid && !buf_busy_q)));
`endif

`ifdef SVL2_FV_NO_REFUSAL
  // tokens and ceilings never refuse
  assume_reach_no_refusal :
  assume property (@(posedge clk_i) token_ok_i == '1 && arb_token_ok_i == '1
      && part_max_i == {2'd2, 2'd2});
`endif

`ifdef SVL2_FV_NO_FILL_ERROR
  // every fill is clean
  assume_reach_no_fill_error :
  assume property (@(posedge clk_i) !fill_err_i);
`endif

`ifdef SVL2_FV_SET0_LINES
  // narrowed l1 choices: every line in set 0, the first SVL2_FV_SET0_LINES of its three
  assume_set0_lines :
  assume property (@(posedge clk_i) l1_line_i[0][0] == 1'b0 && l1_line_i[1][0] == 1'b0
      && l1_line_i[0] < 3'(2 * `SVL2_FV_SET0_LINES) && l1_line_i[1] < 3'(2 * `SVL2_FV_SET0_LINES));
`endif

  // legal ceilings, the minimums are zero
  logic [1:0][1:0] part_max_q;
  always_ff @(posedge clk_i) part_max_q <= part_max_i;
  assume_ceiling_steady :
  assume property (@(posedge clk_i) init_q || part_max_i == part_max_q);

  // PART_MSHR refuses a ceiling of zero or one above the MSHRs of a bank
  assume_ceiling_legal :
  assume property (@(posedge clk_i) part_max_i[0] inside {[2'd1 : 2'(Mshrs)]}
      && part_max_i[1] inside {[2'd1 : 2'(Mshrs)]});

  // directory as the tag ram holds it
  typedef struct packed {
    logic [8:0] tag;
    logic valid;
    logic dirty;
    logic excl;
    logic [1:0] pres;
    part_id_t part;
  } way_t;

  typedef struct packed {
    way_t [1:0] ways;
    logic plru;
  } row_t;

  row_t [1:0] row;
  assign row[0] = u_bank.u_tagpipe.u_tag_ram.gen_model.mem_q[0];
  assign row[1] = u_bank.u_tagpipe.u_tag_ram.gen_model.mem_q[1];

  // tag ram pins, one cycle ahead of the array
  logic tag_rd_pin_en;
  logic [0:0] tag_rd_pin_addr;
  logic tag_wr_pin_en;
  logic [0:0] tag_wr_pin_addr;
  row_t tag_wr_pin_row;

  assign tag_rd_pin_en = u_bank.u_tagpipe.u_tag_ram.gen_model.pin_rd_en;
  assign tag_rd_pin_addr = u_bank.u_tagpipe.u_tag_ram.gen_model.pin_rd_addr;
  assign tag_wr_pin_en = u_bank.u_tagpipe.u_tag_ram.gen_model.pin_wr_en;
  assign tag_wr_pin_addr = u_bank.u_tagpipe.u_tag_ram.gen_model.pin_wr_addr;
  assign tag_wr_pin_row = u_bank.u_tagpipe.u_tag_ram.gen_model.pin_wr_data;

  // The last write of the reset walk leaves the pin flops in the first cycle of init_done, so
  // the directory is checked from the cycle after. No op reads the ram before then.
  logic ram_ready_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ram_ready_q <= 1'b0;
    end else begin
      ram_ready_q <= init_done;
    end
  end

  // exclusive means exactly one presence bit, and a set holds a tag at most once
  logic dir_bad;
  always_comb begin
    dir_bad = 1'b0;
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned w = 0; w < 2; w++) begin
        if (row[s].ways[w].valid && row[s].ways[w].excl
            && !(row[s].ways[w].pres == 2'b01 || row[s].ways[w].pres == 2'b10)) begin
          dir_bad = 1'b1;
        end
      end
      if (row[s].ways[0].valid && row[s].ways[1].valid
          && row[s].ways[0].tag == row[s].ways[1].tag) begin
        dir_bad = 1'b1;
      end
    end
  end
  dir_consistent_a :
  assert property (@(posedge clk_i) !(rst_ni && ram_ready_q) || !dir_bad);

  // presence of a line for a core, from the tag ram or the victim record of an mshr whose
  // snoop to that core is still unanswered
  function automatic logic present(logic [2:0] line, int unsigned core);
    logic found;
    found = 1'b0;
    for (int unsigned w = 0; w < 2; w++) begin
      if (row[line[0]].ways[w].valid && row[line[0]].ways[w].tag == 9'(line[2:1])
          && row[line[0]].ways[w].pres[core]) begin
        found = 1'b1;
      end
    end
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (u_bank.u_mshr.vic_lock_q[m] && u_bank.u_mshr.vic_line_q[m] == line_addr_t'(line)
          && u_bank.u_snoop.vic_pend_q[m][core]) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // an exclusive holder is recorded as the exclusive owner, or still has its victim snoop due
  function automatic logic owned(logic [2:0] line, int unsigned core);
    logic found;
    found = 1'b0;
    for (int unsigned w = 0; w < 2; w++) begin
      if (row[line[0]].ways[w].valid && row[line[0]].ways[w].tag == 9'(line[2:1])
          && row[line[0]].ways[w].excl && row[line[0]].ways[w].pres == (2'b01 << core)) begin
        found = 1'b1;
      end
    end
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (u_bank.u_mshr.vic_lock_q[m] && u_bank.u_mshr.vic_line_q[m] == line_addr_t'(line)
          && u_bank.u_snoop.vic_pend_q[m][core]) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // single writer and inclusion
  logic writer_bad;
  logic inclusion_bad;
  logic owner_bad;
  always_comb begin
    writer_bad = 1'b0;
    inclusion_bad = 1'b0;
    owner_bad = 1'b0;
    for (int unsigned l = 0; l < Lines; l++) begin
      if ((st_q[0][l] >= StE && st_q[1][l] != StI) || (st_q[1][l] >= StE && st_q[0][l] != StI)) begin
        writer_bad = 1'b1;
      end
      for (int unsigned c = 0; c < Cores; c++) begin
        if (st_q[c][l] != StI && !present(3'(l), c)) inclusion_bad = 1'b1;
        if (st_q[c][l] >= StE && !owned(3'(l), c)) owner_bad = 1'b1;
      end
    end
  end
  single_writer_a :
  assert property (@(posedge clk_i) !rst_ni || !writer_bad);
  inclusion_a :
  assert property (@(posedge clk_i) !(rst_ni && ram_ready_q) || !inclusion_bad);
  owner_recorded_a :
  assert property (@(posedge clk_i) !(rst_ni && ram_ready_q) || !owner_bad);

  // one transaction per line: busy mshrs hold distinct request lines and victim locks
  logic [Mshrs-1:0] busy;
  logic txn_clash;
  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      busy[m] = u_bank.u_mshr.phase_q[m] != 3'd0;
    end
    txn_clash = 1'b0;
    if (busy == 2'b11 && u_bank.u_mshr.req_q[0].line == u_bank.u_mshr.req_q[1].line) begin
      txn_clash = 1'b1;
    end
    for (int unsigned m = 0; m < Mshrs; m++) begin
      for (int unsigned k = 0; k < Mshrs; k++) begin
        if (busy[m] && u_bank.u_mshr.vic_lock_q[k]
            && u_bank.u_mshr.req_q[m].line == u_bank.u_mshr.vic_line_q[k]) begin
          txn_clash = 1'b1;
        end
        if (m != k && u_bank.u_mshr.vic_lock_q[m] && u_bank.u_mshr.vic_lock_q[k]
            && u_bank.u_mshr.vic_line_q[m] == u_bank.u_mshr.vic_line_q[k]) begin
          txn_clash = 1'b1;
        end
      end
    end
  end
  one_transaction_per_line_a :
  assert property (@(posedge clk_i) !rst_ni || !txn_clash);

  // every response answers what its core has open, once: a grant or retry its read in the
  // bank, a credit its retried read, a completion its processed write; a dataless grant only
  // to a core that still holds the line
  logic [Cores-1:0] rsp_bad;
  always_comb begin
    for (int unsigned c = 0; c < Cores; c++) begin
      rsp_bad[c] = 1'b0;
      if (rsp_take[c]) begin
        unique case (rsp[c].op)
          RSP_GRANT_S, RSP_GRANT_E, RSP_RETRY: begin
            rsp_bad[c] = !(rd_state_q[c] == RdInBank && rsp[c].txn == txn_of(1'b0, rd_line_q[c]));
          end
          RSP_GRANT_E_DATALESS: begin
            rsp_bad[c] = !(rd_state_q[c] == RdInBank && rd_op_q[c] == REQ_CLEAN_UNIQUE
                           && rsp[c].txn == txn_of(1'b0, rd_line_q[c]) &&
                st_q[c][rd_line_q[c]] == StS);
          end
          RSP_CREDIT: rsp_bad[c] = !(rd_state_q[c] == RdRetried && rsp[c].part[0] == rd_part_q[c]);
          RSP_COMP: begin
            rsp_bad[c] = !(wr_state_q[c] == WrDone && rsp[c].txn == txn_of(1'b1, wr_line_q[c]));
          end
          default: rsp_bad[c] = 1'b1;
        endcase
      end
    end
  end
  response_expected_a :
  assert property (@(posedge clk_i) !rst_ni || rsp_bad == '0);
  outcome_expected_a :
  assert property (@(posedge clk_i) !rst_ni || !wr_outcome_valid
      || (wr_outcome_core < 2'(Cores) && wr_state_q[wr_outcome_core[0]] == WrInBank));

  // a snoop never overtakes an unacknowledged grant of its line (grants and acknowledges)
  logic [Cores-1:0] gnt_open_q;
  logic [Cores-1:0][2:0] gnt_line_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gnt_open_q <= '0;
    end else begin
      if (ack_valid) gnt_open_q[ack_core_i] <= 1'b0;
      if (u_bank.grant_wr_valid) begin
        gnt_open_q[u_bank.grant_wr_core[0]] <= 1'b1;
        gnt_line_q[u_bank.grant_wr_core[0]] <= line_id(u_bank.grant_wr_line);
      end
    end
  end
  logic [Cores-1:0] order_bad;
  always_comb begin
    for (int unsigned c = 0; c < Cores; c++) begin
      order_bad[c] = snp_take[c] && gnt_open_q[c] && line_id(snp[c].line) == gnt_line_q[c];
    end
  end
  snoop_after_ack_a :
  assert property (@(posedge clk_i) !rst_ni || order_bad == '0);

  // mshrs charged to a partition never exceed its ceiling
  logic [Cfg.partitions-1:0][1:0] part_use;
  logic ceiling_bad;
  always_comb begin
    ceiling_bad = 1'b0;
    for (int unsigned p = 0; p < Cfg.partitions; p++) begin
      part_use[p] = '0;
      for (int unsigned m = 0; m < Mshrs; m++) begin
        part_use[p] = part_use[p] + 2'(busy[m] && u_bank.u_mshr.req_q[m].part[0] == 1'(p));
      end
      if (part_use[p] > part_max_i[p]) ceiling_bad = 1'b1;
    end
  end
  mshr_ceiling_a :
  assert property (@(posedge clk_i) !rst_ni || !ceiling_bad);

  // corner cases the proof must reach
  logic [Cores-1:0] wb_done_seen;
  logic [Cores-1:0] wb_race_seen;
  logic [Cores-1:0] dataless_seen;
  logic [Cores-1:0] cu_lost_seen;
  logic [Cores-1:0] credit_seen;
  always_comb begin
    for (int unsigned c = 0; c < Cores; c++) begin
      wb_done_seen[c] = rsp_take[c] && rsp[c].op == RSP_COMP && wr_op_q[c] == REQ_WRITE_BACK;
      wb_race_seen[c] = snp_take[c] && wr_state_q[c] != WrIdle && wr_op_q[c] == REQ_WRITE_BACK
          && wr_line_q[c] == line_id(snp[c].line);
      dataless_seen[c] = rsp_take[c] && rsp[c].op == RSP_GRANT_E_DATALESS;
      cu_lost_seen[c] = rsp_take[c] && rsp[c].op == RSP_GRANT_E && rd_op_q[c] == REQ_CLEAN_UNIQUE;
      credit_seen[c] = rsp_take[c] && rsp[c].op == RSP_CREDIT;
    end
  end

  logic [6:0] reach;
  assign reach[0] = rst_ni && wb_done_seen != '0;
  assign reach[1] = rst_ni && wb_race_seen != '0;
  assign reach[2] = rst_ni && dataless_seen != '0;
  assign reach[3] = rst_ni && cu_lost_seen != '0;
  assign reach[4] = rst_ni && wbuf_done_valid && wbuf_done_dirty;
  assign reach[5] = rst_ni && fill_valid_i && fill_err_i
      && u_bank.u_mshr.list_valid[fill_mshr_i][0];
  assign reach[6] = rst_ni && credit_seen != '0;

  writeback_completion_c :
  cover property (@(posedge clk_i) reach[0]);
  writeback_snoop_race_c :
  cover property (@(posedge clk_i) reach[1]);
  dataless_grant_c :
  cover property (@(posedge clk_i) reach[2]);
  clean_unique_lost_c :
  cover property (@(posedge clk_i) reach[3]);
  dirty_victim_writeback_c :
  cover property (@(posedge clk_i) reach[4]);
  fill_error_with_waiter_c :
  cover property (@(posedge clk_i) reach[5]);
  retry_then_credit_c :
  cover property (@(posedge clk_i) reach[6]);

  // A reach run removes the invariants and expects this check to fail, which gives the trace
  // of one corner case within the depth of the bank proof.
`ifdef SVL2_FV_REACH
  corner_case_absent :
  assert property (@(posedge clk_i) !reach[`SVL2_FV_REACH]);
`endif

`ifdef SVL2_FV_BOUND
  // Grant bound. The memory finishes each read within MemBound cycles of its request and
  // grants a waiting write-back buffer within MemBound cycles. Each l1 takes a response or a
  // snoop within L1Bound cycles of its offer, answers a snoop within L1Bound cycles and sends
  // the ACK of a grant within L1Bound cycles. Tokens and ceilings never refuse. Every read-class
  // request in the bank then has its grant or RETRY within ResponseBound cycles, every RETRY its
  // CREDIT within ResponseBound cycles, and every write its outcome and COMP within
  // ResponseBound cycles.
`ifdef SVL2_FV_FIRST_BOUND
  localparam int unsigned ResponseBound = `SVL2_FV_FIRST_BOUND;
`else
  localparam int unsigned ResponseBound = `SVL2_FV_BOUND;
`endif
  localparam int unsigned MemBound = `SVL2_FV_MEM_BOUND;
  localparam int unsigned L1Bound = `SVL2_FV_L1_BOUND;
  // each counter is wide enough to pass its bound by one, and saturates
  localparam int unsigned WaitBits = $clog2(ResponseBound + 2);
  localparam int unsigned AgeBits = $clog2((MemBound > L1Bound ? MemBound : L1Bound) + 2);

  assume_no_refusal :
  assume property (@(posedge clk_i) token_ok_i == '1 && arb_token_ok_i == '1
      && part_max_i == {2'd2, 2'd2});

  // ages of what the environment owes
  logic [Mshrs-1:0][AgeBits-1:0] fill_age_q;
  logic [AgeBits-1:0] wbuf_age_q;
  logic [Cores-1:0][AgeBits-1:0] rsp_age_q;
  logic [Cores-1:0][AgeBits-1:0] snp_age_q;
  logic [Cores-1:0][1:0][AgeBits-1:0] ans_age_q;
  logic [Cores-1:0][AgeBits-1:0] ack_age_q;

  function automatic logic [AgeBits-1:0] age_step(logic open, logic [AgeBits-1:0] age);
    return open ? age + AgeBits'(age != '1) : '0;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_age_q <= '0;
      wbuf_age_q <= '0;
      rsp_age_q  <= '0;
      snp_age_q  <= '0;
      ans_age_q  <= '0;
      ack_age_q  <= '0;
    end else begin
      for (int unsigned m = 0; m < Mshrs; m++) begin
        fill_age_q[m] <= (rd_req_valid && rd_req_mshr == 1'(m)) ? '0 :
            age_step(rd_open_q[m], fill_age_q[m]);
      end
      wbuf_age_q <= age_step(wbuf_req_valid && !wbuf_gnt_i, wbuf_age_q);
      for (int unsigned c = 0; c < Cores; c++) begin
        rsp_age_q[c] <= age_step(rsp_valid[c] && !rsp_take[c], rsp_age_q[c]);
        snp_age_q[c] <= age_step(snp_valid[c] && !snp_take[c], snp_age_q[c]);
        ack_age_q[c] <= age_step(
            ack_owed_q[c] && !(ack_valid && ack_core_i == 1'(c)), ack_age_q[c]
        );
        for (int unsigned a = 0; a < 2; a++) begin
          ans_age_q[c][a] <= (snp_take[c] && ans_valid_q[c][0] == 1'(a)) ? '0 : age_step(
              ans_valid_q[c][a] && !(snprsp_valid && snprsp_core_i == 1'(c)
                         && snprsp_slot_i == 1'(a)),
              ans_age_q[c][a]
          );
        end
      end
    end
  end

  // the environment pays within its bounds
  logic env_late;
  always_comb begin
    env_late = wbuf_age_q >= AgeBits'(MemBound);
    for (int unsigned m = 0; m < Mshrs; m++) begin
      env_late |= rd_open_q[m] && fill_age_q[m] >= AgeBits'(MemBound);
    end
    for (int unsigned c = 0; c < Cores; c++) begin
      env_late |= rsp_age_q[c] >= AgeBits'(L1Bound) || snp_age_q[c] >= AgeBits'(L1Bound)
          || ack_age_q[c] >= AgeBits'(L1Bound);
      for (int unsigned a = 0; a < 2; a++) begin
        env_late |= ans_valid_q[c][a] && ans_age_q[c][a] >= AgeBits'(L1Bound);
      end
    end
  end
  assume_environment_bounded :
  assume property (@(posedge clk_i) !rst_ni || !env_late);

  // one waiting counter per request slot
  logic [Cores-1:0][WaitBits-1:0] rd_wait_q;
  logic [Cores-1:0][WaitBits-1:0] credit_wait_q;
  logic [Cores-1:0][WaitBits-1:0] wr_wait_q;

  // A counter stops only at the answer to its own request. A response to the core's other
  // request leaves it running.
  logic [Cores-1:0] read_answered;
  logic [Cores-1:0] credit_answered;
  logic [Cores-1:0] write_answered;
  always_comb begin
    for (int unsigned c = 0; c < Cores; c++) begin
      read_answered[c] = rsp_take[c] && rsp[c].op inside {RSP_GRANT_S, RSP_GRANT_E,
          RSP_GRANT_E_DATALESS, RSP_RETRY};
      credit_answered[c] = rsp_take[c] && rsp[c].op == RSP_CREDIT;
      write_answered[c] = rsp_take[c] && rsp[c].op == RSP_COMP;
    end
  end

  function automatic logic [WaitBits-1:0] wait_step(logic open, logic [WaitBits-1:0] count);
    return open ? count + WaitBits'(count != '1) : '0;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_wait_q <= '0;
      credit_wait_q <= '0;
      wr_wait_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Cores; c++) begin
        rd_wait_q[c] <= wait_step(rd_state_q[c] == RdInBank && !read_answered[c], rd_wait_q[c]);
        credit_wait_q[c] <= wait_step(
            rd_state_q[c] == RdRetried && !credit_answered[c], credit_wait_q[c]
        );
        wr_wait_q[c] <= wait_step(
            (wr_state_q[c] == WrInBank || wr_state_q[c] == WrDone) && !write_answered[c],
            wr_wait_q[c]
        );
      end
    end
  end

  logic [Cores-1:0] read_late;
  logic [Cores-1:0] credit_late;
  logic [Cores-1:0] write_late;
  logic [Cores-1:0] bound_tight;
  always_comb begin
    for (int unsigned c = 0; c < Cores; c++) begin
      read_late[c] = rd_wait_q[c] > WaitBits'(ResponseBound);
      credit_late[c] = credit_wait_q[c] > WaitBits'(ResponseBound);
      write_late[c] = wr_wait_q[c] > WaitBits'(ResponseBound);
      bound_tight[c] = rd_wait_q[c] == WaitBits'(ResponseBound)
          || credit_wait_q[c] == WaitBits'(ResponseBound);
    end
  end
  grant_bound_read_a :
  assert property (@(posedge clk_i) !rst_ni || read_late == '0);
  grant_bound_credit_a :
  assert property (@(posedge clk_i) !rst_ni || credit_late == '0);
  grant_bound_write_a :
  assert property (@(posedge clk_i) !rst_ni || write_late == '0);
  grant_bound_reached_c :
  cover property (@(posedge clk_i) rst_ni && bound_tight != '0);
`endif

  // induction lemmas of the unbounded proof
`ifdef SVL2_FV_LEMMAS
  `include "svl2_fv_bank_lemmas.sv"
`endif

  // lemmas that tie each l1 line to the directory, the snoops and the grants in flight
`ifdef SVL2_FV_LINE_LEMMAS
  `include "svl2_fv_line_lemmas.sv"
`endif

  // phase lemmas of the unbounded grant bound
`ifdef SVL2_FV_BOUND_LEMMAS
  `include "svl2_fv_bound_lemmas.sv"
`endif

endmodule
