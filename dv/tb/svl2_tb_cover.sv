`define SVL2_COVER(name, expr) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));

// The MSHR unit sees a fill error as one bit. The memory unit's cover module publishes the
// response of the fill beat in flight, so that the MSHR points can name SLVERR and DECERR.
package svl2_tb_cover_pkg;
  logic [1:0] fill_resp;
endpackage

module svl2_tb_cover_tagpipe #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgFull,
    localparam int unsigned OccBits = $clog2(Cfg.sets * Cfg.ways + 1)
) (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input logic                                                    s3_valid,
    input svl2_pkg::pipe_kind_e                                    s3_kind,
    input svl2_pkg::req_op_e                                       s3_op,
    input logic                                                    s3_is_core,
    input logic                 [                 1:0]             s3_core,
    input logic                                                    s3_replay,
    input logic                                                    s3_hit,
    input logic                                                    s3_excl,
    input logic                                                    s3_present,
    input logic                                                    s3_self_present,
    input logic                                                    s3_locked,
    input logic                                                    s3_gate,
    input logic                                                    s3_victim_ok,
    input logic                                                    s3_part_ok,
    input logic                                                    s3_mshr_free,
    input logic                                                    s3_token_ok,
    input logic                                                    s3_io_full,
    input logic                                                    s3_snp_dirty,
    input svl2_pkg::cmo_op_e                                       s3_cmo_op,
    input logic                                                    s3_wait_free,
    input logic                                                    dec_rsp_valid,
    input svl2_pkg::rsp_op_e                                       dec_rsp_op,
    input logic                                                    dec_grant,
    input logic                                                    dec_wr_valid,
    input svl2_pkg::wr_outcome_e                                   dec_wr_outcome,
    input logic                                                    dec_alloc,
    input logic                                                    dec_takeover,
    input logic                                                    dec_wait_valid,
    input logic                                                    dec_needs_snoop,
    input logic                                                    dec_needs_fill,
    input logic                                                    dec_victim_valid,
    input logic                                                    dec_io_install,
    input logic                                                    wait_full,
    input logic                                                    mshr_full,
    input logic                 [Cfg.partitions-1:0]               token_ok,
    input logic                 [Cfg.partitions-1:0][Cfg.ways-1:0] part_ways,
    input logic                 [Cfg.partitions-1:0][ OccBits-1:0] part_occ
);
  import svl2_pkg::*;

  typedef enum logic [2:0] {
    REFUSED_LOCK,
    REFUSED_GATE,
    REFUSED_QUOTA,
    REFUSED_MSHR,
    REFUSED_TOKEN,
    REFUSED_WAY
  } refusal_e;

  logic request;
  logic dir_miss;
  logic dir_unowned;
  logic dir_shared;
  logic dir_excl;
  logic retry;
  logic transaction;
  refusal_e refusal;
  refusal_e last_refusal_q[4];
  logic credit;
  refusal_e credit_refusal;
  logic [Cfg.partitions-1:0][Cfg.ways-1:0] part_ways_q;
  logic way_shrink;

  // directory state of the way an op meets in s3
  assign request = s3_valid && (s3_kind == OP_REQ || s3_kind == OP_WRITE);
  assign dir_miss = !s3_hit;
  assign dir_unowned = s3_hit && !s3_present;
  assign dir_shared = s3_hit && s3_present && !s3_excl;
  assign dir_excl = s3_hit && s3_excl;

  `SVL2_COVER(read_shared_miss, request && s3_op == REQ_READ_SHARED && dir_miss)
  `SVL2_COVER(read_shared_unowned, request && s3_op == REQ_READ_SHARED && dir_unowned)
  `SVL2_COVER(read_shared_shared, request && s3_op == REQ_READ_SHARED && dir_shared)
  `SVL2_COVER(read_shared_exclusive, request && s3_op == REQ_READ_SHARED && dir_excl)
  `SVL2_COVER(read_unique_miss, request && s3_op == REQ_READ_UNIQUE && dir_miss)
  `SVL2_COVER(read_unique_unowned, request && s3_op == REQ_READ_UNIQUE && dir_unowned)
  `SVL2_COVER(read_unique_shared, request && s3_op == REQ_READ_UNIQUE && dir_shared)
  `SVL2_COVER(read_unique_exclusive, request && s3_op == REQ_READ_UNIQUE && dir_excl)
  `SVL2_COVER(clean_unique_miss, request && s3_op == REQ_CLEAN_UNIQUE && dir_miss)
  `SVL2_COVER(clean_unique_unowned, request && s3_op == REQ_CLEAN_UNIQUE && dir_unowned)
  `SVL2_COVER(clean_unique_shared, request && s3_op == REQ_CLEAN_UNIQUE && dir_shared)
  `SVL2_COVER(clean_unique_exclusive, request && s3_op == REQ_CLEAN_UNIQUE && dir_excl)
  `SVL2_COVER(write_back_miss, request && s3_op == REQ_WRITE_BACK && dir_miss)
  `SVL2_COVER(write_back_unowned, request && s3_op == REQ_WRITE_BACK && dir_unowned)
  `SVL2_COVER(write_back_shared, request && s3_op == REQ_WRITE_BACK && dir_shared)
  `SVL2_COVER(write_back_exclusive, request && s3_op == REQ_WRITE_BACK && dir_excl)
  `SVL2_COVER(evict_miss, request && s3_op == REQ_EVICT && dir_miss)
  `SVL2_COVER(evict_unowned, request && s3_op == REQ_EVICT && dir_unowned)
  `SVL2_COVER(evict_shared, request && s3_op == REQ_EVICT && dir_shared)
  `SVL2_COVER(evict_exclusive, request && s3_op == REQ_EVICT && dir_excl)

  // races
  `SVL2_COVER(write_back_parked_on_snoop,
              s3_valid && s3_kind == OP_WRITE && s3_op == REQ_WRITE_BACK && dec_wr_valid
              && dec_wr_outcome == WR_PARK)
  `SVL2_COVER(clean_unique_lost_race,
              s3_valid && s3_kind == OP_REQ && s3_op == REQ_CLEAN_UNIQUE && s3_hit
              && !s3_self_present)
  `SVL2_COVER(clean_unique_granted_as_read_unique,
              s3_valid && s3_op == REQ_CLEAN_UNIQUE && dec_grant && dec_rsp_op == RSP_GRANT_E)

  // pools
  `SVL2_COVER(wait_pool_full, wait_full)
  `SVL2_COVER(mshr_pool_full, mshr_full)
  `SVL2_COVER(token_exhausted, token_ok != '1)

  // retry by refusal reason, and the credit that later answers it
  assign retry = s3_valid && s3_kind == OP_REQ && dec_rsp_valid && dec_rsp_op == RSP_RETRY;
  assign transaction = s3_hit || s3_victim_ok;

  always_comb begin
    if (s3_locked) begin
      refusal = REFUSED_LOCK;
    end else if (!transaction) begin
      refusal = REFUSED_WAY;
    end else if (s3_gate) begin
      refusal = REFUSED_GATE;
    end else if (!s3_part_ok) begin
      refusal = REFUSED_QUOTA;
    end else if (!(s3_replay || s3_mshr_free)) begin
      refusal = REFUSED_MSHR;
    end else begin
      refusal = REFUSED_TOKEN;
    end
  end

  `SVL2_COVER(retry_lock_without_wait_entry, retry && refusal == REFUSED_LOCK)
  `SVL2_COVER(retry_gate_for_waiting_credits, retry && refusal == REFUSED_GATE)
  `SVL2_COVER(retry_partition_quota, retry && refusal == REFUSED_QUOTA)
  `SVL2_COVER(retry_no_free_mshr, retry && refusal == REFUSED_MSHR)
  `SVL2_COVER(retry_no_token, retry && refusal == REFUSED_TOKEN && !s3_token_ok)
  `SVL2_COVER(retry_no_way_without_wait_entry, retry && refusal == REFUSED_WAY)

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < 4; c++) begin
        last_refusal_q[c] <= REFUSED_LOCK;
      end
    end else if (retry && s3_is_core) begin
      last_refusal_q[s3_core] <= refusal;
    end
  end

  assign credit = s3_valid && s3_kind == OP_CREDIT && s3_is_core;
  assign credit_refusal = last_refusal_q[s3_core];

  `SVL2_COVER(credit_after_lock_retry, credit && credit_refusal == REFUSED_LOCK)
  `SVL2_COVER(credit_after_gate_retry, credit && credit_refusal == REFUSED_GATE)
  `SVL2_COVER(credit_after_quota_retry, credit && credit_refusal == REFUSED_QUOTA)
  `SVL2_COVER(credit_after_mshr_retry, credit && credit_refusal == REFUSED_MSHR)
  `SVL2_COVER(credit_after_token_retry, credit && credit_refusal == REFUSED_TOKEN)
  `SVL2_COVER(credit_after_way_retry, credit && credit_refusal == REFUSED_WAY)

  // a partition's way mask loses a way while the partition holds lines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_ways_q <= '0;
    end else begin
      part_ways_q <= part_ways;
    end
  end

  always_comb begin
    way_shrink = 1'b0;
    for (int p = 0; p < Cfg.partitions; p++) begin
      if ((part_ways_q[p] & ~part_ways[p]) != '0 && part_occ[p] != '0) begin
        way_shrink = 1'b1;
      end
    end
  end

  `SVL2_COVER(way_mask_shrinks_with_lines_resident, way_shrink)

  // maintenance steps and io requests in s3
  `SVL2_COVER(cmo_step_meets_locked_line, s3_valid && s3_kind == OP_CMO && s3_locked)
  `SVL2_COVER(io_read_of_modified_line,
              s3_valid && s3_kind == OP_SNPDONE && s3_op == REQ_IO_READ && s3_snp_dirty)
  `SVL2_COVER(io_write_full_line, s3_valid && s3_kind == OP_IO_WRITE && s3_io_full)
  `SVL2_COVER(io_write_partial_line, s3_valid && s3_kind == OP_IO_WRITE && !s3_io_full)

  // outcome of a maintenance step in s3, by operation
  logic cmo_step;
  logic cmo_absent;
  logic cmo_in_place;
  logic cmo_starts;
  logic cmo_waits;
  logic cmo_retried;

  assign cmo_step = s3_valid && s3_kind == OP_CMO;
  assign cmo_absent = cmo_step && !s3_hit;
  assign cmo_in_place = cmo_step && s3_hit && dec_rsp_valid && dec_rsp_op == RSP_COMP
      && !dec_victim_valid;
  assign cmo_starts = cmo_step && dec_victim_valid;
  assign cmo_waits = cmo_step && dec_wait_valid;
  assign cmo_retried = cmo_step && dec_rsp_valid && dec_rsp_op == RSP_RETRY;

  `SVL2_COVER(cmo_clean_step_on_absent_line, cmo_absent && s3_cmo_op == CMO_CLEAN)
  `SVL2_COVER(cmo_clean_step_without_work, cmo_in_place && s3_cmo_op == CMO_CLEAN)
  `SVL2_COVER(cmo_clean_step_starts_transaction, cmo_starts && s3_cmo_op == CMO_CLEAN)
  `SVL2_COVER(cmo_clean_step_waits_on_line, cmo_waits && s3_cmo_op == CMO_CLEAN)
  `SVL2_COVER(cmo_inv_step_on_absent_line, cmo_absent && s3_cmo_op == CMO_INV)
  `SVL2_COVER(cmo_inv_step_without_work, cmo_in_place && s3_cmo_op == CMO_INV)
  `SVL2_COVER(cmo_inv_step_starts_transaction, cmo_starts && s3_cmo_op == CMO_INV)
  `SVL2_COVER(cmo_inv_step_waits_on_line, cmo_waits && s3_cmo_op == CMO_INV)
  `SVL2_COVER(cmo_clean_inv_step_on_absent_line, cmo_absent && s3_cmo_op == CMO_CLEAN_INV)
  `SVL2_COVER(cmo_clean_inv_step_without_work, cmo_in_place && s3_cmo_op == CMO_CLEAN_INV)
  `SVL2_COVER(cmo_clean_inv_step_starts_transaction, cmo_starts && s3_cmo_op == CMO_CLEAN_INV)
  `SVL2_COVER(cmo_clean_inv_step_waits_on_line, cmo_waits && s3_cmo_op == CMO_CLEAN_INV)
  `SVL2_COVER(cmo_clean_step_snoops_exclusive_owner,
              cmo_starts && s3_cmo_op == CMO_CLEAN && dec_needs_snoop)
  `SVL2_COVER(cmo_step_takes_over_waited_entry, cmo_starts && dec_takeover)
  `SVL2_COVER(cmo_step_retried_for_full_wait_pool, cmo_retried && s3_locked && !s3_wait_free)
  `SVL2_COVER(cmo_step_retried_for_quota_or_mshr, cmo_retried && !s3_locked)

  // io reads and io writes in s3, by directory state and outcome
  logic io_read;
  logic io_write;

  assign io_read = request && s3_op == REQ_IO_READ;
  assign io_write = s3_valid && s3_kind == OP_IO_WRITE;

  `SVL2_COVER(io_read_miss, io_read && dir_miss)
  `SVL2_COVER(io_read_unowned, io_read && dir_unowned)
  `SVL2_COVER(io_read_shared, io_read && dir_shared)
  `SVL2_COVER(io_read_exclusive, io_read && dir_excl)
  `SVL2_COVER(io_read_waits_on_line, io_read && dec_wait_valid)
  `SVL2_COVER(io_full_write_installs_absent_line, io_write && dec_io_install && !dec_needs_fill)
  `SVL2_COVER(io_partial_write_fills_absent_line, io_write && dec_io_install && dec_needs_fill)
  `SVL2_COVER(io_write_recalls_held_line, io_write && dec_needs_snoop)
  `SVL2_COVER(io_write_waits_on_line, io_write && dec_wait_valid)
  `SVL2_COVER(io_write_replayed, io_write && s3_replay)
  `SVL2_COVER(io_write_retried, io_write && dec_rsp_valid && dec_rsp_op == RSP_RETRY)
endmodule

module svl2_tb_cover_mshr #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgFull,
    localparam int unsigned MshrBits = svl2_pkg::idx_bits(Cfg.mshrs)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [Cfg.mshrs-1:0]            busy,
    input logic [Cfg.mshrs-1:0][      2:0] phase,
    input logic [Cfg.mshrs-1:0]            victim_lock,
    input logic [Cfg.mshrs-1:0]            victim_snoop,
    input logic [Cfg.mshrs-1:0][      2:0] wait_lists,
    input logic                            fill_valid,
    input logic [   MshrBits-1:0]          fill_mshr,
    input logic                            fill_err
);
  logic [Cfg.mshrs-1:0] line_waiters;
  logic [Cfg.mshrs-1:0] fill_target;

  always_comb begin
    for (int m = 0; m < Cfg.mshrs; m++) begin
      line_waiters[m] = wait_lists[m][0];
      fill_target[m] = (fill_mshr == MshrBits'(m));
    end
  end

  // phase codes in the order of the MSHR unit's phase type
  localparam logic [2:0] PhWait = 3'd1;
  localparam logic [2:0] PhComplete = 3'd2;
  localparam logic [2:0] PhGrant = 3'd3;
  localparam logic [2:0] PhReplay = 3'd6;

  `SVL2_COVER(victim_snoop_pending_at_fill, fill_valid && (fill_target & victim_snoop) != '0)
  `SVL2_COVER(fill_error_with_waiters, fill_valid && fill_err && (fill_target & line_waiters) != '0)
  `SVL2_COVER(fill_slverr_with_waiters,
              fill_valid && fill_err && (fill_target & line_waiters) != '0
              && svl2_tb_cover_pkg::fill_resp == 2'b10)
  `SVL2_COVER(fill_decerr_with_waiters,
              fill_valid && fill_err && (fill_target & line_waiters) != '0
              && svl2_tb_cover_pkg::fill_resp == 2'b11)

  // reset in each phase of a miss, seen from the cycle before reset is asserted
  logic rst_q;
  logic [7:0] phase_seen_q;
  logic victim_seen_q;
  logic reset_edge;

  always_ff @(posedge clk_i) begin
    rst_q <= rst_ni;
    phase_seen_q <= '0;
    for (int m = 0; m < Cfg.mshrs; m++) begin
      if (busy[m]) begin
        phase_seen_q[phase[m]] <= 1'b1;
      end
    end
    victim_seen_q <= (busy & victim_lock) != '0;
  end

  assign reset_edge = rst_q && !rst_ni;

  reset_in_fill_or_snoop: cover property (@(posedge clk_i) reset_edge && phase_seen_q[PhWait]);
  reset_in_completion: cover property (@(posedge clk_i) reset_edge && phase_seen_q[PhComplete]);
  reset_in_deferred_grant: cover property (@(posedge clk_i) reset_edge && phase_seen_q[PhGrant]);
  reset_in_replay: cover property (@(posedge clk_i) reset_edge && phase_seen_q[PhReplay]);
  reset_with_victim_locked: cover property (@(posedge clk_i) reset_edge && victim_seen_q);
endmodule

module svl2_tb_cover_mem (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       read_done,
    input logic [1:0] read_resp,
    input logic       write_done,
    input logic [1:0] write_resp,
    input logic [1:0] fill_resp
);
  always_comb svl2_tb_cover_pkg::fill_resp = fill_resp;

  `SVL2_COVER(fill_slverr, read_done && read_resp == 2'b10)
  `SVL2_COVER(fill_decerr, read_done && read_resp == 2'b11)
  `SVL2_COVER(write_back_slverr, write_done && write_resp == 2'b10)
  `SVL2_COVER(write_back_decerr, write_done && write_resp == 2'b11)
endmodule

module svl2_tb_cover_wbuf #(
    parameter int unsigned Banks = 2,
    parameter int unsigned Wbufs = 4
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [Banks-1:0][Wbufs-1:0] buf_free
);
  logic full;

  always_comb begin
    full = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      if (buf_free[b] == '0) begin
        full = 1'b1;
      end
    end
  end

  `SVL2_COVER(write_back_buffer_pool_full, full)
endmodule

module svl2_tb_cover_tokens #(
    parameter int unsigned Parts = 8,
    parameter int unsigned BalanceBits = 26
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic [Parts-1:0][BalanceBits-1:0] balance
);
  logic debt;

  always_comb begin
    debt = 1'b0;
    for (int p = 0; p < Parts; p++) begin
      if (balance[p][BalanceBits-1]) begin
        debt = 1'b1;
      end
    end
  end

  `SVL2_COVER(write_back_debt, debt)
endmodule

module svl2_tb_cover_data #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgFull,
    parameter type rsp_msg_t = svl2_pkg::svl2_rsp_msg_t
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           corrected,
    input logic                           uncorrectable,
    input logic                           scrub,
    input logic     [Cfg.cores-1:0]       rsp_valid,
    input rsp_msg_t [Cfg.cores-1:0]       rsp,
    input logic                           base_valid,
    input logic     [7:0]                 base_poison
);
  logic [7:0] poison;

  always_comb begin
    poison = '0;
    for (int c = 0; c < Cfg.cores; c++) begin
      if (rsp_valid[c] && rsp[c].has_data) begin
        poison = poison | rsp[c].line_data.poison;
      end
    end
  end

  `SVL2_COVER(single_bit_error_corrected, corrected)
  `SVL2_COVER(double_bit_error_detected, uncorrectable)
  `SVL2_COVER(scrub_written, scrub)
  `SVL2_COVER(poison_response_word_0, poison[0])
  `SVL2_COVER(poison_response_word_1, poison[1])
  `SVL2_COVER(poison_response_word_2, poison[2])
  `SVL2_COVER(poison_response_word_3, poison[3])
  `SVL2_COVER(poison_response_word_4, poison[4])
  `SVL2_COVER(poison_response_word_5, poison[5])
  `SVL2_COVER(poison_response_word_6, poison[6])
  `SVL2_COVER(poison_response_word_7, poison[7])
  `SVL2_COVER(io_merge_into_poisoned_word, base_valid && base_poison != '0)
endmodule

bind svl2_tagpipe svl2_tb_cover_tagpipe #(
    .Cfg(Cfg)
) u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s3_valid        (s3_valid_q),
    .s3_kind         (s3_op_q.kind),
    .s3_op           (s3_op_q.req.op),
    .s3_is_core      (s3_op_q.is_core),
    .s3_core         (s3_op_q.core),
    .s3_replay       (s3_op_q.replay),
    .s3_hit          (s3_hit_q),
    .s3_excl         (s3_entry_q.excl),
    .s3_present      (s3_entry_q.pres != '0),
    .s3_self_present ((s3_entry_q.pres & s3_self) != '0),
    .s3_locked       (lock_hit_i && !(s3_op_q.replay && lock_idx_i == s3_op_q.mshr)),
    .s3_gate         (s3_gate),
    .s3_victim_ok    (s3_victim_ok_q),
    .s3_part_ok      (s3_part_ok),
    .s3_mshr_free    (s3_mshr_free),
    .s3_token_ok     (s3_token_ok),
    .s3_io_full      (s3_op_q.io_full),
    .s3_snp_dirty    (s3_op_q.snp_dirty),
    .s3_cmo_op       (s3_cmo_txn.op),
    .s3_wait_free    (s3_wait_free),
    .dec_rsp_valid   (s3_dec.rsp_valid),
    .dec_rsp_op      (s3_dec.rsp_op),
    .dec_grant       (s3_dec.grant),
    .dec_wr_valid    (s3_dec.wr_valid),
    .dec_wr_outcome  (s3_dec.wr_outcome),
    .dec_alloc       (s3_dec.alloc),
    .dec_takeover    (s3_dec.takeover),
    .dec_wait_valid  (s3_dec.wait_valid),
    .dec_needs_snoop (s3_dec.needs_snoop),
    .dec_needs_fill  (s3_dec.needs_fill),
    .dec_victim_valid(s3_dec.victim_valid),
    .dec_io_install  (s3_dec.io_install),
    .wait_full       (free_wait_count_i == '0),
    .mshr_full       (free_mshr_count_i == '0),
    .token_ok        (token_ok_i),
    .part_ways       (part_ways_i),
    .part_occ        (part_occ_o)
);

bind svl2_mshr svl2_tb_cover_mshr #(
    .Cfg(Cfg)
) u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .busy        (~free_q),
    .phase       (phase_q),
    .victim_lock (vic_lock_q),
    .victim_snoop(vic_snoop_q),
    .wait_lists  (list_valid),
    .fill_valid  (fill_valid_i),
    .fill_mshr   (fill_mshr_i),
    .fill_err    (fill_err_i)
);

bind svl2_mem svl2_tb_cover_mem u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .read_done (m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i),
    .read_resp (m_axi_rresp_i),
    .write_done(m_axi_bvalid_i && m_axi_bready_o),
    .write_resp(m_axi_bresp_i),
    .fill_resp (u_rd.fill_resp_q)
);

bind svl2_mem_wbuf svl2_tb_cover_wbuf #(
    .Banks(Banks),
    .Wbufs(Wbufs)
) u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .buf_free(buf_free)
);

bind svl2_tokens svl2_tb_cover_tokens #(
    .Parts(Parts),
    .BalanceBits(BalanceBits)
) u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .balance(balance_q)
);

bind svl2_data svl2_tb_cover_data #(
    .Cfg(Cfg),
    .rsp_msg_t(rsp_msg_t)
) u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .corrected    (d1_any_corrected),
    .uncorrectable(d1_any_uncorrectable),
    .scrub        (scrub_valid_o && scrub_ready_i),
    .rsp_valid    (rsp_valid_o),
    .rsp          (rsp_o),
    .base_valid   (base_valid_o),
    .base_poison  (base_line_o.poison)
);

module svl2_tb_cover_cmo #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgFull,
    parameter type rsp_t = svl2_pkg::svl2_cmo_rsp_t
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          cmd_valid,
    input svl2_pkg::cmo_op_e             cmd_op,
    input svl2_pkg::cmo_by_e             cmd_by,
    input logic                          busy,
    input logic                          done,
    input logic                          error,
    input logic    [Cfg.banks-1:0]       rsp_valid,
    input rsp_t    [Cfg.banks-1:0]       rsp,
    input logic                          wr_resp_err,
    input logic                          init_done,
    input logic                          cmd_in_range,
    input logic                          flushing,
    input logic                          write_backs_left,
    input logic                          victims_left
);
  import svl2_pkg::*;

  logic start;
  logic retry;
  logic credit;

  assign start = cmd_valid && !busy;

  always_comb begin
    retry  = 1'b0;
    credit = 1'b0;
    for (int b = 0; b < Cfg.banks; b++) begin
      retry  |= rsp_valid[b] && rsp[b].op == RSP_RETRY;
      credit |= rsp_valid[b] && rsp[b].op == RSP_CREDIT;
    end
  end

  // each operation with each selector
  `SVL2_COVER(cmo_clean_by_addr, start && cmd_op == CMO_CLEAN && cmd_by == CMO_BY_ADDR)
  `SVL2_COVER(cmo_clean_by_set_way, start && cmd_op == CMO_CLEAN && cmd_by == CMO_BY_SET_WAY)
  `SVL2_COVER(cmo_clean_all, start && cmd_op == CMO_CLEAN && cmd_by == CMO_BY_ALL)
  `SVL2_COVER(cmo_inv_by_addr, start && cmd_op == CMO_INV && cmd_by == CMO_BY_ADDR)
  `SVL2_COVER(cmo_inv_by_set_way, start && cmd_op == CMO_INV && cmd_by == CMO_BY_SET_WAY)
  `SVL2_COVER(cmo_inv_all, start && cmd_op == CMO_INV && cmd_by == CMO_BY_ALL)
  `SVL2_COVER(cmo_clean_inv_by_addr, start && cmd_op == CMO_CLEAN_INV && cmd_by == CMO_BY_ADDR)
  `SVL2_COVER(cmo_clean_inv_by_set_way,
              start && cmd_op == CMO_CLEAN_INV && cmd_by == CMO_BY_SET_WAY)
  `SVL2_COVER(cmo_clean_inv_all, start && cmd_op == CMO_CLEAN_INV && cmd_by == CMO_BY_ALL)

  // refused steps, their credits, and errors
  `SVL2_COVER(cmo_command_while_busy, cmd_valid && busy)
  `SVL2_COVER(cmo_step_retried, retry)
  `SVL2_COVER(cmo_step_credited, credit)
  `SVL2_COVER(cmo_write_back_error_while_busy, busy && wr_resp_err)
  `SVL2_COVER(cmo_ends_in_error, $rose(error))

  // commands refused or held back, and the end of an operation
  `SVL2_COVER(cmo_command_out_of_range, cmd_valid && !busy && !cmd_in_range)
  `SVL2_COVER(cmo_command_during_invalidation_walk,
              cmd_valid && !busy && cmd_in_range && !init_done)
  `SVL2_COVER(cmo_end_waits_for_write_back_response, flushing && write_backs_left)
  `SVL2_COVER(cmo_end_waits_for_evicting_victim, flushing && victims_left)

  // reset while an operation is busy, seen from the cycle before reset is asserted
  logic rst_q;
  logic busy_q;

  always_ff @(posedge clk_i) begin
    rst_q  <= rst_ni;
    busy_q <= busy;
  end

  cmo_reset_while_busy: cover property (@(posedge clk_i) rst_q && !rst_ni && busy_q);
endmodule

module svl2_tb_cover_io #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgFullIo,
    parameter type rsp_msg_t = svl2_pkg::svl2_rsp_msg_t,
    localparam int unsigned Ids = 1 << svl2_pkg::IoAxiIdBits
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     ar_fire,
    input logic     [svl2_pkg::IoAxiIdBits-1:0]     ar_id,
    input logic     [                      1:0]     ar_burst,
    input logic     [                      2:0]     ar_size,
    input logic                                     r_done,
    input logic     [svl2_pkg::IoAxiIdBits-1:0]     r_id,
    input logic     [                      1:0]     r_resp,
    input logic                                     aw_fire,
    input logic     [svl2_pkg::IoAxiIdBits-1:0]     aw_id,
    input logic     [                      1:0]     aw_burst,
    input logic     [                      2:0]     aw_size,
    input logic                                     w_fire,
    input logic     [ svl2_pkg::IoDataBits/8-1:0]   w_strb,
    input logic                                     b_done,
    input logic     [svl2_pkg::IoAxiIdBits-1:0]     b_id,
    input logic     [Cfg.banks-1:0]                 rsp_take,
    input rsp_msg_t [Cfg.banks-1:0]                 rsp
);
  import svl2_pkg::*;

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [2:0] BeatSize = 3'($clog2(svl2_pkg::IoDataBits / 8));

  logic [Ids-1:0][7:0] reads_q;
  logic [Ids-1:0][7:0] writes_q;
  int read_ids;
  int write_ids;
  logic retry;
  logic credit;

  // bursts outstanding per ID, from the address handshake to the last R beat or to B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q  <= '0;
      writes_q <= '0;
    end else begin
      for (int i = 0; i < Ids; i++) begin
        reads_q[i] <= reads_q[i] + 8'(ar_fire && ar_id == i) - 8'(r_done && r_id == i);
        writes_q[i] <= writes_q[i] + 8'(aw_fire && aw_id == i) - 8'(b_done && b_id == i);
      end
    end
  end

  always_comb begin
    read_ids = 0;
    write_ids = 0;
    for (int i = 0; i < Ids; i++) begin
      read_ids += int'(reads_q[i] != '0);
      write_ids += int'(writes_q[i] != '0);
    end
    retry  = 1'b0;
    credit = 1'b0;
    for (int b = 0; b < Cfg.banks; b++) begin
      retry  |= rsp_take[b] && rsp[b].op == RSP_RETRY;
      credit |= rsp_take[b] && rsp[b].op == RSP_CREDIT;
    end
  end

  `SVL2_COVER(io_wrap_read_burst, ar_fire && ar_burst == BurstWrap)
  `SVL2_COVER(io_wrap_write_burst, aw_fire && aw_burst == BurstWrap)
  `SVL2_COVER(io_reads_of_several_ids_outstanding, read_ids >= 2)
  `SVL2_COVER(io_writes_of_several_ids_outstanding, write_ids >= 2)
  `SVL2_COVER(io_read_returns_slverr, r_done && r_resp == 2'b10)
  `SVL2_COVER(io_request_retried, retry)
  `SVL2_COVER(io_request_credited, credit)

  // burst forms that the slave maps onto INCR bursts of bus-wide or narrow beats
  `SVL2_COVER(io_fixed_read_burst, ar_fire && ar_burst == BurstFixed)
  `SVL2_COVER(io_fixed_write_burst, aw_fire && aw_burst == BurstFixed)
  `SVL2_COVER(io_narrow_read_beats, ar_fire && ar_size < BeatSize)
  `SVL2_COVER(io_narrow_write_beats, aw_fire && aw_size < BeatSize)
  `SVL2_COVER(io_read_beats_wider_than_bus, ar_fire && ar_size > BeatSize)
  `SVL2_COVER(io_write_beats_wider_than_bus, aw_fire && aw_size > BeatSize)
  `SVL2_COVER(io_write_beat_without_strobes, w_fire && w_strb == '0)
endmodule

bind svl2_cmo_seq svl2_tb_cover_cmo #(
    .Cfg  (Cfg),
    .rsp_t(rsp_t)
) u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cmd_valid  (cmd_valid_i),
    .cmd_op     (cmd_op_i),
    .cmd_by     (cmd_by_i),
    .busy       (busy_o),
    .done       (done_o),
    .error      (error_o),
    .rsp_valid  (rsp_valid_i),
    .rsp             (rsp_i),
    .wr_resp_err     (wr_resp_err_i),
    .init_done       (init_done_i),
    .cmd_in_range    (cmd_in_range),
    .flushing        (state_q == StFlush),
    .write_backs_left(snap_left != '0),
    .victims_left    (victims_left != '0)
);

bind svl2_io_bridge svl2_tb_cover_io #(
    .Cfg      (Cfg),
    .rsp_msg_t(rsp_msg_t)
) u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .ar_fire (s_axi_arvalid_i && s_axi_arready_o),
    .ar_id   (s_axi_arid_i),
    .ar_burst(s_axi_arburst_i),
    .ar_size (s_axi_arsize_i),
    .r_done  (s_axi_rvalid_o && s_axi_rready_i && s_axi_rlast_o),
    .r_id    (s_axi_rid_o),
    .r_resp  (s_axi_rresp_o),
    .aw_fire (s_axi_awvalid_i && s_axi_awready_o),
    .aw_id   (s_axi_awid_i),
    .aw_burst(s_axi_awburst_i),
    .aw_size (s_axi_awsize_i),
    .w_fire  (s_axi_wvalid_i && s_axi_wready_o),
    .w_strb  (s_axi_wstrb_i),
    .b_done  (s_axi_bvalid_o && s_axi_bready_i),
    .b_id    (s_axi_bid_o),
    .rsp_take(rsp_valid_i & rsp_pop_o),
    .rsp     (rsp_i)
);
