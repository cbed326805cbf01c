module tb_credit
  import svl2_pkg::*;
#(
    parameter int unsigned CfgSel = 0
);

  localparam svl2_cfg_t Cfg = (CfgSel == 1) ? CfgFull : (CfgSel == 2) ? CfgFormal :
      (CfgSel == 3) ? CfgSmallIo : CfgSmall;
  localparam int Banks = Cfg.banks;
  localparam int Parts = Cfg.partitions;
  localparam int Cores = Cfg.cores;
  localparam int Mshrs = Cfg.mshrs;
  localparam int WaitEntries = Cfg.wait_entries;
  localparam int Wbufs = Cfg.wbufs;
  localparam int Requesters = RequesterCmo + 1;
  localparam int MshrBits = idx_bits(Cfg.mshrs);
  localparam int WbufBits = idx_bits(Cfg.wbufs);
  localparam int MshrCountBits = $clog2(Cfg.mshrs + 1);
  localparam int WaitCountBits = $clog2(Cfg.wait_entries + 1);

  // numbers of the specification
  localparam int PauseCycles = 2;
  localparam int AgeLimit = 32;
  localparam int OfferDepth = 2;
  localparam int Unit = 256;
  localparam int MaxTokens = 256;
  localparam int ResetBurst = 64;
  localparam logic [11:0] AddrPartMshr = 12'h120;
  localparam logic [11:0] AddrPartBw = 12'h140;
  localparam logic [11:0] AddrPartBwStall = 12'h1c0;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  int errors = 0;
  longint checks = 0;
  int cov[string];

  function automatic void fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  function automatic void covered(string name);
    if (cov.exists(name)) cov[name]++;
    else cov[name] = 1;
  endfunction

  // design under test: register file, per bank credit and quota units, token buckets

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;

  logic [NumParts-1:0][15:0] part_ways;
  part_id_t [Cfg.cores:0] port_part;
  logic [Cfg.cores:0][3:0] port_weight;
  logic failed_wr_clear;
  logic [NumParts-1:0][7:0] part_mshr_min;
  logic [NumParts-1:0][7:0] part_mshr_max;
  logic part_mshr_wr;
  logic [NumParts-1:0][8:0] part_bw_tokens;
  logic [NumParts-1:0][15:0] part_bw_burst;
  logic [NumParts-1:0] bw_stall;
  logic irq;

  svl2_adm_event_t [Banks-1:0] adm_s4;
  svl2_adm_hint_t [Banks-1:0] adm_s3;
  logic [Banks-1:0][Mshrs-1:0] release_pulse;
  logic [Banks-1:0][Mshrs-1:0] entry_free;
  logic [Banks-1:0] retry_valid;
  part_id_t [Banks-1:0] retry_part;
  requester_t [Banks-1:0] retry_src;
  logic [Banks-1:0][MshrCountBits-1:0] free_mshr;
  logic [Banks-1:0][WaitCountBits-1:0] free_wait;
  logic [Banks-1:0] requeue;
  logic [Banks-1:0][Cores-1:0] rsp_ok;
  logic [Banks-1:0] io_rsp_ok;
  logic [Banks-1:0] credit_ready;
  logic [Banks-1:0] wbuf_req_valid;
  part_id_t [Banks-1:0] wbuf_req_part;
  logic [Banks-1:0] wbuf_gnt_valid;
  logic [Banks-1:0][WbufBits-1:0] wbuf_gnt_idx;
  logic [Banks-1:0] wbuf_done_valid;
  logic [Banks-1:0][WbufBits-1:0] wbuf_done_idx;
  logic [Banks-1:0] wbuf_done_dirty;

  logic [Banks-1:0][Parts-1:0] admit;
  logic [Banks-1:0][Parts-1:0] arb_admit;
  logic [Banks-1:0] credit_valid;
  part_id_t [Banks-1:0] credit_part;
  requester_t [Banks-1:0] credit_src;
  logic [Banks-1:0] rsv_valid;
  logic [Banks-1:0] rsv_token;
  part_id_t [Banks-1:0] rsv_part;
  logic [Banks-1:0][MshrCountBits-1:0] rsv_mshr_count;
  logic [Banks-1:0][WaitCountBits-1:0] rsv_wait_count;
  logic [Banks-1:0][Parts-1:0] pending;
  logic [Banks-1:0][Parts-1:0] gate;
  logic [Banks-1:0] wait_hold;
  logic [Banks-1:0][Parts-1:0] token_ok;
  logic [Banks-1:0][Parts-1:0] arb_token_ok;

  svl2_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .apb_psel_i       (apb_psel),
      .apb_penable_i    (apb_penable),
      .apb_pwrite_i     (apb_pwrite),
      .apb_paddr_i      (apb_paddr),
      .apb_pwdata_i     (apb_pwdata),
      .apb_pready_o     (apb_pready),
      .apb_prdata_o     (apb_prdata),
      .apb_pslverr_o    (apb_pslverr),
      .part_ways_o      (part_ways),
      .port_part_o      (port_part),
      .port_weight_o    (port_weight),
      .failed_wr_clear_o(failed_wr_clear),
      .part_mshr_min_o  (part_mshr_min),
      .part_mshr_max_o  (part_mshr_max),
      .part_mshr_wr_o   (part_mshr_wr),
      .part_bw_tokens_o (part_bw_tokens),
      .part_bw_burst_o  (part_bw_burst),
      .init_done_i      (1'b1),
      .part_occ_i       ('0),
      .miss_valid_i     ('0),
      .miss_part_i      ('0),
      .retry_valid_i    ('0),
      .retry_part_i     ('0),
      .corr_err_i       ('0),
      .scrub_drop_i     ('0),
      .data_err_valid_i ('0),
      .data_err_line_i  ('0),
      .mem_err_valid_i  (1'b0),
      .mem_err_type_i   (ERR_NONE),
      .mem_err_line_i   ('0),
      .bw_stall_i       (bw_stall),
      .ecc_inject_o     (),
      .ecc_inject_done_i('0),
      .irq_o            (irq)
  );

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    svl2_quota #(
        .Cfg(Cfg)
    ) u_quota (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .part_mshr_min_i(part_mshr_min),
        .part_mshr_max_i(part_mshr_max),
        .part_mshr_wr_i (part_mshr_wr),
        .adm_s4_i       (adm_s4[b]),
        .adm_s3_i       (adm_s3[b]),
        .entry_free_i   (entry_free[b]),
        .rsv_valid_i    (rsv_valid[b]),
        .rsv_part_i     (rsv_part[b]),
        .admit_o        (admit[b]),
        .arb_admit_o    (arb_admit[b])
    );

    svl2_credit #(
        .Cfg(Cfg)
    ) u_credit (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .retry_valid_i    (retry_valid[b]),
        .retry_part_i     (retry_part[b]),
        .retry_src_i      (retry_src[b]),
        .adm_s4_i         (adm_s4[b]),
        .adm_s3_i         (adm_s3[b]),
        .free_mshr_count_i(free_mshr[b]),
        .free_wait_count_i(free_wait[b]),
        .requeue_i        (requeue[b]),
        .arb_admit_i      (arb_admit[b]),
        .arb_token_ok_i   (arb_token_ok[b]),
        .rsp_ok_i         (rsp_ok[b]),
        .credit_valid_o   (credit_valid[b]),
        .credit_part_o    (credit_part[b]),
        .credit_src_o     (credit_src[b]),
        .credit_ready_i   (credit_ready[b]),
        .rsv_valid_o      (rsv_valid[b]),
        .rsv_token_o      (rsv_token[b]),
        .rsv_part_o       (rsv_part[b]),
        .rsv_mshr_count_o (rsv_mshr_count[b]),
        .rsv_wait_count_o (rsv_wait_count[b]),
        .pending_o        (pending[b]),
        .gate_o           (gate[b]),
        .wait_hold_o      (wait_hold[b]),
        .io_rsp_ok_i      (io_rsp_ok[b])
    );
  end

  svl2_tokens #(
      .Cfg(Cfg)
  ) u_tokens (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .part_bw_tokens_i (part_bw_tokens),
      .part_bw_burst_i  (part_bw_burst),
      .bw_stall_o       (bw_stall),
      .adm_s4_i         (adm_s4),
      .adm_s3_i         (adm_s3),
      .rsv_valid_i      (rsv_valid),
      .rsv_token_i      (rsv_token),
      .rsv_part_i       (rsv_part),
      .pending_i        (pending),
      .wbuf_req_valid_i (wbuf_req_valid),
      .wbuf_req_part_i  (wbuf_req_part),
      .wbuf_gnt_valid_i (wbuf_gnt_valid),
      .wbuf_gnt_idx_i   (wbuf_gnt_idx),
      .wbuf_done_valid_i(wbuf_done_valid),
      .wbuf_done_idx_i  (wbuf_done_idx),
      .wbuf_done_dirty_i(wbuf_done_dirty),
      .token_ok_o       (token_ok),
      .arb_token_ok_o   (arb_token_ok)
  );

  // reference model of the specification

  // registers
  int min_r[NumParts];
  int max_r[NumParts];
  int tok_r[NumParts];
  int burst_r[NumParts];
  longint stall_cnt[NumParts];
  int pause;

  // per bank: MSHRs in use per partition (reservations included), charges per MSHR
  int use_m[Banks][Parts];
  bit charged[Banks][Mshrs];
  int chg_part[Banks][Mshrs];

  // per bank: pending retries, reservations, offers, round-robin state
  int pend[Banks][Parts][Requesters];
  int rsv_m[Banks];
  int rsv_w[Banks];
  int offer_part[Banks][$];
  int offer_src[Banks][$];
  int last_part[Banks];
  int last_src[Banks][Parts];
  bit hold_m[Banks];
  // cycles that a partition's retries have waited without a credit
  int age[Banks][Parts];

  // token buckets, in 1/256 of a line
  longint balance[Parts];
  bit prio;
  int wb_part[Banks][Wbufs];

  function automatic bit pend_any(int b, int p);
    for (int r = 0; r < Requesters; r++) if (pend[b][p][r] > 0) return 1;
    return 0;
  endfunction

  // a core and the io bridge need a free response slot of their own, the sequencer none
  function automatic bit slot_ok(int b, int r);
    if (r < Cores) return rsp_ok[b][r];
    if (r == RequesterIo) return io_rsp_ok[b];
    return 1;
  endfunction

  function automatic void model_reset();
    for (int p = 0; p < NumParts; p++) begin
      min_r[p] = 0;
      max_r[p] = Mshrs;
      tok_r[p] = MaxTokens;
      burst_r[p] = ResetBurst;
      stall_cnt[p] = 0;
    end
    pause = PauseCycles;
    for (int b = 0; b < Banks; b++) begin
      for (int p = 0; p < Parts; p++) begin
        use_m[b][p] = 0;
        age[b][p] = 0;
        last_src[b][p] = Requesters - 1;
        for (int r = 0; r < Requesters; r++) pend[b][p][r] = 0;
      end
      for (int m = 0; m < Mshrs; m++) begin
        charged[b][m]  = 0;
        chg_part[b][m] = 0;
      end
      for (int w = 0; w < Wbufs; w++) wb_part[b][w] = 0;
      rsv_m[b] = 0;
      rsv_w[b] = 0;
      offer_part[b].delete();
      offer_src[b].delete();
      last_part[b] = Parts - 1;
      hold_m[b] = 0;
    end
    for (int p = 0; p < Parts; p++) balance[p] = 0;
    prio = 0;
  endfunction

  // Admission of partition p, with extra MSHRs that operations of this cycle may take: each
  // counts as used by its partition and takes one from the free ones, and the unused minimums
  // are those of the registered use.
  function automatic bit admission(int b, int p, int extra[Parts]);
    int used_total = 0;
    int unused = 0;
    int extra_total = 0;
    int use_p;
    for (int q = 0; q < Parts; q++) begin
      used_total += use_m[b][q];
      if (use_m[b][q] < min_r[q]) unused += min_r[q] - use_m[b][q];
      extra_total += extra[q];
    end
    use_p = use_m[b][p] + extra[p];
    if (pause > 0) return 0;
    return (use_p < max_r[p]) && (use_p < min_r[p] || Mshrs - used_total - unused > extra_total);
  endfunction

  // a whole token for every taking of this cycle that is counted, and one more
  function automatic bit tokens_for(int p, int need);
    return balance[p] >= longint'(need) * Unit;
  endfunction

  // stimulus state: the tag pipe and the mshr unit around the units

  typedef enum int {
    OpNone,
    OpLock,
    OpHit,
    OpTxn,
    OpCredAlloc,
    OpCredWait,
    OpCredHit
  } op_kind_e;

  typedef struct {
    op_kind_e kind;
    bit fill;
    bit fresh;
    int part;
    int src;
  } op_t;

  typedef enum int {
    OutNone,
    OutAlloc,
    OutWait,
    OutRetry,
    OutHit
  } out_e;

  typedef struct {
    op_t  op;
    out_e out;
    int   mshr;
  } s4_t;

  op_t s3_op[Banks];
  s4_t s4_res[Banks];
  op_t entry_q[Banks][$];
  int entry_due[Banks][$];
  bit busy[Banks][Mshrs];
  op_t waiters[Banks][$];
  int wait_used[Banks];
  int wait_freeing[Banks];
  // the free counts show what s4 takes from the next cycle on
  int s4_mshr_taken[Banks];
  int s4_wait_taken[Banks];
  bit wb_out[Banks][Wbufs];

  // knobs
  int op_rate;
  int lock_pct;
  int hit_pct;
  int fill_pct;
  int release_pct;
  int dequeue_pct;
  int ready_pct;
  int rsp_ok_pct;
  int wb_pct;
  int src_max;
  int part_max;
  int cred_alloc_pct;
  int cred_wait_pct;
  int cred_fill_pct;
  bit traffic;
  bit rate_phase;

  // directed stimulus and what the design did, for the directed tests
  int inject_part[Banks][$];
  int inject_src[Banks][$];
  int pick_log[Banks][$];
  int pop_log_part[Banks][$];
  int pop_log_src[Banks][$];

  // counts of the rate phase: DUT takes seen on its outputs, and the model's own
  longint dut_takes[Parts];
  longint model_takes[Parts];

  // inputs of the next cycle
  svl2_adm_event_t [Banks-1:0] nx_s4;
  svl2_adm_hint_t [Banks-1:0] nx_s3;
  logic [Banks-1:0][Mshrs-1:0] nx_release;
  logic [Banks-1:0] nx_retry_valid;
  part_id_t [Banks-1:0] nx_retry_part;
  requester_t [Banks-1:0] nx_retry_src;
  logic [Banks-1:0] nx_requeue;
  logic [Banks-1:0][Cores-1:0] nx_rsp_ok;
  logic [Banks-1:0] nx_io_rsp_ok;
  logic [Banks-1:0] nx_ready;
  logic [Banks-1:0] nx_wb_req;
  part_id_t [Banks-1:0] nx_wb_part;
  logic [Banks-1:0][WbufBits-1:0] nx_wb_idx;
  logic [Banks-1:0] nx_wb_done;
  logic [Banks-1:0][WbufBits-1:0] nx_wb_done_idx;
  logic [Banks-1:0] nx_wb_dirty;

  // apb transfers, one at a time
  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
  } apb_t;

  apb_t apb_q[$];
  int apb_phase;
  // a PART_MSHR write completes after one wait state, every other access at once
  bit apb_done;
  int apb_waits;
  // counters as they were in the first cycle of the access phase
  longint stall_at_access[NumParts];
  apb_t apb_cur;
  logic [31:0] apb_last_rdata;
  bit apb_last_err;

  function automatic int free_mshrs(int b);
    int n = 0;
    for (int m = 0; m < Mshrs; m++) if (!busy[b][m]) n++;
    return n;
  endfunction

  function automatic op_kind_e credited_kind();
    int k = $urandom_range(99);
    return (k < cred_alloc_pct) ? OpCredAlloc : (k < cred_alloc_pct + cred_wait_pct) ? OpCredWait :
        OpCredHit;
  endfunction

  function automatic op_t no_op();
    op_t o;
    o.kind  = OpNone;
    o.fill  = 0;
    o.fresh = 0;
    o.part  = 0;
    o.src   = 0;
    return o;
  endfunction

  // one clock edge: check the outputs of the cycle that ends, then step the model

  task automatic step();
    int extra_s3[Banks][Parts];
    int extra_arb[Banks][Parts];
    int s4_take[Banks][Parts];
    int s3_fill[Banks][Parts];
    bit exp_admit[Banks][Parts];
    bit exp_arb_admit[Banks][Parts];
    bit exp_tok[Banks][Parts];
    bit exp_arb_tok[Banks][Parts];
    bit ready_p[Banks][Parts];
    bit pick[Banks];
    int pick_p[Banks];
    int pick_r[Banks];
    bit room_m[Banks];
    bit room_w[Banks];
    out_e s3_out[Banks];
    bit exp_stall[NumParts];

    // what s4 takes and s3 may take in this cycle
    for (int b = 0; b < Banks; b++) begin
      for (int p = 0; p < Parts; p++) begin
        extra_s3[b][p]  = 0;
        extra_arb[b][p] = 0;
        s4_take[b][p]   = 0;
        s3_fill[b][p]   = 0;
      end
      if (adm_s4[b].alloc && !adm_s4[b].credited) extra_s3[b][adm_s4[b].part]++;
      if (adm_s4[b].fill && !adm_s4[b].credited) s4_take[b][adm_s4[b].part]++;
      for (int p = 0; p < Parts; p++) extra_arb[b][p] = extra_s3[b][p];
      if (adm_s3[b].alloc) extra_arb[b][adm_s3[b].part]++;
      if (adm_s3[b].fill) s3_fill[b][adm_s3[b].part]++;
    end

    // admission and tokens
    for (int b = 0; b < Banks; b++) begin
      for (int p = 0; p < Parts; p++) begin
        int need_s3 = 1;
        int need_arb = 1;
        exp_admit[b][p] = admission(b, p, extra_s3[b]);
        exp_arb_admit[b][p] = admission(b, p, extra_arb[b]);
        for (int o = 0; o < Banks; o++) begin
          need_s3 += s4_take[o][p];
          need_arb += s4_take[o][p] + s3_fill[o][p];
          if (o != b && prio == (o != 0)) need_s3 += s3_fill[o][p];
          if (o != b && prio == (o != 0) && pend_any(o, p)) need_arb++;
        end
        exp_tok[b][p] = tokens_for(p, need_s3);
        exp_arb_tok[b][p] = tokens_for(p, need_arb);
        check(
            admit[b][p] == exp_admit[b][p], $sformatf(
            "bank %0d partition %0d admission %0d, expected %0d", b, p, admit[b][p], exp_admit[b][p]
            ));
        check(arb_admit[b][p] == exp_arb_admit[b][p], $sformatf(
              "bank %0d partition %0d arbiter admission %0d, expected %0d",
              b,
              p,
              arb_admit[b][p],
              exp_arb_admit[b][p]
              ));
        check(token_ok[b][p] == exp_tok[b][p], $sformatf(
              "bank %0d partition %0d token %0d, expected %0d (balance %0d need %0d)",
              b,
              p,
              token_ok[b][p],
              exp_tok[b][p],
              balance[p],
              need_s3
              ));
        check(arb_token_ok[b][p] == exp_arb_tok[b][p], $sformatf(
              "bank %0d partition %0d arbiter token %0d, expected %0d",
              b,
              p,
              arb_token_ok[b][p],
              exp_arb_tok[b][p]
              ));
        check(pending[b][p] == pend_any(b, p), $sformatf(
              "bank %0d partition %0d pending %0d", b, p, pending[b][p]));
        check(gate[b][p] == (age[b][p] == AgeLimit), $sformatf(
              "bank %0d partition %0d gate %0d after %0d cycles", b, p, gate[b][p], age[b][p]));
        if (gate[b][p]) covered("gate");
      end
    end

    // credit arbiter: partition round-robin, then requester round-robin
    for (int b = 0; b < Banks; b++) begin
      int mneed = rsv_m[b];
      int wneed = rsv_w[b];
      if (adm_s4[b].alloc && !adm_s4[b].credited) mneed++;
      if (adm_s3[b].alloc) mneed++;
      if (adm_s4[b].wait_entry && !adm_s4[b].credited) wneed++;
      if (adm_s3[b].wait_entry) wneed++;
      room_m[b] = int'(free_mshr[b]) > mneed;
      room_w[b] = int'(free_wait[b]) > wneed;
      pick[b]   = 0;
      pick_p[b] = 0;
      pick_r[b] = 0;
      for (int p = 0; p < Parts; p++) begin
        bit any_src = 0;
        for (int r = 0; r < Requesters; r++) begin
          if (pend[b][p][r] > 0 && slot_ok(b, r) && (exp_arb_tok[b][p] || r == RequesterCmo))
            any_src = 1;
        end
        ready_p[b][p] = any_src && exp_arb_admit[b][p] && room_m[b];
      end
      if (room_w[b] && offer_part[b].size() < OfferDepth) begin
        for (int k = 1; k <= Parts && !pick[b]; k++) begin
          int p = (last_part[b] + k) % Parts;
          if (ready_p[b][p]) begin
            pick[b]   = 1;
            pick_p[b] = p;
          end
        end
      end
      if (pick[b]) begin
        bit found = 0;
        for (int k = 1; k <= Requesters && !found; k++) begin
          int r = (last_src[b][pick_p[b]] + k) % Requesters;
          bit token = exp_arb_tok[b][pick_p[b]] || r == RequesterCmo;
          if (pend[b][pick_p[b]][r] > 0 && slot_ok(b, r) && token) begin
            found = 1;
            pick_r[b] = r;
          end
        end
      end
      check(rsv_valid[b] == pick[b], $sformatf(
            "bank %0d credit pick %0d, expected %0d", b, rsv_valid[b], pick[b]));
      check(rsv_token[b] == (pick[b] && pick_r[b] != RequesterCmo), $sformatf(
            "bank %0d credit token %0d, expected none for maintenance", b, rsv_token[b]));
      if (pick[b] && pick_r[b] == RequesterCmo && !exp_arb_tok[b][pick_p[b]])
        covered("maintenance_credit_without_token");
      if (pick[b] && rsv_valid[b]) begin
        check(int'(rsv_part[b]) == pick_p[b], $sformatf(
              "bank %0d credit for partition %0d, expected %0d", b, rsv_part[b], pick_p[b]));
      end
      check(int'(rsv_mshr_count[b]) == rsv_m[b] && int'(rsv_wait_count[b]) == rsv_w[b], $sformatf(
            "bank %0d reservations %0d/%0d, expected %0d/%0d",
            b,
            rsv_mshr_count[b],
            rsv_wait_count[b],
            rsv_m[b],
            rsv_w[b]
            ));
      check(wait_hold[b] == hold_m[b], $sformatf("bank %0d wait hold", b));
      check(credit_valid[b] == (offer_part[b].size() > 0), $sformatf("bank %0d offer valid", b));
      if (credit_valid[b] && offer_part[b].size() > 0) begin
        check(int'(credit_part[b]) == offer_part[b][0] && int'(credit_src[b]) == offer_src[b][0],
              $sformatf(
              "bank %0d offer %0d/%0d, expected %0d/%0d",
              b,
              credit_part[b],
              credit_src[b],
              offer_part[b][0],
              offer_src[b][0]
              ));
      end
      if (pick[b]) covered("credit");
      for (int p = 0; p < Parts; p++) if (!room_w[b] && ready_p[b][p]) covered("credit_wait_room");
      if (rsv_valid[b]) pick_log[b].push_back(int'(rsv_part[b]));
      if (credit_valid[b] && credit_ready[b]) begin
        pop_log_part[b].push_back(int'(credit_part[b]));
        pop_log_src[b].push_back(int'(credit_src[b]));
      end
    end

    // stall counter
    for (int p = 0; p < NumParts; p++) begin
      bit any = 0;
      if (p < Parts) for (int b = 0; b < Banks; b++) any |= pend_any(b, p);
      exp_stall[p] = any && p < Parts && balance[p] < Unit;
      check(bw_stall[p] == exp_stall[p], $sformatf("partition %0d stall", p));
      if (exp_stall[p]) covered("stall");
    end

    // the stand-in tag pipe decides the op in s3 from the outputs it sees
    for (int b = 0; b < Banks; b++) begin
      op_t o = s3_op[b];
      bit gated = o.fresh && gate[b][o.part];
      bit mshr_ok = int'(free_mshr[b]) > int'(rsv_mshr_count[b]) +
          ((adm_s4[b].alloc && !adm_s4[b].credited) ? 1 : 0);
      bit wait_ok = int'(free_wait[b]) > int'(rsv_wait_count[b]) +
          ((adm_s4[b].wait_entry && !adm_s4[b].credited) ? 1 : 0);
      bit model_take = 0;
      s3_out[b] = OutNone;
      case (o.kind)
        OpLock: s3_out[b] = (wait_ok && !gated && !(o.fresh && wait_hold[b])) ? OutWait : OutRetry;
        OpHit: s3_out[b] = OutHit;
        OpTxn: begin
          s3_out[b] = (admit[b][o.part] && mshr_ok && (!o.fill || token_ok[b][o.part]) && !gated) ?
              OutAlloc : OutRetry;
          model_take = exp_admit[b][o.part] && mshr_ok && o.fill && exp_tok[b][o.part] && !gated;
        end
        OpCredAlloc: s3_out[b] = OutAlloc;
        OpCredWait: s3_out[b] = OutWait;
        OpCredHit: s3_out[b] = OutHit;
        default: ;
      endcase
      if (s3_out[b] == OutAlloc && !(o.kind == OpCredAlloc) && o.fill) dut_takes[o.part]++;
      if (model_take) model_takes[o.part]++;
      if (s3_out[b] == OutRetry) covered(gated ? "retry_gated" : "retry");
      if (rsv_valid[b] && rsv_token[b]) dut_takes[rsv_part[b]]++;
      if (pick[b] && pick_r[b] != RequesterCmo) model_takes[pick_p[b]]++;
    end

    // apb access phase
    apb_done = 0;
    if (apb_phase == 2) begin
      bit mshr_write = apb_cur.write && apb_cur.addr >= AddrPartMshr &&
          apb_cur.addr < AddrPartMshr + 32;
      // reads and PART_MSHR writes have one wait state, other writes none
      bit one_wait = mshr_write || !apb_cur.write;
      if (apb_waits == 0) stall_at_access = stall_cnt;
      check(apb_pready == (!one_wait || apb_waits == 1), $sformatf(
            "access to %h: PREADY %0d after %0d wait states", apb_cur.addr, apb_pready, apb_waits));
      apb_done = apb_pready;
      if (!apb_pready) apb_waits++;
      if (mshr_write && apb_done) covered("mshr_write_wait");
    end
    if (apb_done) begin
      int idx = (int'(apb_cur.addr) >> 2) & 7;
      bit ok;
      logic [31:0] exp_rd = '0;
      bit is_mshr = apb_cur.addr >= AddrPartMshr && apb_cur.addr < AddrPartMshr + 32;
      bit is_bw = apb_cur.addr >= AddrPartBw && apb_cur.addr < AddrPartBw + 32;
      bit is_stall = apb_cur.addr >= AddrPartBwStall && apb_cur.addr < AddrPartBwStall + 32;
      if (apb_cur.write) begin
        ok = 0;
        if (is_mshr) begin
          int mn = int'(apb_cur.data[7:0]);
          int mx = int'(apb_cur.data[15:8]);
          int sum = mn;
          for (int q = 0; q < NumParts; q++) if (q != idx) sum += min_r[q];
          ok = (mn <= mx) && (mx != 0) && (mx <= Mshrs) && (sum <= Mshrs - 1);
          covered(ok ? "mshr_write_ok" : "mshr_write_refused");
        end else if (is_bw) begin
          ok = (int'(apb_cur.data[8:0]) <= MaxTokens) && (apb_cur.data[31:16] != 0);
          covered(ok ? "bw_write_ok" : "bw_write_refused");
        end
        check(apb_pslverr == !ok, $sformatf(
              "write %h to %h: PSLVERR %0d, expected %0d",
              apb_cur.data,
              apb_cur.addr,
              apb_pslverr,
              !ok
              ));
      end else begin
        if (is_mshr) exp_rd = {16'b0, 8'(max_r[idx]), 8'(min_r[idx])};
        if (is_bw) exp_rd = {16'(burst_r[idx]), 7'b0, 9'(tok_r[idx])};
        if (is_stall) exp_rd = 32'(stall_at_access[idx]);
        check(!apb_pslverr && apb_prdata == exp_rd, $sformatf(
              "read of %h: %h (PSLVERR %0d), expected %h",
              apb_cur.addr,
              apb_prdata,
              apb_pslverr,
              exp_rd
              ));
        if (is_stall && exp_rd != 0) covered("stall_read");
      end
    end

    // model state after this edge: stall counts, reservations, use, tokens, pending
    for (int p = 0; p < NumParts; p++) stall_cnt[p] += exp_stall[p];

    for (int p = 0; p < Parts; p++) begin
      longint sum = balance[p] + tok_r[p];
      longint cap = longint'(burst_r[p]) * Unit;
      for (int b = 0; b < Banks; b++) begin
        sum -= longint'(s4_take[b][p]) * Unit;
        if (pick[b] && pick_p[b] == p && pick_r[b] != RequesterCmo) sum -= Unit;
        if (adm_s4[b].credited && !adm_s4[b].fill && !adm_s4[b].wait_entry &&
            !adm_s4[b].no_token && int'(adm_s4[b].part) == p)
          sum += Unit;
        if (wbuf_done_valid[b] && wbuf_done_dirty[b] && wb_part[b][wbuf_done_idx[b]] == p) begin
          sum -= Unit;
          covered("writeback_charge");
        end
      end
      if (sum > cap) sum = cap;
      if (sum < -cap) sum = -cap;
      if (sum < 0 && balance[p] >= 0) covered("balance_below_zero");
      balance[p] = sum;
    end
    prio = !prio;

    for (int b = 0; b < Banks; b++) begin
      // mshr use
      if ((adm_s4[b].alloc || adm_s4[b].takeover) && !adm_s4[b].credited)
        use_m[b][adm_s4[b].part]++;
      if (adm_s4[b].credited && !adm_s4[b].alloc && !adm_s4[b].takeover && !adm_s4[b].wait_entry)
        use_m[b][adm_s4[b].part]--;
      for (int m = 0; m < Mshrs; m++) begin
        if (release_pulse[b][m] && charged[b][m]) begin
          use_m[b][chg_part[b][m]]--;
          charged[b][m] = 0;
        end
      end
      if (adm_s4[b].alloc || adm_s4[b].takeover) begin
        charged[b][adm_s4[b].mshr]  = 1;
        chg_part[b][adm_s4[b].mshr] = adm_s4[b].part;
      end
      if (pick[b]) use_m[b][pick_p[b]]++;

      // reservations and wait hold
      if (pick[b]) begin
        rsv_m[b]++;
        rsv_w[b]++;
      end
      if (adm_s4[b].credited) begin
        rsv_w[b]--;
        if (!adm_s4[b].wait_entry) rsv_m[b]--;
      end
      if (requeue[b]) rsv_w[b]++;
      hold_m[b] = 0;
      for (int p = 0; p < Parts; p++) if (ready_p[b][p] && !room_w[b]) hold_m[b] = 1;

      // ageing of the retries, then pending retries and offers
      for (int p = 0; p < Parts; p++) begin
        if (!pend_any(b, p) || (pick[b] && pick_p[b] == p)) age[b][p] = 0;
        else if (age[b][p] < AgeLimit) age[b][p]++;
      end
      if (retry_valid[b]) pend[b][retry_part[b]][retry_src[b]]++;
      if (pick[b]) begin
        pend[b][pick_p[b]][pick_r[b]]--;
        last_part[b] = pick_p[b];
        last_src[b][pick_p[b]] = pick_r[b];
      end
      if (credit_ready[b] && offer_part[b].size() > 0) begin
        op_t o = no_op();
        o.part = offer_part[b].pop_front();
        o.src  = offer_src[b].pop_front();
        o.kind = credited_kind();
        // a maintenance step never reads memory
        o.fill = (o.src != RequesterCmo) && ($urandom_range(99) < cred_fill_pct);
        entry_q[b].push_back(o);
        entry_due[b].push_back(int'(cycle) + $urandom_range(12, 2));
      end
      if (pick[b]) begin
        offer_part[b].push_back(pick_p[b]);
        offer_src[b].push_back(pick_r[b]);
      end

      // write-back buffers
      if (wbuf_req_valid[b] && wbuf_gnt_valid[b]) wb_part[b][wbuf_gnt_idx[b]] = wbuf_req_part[b];
    end

    if (pause > 0) pause--;
    if (apb_done && apb_cur.write && !apb_pslverr) begin
      int idx = (int'(apb_cur.addr) >> 2) & 7;
      if (apb_cur.addr >= AddrPartMshr && apb_cur.addr < AddrPartMshr + 32) begin
        min_r[idx] = int'(apb_cur.data[7:0]);
        max_r[idx] = int'(apb_cur.data[15:8]);
        pause = PauseCycles;
      end else if (apb_cur.addr >= AddrPartBw && apb_cur.addr < AddrPartBw + 32) begin
        tok_r[idx]   = int'(apb_cur.data[8:0]);
        burst_r[idx] = int'(apb_cur.data[31:16]);
      end
    end
    if (apb_done) begin
      apb_last_rdata = apb_prdata;
      apb_last_err   = apb_pslverr;
    end

    stimulus(s3_out);
  endtask

  // the mshr unit and the tag pipe around the units, and the next inputs

  task automatic stimulus(out_e s3_out[Banks]);
    for (int b = 0; b < Banks; b++) begin
      svl2_adm_event_t e = '0;
      svl2_adm_hint_t h = '0;
      op_t o;
      nx_release[b] = '0;
      nx_retry_valid[b] = 0;
      nx_retry_part[b] = '0;
      nx_retry_src[b] = '0;
      nx_requeue[b] = 0;

      // the op of s3 moves to s4 with its outcome
      s4_res[b].op = s3_op[b];
      s4_res[b].out = s3_out[b];
      s4_res[b].mshr = 0;
      s4_mshr_taken[b] = 0;
      s4_wait_taken[b] = 0;
      o = s3_op[b];
      e.part = part_id_t'(o.part);
      e.credited = o.kind inside {OpCredAlloc, OpCredWait, OpCredHit};
      e.no_token = e.credited && o.src == RequesterCmo;
      case (s3_out[b])
        OutAlloc: begin
          int m = 0;
          while (busy[b][m]) m++;
          busy[b][m] = 1;
          s4_mshr_taken[b] = 1;
          e.alloc = 1;
          e.fill = o.fill;
          e.mshr = MaxMshrIdBits'(m);
          if (e.credited) covered("credited_alloc");
        end
        OutWait: begin
          e.wait_entry = 1;
          wait_used[b]++;
          s4_wait_taken[b] = 1;
          waiters[b].push_back(o);
          if (e.credited) covered("credited_wait");
        end
        // the rate phase drops a refused miss, so that only the bucket limits the takes
        OutRetry:
        if (!rate_phase) begin
          nx_retry_valid[b] = 1;
          nx_retry_part[b]  = part_id_t'(o.part);
          nx_retry_src[b]   = requester_t'(o.src);
        end
        default: ;
      endcase
      if (s3_out[b] == OutNone) e = '0;
      nx_s4[b] = e;
      if (!nx_retry_valid[b] && inject_part[b].size() > 0) begin
        nx_retry_valid[b] = 1;
        nx_retry_part[b]  = part_id_t'(inject_part[b].pop_front());
        nx_retry_src[b]   = requester_t'(inject_src[b].pop_front());
      end

      // mshrs finish
      for (int m = 0; m < Mshrs; m++) begin
        if (busy[b][m] && !(e.alloc && int'(e.mshr) == m) && $urandom_range(99) < release_pct) begin
          busy[b][m] = 0;
          nx_release[b][m] = 1;
        end
      end

      // a waiter leaves the wait pool; a credited one reserves its entry again
      wait_used[b] -= wait_freeing[b];
      wait_freeing[b] = 0;
      if (waiters[b].size() > 0 && $urandom_range(99) < dequeue_pct) begin
        op_t w = waiters[b].pop_front();
        wait_freeing[b] = 1;
        if (w.kind == OpCredWait) begin
          nx_requeue[b] = 1;
          w.kind = credited_kind();
          w.fill = (w.src != RequesterCmo) && ($urandom_range(99) < cred_fill_pct);
          covered("requeue");
        end else begin
          w.fresh = 0;
          w.kind  = ($urandom_range(2) == 0) ? OpLock : OpTxn;
        end
        entry_q[b].push_front(w);
        entry_due[b].push_front(int'(cycle) + 2);
      end

      // next op of s3: a resend or a replay that is due, else new traffic
      o = no_op();
      if (entry_q[b].size() > 0 && entry_due[b][0] <= int'(cycle)) begin
        o = entry_q[b].pop_front();
        void'(entry_due[b].pop_front());
      end else if (traffic && $urandom_range(99) < op_rate) begin
        int k = $urandom_range(99);
        o.fresh = 1;
        o.part  = $urandom_range(part_max);
        o.src   = $urandom_range(src_max);
        if (o.src >= Cores) o.src = RequesterIo + (o.src - Cores) % 2;
        o.kind = (k < lock_pct) ? OpLock : (k < lock_pct + hit_pct) ? OpHit : OpTxn;
        o.fill = ($urandom_range(99) < fill_pct);
      end
      // a requester has at most as many requests outstanding as it has transaction IDs
      if (o.fresh) begin
        int outstanding = 0;
        for (int p = 0; p < Parts; p++) outstanding += pend[b][p][o.src];
        if (outstanding >= 48) o = no_op();
      end
      // the rate phase sends a miss of a partition that has a token, round-robin over the
      // partitions of the bank
      if (rate_phase && o.kind == OpNone) begin
        for (int k = 0; k < Parts && o.kind == OpNone; k++) begin
          int p = (int'(cycle) + k) % Parts;
          if (p % Banks == b && token_ok[b][p]) begin
            o.fresh = 1;
            o.kind  = OpTxn;
            o.fill  = 1;
            o.part  = p;
            o.src   = $urandom_range(Cores - 1);
          end
        end
      end
      s3_op[b] = o;
      if (o.kind inside {OpLock, OpHit, OpTxn} && !(o.fresh && age[b][o.part] == AgeLimit)) begin
        h.alloc = 1;
        h.wait_entry = !(o.fresh && hold_m[b]);
        h.fill = (o.kind != OpHit) && o.fill;
        h.part = part_id_t'(o.part);
      end
      nx_s3[b] = h;

      // response slots, credit passes taken
      for (int c = 0; c < Cores; c++) nx_rsp_ok[b][c] = ($urandom_range(99) < rsp_ok_pct);
      // only a build with the io slave has the bridge's response slot
      nx_io_rsp_ok[b] = (Cfg.io_enable == 0) || ($urandom_range(99) < rsp_ok_pct);
      nx_ready[b] = (offer_part[b].size() > 0) && ($urandom_range(99) < ready_pct);

      // write-back buffers
      nx_wb_req[b] = 0;
      nx_wb_done[b] = 0;
      nx_wb_part[b] = '0;
      nx_wb_idx[b] = '0;
      nx_wb_done_idx[b] = '0;
      nx_wb_dirty[b] = 0;
      if ($urandom_range(99) < wb_pct) begin
        int w = $urandom_range(Wbufs - 1);
        if (!wb_out[b][w]) begin
          wb_out[b][w]  = 1;
          nx_wb_req[b]  = 1;
          nx_wb_idx[b]  = WbufBits'(w);
          nx_wb_part[b] = part_id_t'($urandom_range(Parts - 1));
        end else begin
          wb_out[b][w] = 0;
          nx_wb_done[b] = 1;
          nx_wb_done_idx[b] = WbufBits'(w);
          nx_wb_dirty[b] = $urandom_range(1);
        end
      end
    end
  endtask

  always @(negedge clk) begin
    adm_s4 <= nx_s4;
    adm_s3 <= nx_s3;
    release_pulse <= nx_release;
    for (int b = 0; b < Banks; b++) begin
      for (int m = 0; m < Mshrs; m++) entry_free[b][m] <= !busy[b][m];
    end
    retry_valid <= nx_retry_valid;
    retry_part <= nx_retry_part;
    retry_src <= nx_retry_src;
    requeue <= nx_requeue;
    rsp_ok <= nx_rsp_ok;
    io_rsp_ok <= nx_io_rsp_ok;
    credit_ready <= nx_ready;
    wbuf_req_valid <= nx_wb_req;
    wbuf_gnt_valid <= nx_wb_req;
    wbuf_req_part <= nx_wb_part;
    wbuf_gnt_idx <= nx_wb_idx;
    wbuf_done_valid <= nx_wb_done;
    wbuf_done_idx <= nx_wb_done_idx;
    wbuf_done_dirty <= nx_wb_dirty;
    for (int b = 0; b < Banks; b++) begin
      free_mshr[b] <= MshrCountBits'(free_mshrs(b) + s4_mshr_taken[b]);
      free_wait[b] <= WaitCountBits'(WaitEntries - wait_used[b] + s4_wait_taken[b]);
    end

    // apb: setup, access, idle
    case (apb_phase)
      0: begin
        if (apb_q.size() > 0 && rst_n) begin
          apb_cur   = apb_q.pop_front();
          apb_phase = 1;
          apb_waits = 0;
        end
      end
      1: apb_phase = 2;
      default: apb_phase = apb_done ? 0 : 2;
    endcase
    apb_psel <= (apb_phase != 0);
    apb_penable <= (apb_phase == 2);
    apb_pwrite <= apb_cur.write;
    apb_paddr <= apb_cur.addr;
    apb_pwdata <= apb_cur.data;
  end

  always @(posedge clk) begin
    if (rst_n) step();
    cycle++;
  end

  // tests

  function automatic void reset_stimulus();
    for (int b = 0; b < Banks; b++) begin
      nx_s4[b] = '0;
      nx_s3[b] = '0;
      nx_release[b] = '0;
      nx_retry_valid[b] = 0;
      nx_retry_part[b] = '0;
      nx_retry_src[b] = '0;
      nx_requeue[b] = 0;
      nx_rsp_ok[b] = '1;
      nx_io_rsp_ok[b] = 1;
      nx_ready[b] = 0;
      nx_wb_req[b] = 0;
      nx_wb_part[b] = '0;
      nx_wb_idx[b] = '0;
      nx_wb_done[b] = 0;
      nx_wb_done_idx[b] = '0;
      nx_wb_dirty[b] = 0;
      s3_op[b] = no_op();
      inject_part[b].delete();
      inject_src[b].delete();
      pick_log[b].delete();
      pop_log_part[b].delete();
      pop_log_src[b].delete();
      entry_q[b].delete();
      entry_due[b].delete();
      waiters[b].delete();
      wait_used[b] = 0;
      wait_freeing[b] = 0;
      s4_mshr_taken[b] = 0;
      s4_wait_taken[b] = 0;
      for (int m = 0; m < Mshrs; m++) busy[b][m] = 0;
      for (int w = 0; w < Wbufs; w++) wb_out[b][w] = 0;
    end
    for (int p = 0; p < Parts; p++) begin
      dut_takes[p]   = 0;
      model_takes[p] = 0;
    end
    traffic = 0;
    rate_phase = 0;
    apb_q.delete();
    apb_phase = 0;
    apb_cur   = '{write: 0, addr: '0, data: '0};
  endfunction

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic apb_wait();
    while (apb_q.size() > 0 || apb_phase != 0) @(negedge clk);
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    apb_q.push_back('{write: 1, addr: addr, data: data});
    apb_wait();
  endtask

  task automatic apb_read(logic [11:0] addr);
    apb_q.push_back('{write: 0, addr: addr, data: '0});
    apb_wait();
  endtask

  function automatic logic [31:0] mshr_value(int mn, int mx);
    return {16'b0, 8'(mx), 8'(mn)};
  endfunction

  function automatic logic [31:0] bw_value(int tokens, int burst);
    return {16'(burst), 7'b0, 9'(tokens)};
  endfunction

  task automatic quiet_knobs();
    op_rate = 0;
    lock_pct = 0;
    hit_pct = 0;
    fill_pct = 0;
    release_pct = 0;
    dequeue_pct = 20;
    ready_pct = 100;
    rsp_ok_pct = 100;
    wb_pct = 0;
    src_max = Cores - 1;
    part_max = Parts - 1;
    cred_alloc_pct = 40;
    cred_wait_pct = 20;
    cred_fill_pct = 50;
    traffic = 0;
    rate_phase = 0;
  endtask

  task automatic inject_retry(int b, int part, int src);
    inject_part[b].push_back(part);
    inject_src[b].push_back(src);
  endtask

  task automatic inject_op(int b, op_kind_e kind, int part, bit fill);
    op_t o = no_op();
    o.kind  = kind;
    o.fresh = 1;
    o.part  = part;
    o.fill  = fill;
    entry_q[b].push_back(o);
    entry_due[b].push_back(int'(cycle));
  endtask

  function automatic int picks_of(int b, int part);
    int n = 0;
    foreach (pick_log[b][i]) if (pick_log[b][i] == part) n++;
    return n;
  endfunction

  // let everything in flight finish: releases and resends, no new traffic
  task automatic drain();
    bit busy_any;
    quiet_knobs();
    release_pct = 30;
    dequeue_pct = 50;
    for (int n = 0; n < 2000; n++) begin
      @(negedge clk);
      busy_any = 0;
      for (int b = 0; b < Banks; b++) begin
        busy_any |= (entry_q[b].size() > 0) || (waiters[b].size() > 0) ||
            (offer_part[b].size() > 0) || (s3_op[b].kind != OpNone);
        for (int p = 0; p < Parts; p++) busy_any |= pend_any(b, p);
        for (int m = 0; m < Mshrs; m++) busy_any |= busy[b][m];
      end
      if (!busy_any) break;
    end
    check(!busy_any, "drain: retries or operations left over");
    release_pct = 0;
    idle(4);
  endtask

  // registers: reset values and the refused writes of the register map
  task automatic test_registers();
    for (int p = 0; p < NumParts; p++) begin
      apb_read(AddrPartMshr + 12'(4 * p));
      apb_read(AddrPartBw + 12'(4 * p));
      apb_read(AddrPartBwStall + 12'(4 * p));
    end
    // limits of one partition
    apb_write(AddrPartMshr, mshr_value(2, 1));
    apb_write(AddrPartMshr, mshr_value(0, 0));
    apb_write(AddrPartMshr, mshr_value(0, Mshrs + 1));
    apb_write(AddrPartMshr, mshr_value(1, Mshrs));
    apb_write(AddrPartMshr, mshr_value(Mshrs, Mshrs));
    // the minimums leave one mshr unreserved
    apb_write(AddrPartMshr + 4, mshr_value(Mshrs - 1, Mshrs));
    apb_write(AddrPartMshr + 4, mshr_value(Mshrs - 2, Mshrs));
    apb_write(AddrPartMshr + 8, mshr_value(1, 1));
    apb_write(AddrPartMshr + 8, mshr_value(0, 1));
    for (int p = 0; p < NumParts; p++) apb_read(AddrPartMshr + 12'(4 * p));
    // token rates and bursts
    apb_write(AddrPartBw, bw_value(257, 4));
    apb_write(AddrPartBw, bw_value(256, 0));
    apb_write(AddrPartBw, bw_value(0, 1));
    apb_write(AddrPartBw, {16'hffff, 7'h7f, 9'd256});
    apb_write(AddrPartBwStall, 32'h1);
    for (int p = 0; p < NumParts; p++) apb_read(AddrPartBw + 12'(4 * p));
    // random values
    for (int n = 0; n < 60; n++) begin
      int p = $urandom_range(NumParts - 1);
      apb_write(AddrPartMshr + 12'(4 * p), mshr_value(
                $urandom_range(Mshrs / 2 + 1), $urandom_range(Mshrs + 1)));
      apb_write(AddrPartBw + 12'(4 * p), bw_value($urandom_range(300), $urandom_range(3)));
      apb_read(AddrPartMshr + 12'(4 * p));
      apb_read(AddrPartBw + 12'(4 * p));
    end
    for (int p = 0; p < NumParts; p++) begin
      apb_write(AddrPartMshr + 12'(4 * p), mshr_value(0, Mshrs));
      apb_write(AddrPartBw + 12'(4 * p), bw_value(MaxTokens, ResetBurst));
    end
  endtask

  // credits go round-robin over partitions, then over the requesters of each
  task automatic test_round_robin();
    int srcs[$];
    int rounds = 3;
    int total;
    drain();
    for (int r = 0; r < Cores && r < 2; r++) srcs.push_back(r);
    srcs.push_back(RequesterIo);
    srcs.push_back(RequesterCmo);
    total = rounds * Parts * srcs.size();
    cred_alloc_pct = 0;
    cred_wait_pct = 0;
    // a full wait pool holds every credit back until all the retries are in
    wait_used[0] = WaitEntries;
    for (int k = 0; k < rounds; k++) begin
      for (int p = 0; p < Parts; p++) foreach (srcs[i]) inject_retry(0, p, srcs[i]);
    end
    while (inject_part[0].size() > 0) @(negedge clk);
    idle(2);
    check(pick_log[0].size() == 0, "round-robin: credit while the wait pool is full");
    pick_log[0].delete();
    pop_log_part[0].delete();
    pop_log_src[0].delete();
    wait_used[0] = 0;
    for (int n = 0; n < 100 * total && pop_log_part[0].size() < total; n++) @(negedge clk);
    check(pop_log_part[0].size() == total, $sformatf(
          "round-robin: %0d credits, expected %0d", pop_log_part[0].size(), total));
    for (int i = 0; i < pop_log_part[0].size(); i++) begin
      int round = i / Parts;
      check(pop_log_part[0][i] == i % Parts && pop_log_src[0][i] == srcs[round%srcs.size()],
            $sformatf(
            "round-robin: credit %0d went to %0d/%0d, expected %0d/%0d",
            i,
            pop_log_part[0][i],
            pop_log_src[0][i],
            i % Parts,
            srcs[round%srcs.size()]
            ));
    end
    covered("round_robin_order");
    drain();
  endtask

  // no credit while the partition cannot be admitted, then one once it can
  task automatic test_blocked_partition();
    int p_full = 1 % Parts;
    int p_other = (Parts > 2) ? 2 : 0;
    int p_tok = (Parts > 3) ? 3 : 0;
    drain();
    cred_alloc_pct = 0;
    cred_wait_pct  = 0;
    apb_write(AddrPartMshr + 12'(4 * p_full), mshr_value(0, 1));
    idle(4);
    // the partition takes its one mshr
    inject_op(0, OpTxn, p_full, 0);
    idle(4);
    check(use_m[0][p_full] == 1, "blocked partition holds its mshr");
    pick_log[0].delete();
    inject_retry(0, p_full, RequesterIo);
    inject_retry(0, p_other, RequesterIo);
    idle(60);
    check(picks_of(0, p_full) == 0, "credit to a partition at its ceiling");
    check(picks_of(0, p_other) == 1, "credit to the admissible partition");
    // the mshr frees and the credit follows
    release_pct = 100;
    idle(20);
    check(picks_of(0, p_full) == 1, "credit once the ceiling allows it");
    covered("ceiling_no_credit");
    drain();
    apb_write(AddrPartMshr + 12'(4 * p_full), mshr_value(0, Mshrs));

    // a partition without tokens gets no credit until its rate is raised
    apb_write(AddrPartBw + 12'(4 * p_tok), bw_value(0, 1));
    cred_alloc_pct = 100;
    cred_fill_pct = 100;
    release_pct = 50;
    for (int n = 0; n < 8; n++) inject_retry(0, p_tok, RequesterIo);
    idle(100);
    check(pend_any(0, p_tok) && balance[p_tok] < Unit, "tokens of the partition run out");
    pick_log[0].delete();
    idle(100);
    check(picks_of(0, p_tok) == 0, "credit to a partition without a token");
    covered("no_token_no_credit");
    // a maintenance retry needs no token and gets its credit all the same
    for (int n = 0; n < 4; n++) inject_retry(0, p_tok, RequesterCmo);
    idle(100);
    check(picks_of(0, p_tok) == 4, $sformatf(
          "%0d credits to maintenance retries without a token, expected 4", picks_of(0, p_tok)));
    check(balance[p_tok] < Unit, "maintenance credits gave the partition a token");
    apb_read(AddrPartBwStall + 12'(4 * p_tok));
    apb_write(AddrPartBw + 12'(4 * p_tok), bw_value(64, 2));
    drain();
    apb_read(AddrPartBwStall + 12'(4 * p_tok));
    apb_write(AddrPartBw + 12'(4 * p_tok), bw_value(MaxTokens, ResetBurst));
  endtask

  // a partition without a minimum still gets an mshr when the others reserve all but one
  task automatic test_unreserved_mshr();
    int p_min = 0;
    int p_free = Parts - 1;
    drain();
    apb_write(AddrPartMshr + 12'(4 * p_min), mshr_value(Mshrs - 1, Mshrs));
    idle(4);
    check(admit[0][p_free] && admit[0][p_min], "minimums leave one mshr to the others");
    inject_op(0, OpTxn, p_free, 0);
    idle(4);
    check(use_m[0][p_free] == 1, "partition without a minimum allocates");
    check(!admit[0][p_free] && admit[0][p_min], "the minimum of the other partition is kept");
    covered("unreserved_mshr");
    drain();
    apb_write(AddrPartMshr + 12'(4 * p_min), mshr_value(0, Mshrs));
  endtask

  // random traffic with register writes in the middle of it
  task automatic test_random(int cycles);
    drain();
    op_rate = 60;
    lock_pct = 20;
    hit_pct = 15;
    fill_pct = 70;
    release_pct = 6;
    dequeue_pct = 15;
    ready_pct = 70;
    rsp_ok_pct = 85;
    wb_pct = 5;
    src_max = Cores + 1;
    part_max = (Parts > 3) ? 3 : Parts - 1;
    traffic = 1;
    for (int n = 0; n < cycles; n += 40) begin
      int p = $urandom_range(Parts - 1);
      if ($urandom_range(3) == 0) begin
        apb_write(AddrPartMshr + 12'(4 * p), mshr_value(
                  $urandom_range(Mshrs / 2), $urandom_range(Mshrs, 1)));
      end else if ($urandom_range(2) == 0) begin
        apb_write(AddrPartBw + 12'(4 * p), bw_value($urandom_range(64), $urandom_range(8, 1)));
      end else begin
        apb_read(AddrPartBwStall + 12'(4 * p));
      end
      if ($urandom_range(7) == 0) part_max = $urandom_range(Parts - 1);
      if ($urandom_range(7) == 0) release_pct = $urandom_range(20, 2);
      idle(40);
    end
    for (int p = 0; p < NumParts; p++) apb_read(AddrPartBwStall + 12'(4 * p));
    for (int p = 0; p < NumParts; p++) begin
      apb_write(AddrPartMshr + 12'(4 * p), mshr_value(0, Mshrs));
      apb_write(AddrPartBw + 12'(4 * p), bw_value(MaxTokens, ResetBurst));
    end
    drain();
  endtask

  // token refill: takes over whole windows of 256 cycles, against the model and the rate
  task automatic test_rates();
    int rates[8] = '{48, 16, 1, 7, 30, 3, 0, 20};
    int bursts[8] = '{16, 4, 1, 200, 2, 1, 1, 8};
    int window = 256 * 8;
    drain();
    for (int p = 0; p < NumParts; p++) begin
      apb_write(AddrPartBw + 12'(4 * p), bw_value(rates[p], bursts[p]));
    end
    quiet_knobs();
    release_pct = 60;
    dequeue_pct = 60;
    ready_pct = 100;
    cred_alloc_pct = 100;
    cred_fill_pct = 100;
    src_max = Cores - 1;
    rate_phase = 1;
    // spend the bursts, then count
    idle(window);
    for (int w = 0; w < 3; w++) begin
      longint dut_start  [Parts];
      longint model_start[Parts];
      for (int p = 0; p < Parts; p++) begin
        dut_start[p]   = dut_takes[p];
        model_start[p] = model_takes[p];
      end
      idle(window);
      for (int p = 0; p < Parts; p++) begin
        longint dut_n = dut_takes[p] - dut_start[p];
        longint model_n = model_takes[p] - model_start[p];
        longint ideal = longint'(rates[p]) * window / 256;
        check(dut_n == model_n, $sformatf(
              "partition %0d window %0d: %0d lines, model %0d", p, w, dut_n, model_n));
        check(dut_n <= ideal + 1 && dut_n + 2 + ideal / 16 >= ideal, $sformatf(
              "partition %0d window %0d: %0d lines at %0d per 256 cycles", p, w, dut_n, rates[p]));
        $display("rate partition %0d tokens %0d burst %0d: %0d lines in %0d cycles", p, rates[p],
                 bursts[p], dut_n, window);
      end
    end
    covered("rates");
    rate_phase = 0;
    for (int p = 0; p < NumParts; p++) apb_read(AddrPartBwStall + 12'(4 * p));
    for (int p = 0; p < NumParts; p++) begin
      apb_write(AddrPartBw + 12'(4 * p), bw_value(MaxTokens, ResetBurst));
    end
    drain();
  endtask

  string required[$] = '{
      "credit",
      "mshr_write_wait",
      "credit_wait_room",
      "credited_alloc",
      "credited_wait",
      "requeue",
      "retry",
      "retry_gated",
      "stall",
      "stall_read",
      "writeback_charge",
      "balance_below_zero",
      "mshr_write_ok",
      "mshr_write_refused",
      "bw_write_ok",
      "bw_write_refused",
      "round_robin_order",
      "ceiling_no_credit",
      "no_token_no_credit",
      "maintenance_credit_without_token",
      "unreserved_mshr",
      "rates"
  };

  initial begin
    int seed;
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    model_reset();
    reset_stimulus();
    quiet_knobs();
    apb_psel = 0;
    apb_penable = 0;
    apb_pwrite = 0;
    apb_paddr = '0;
    apb_pwdata = '0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    idle(4);

    test_registers();
    test_round_robin();
    test_blocked_partition();
    test_unreserved_mshr();
    test_random(cycles / 2);
    test_rates();

    // reset in mid-traffic, then again from the start
    op_rate = 60;
    traffic = 1;
    idle(200);
    rst_n = 0;
    model_reset();
    reset_stimulus();
    quiet_knobs();
    idle(3);
    rst_n = 1;
    idle(4);
    test_round_robin();
    test_random(cycles / 4);

    foreach (cov[name]) $display("cover %-24s %0d", name, cov[name]);
    foreach (required[i]) begin
      if (!cov.exists(required[i])) fail({"not covered: ", required[i]});
    end
    $display("seed %0d cycles %0d checks %0d errors %0d", seed, cycle, checks, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
