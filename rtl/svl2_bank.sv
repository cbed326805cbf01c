module svl2_bank
  import svl2_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgDefault,
    parameter int unsigned Bank = 0,
    parameter type snp_t = svl2_snp_t,
    localparam int unsigned SetBits = idx_bits(Cfg.sets),
    localparam int unsigned WayBits = idx_bits(Cfg.ways),
    localparam int unsigned MshrBits = idx_bits(Cfg.mshrs),
    localparam int unsigned WbufBits = idx_bits(Cfg.wbufs),
    localparam int unsigned GrantBits = idx_bits(Cfg.grant_entries),
    localparam int unsigned OccBits = $clog2(Cfg.sets * Cfg.ways + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // port side
    input  logic                                        port_op_valid_i,
    input  svl2_port_op_t                               port_op_i,
    output logic                                        port_op_ready_o,
    output logic             [               2:0]       busy_set_valid_o,
    output logic             [               2:0][15:0] busy_set_o,
    output logic             [     Cfg.cores-1:0]       grant_ok_o,
    output logic             [     Cfg.cores-1:0]       rsp_ok_o,
    output logic                                        wr_outcome_valid_o,
    output wr_outcome_e                                 wr_outcome_o,
    output logic             [               1:0]       wr_outcome_core_o,
    output logic             [     Cfg.cores-1:0]       snprsp_seen_o,
    output logic             [     Cfg.cores-1:0]       rsp_valid_o,
    output svl2_rsp_msg_t    [     Cfg.cores-1:0]       rsp_o,
    input  logic             [     Cfg.cores-1:0]       rsp_pop_i,
    output logic             [     Cfg.cores-1:0]       snp_valid_o,
    output snp_t             [     Cfg.cores-1:0]       snp_o,
    input  logic             [     Cfg.cores-1:0]       snp_pop_i,
    input  logic                                        snprsp_valid_i,
    input  svl2_snprsp_msg_t                            snprsp_i,
    input  logic                                        ack_valid_i,
    input  logic             [               1:0]       ack_core_i,
    input  logic             [MaxGrantIdBits-1:0]       ack_entry_i,

    // memory side
    output logic                      rd_req_valid_o,
    output logic       [MshrBits-1:0] rd_req_mshr_o,
    output line_addr_t                rd_req_line_o,
    input  logic                      rd_req_ready_i,
    input  logic                      fill_valid_i,
    input  logic       [MshrBits-1:0] fill_mshr_i,
    input  logic                      fill_beat_i,
    input  beat_data_t                fill_data_i,
    input  logic                      fill_err_i,
    input  logic                      fill_poison_i,
    output logic                      wbuf_req_valid_o,
    output line_addr_t                wbuf_req_line_o,
    output part_id_t                  wbuf_req_part_o,
    output logic                      wbuf_req_cmo_o,
    input  logic                      wbuf_gnt_valid_i,
    input  logic       [WbufBits-1:0] wbuf_gnt_idx_i,
    output logic                      snprsp_hold_o,
    output logic                      wbuf_l2_valid_o,
    output logic       [WbufBits-1:0] wbuf_l2_idx_o,
    output svl2_line_t                wbuf_l2_data_o,
    output logic                      wbuf_snp_valid_o,
    output logic       [WbufBits-1:0] wbuf_snp_idx_o,
    output svl2_line_t                wbuf_snp_data_o,
    output logic                      wbuf_done_valid_o,
    output logic       [WbufBits-1:0] wbuf_done_idx_o,
    output logic                      wbuf_done_dirty_o,

    // register file
    input  logic             [NumParts-1:0][15:0] part_ways_i,
    output logic             [NumParts-1:0][15:0] part_occ_o,
    output logic                                  miss_valid_o,
    output part_id_t                              miss_part_o,
    output logic                                  retry_valid_o,
    output part_id_t                              retry_part_o,
    input  logic             [NumParts-1:0][ 7:0] part_mshr_min_i,
    input  logic             [NumParts-1:0][ 7:0] part_mshr_max_i,
    input  logic                                  part_mshr_wr_i,
    output logic                                  corr_err_o,
    output logic                                  scrub_drop_o,
    output logic                                  err_valid_o,
    output line_addr_t                            err_line_o,
    input  svl2_ecc_inject_t                      ecc_inject_i,
    output logic                                  ecc_inject_done_o,

    // token buckets
    output svl2_adm_event_t                      adm_s4_o,
    output svl2_adm_hint_t                       adm_s3_o,
    output logic                                 rsv_valid_o,
    output logic                                 rsv_token_o,
    output part_id_t                             rsv_part_o,
    output logic            [Cfg.partitions-1:0] retry_pending_o,
    input  logic            [Cfg.partitions-1:0] token_ok_i,
    input  logic            [Cfg.partitions-1:0] arb_token_ok_i,

    // maintenance
    input  logic                           cmo_step_valid_i,
    input  svl2_cmo_step_t                 cmo_step_i,
    output logic                           cmo_step_ready_o,
    output logic                           cmo_rsp_valid_o,
    output svl2_cmo_rsp_t                  cmo_rsp_o,
    output logic                           cmo_active_o,
    output logic           [Cfg.mshrs-1:0] cmo_victim_wb_o,

    // io
    output logic                          io_rsp_ok_o,
    output logic                          io_rsp_valid_o,
    output svl2_rsp_msg_t                 io_rsp_o,
    input  logic                          io_rsp_pop_i,
    output txn_id_t                       io_fetch_txn_o,
    input  svl2_line_t                    io_fetch_line_i,
    input  logic          [LineBytes-1:0] io_fetch_strb_i
);

  // tag pipe and mshr unit
  svl2_mshr_op_t mshr_op;
  logic mshr_op_valid;
  logic mshr_op_ready;
  logic [SetBits-1:0] pin_set;
  logic [Cfg.ways-1:0] pin_ways;
  logic [MshrBits-1:0] pin_holder;
  line_addr_t lock_line;
  logic lock_hit;
  logic [MshrBits-1:0] lock_idx;
  logic lock_victim;
  logic lock_closed;
  logic [Cfg.mshrs-1:0] mshr_closed;
  logic [$clog2(Cfg.mshrs+1)-1:0] free_mshr_count;
  logic [$clog2(Cfg.wait_entries+1)-1:0] free_wait_count;
  logic [MshrBits-1:0] alloc_idx;
  logic mshr_cmd_valid;
  svl2_mshr_cmd_t mshr_cmd;

  // tag pipe and snoop unit
  logic [Cfg.mshrs-1:0][Cfg.cores-1:0] snp_pending;
  logic [Cfg.cores-1:0][GrantBits-1:0] grant_free_idx;
  logic [Cfg.cores-1:0] ack_free;
  svl2_snoop_cmd_t snoop_cmd;
  logic grant_wr_valid;
  logic [1:0] grant_wr_core;
  logic [GrantBits-1:0] grant_wr_entry;
  line_addr_t grant_wr_line;

  // mshr unit and snoop unit
  logic [Cfg.mshrs-1:0] victim_go;
  logic [Cfg.mshrs-1:0][WbufBits-1:0] victim_wbuf;
  logic req_done_valid;
  logic [MshrBits-1:0] req_done_mshr;
  logic [Cfg.cores-1:0] req_done_keep;
  logic req_done_dirty;
  logic victim_done_valid;
  logic [MshrBits-1:0] victim_done_mshr;
  logic victim_done_l1_dirty;
  logic snp_data_valid;
  logic [MshrBits-1:0] snp_data_mshr;
  svl2_line_t snp_data;

  // tag pipe and data unit
  logic ram_valid;
  logic ram_write;
  logic [SetBits-1:0] ram_set;
  logic [WayBits-1:0] ram_way;
  svl2_line_t ram_wdata;
  logic scrub_check;
  logic scrub_cancel;
  logic data_cmd_valid;
  svl2_data_cmd_t data_cmd;
  logic scrub_valid;
  logic scrub_ready;
  logic [SetBits-1:0] scrub_set;
  logic [WayBits-1:0] scrub_way;
  svl2_line_t scrub_line;
  logic [MaxWbufIdBits-1:0] data_wbuf_idx;

  // tag pipe, credit and quota units
  requester_t retry_src;
  svl2_adm_event_t adm_s4;
  svl2_adm_hint_t adm_s3;
  logic [Cfg.partitions-1:0] part_admit;
  logic [Cfg.partitions-1:0] arb_admit;
  logic [Cfg.partitions-1:0] retry_pending;
  logic [Cfg.partitions-1:0] retry_gate;
  logic wait_hold;
  logic [$clog2(Cfg.mshrs+1)-1:0] rsv_mshr_count;
  logic [$clog2(Cfg.wait_entries+1)-1:0] rsv_wait_count;
  logic credit_valid;
  part_id_t credit_part;
  requester_t credit_src;
  logic credit_ready;
  logic credit_requeue;
  logic rsv_valid;
  logic rsv_token;
  part_id_t rsv_part;
  logic [Cfg.mshrs-1:0] entry_free;
  logic [2:0] stage_set_valid;
  logic [2:0][15:0] stage_set;

  assign busy_set_valid_o = stage_set_valid;
  assign busy_set_o = stage_set;

  // maintenance
  logic [Cfg.mshrs-1:0] victim_keep;
  logic [Cfg.mshrs-1:0] victim_cmo;
  // io
  logic io_base_valid;
  logic io_base_busy;
  logic mshr_line_rd;
  logic [MshrBits-1:0] mshr_line_rd_mshr;
  svl2_line_t mshr_line;
  logic mshr_snp_hold;
  logic wbuf_l2_next;
  logic [MaxMshrIdBits-1:0] io_base_mshr;
  svl2_line_t io_base_line;

  // register file views
  logic [Cfg.partitions-1:0][Cfg.ways-1:0] part_ways;
  logic [Cfg.partitions-1:0][OccBits-1:0] part_occ;

  always_comb begin
    part_occ_o = '0;
    for (int unsigned p = 0; p < Cfg.partitions; p++) begin
      part_ways[p]  = part_ways_i[p][Cfg.ways-1:0];
      part_occ_o[p] = 16'(part_occ[p]);
    end
  end

  svl2_tagpipe #(
      .Cfg (Cfg),
      .Bank(Bank)
  ) u_tagpipe (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (init_done_o),
      .port_op_valid_i   (port_op_valid_i),
      .port_op_i         (port_op_i),
      .port_op_ready_o   (port_op_ready_o),
      .stage_set_valid_o (stage_set_valid),
      .stage_set_o       (stage_set),
      .grant_ok_o        (grant_ok_o),
      .rsp_ok_o          (rsp_ok_o),
      .rsp_pop_i         (rsp_pop_i),
      .wr_outcome_valid_o(wr_outcome_valid_o),
      .wr_outcome_o      (wr_outcome_o),
      .wr_outcome_core_o (wr_outcome_core_o),
      .mshr_op_valid_i   (mshr_op_valid),
      .mshr_op_i         (mshr_op),
      .mshr_op_ready_o   (mshr_op_ready),
      .mshr_line_rd_o    (mshr_line_rd),
      .mshr_line_rd_mshr_o(mshr_line_rd_mshr),
      .mshr_line_i       (mshr_line),
      .pin_set_o         (pin_set),
      .pin_ways_i        (pin_ways),
      .pin_holder_i      (pin_holder),
      .lock_line_o       (lock_line),
      .lock_hit_i        (lock_hit),
      .lock_idx_i        (lock_idx),
      .lock_victim_i     (lock_victim),
      .lock_closed_i     (lock_closed),
      .mshr_closed_i     (mshr_closed),
      .free_mshr_count_i (free_mshr_count),
      .free_wait_count_i (free_wait_count),
      .alloc_idx_i       (alloc_idx),
      .mshr_cmd_valid_o  (mshr_cmd_valid),
      .mshr_cmd_o        (mshr_cmd),
      .snp_pending_i     (snp_pending),
      .grant_free_idx_i  (grant_free_idx),
      .ack_free_i        (ack_free),
      .snoop_cmd_o       (snoop_cmd),
      .grant_wr_valid_o  (grant_wr_valid),
      .grant_wr_core_o   (grant_wr_core),
      .grant_wr_entry_o  (grant_wr_entry),
      .grant_wr_line_o   (grant_wr_line),
      .ram_valid_o       (ram_valid),
      .ram_write_o       (ram_write),
      .ram_set_o         (ram_set),
      .ram_way_o         (ram_way),
      .ram_wdata_o       (ram_wdata),
      .data_cmd_valid_o  (data_cmd_valid),
      .data_cmd_o        (data_cmd),
      .scrub_valid_i     (scrub_valid),
      .scrub_set_i       (scrub_set),
      .scrub_way_i       (scrub_way),
      .scrub_line_i      (scrub_line),
      .scrub_ready_o     (scrub_ready),
      .scrub_check_o     (scrub_check),
      .scrub_cancel_i    (scrub_cancel),
      .part_ways_i       (part_ways),
      .part_occ_o        (part_occ),
      .miss_valid_o      (miss_valid_o),
      .miss_part_o       (miss_part_o),
      .retry_valid_o     (retry_valid_o),
      .retry_part_o      (retry_part_o),
      .retry_src_o       (retry_src),
      .part_admit_i      (part_admit),
      .token_ok_i        (token_ok_i),
      .retry_gate_i      (retry_gate),
      .wait_hold_i       (wait_hold),
      .rsv_mshr_count_i  (rsv_mshr_count),
      .rsv_wait_count_i  (rsv_wait_count),
      .credit_valid_i    (credit_valid),
      .credit_part_i     (credit_part),
      .credit_src_i      (credit_src),
      .credit_ready_o    (credit_ready),
      .credit_requeue_o  (credit_requeue),
      .adm_s4_o          (adm_s4),
      .adm_s3_o          (adm_s3),
      .cmo_step_valid_i  (cmo_step_valid_i),
      .cmo_step_i        (cmo_step_i),
      .cmo_step_ready_o  (cmo_step_ready_o),
      .cmo_rsp_valid_o   (cmo_rsp_valid_o),
      .cmo_rsp_o         (cmo_rsp_o),
      .io_rsp_ok_o       (io_rsp_ok_o),
      .io_rsp_pop_i      (io_rsp_pop_i),
      .io_fetch_txn_o    (io_fetch_txn_o),
      .io_fetch_line_i   (io_fetch_line_i),
      .io_fetch_strb_i   (io_fetch_strb_i),
      .io_base_busy_i    (io_base_busy)
  );

  svl2_credit #(
      .Cfg(Cfg)
  ) u_credit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .retry_valid_i    (retry_valid_o),
      .retry_part_i     (retry_part_o),
      .retry_src_i      (retry_src),
      .adm_s4_i         (adm_s4),
      .adm_s3_i         (adm_s3),
      .free_mshr_count_i(free_mshr_count),
      .free_wait_count_i(free_wait_count),
      .requeue_i        (credit_requeue),
      .arb_admit_i      (arb_admit),
      .arb_token_ok_i   (arb_token_ok_i),
      .rsp_ok_i         (rsp_ok_o),
      .credit_valid_o   (credit_valid),
      .credit_part_o    (credit_part),
      .credit_src_o     (credit_src),
      .credit_ready_i   (credit_ready),
      .rsv_valid_o      (rsv_valid),
      .rsv_token_o      (rsv_token),
      .rsv_part_o       (rsv_part),
      .rsv_mshr_count_o (rsv_mshr_count),
      .rsv_wait_count_o (rsv_wait_count),
      .pending_o        (retry_pending),
      .gate_o           (retry_gate),
      .wait_hold_o      (wait_hold),
      .io_rsp_ok_i      (io_rsp_ok_o)
  );

  svl2_quota #(
      .Cfg(Cfg)
  ) u_quota (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .part_mshr_min_i(part_mshr_min_i),
      .part_mshr_max_i(part_mshr_max_i),
      .part_mshr_wr_i (part_mshr_wr_i),
      .adm_s4_i       (adm_s4),
      .adm_s3_i       (adm_s3),
      .entry_free_i   (entry_free),
      .rsv_valid_i    (rsv_valid),
      .rsv_part_i     (rsv_part),
      .admit_o        (part_admit),
      .arb_admit_o    (arb_admit)
  );

  assign adm_s4_o = adm_s4;
  assign adm_s3_o = adm_s3;
  assign rsv_valid_o = rsv_valid;
  assign rsv_token_o = rsv_token;
  assign rsv_part_o = rsv_part;
  assign retry_pending_o = retry_pending;

  svl2_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmd_valid_i           (mshr_cmd_valid),
      .cmd_i                 (mshr_cmd),
      .lock_line_i           (lock_line),
      .lock_hit_o            (lock_hit),
      .lock_idx_o            (lock_idx),
      .lock_victim_o         (lock_victim),
      .lock_closed_o         (lock_closed),
      .closed_o              (mshr_closed),
      .pin_set_i             (pin_set),
      .pin_ways_o            (pin_ways),
      .pin_holder_o          (pin_holder),
      .free_mshr_count_o     (free_mshr_count),
      .alloc_idx_o           (alloc_idx),
      .free_wait_count_o     (free_wait_count),
      .entry_free_o          (entry_free),
      .op_valid_o            (mshr_op_valid),
      .op_o                  (mshr_op),
      .op_ready_i            (mshr_op_ready),
      .grant_ok_i            (grant_ok_o),
      .rsp_ok_i              (rsp_ok_o),
      .pipe_set_valid_i      (stage_set_valid),
      .pipe_set_i            (stage_set),
      .victim_go_o           (victim_go),
      .victim_wbuf_o         (victim_wbuf),
      .req_done_valid_i      (req_done_valid),
      .req_done_mshr_i       (req_done_mshr),
      .req_done_keep_i       (req_done_keep),
      .req_done_dirty_i      (req_done_dirty),
      .victim_done_valid_i   (victim_done_valid),
      .victim_done_mshr_i    (victim_done_mshr),
      .victim_done_l1_dirty_i(victim_done_l1_dirty),
      .snp_data_valid_i      (snp_data_valid),
      .snp_data_mshr_i       (snp_data_mshr),
      .snp_data_i            (snp_data),
      .rd_req_valid_o        (rd_req_valid_o),
      .rd_req_mshr_o         (rd_req_mshr_o),
      .rd_req_line_o         (rd_req_line_o),
      .rd_req_ready_i        (rd_req_ready_i),
      .fill_valid_i          (fill_valid_i),
      .fill_mshr_i           (fill_mshr_i),
      .fill_beat_i           (fill_beat_i),
      .fill_data_i           (fill_data_i),
      .fill_err_i            (fill_err_i),
      .fill_poison_i         (fill_poison_i),
      .wbuf_req_valid_o      (wbuf_req_valid_o),
      .wbuf_req_line_o       (wbuf_req_line_o),
      .wbuf_req_part_o       (wbuf_req_part_o),
      .wbuf_req_cmo_o        (wbuf_req_cmo_o),
      .wbuf_gnt_valid_i      (wbuf_gnt_valid_i),
      .wbuf_gnt_idx_i        (wbuf_gnt_idx_i),
      .wbuf_l2_valid_i       (wbuf_l2_valid_o),
      .wbuf_l2_idx_i         (wbuf_l2_idx_o),
      .wbuf_done_valid_o     (wbuf_done_valid_o),
      .wbuf_done_idx_o       (wbuf_done_idx_o),
      .wbuf_done_dirty_o     (wbuf_done_dirty_o),
      .victim_keep_o         (victim_keep),
      .victim_cmo_o          (victim_cmo),
      .cmo_active_o          (cmo_active_o),
      .victim_wb_o           (cmo_victim_wb_o),
      .io_rsp_ok_i           (io_rsp_ok_o),
      .io_base_valid_i       (io_base_valid),
      .io_base_mshr_i        (io_base_mshr[MshrBits-1:0]),
      .io_base_line_i        (io_base_line),
      .line_rd_i             (mshr_line_rd),
      .line_rd_mshr_i        (mshr_line_rd_mshr),
      .line_o                (mshr_line),
      .snp_hold_o            (mshr_snp_hold),
      .io_base_busy_o        (io_base_busy)
  );

  svl2_snoop #(
      .Cfg      (Cfg),
      .BankIndex(Bank),
      .snp_t    (snp_t)
  ) u_snoop (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmd_i                 (snoop_cmd),
      .grant_wr_valid_i      (grant_wr_valid),
      .grant_wr_core_i       (grant_wr_core),
      .grant_wr_entry_i      (grant_wr_entry),
      .grant_wr_line_i       (grant_wr_line),
      .victim_go_i           (victim_go),
      .victim_wbuf_i         (victim_wbuf),
      .snp_valid_o           (snp_valid_o),
      .snp_o                 (snp_o),
      .snp_pop_i             (snp_pop_i),
      .snprsp_valid_i        (snprsp_valid_i),
      .snprsp_i              (snprsp_i),
      .snprsp_seen_o         (snprsp_seen_o),
      .ack_valid_i           (ack_valid_i),
      .ack_core_i            (ack_core_i),
      .ack_entry_i           (ack_entry_i),
      .ack_free_o            (ack_free),
      .grant_free_idx_o      (grant_free_idx),
      .snp_pending_o         (snp_pending),
      .req_done_valid_o      (req_done_valid),
      .req_done_mshr_o       (req_done_mshr),
      .req_done_keep_o       (req_done_keep),
      .req_done_dirty_o      (req_done_dirty),
      .victim_done_valid_o   (victim_done_valid),
      .victim_done_mshr_o    (victim_done_mshr),
      .victim_done_l1_dirty_o(victim_done_l1_dirty),
      .snp_data_valid_o      (snp_data_valid),
      .snp_data_mshr_o       (snp_data_mshr),
      .snp_data_o            (snp_data),
      .wbuf_snp_valid_o      (wbuf_snp_valid_o),
      .wbuf_snp_idx_o        (wbuf_snp_idx_o),
      .wbuf_snp_data_o       (wbuf_snp_data_o),
      .victim_keep_i         (victim_keep),
      .victim_cmo_i          (victim_cmo)
  );

  svl2_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ram_valid_i      (ram_valid),
      .ram_write_i      (ram_write),
      .ram_set_i        (ram_set),
      .ram_way_i        (ram_way),
      .ram_wdata_i      (ram_wdata),
      .cmd_valid_i      (data_cmd_valid),
      .cmd_i            (data_cmd),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_o            (rsp_o),
      .rsp_pop_i        (rsp_pop_i),
      .wbuf_next_o      (wbuf_l2_next),
      .wbuf_valid_o     (wbuf_l2_valid_o),
      .wbuf_idx_o       (data_wbuf_idx),
      .wbuf_line_o      (wbuf_l2_data_o),
      .scrub_valid_o    (scrub_valid),
      .scrub_ready_i    (scrub_ready),
      .scrub_set_o      (scrub_set),
      .scrub_way_o      (scrub_way),
      .scrub_line_o     (scrub_line),
      .scrub_check_i    (scrub_check),
      .scrub_cancel_o   (scrub_cancel),
      .corr_err_o       (corr_err_o),
      .scrub_drop_o     (scrub_drop_o),
      .err_valid_o      (err_valid_o),
      .err_line_o       (err_line_o),
      .ecc_inject_i     (ecc_inject_i),
      .ecc_inject_done_o(ecc_inject_done_o),
      .io_valid_o       (io_rsp_valid_o),
      .io_rsp_o         (io_rsp_o),
      .io_pop_i         (io_rsp_pop_i),
      .base_valid_o     (io_base_valid),
      .base_mshr_o      (io_base_mshr),
      .base_line_o      (io_base_line)
  );

  assign wbuf_l2_idx_o = data_wbuf_idx[WbufBits-1:0];

  // The port holds its dirty snoop responses for a cycle when this is set. The arrival term
  // keeps a second line of snoop data out of the cycle after one arrives, because the mshr
  // unit stages one line only; it is taken from the port's register to keep the path short.
  assign snprsp_hold_o = wbuf_l2_next || mshr_snp_hold || (snprsp_valid_i && snprsp_i.dirty);

endmodule
