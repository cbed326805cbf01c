module tb_mshr #(
    parameter int CfgSel = 0
);

  import svl2_pkg::*;

  localparam svl2_cfg_t Cfg = (CfgSel == 1) ? CfgFull : (CfgSel == 2) ? CfgPnr :
      (CfgSel == 3) ? CfgFormal : CfgSmall;
  localparam int M = Cfg.mshrs;
  localparam int W = Cfg.wait_entries;
  localparam int C = Cfg.cores;
  localparam int G = Cfg.grant_entries;
  localparam int Ways = Cfg.ways;
  localparam int MshrBits = idx_bits(Cfg.mshrs);
  localparam int WbufBits = idx_bits(Cfg.wbufs);
  localparam int SetBits = idx_bits(Cfg.sets);
  localparam int WayBits = idx_bits(Cfg.ways);
  localparam int GrantBits = idx_bits(Cfg.grant_entries);
  localparam int BankBits = bank_bits(Cfg.banks);
  localparam int MshrCountBits = $clog2(Cfg.mshrs + 1);
  localparam int WaitCountBits = $clog2(Cfg.wait_entries + 1);
  localparam int KindLine = 0;
  localparam int KindVictim = 1;
  localparam int KindPinned = 2;
  localparam int Slack = M + 12;
  localparam int WaitTimeout = 3000;

  // clock, reset and dut
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  logic cmd_valid_i;
  svl2_mshr_cmd_t cmd_i;
  line_addr_t lock_line_i;
  logic lock_hit_o;
  logic [MshrBits-1:0] lock_idx_o;
  logic lock_victim_o;
  logic lock_closed_o;
  logic [SetBits-1:0] pin_set_i;
  logic [Ways-1:0] pin_ways_o;
  logic [MshrBits-1:0] pin_holder_o;
  logic [MshrCountBits-1:0] free_mshr_count_o;
  logic [MshrBits-1:0] alloc_idx_o;
  logic [WaitCountBits-1:0] free_wait_count_o;
  logic op_valid_o;
  svl2_mshr_op_t op_o;
  logic op_ready_i;
  logic [C-1:0] grant_ok_i;
  logic [C-1:0] rsp_ok_i;
  logic [2:0] pipe_set_valid_i;
  logic [2:0][15:0] pipe_set_i;
  logic [M-1:0] victim_go;
  logic [M-1:0][WbufBits-1:0] victim_wbuf;
  logic [M-1:0] victim_keep;
  logic [M-1:0] victim_cmo;
  logic req_done_valid;
  logic [MshrBits-1:0] req_done_mshr;
  logic [C-1:0] req_done_keep;
  logic req_done_dirty;
  logic victim_done_valid;
  logic [MshrBits-1:0] victim_done_mshr;
  logic victim_done_l1_dirty;
  logic snp_data_valid;
  logic [MshrBits-1:0] snp_data_mshr;
  svl2_line_t snp_data;
  logic rd_req_valid_o;
  logic [MshrBits-1:0] rd_req_mshr_o;
  line_addr_t rd_req_line_o;
  logic rd_req_ready_i;
  logic fill_valid_i;
  logic [MshrBits-1:0] fill_mshr_i;
  logic fill_beat_i;
  beat_data_t fill_data_i;
  logic fill_err_i;
  logic fill_poison_i;
  logic wbuf_req_valid_o;
  line_addr_t wbuf_req_line_o;
  part_id_t wbuf_req_part_o;
  logic wbuf_req_cmo_o;
  logic wbuf_gnt_valid_i;
  logic [WbufBits-1:0] wbuf_gnt_idx_i;
  logic wbuf_l2_valid_i;
  logic [WbufBits-1:0] wbuf_l2_idx_i;
  logic wbuf_done_valid_o;
  logic [WbufBits-1:0] wbuf_done_idx_o;
  logic wbuf_done_dirty_o;
  svl2_snoop_cmd_t snoop_cmd_i;
  logic grant_wr_valid_i;
  logic [1:0] grant_wr_core_i;
  logic [GrantBits-1:0] grant_wr_entry_i;
  line_addr_t grant_wr_line_i;
  logic [C-1:0] snp_valid_o;
  svl2_snp_t [C-1:0] snp_o;
  logic [C-1:0] snp_pop_i;
  logic snprsp_valid_i;
  svl2_snprsp_msg_t snprsp_i;
  logic [C-1:0] snprsp_seen_o;
  logic ack_valid_i;
  logic [1:0] ack_core_i;
  logic [MaxGrantIdBits-1:0] ack_entry_i;
  logic [C-1:0] ack_free_o;
  logic [C-1:0][GrantBits-1:0] grant_free_idx_o;
  logic [M-1:0][C-1:0] snp_pending_o;
  logic wbuf_snp_valid_o;
  logic [WbufBits-1:0] wbuf_snp_idx_o;
  svl2_line_t wbuf_snp_data_o;
  logic line_rd_i;
  logic [MshrBits-1:0] line_rd_mshr_i;
  svl2_line_t line_o;
  logic snp_hold_o;

  svl2_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmd_valid_i           (cmd_valid_i),
      .cmd_i                 (cmd_i),
      .lock_line_i           (lock_line_i),
      .lock_hit_o            (lock_hit_o),
      .lock_idx_o            (lock_idx_o),
      .lock_victim_o         (lock_victim_o),
      .lock_closed_o         (lock_closed_o),
      .pin_set_i             (pin_set_i),
      .pin_ways_o            (pin_ways_o),
      .pin_holder_o          (pin_holder_o),
      .free_mshr_count_o     (free_mshr_count_o),
      .alloc_idx_o           (alloc_idx_o),
      .free_wait_count_o     (free_wait_count_o),
      .op_valid_o            (op_valid_o),
      .op_o                  (op_o),
      .op_ready_i            (op_ready_i),
      .grant_ok_i            (grant_ok_i),
      .rsp_ok_i              (rsp_ok_i),
      .pipe_set_valid_i      (pipe_set_valid_i),
      .pipe_set_i            (pipe_set_i),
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
      .wbuf_l2_valid_i       (wbuf_l2_valid_i),
      .wbuf_l2_idx_i         (wbuf_l2_idx_i),
      .wbuf_done_valid_o     (wbuf_done_valid_o),
      .wbuf_done_idx_o       (wbuf_done_idx_o),
      .wbuf_done_dirty_o     (wbuf_done_dirty_o),
      .victim_keep_o         (victim_keep),
      .victim_cmo_o          (victim_cmo),
      .cmo_active_o          (),
      .victim_wb_o           (),
      .io_rsp_ok_i           (1'b0),
      .io_base_valid_i       (1'b0),
      .io_base_mshr_i        ('0),
      .io_base_line_i        ('0),
      .line_rd_i             (line_rd_i),
      .line_rd_mshr_i        (line_rd_mshr_i),
      .line_o                (line_o),
      .snp_hold_o            (snp_hold_o),
      .io_base_busy_o        ()
  );

  svl2_snoop #(
      .Cfg(Cfg)
  ) u_snoop (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmd_i                 (snoop_cmd_i),
      .grant_wr_valid_i      (grant_wr_valid_i),
      .grant_wr_core_i       (grant_wr_core_i),
      .grant_wr_entry_i      (grant_wr_entry_i),
      .grant_wr_line_i       (grant_wr_line_i),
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
      .ack_free_o            (ack_free_o),
      .grant_free_idx_o      (grant_free_idx_o),
      .snp_pending_o         (snp_pending_o),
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

  // reference model state
  longint cyc;
  int errors;
  int seq_counter;

  // one planned snoop (request or victim) to one core
  typedef struct {
    bit planned;
    bit issued;
    bit answered;
    longint first_seen;
    snp_final_e final_state;
    bit dirty;
    svl2_line_t data;
  } snoop_plan_t;

  typedef struct {
    // transaction present: the entry must hold its request lock until free_elig
    bit busy;
    bit free_elig;
    longint free_elig_cyc;
    int seq;
    longint alloc_cyc;
    svl2_bank_req_t req;
    int way;
    // fill
    bit needs_fill;
    bit rd_done;
    longint rd_cyc;
    bit [1:0] beats;
    longint beat_cyc;
    svl2_line_t fill_line;
    bit fill_err;
    // request snoops
    bit needs_snoop;
    snp_op_e snp_op;
    logic [C-1:0] snp_targets;
    logic [C-1:0] snp_answered;
    logic [C-1:0] snp_keep;
    bit snp_dirty;
    svl2_line_t snp_dirty_data;
    longint snp_done_cyc;
    // completion
    bit pass_inflight;
    bit pass_taken;
    bit deferred;
    bit done;
    longint done_cyc;
    bit replay_inflight;
    // victim record
    bit vic;
    bit vic_released;
    line_addr_t vic_line;
    part_id_t vic_part;
    bit wbuf_need;
    bit l2_dirty;
    bit excl;
    logic [C-1:0] vic_targets;
    logic [C-1:0] vic_answered;
    bit l1_dirty;
    bit wbuf_held;
    int wbuf;
    longint wbuf_cyc;
    bit vread_done;
    longint vread_cyc;
    bit vread_landed;
    bit vic_elig;
    longint vic_elig_cyc;
    bit wbuf_done_seen;
  } ment_t;

  ment_t ent[M];
  localparam ment_t EmptyEntry = '{snp_op: SNP_SHARED, default: '0};
  localparam snoop_plan_t EmptyPlan = '{final_state: FINAL_I, default: '0};
  snoop_plan_t req_plan[M][C];
  snoop_plan_t vic_plan[M][C];

  typedef struct {
    svl2_bank_req_t req;
    longint enq_cyc;
    bit late;
  } witem_t;

  witem_t lists[M][3][$];

  // grant tables as the snoop unit must see them
  typedef struct {
    bit valid;
    line_addr_t line;
    longint wr_cyc;
    longint ack_cyc;
  } gentry_t;
  gentry_t gt[C][G];
  int gcnt[C];

  // outstanding requests: txn ids in use and lines per requester (one transaction per line)
  bit txn_busy[64];
  line_addr_t out_lines[$];
  requester_t out_srcs[$];

  // coverage of the scenarios the unit must see
  int cov_takeover;
  int cov_replay_line;
  int cov_replay_late;
  int cov_replay_victim;
  int cov_replay_pinned;
  int cov_wait_victim;
  int cov_wait_pinned;
  int cov_closed_wait;
  int cov_snoop_held;
  int cov_keep;
  int cov_req_dirty;
  int cov_vic_l1_dirty;
  int cov_read_after_vread;
  int cov_done_before_vic;
  int cov_deferred;
  int cov_lock_victim_probe;
  int cov_retry;
  int cov_grant_ack_clear;
  int cov_snp_data_held;
  int cov_line_checked;
  // the mshr unit asked the port to hold dirty snoop data for the next cycle
  bit snp_hold_prev;

  function automatic void fail(string msg);
    $display("ERROR cycle %0d: %s", cyc, msg);
    errors++;
    if (errors > 20) begin
      $display("FAIL too many errors");
      $finish;
    end
  endfunction

  function automatic line_addr_t mk_line(int set, int tag);
    line_addr_t line;
    line = '0;
    line = line | (line_addr_t'(tag) << (BankBits + SetBits));
    line = line | (line_addr_t'(set) << BankBits);
    return line;
  endfunction

  function automatic int set_of(line_addr_t line);
    return int'(SetBits'(line >> BankBits));
  endfunction

  function automatic bit is_core(requester_t src);
    return int'(src) < C;
  endfunction

  function automatic bit core_ok_now(requester_t src);
    if (!is_core(src)) return 1'b1;
    return grant_ok_i[src] && rsp_ok_i[src];
  endfunction

  function automatic int urand(int n);
    return (n <= 1) ? 0 : int'($urandom_range(n - 1, 0));
  endfunction

  function automatic bit chance(int percent);
    return urand(100) < percent;
  endfunction

  function automatic svl2_line_t rand_line();
    svl2_line_t l;
    for (int i = 0; i < LineBits / 32; i++) begin
      l.data[i*32+:32] = $urandom;
    end
    l.poison = '0;
    return l;
  endfunction

  // victim release and free conditions
  function automatic void update_elig(int m);
    if (!ent[m].busy) return;
    if (ent[m].vic && !ent[m].vic_elig) begin
      if ((!ent[m].wbuf_need || ent[m].wbuf_held) && (!ent[m].l2_dirty || ent[m].vread_landed)
          && ent[m].vic_answered == ent[m].vic_targets) begin
        ent[m].vic_elig = 1'b1;
        ent[m].vic_elig_cyc = cyc;
      end
    end
    if (!ent[m].free_elig && ent[m].done && (!ent[m].vic || ent[m].vic_elig)
        && !ent[m].replay_inflight) begin
      bit firm;
      firm = 1'b0;
      foreach (lists[m][KindLine][i]) begin
        if (!lists[m][KindLine][i].late) firm = 1'b1;
      end
      if (!firm) begin
        ent[m].free_elig = 1'b1;
        ent[m].free_elig_cyc = cyc;
      end
    end
  endfunction

  // the entry has been seen free by the dut
  function automatic void confirm_free(int m);
    if (!ent[m].busy) return;
    if (!ent[m].free_elig) begin
      fail($sformatf("mshr %0d freed before its transaction, victim and waiters were done", m));
    end
    if (ent[m].vic && !ent[m].vic_elig) begin
      fail($sformatf("mshr %0d freed while its victim lock must be held", m));
    end
    ent[m].busy = 1'b0;
    foreach (lists[m][KindLine][i]) lists[m][KindLine][i].late = 1'b1;
  endfunction

  function automatic void confirm_vic_release(int m);
    if (!ent[m].busy || !ent[m].vic || ent[m].vic_released) return;
    if (!ent[m].vic_elig) begin
      fail($sformatf("victim lock of mshr %0d released too early", m));
    end
    ent[m].vic_released = 1'b1;
  endfunction

  function automatic void finish_request(svl2_bank_req_t req);
    txn_busy[req.txn] = 1'b0;
    foreach (out_lines[i]) begin
      if (out_lines[i] == req.line && out_srcs[i] == req.src) begin
        out_lines.delete(i);
        out_srcs.delete(i);
        return;
      end
    end
    fail("finished a request that was not outstanding");
  endfunction

  function automatic int wait_items();
    int n;
    n = 0;
    for (int m = 0; m < M; m++) begin
      for (int k = 0; k < 3; k++) n += lists[m][k].size();
    end
    return n;
  endfunction

  function automatic bit line_in_use(line_addr_t line);
    for (int m = 0; m < M; m++) begin
      if (ent[m].busy && ent[m].req.line == line) return 1'b1;
      if (ent[m].busy && ent[m].vic && !ent[m].wbuf_done_seen && ent[m].vic_line == line) begin
        return 1'b1;
      end
      if (ent[m].busy && ent[m].vic && !ent[m].vic_released && ent[m].vic_line == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // behavioral tag pipe: stages s2, s3, s4 after the op entered s1
  typedef enum int {
    D_NONE,
    D_GRANT,
    D_RETRY,
    D_WAIT,
    D_ALLOC,
    D_TAKEOVER,
    D_DONE,
    D_DEFER,
    D_VREAD
  } dec_e;

  typedef struct {
    bit valid;
    bit from_mshr;
    svl2_mshr_op_t op;
    svl2_bank_req_t req;
    int set;
    bit rsv_core;
    logic [Ways-1:0] allowed;
    logic [Ways-1:0] pin_ways;
    int pin_holder;
    dec_e dec;
    wait_kind_e wait_kind;
    int wait_holder;
    bit needs_fill;
    bit needs_snoop;
    snp_op_e snp_op;
    logic [C-1:0] targets;
    int way;
    bit vic;
    line_addr_t vic_line;
    part_id_t vic_part;
    bit vic_dirty;
    bit vic_excl;
    logic [C-1:0] vic_pres;
    bit line_check;
    svl2_line_t line_want;
  } stage_t;

  stage_t st[3];
  localparam stage_t EmptyStage = '{
      dec: D_NONE,
      wait_kind: WAIT_LINE,
      snp_op: SNP_SHARED,
      default: '0
  };
  stage_t st_new;

  // buffer completions still owed by an entry that was reused
  typedef struct {
    int idx;
    bit dirty;
    longint elig;
  } owed_t;
  owed_t owed_done[$];

  // every grant written, for the snoop ordering check
  typedef struct {
    int entry;
    line_addr_t line;
    longint wr_cyc;
    longint ack_cyc;
  } ghist_t;
  ghist_t ghist[C][$];

  // pool of lines: two sets, six tags each, bank 0
  int num_sets;
  line_addr_t pool[$];

  // memory side
  typedef struct {
    longint due;
    int mshr;
    int beat;
    beat_data_t data;
    bit err;
    bit poison;
  } fill_t;
  fill_t fills[$];
  bit wbuf_busy[];
  typedef struct {
    longint due;
    int idx;
  } land_t;
  land_t lands[$];

  // l1 side
  typedef struct {
    longint due;
    int core;
    int mshr;
    bit victim;
  } rsp_t;
  rsp_t rsps[$];
  typedef struct {
    longint due;
    int core;
    int entry;
  } ack_t;
  ack_t acks[$];
  bit head_seen[C];
  longint head_first[C];

  // knobs, varied per seed
  int p_inject;
  int p_op_ready;
  int p_rd_ready;
  int p_wbuf_gnt;
  int p_pop;
  int p_rsp_ok;
  int p_long_ack;
  int max_cycles;
  bit injecting;
  logic [C-1:0] rsp_block;
  int probe_rr;

  // s3 decision of a request (port op or replay), made on the dut lookups as the real pipe does
  function automatic stage_t decide_request(stage_t s, bit replay, int holder);
    bit locked;
    bit closed;
    bit mshr_ok;
    bit wait_ok;
    int pick;
    logic [Ways-1:0] free_ways;
    logic [C-1:0] others;
    mshr_ok = int'(free_mshr_count_o) > ((st[2].valid && st[2].dec == D_ALLOC) ? 1 : 0);
    wait_ok = int'(free_wait_count_o) > ((st[2].valid && st[2].dec == D_WAIT) ? 1 : 0);
    locked = lock_hit_o && !(replay && int'(lock_idx_o) == holder);
    closed = lock_hit_o && !lock_victim_o && lock_closed_o;
    s.vic = 1'b0;
    s.needs_fill = 1'b0;
    s.needs_snoop = 1'b0;
    s.targets = '0;
    if (locked) begin
      if (wait_ok) begin
        s.dec = D_WAIT;
        s.wait_kind = lock_victim_o ? WAIT_VICTIM : (closed ? WAIT_PINNED : WAIT_LINE);
        s.wait_holder = int'(lock_idx_o);
      end else begin
        s.dec = D_RETRY;
      end
      return s;
    end
    others = '0;
    for (int c = 0; c < C; c++) others[c] = !(is_core(s.req.src) && int'(s.req.src) == c);
    pick = urand(100);
    if (replay) begin
      // the holder's line is present and pinned at the holder's way
      s.way = ent[holder].way;
      if (pick < 45) begin
        s.dec = D_GRANT;
      end else if (pick < 85 && closed) begin
        // a holder with a pinned waiter is not taken over, the waiter queues behind it
        s.dec = wait_ok ? D_WAIT : D_RETRY;
        s.wait_kind = WAIT_PINNED;
        s.wait_holder = holder;
        if (wait_ok) cov_closed_wait++;
      end else if (pick < 85) begin
        s.dec = D_TAKEOVER;
        s.needs_snoop = 1'b1;
      end else begin
        s.dec = D_RETRY;
      end
    end else begin
      free_ways = s.allowed & ~s.pin_ways;
      if (pick < 20) begin
        s.dec = D_GRANT;
      end else if (pick < 45 && (~s.pin_ways) != '0) begin
        s.dec = D_ALLOC;
        s.needs_snoop = 1'b1;
        do s.way = urand(Ways); while (s.pin_ways[s.way]);
      end else if (free_ways != '0) begin
        s.dec = D_ALLOC;
        s.needs_fill = 1'b1;
        do s.way = urand(Ways); while (!free_ways[s.way]);
      end else if (s.pin_ways != '0) begin
        if (wait_ok) begin
          s.dec = D_WAIT;
          s.wait_kind = WAIT_PINNED;
          s.wait_holder = s.pin_holder;
        end else begin
          s.dec = D_RETRY;
        end
      end else begin
        s.dec = D_RETRY;
      end
      if (s.dec == D_ALLOC && !mshr_ok) s.dec = D_RETRY;
    end

    // snoop targets, biased toward cores that still hold an unacknowledged grant of the line
    if (s.needs_snoop) begin
      logic [C-1:0] held;
      held = '0;
      for (int c = 0; c < C; c++) begin
        for (int e = 0; e < G; e++) begin
          if (gt[c][e].valid && gt[c][e].line == s.req.line) held[c] = 1'b1;
        end
      end
      s.snp_op  = (s.req.op == REQ_READ_SHARED) ? SNP_SHARED : SNP_INV;
      s.targets = others & (chance(60) ? held : '0);
      if (s.targets == '0) begin
        do s.targets = C'($urandom) & others; while (s.targets == '0);
      end
      if (s.snp_op == SNP_SHARED) begin
        // a single exclusive owner
        logic [C-1:0] one;
        one = s.targets & (~s.targets + 1'b1);
        s.targets = one;
      end
    end

    // victim record of a miss
    if (s.needs_fill && chance(75)) begin
      line_addr_t cand[$];
      foreach (pool[i]) begin
        if (set_of(pool[i]) == s.set && pool[i] != s.req.line && !line_in_use(pool[i])) begin
          cand.push_back(pool[i]);
        end
      end
      if (cand.size() > 0) begin
        s.vic = 1'b1;
        s.vic_line = cand[urand(cand.size())];
        s.vic_part = part_id_t'(urand(NumParts));
        s.vic_dirty = chance(50);
        s.vic_excl = chance(40);
        if (s.vic_excl) begin
          s.vic_pres = '0;
          s.vic_pres[urand(C)] = 1'b1;
        end else begin
          s.vic_pres = chance(50) ? C'($urandom) : '0;
        end
      end
    end
    return s;
  endfunction

  // s3 decision of an internal pass
  function automatic stage_t decide_pass(stage_t s);
    unique case (s.op.kind)
      OP_FILL, OP_SNPDONE: s.dec = s.op.rsv ? D_DONE : D_DEFER;
      OP_GRANT: s.dec = D_DONE;
      OP_VREAD: s.dec = D_VREAD;
      default: begin
        int holder;
        holder = int'(s.op.mshr);
        s = decide_request(s, s.op.replay, holder);
      end
    endcase
    return s;
  endfunction

  // step a: inputs that depend only on registered state
  svl2_bank_req_t s4_req;
  bit s4_grant;
  int s4_grant_core;

  task automatic step_a();
    // a completion pass reads its line in the first stage, and the line comes two cycles later
    line_rd_i = st[0].valid && st[0].from_mshr && (st[0].op.kind inside {OP_FILL, OP_SNPDONE});
    line_rd_mshr_i = MshrBits'(st[0].op.mshr);

    cmd_valid_i = 1'b0;
    cmd_i = '0;
    snoop_cmd_i = '0;
    grant_wr_valid_i = 1'b0;
    grant_wr_core_i = '0;
    grant_wr_entry_i = '0;
    grant_wr_line_i = '0;
    s4_grant = 1'b0;

    // s4 command of the op in s4
    if (st[2].valid) begin
      stage_t s;
      s = st[2];
      cmd_i.req = s.req;
      cmd_i.kind = s.from_mshr ? s.op.kind : OP_REQ;
      cmd_i.mshr = s.from_mshr ? s.op.mshr : '0;
      cmd_i.way = 16'(s.way);
      unique case (s.dec)
        D_GRANT: begin
          s4_grant = 1'b1;
          cmd_valid_i = s.from_mshr && s.op.replay;
          cmd_i.replay_done = s.from_mshr && s.op.replay;
        end
        D_RETRY: begin
          cmd_valid_i = s.from_mshr && s.op.replay;
          cmd_i.replay_done = s.from_mshr && s.op.replay;
        end
        D_WAIT: begin
          cmd_valid_i = 1'b1;
          cmd_i.wait_valid = 1'b1;
          cmd_i.wait_kind = s.wait_kind;
          cmd_i.wait_holder = MaxMshrIdBits'(s.wait_holder);
          cmd_i.replay_done = s.from_mshr && s.op.replay;
        end
        D_ALLOC, D_TAKEOVER: begin
          cmd_valid_i = 1'b1;
          cmd_i.alloc = (s.dec == D_ALLOC);
          cmd_i.takeover = (s.dec == D_TAKEOVER);
          if (s.dec == D_ALLOC) cmd_i.mshr = MaxMshrIdBits'(alloc_idx_o);
          cmd_i.needs_fill   = s.needs_fill;
          cmd_i.needs_snoop  = s.needs_snoop;
          cmd_i.victim_valid = s.vic;
          if (s.vic) begin
            cmd_i.victim_line = s.vic_line;
            cmd_i.victim_part = s.vic_part;
            cmd_i.victim_dirty = s.vic_dirty;
            cmd_i.victim_excl = s.vic_excl;
            cmd_i.victim_pres = MaxCores'(s.vic_pres);
            cmd_i.victim_needs_wbuf = s.vic_dirty || s.vic_excl;
            cmd_i.victim_needs_snoop = (s.vic_pres != '0);
          end
          snoop_cmd_i.valid = s.needs_snoop || (s.vic && s.vic_pres != '0);
          snoop_cmd_i.mshr = cmd_i.mshr;
          snoop_cmd_i.line = s.req.line;
          snoop_cmd_i.op = s.snp_op;
          snoop_cmd_i.targets = MaxCores'(s.targets);
          snoop_cmd_i.victim_valid = s.vic && s.vic_pres != '0;
          snoop_cmd_i.victim_line = s.vic ? s.vic_line : '0;
          snoop_cmd_i.victim_targets = MaxCores'(s.vic ? s.vic_pres : '0);
        end
        D_DONE: begin
          cmd_valid_i = 1'b1;
          cmd_i.done = 1'b1;
          s4_grant = 1'b1;
        end
        D_DEFER: begin
          cmd_valid_i = 1'b1;
          cmd_i.deferred = 1'b1;
        end
        default: ;
      endcase
      if (s4_grant && is_core(s.req.src)) begin
        grant_wr_valid_i = 1'b1;
        grant_wr_core_i  = 2'(s.req.src);
        grant_wr_entry_i = grant_free_idx_o[s.req.src];
        grant_wr_line_i  = s.req.line;
      end
    end

    // busy sets of s2 to s4
    for (int i = 0; i < 3; i++) begin
      pipe_set_valid_i[i] = st[i].valid;
      pipe_set_i[i] = 16'(st[i].set);
    end

    // lookups: the op in s3 and s2, else probes of the lines the model cares about
    if (st[1].valid) begin
      lock_line_i = st[1].req.line;
    end else begin
      int m;
      probe_rr++;
      m = probe_rr % M;
      if (chance(15)) lock_line_i = pool[urand(pool.size())];
      else if (ent[m].busy && ent[m].vic && chance(60)) lock_line_i = ent[m].vic_line;
      else if (ent[m].busy) lock_line_i = ent[m].req.line;
      else lock_line_i = pool[urand(pool.size())];
    end
    if (st[0].valid) pin_set_i = SetBits'(st[0].set);
    else pin_set_i = SetBits'(urand(num_sets));

    // grant entry and response slot availability
    for (int c = 0; c < C; c++) begin
      if (chance(2)) rsp_block[c] = ~rsp_block[c];
      grant_ok_i[c] = (gcnt[c] != 0);
      rsp_ok_i[c]   = !rsp_block[c] && chance(p_rsp_ok);
    end

    // fill beat, victim data landing, snoop response, acknowledge
    fill_valid_i = 1'b0;
    fill_mshr_i = '0;
    fill_beat_i = 1'b0;
    fill_data_i = '0;
    fill_err_i = 1'b0;
    fill_poison_i = 1'b0;
    foreach (fills[i]) begin
      if (fills[i].due <= cyc) begin
        fill_valid_i = 1'b1;
        fill_mshr_i = MshrBits'(fills[i].mshr);
        fill_beat_i = 1'(fills[i].beat);
        fill_data_i = fills[i].data;
        fill_err_i = fills[i].err;
        fill_poison_i = fills[i].poison;
        break;
      end
    end
    wbuf_l2_valid_i = 1'b0;
    wbuf_l2_idx_i   = '0;
    foreach (lands[i]) begin
      if (lands[i].due <= cyc) begin
        wbuf_l2_valid_i = 1'b1;
        wbuf_l2_idx_i   = WbufBits'(lands[i].idx);
        break;
      end
    end
    snprsp_valid_i = 1'b0;
    snprsp_i = '0;
    foreach (rsps[i]) begin
      if (rsps[i].due <= cyc) begin
        snoop_plan_t p;
        p = rsps[i].victim ? vic_plan[rsps[i].mshr][rsps[i].core]
                           : req_plan[rsps[i].mshr][rsps[i].core];
        // the port holds every dirty response in a held cycle; stopping here keeps each
        // core's responses in order
        if (snp_hold_prev && p.dirty) begin
          cov_snp_data_held++;
          break;
        end
        snprsp_valid_i = 1'b1;
        snprsp_i.core = 2'(rsps[i].core);
        snprsp_i.id.bank = 1'b0;
        snprsp_i.id.mshr = MaxMshrIdBits'(rsps[i].mshr);
        snprsp_i.id.victim = rsps[i].victim;
        snprsp_i.final_state = p.final_state;
        snprsp_i.dirty = p.dirty;
        snprsp_i.line_data = p.dirty ? p.data : rand_line();
        break;
      end
    end
    ack_valid_i = 1'b0;
    ack_core_i  = '0;
    ack_entry_i = '0;
    foreach (acks[i]) begin
      if (acks[i].due <= cyc) begin
        ack_valid_i = 1'b1;
        ack_core_i  = 2'(acks[i].core);
        ack_entry_i = MaxGrantIdBits'(acks[i].entry);
        break;
      end
    end
  endtask

  // step b: handshake responses to combinational outputs
  bit inject_now;
  stage_t inject_stage;

  function automatic bit set_busy(int set);
    for (int i = 0; i < 2; i++) begin
      if (st[i].valid && st[i].set == set) return 1'b1;
    end
    // the op in s4 leaves at this edge but still writes the row this cycle
    if (st[2].valid && st[2].set == set) return 1'b1;
    return 1'b0;
  endfunction

  task automatic step_b();
    int set;
    op_ready_i = 1'b0;
    inject_now = 1'b0;
    if (op_valid_o) begin
      set = set_of(op_o.kind == OP_VREAD ? op_o.victim_line : op_o.req.line);
      if (set_busy(set)) begin
        fail("mshr op offered on a set that is in the pipe");
      end else if (chance(p_op_ready)) begin
        op_ready_i = 1'b1;
      end
    end
    if (!op_ready_i && injecting && chance(p_inject)) begin
      // a new port request
      requester_t src;
      line_addr_t line;
      int txn;
      bit ok;
      src  = chance(90) ? requester_t'(urand(C)) : requester_t'(RequesterIo);
      line = pool[urand(pool.size())];
      ok   = !set_busy(set_of(line)) && core_ok_now(src);
      foreach (out_lines[i]) begin
        if (out_lines[i] == line && out_srcs[i] == src) ok = 1'b0;
      end
      txn = -1;
      for (int t = 0; t < 64; t++) begin
        if (!txn_busy[t] && txn < 0) txn = t;
      end
      if (ok && txn >= 0) begin
        inject_now = 1'b1;
        inject_stage = EmptyStage;
        inject_stage.valid = 1'b1;
        inject_stage.req.src = src;
        inject_stage.req.op = req_op_e'(urand(3));
        inject_stage.req.txn = txn_id_t'(txn);
        inject_stage.req.line = line;
        inject_stage.req.part = part_id_t'(urand(NumParts));
        inject_stage.set = set_of(line);
        inject_stage.rsv_core = is_core(src);
      end
    end
    rd_req_ready_i   = rd_req_valid_o && chance(p_rd_ready);
    wbuf_gnt_valid_i = 1'b0;
    wbuf_gnt_idx_i   = '0;
    if (wbuf_req_valid_o && chance(p_wbuf_gnt)) begin
      for (int i = 0; i < Cfg.wbufs; i++) begin
        if (!wbuf_busy[i] && !wbuf_gnt_valid_i) begin
          wbuf_gnt_valid_i = 1'b1;
          wbuf_gnt_idx_i   = WbufBits'(i);
        end
      end
    end
    for (int c = 0; c < C; c++) begin
      snp_pop_i[c] = snp_valid_o[c] && chance(p_pop);
    end
  endtask

  // step c: checks of this cycle's outputs against the model, then the model update
  task automatic check_lookups();
    int must_idx;
    bit must_vic;
    bit any_must;
    bit may_match;
    logic [Ways-1:0] must_ways;
    logic [Ways-1:0] may_ways;
    int must_low;

    // lock lookup
    any_must = 1'b0;
    must_idx = 0;
    must_vic = 1'b0;
    for (int m = 0; m < M; m++) begin
      if (ent[m].busy && !ent[m].free_elig && ent[m].req.line == lock_line_i) begin
        any_must = 1'b1;
        must_idx = m;
        must_vic = 1'b0;
      end
      if (ent[m].busy && ent[m].vic && !ent[m].vic_elig && ent[m].vic_line == lock_line_i) begin
        any_must = 1'b1;
        must_idx = m;
        must_vic = 1'b1;
        cov_lock_victim_probe++;
      end
    end
    if (any_must && !must_vic) begin
      bit closed_expected;
      closed_expected = lists[must_idx][KindPinned].size() != 0 ||
          (st[2].valid && st[2].dec == D_WAIT && st[2].wait_kind == WAIT_PINNED &&
           st[2].wait_holder == must_idx);
      if (lock_closed_o != closed_expected) begin
        fail($sformatf("lock lookup %h: mshr %0d closed %0d, expected %0d", lock_line_i, must_idx,
                       lock_closed_o, closed_expected));
      end
    end
    if (any_must) begin
      if (!lock_hit_o || int'(lock_idx_o) != must_idx || lock_victim_o != must_vic) begin
        fail($sformatf(
             "lock lookup %h: expected mshr %0d victim %0d, got hit %0d idx %0d vic %0d",
             lock_line_i,
             must_idx,
             must_vic,
             lock_hit_o,
             lock_idx_o,
             lock_victim_o
             ));
      end
    end else if (lock_hit_o) begin
      int m;
      m = int'(lock_idx_o);
      may_match = 1'b0;
      if (!lock_victim_o && ent[m].busy && ent[m].req.line == lock_line_i) begin
        may_match = 1'b1;
        if (cyc - ent[m].free_elig_cyc > Slack && lists[m][KindLine].size() == 0
            && !ent[m].replay_inflight) begin
          fail($sformatf("mshr %0d still locks %h long after it could free", m, lock_line_i));
        end
      end
      if (lock_victim_o && ent[m].busy && ent[m].vic && !ent[m].vic_released
          && ent[m].vic_line == lock_line_i) begin
        may_match = 1'b1;
        if (cyc - ent[m].vic_elig_cyc > Slack) begin
          fail($sformatf("victim lock of mshr %0d held long after release", m));
        end
      end
      if (!may_match) begin
        fail($sformatf(
             "lock lookup %h: unexpected hit mshr %0d victim %0d",
             lock_line_i,
             lock_idx_o,
             lock_victim_o
             ));
      end
    end else begin
      // no hit: entries that could have released are now seen released
      for (int m = 0; m < M; m++) begin
        if (ent[m].busy && ent[m].free_elig && ent[m].req.line == lock_line_i) confirm_free(m);
        if (ent[m].busy && ent[m].vic && ent[m].vic_line == lock_line_i) confirm_vic_release(m);
      end
    end

    // pin lookup
    must_ways = '0;
    may_ways  = '0;
    must_low  = M;
    for (int m = M - 1; m >= 0; m--) begin
      if (ent[m].busy && set_of(ent[m].req.line) == int'(pin_set_i)) begin
        may_ways[ent[m].way] = 1'b1;
        if (!ent[m].free_elig) begin
          must_ways[ent[m].way] = 1'b1;
          must_low = m;
        end
      end
    end
    if ((must_ways & ~pin_ways_o) != '0 || (pin_ways_o & ~may_ways) != '0) begin
      fail($sformatf(
           "pin lookup set %0d: got %b, must %b, may %b", pin_set_i, pin_ways_o, must_ways, may_ways
           ));
    end
    if (pin_ways_o != '0) begin
      int h;
      h = int'(pin_holder_o);
      if (!(ent[h].busy && set_of(ent[h].req.line) == int'(pin_set_i)) || h > must_low) begin
        fail($sformatf("pin holder of set %0d: got %0d, lowest pinning %0d", pin_set_i, h, must_low
             ));
      end
    end
    for (int m = 0; m < M; m++) begin
      if (ent[m].busy && ent[m].free_elig && set_of(
              ent[m].req.line
          ) == int'(pin_set_i) && !pin_ways_o[ent[m].way]) begin
        confirm_free(m);
      end
    end

    // admission counts
    begin
      int must_busy;
      must_busy = 0;
      for (int m = 0; m < M; m++) must_busy += (ent[m].busy && !ent[m].free_elig) ? 1 : 0;
      if (int'(free_mshr_count_o) > M - must_busy) begin
        fail($sformatf("free mshr count %0d with %0d entries busy", free_mshr_count_o, must_busy));
      end
    end
    if (int'(free_wait_count_o) != W - wait_items()) begin
      fail($sformatf("free wait count %0d, expected %0d", free_wait_count_o, W - wait_items()));
    end

    // grant tables
    for (int c = 0; c < C; c++) begin
      int low;
      low = -1;
      for (int e = G - 1; e >= 0; e--) if (!gt[c][e].valid) low = e;
      if (low >= 0 && int'(grant_free_idx_o[c]) != low) begin
        fail(
            $sformatf(
            "lowest free grant entry of core %0d: got %0d expected %0d", c, grant_free_idx_o[c], low
            ));
      end
      if (ack_free_o[c] != (ack_valid_i && int'(ack_core_i) == c)) begin
        fail($sformatf("ack_free of core %0d wrong", c));
      end
      if (snprsp_seen_o[c] != (snprsp_valid_i && int'(snprsp_i.core) == c)) begin
        fail($sformatf("snprsp_seen of core %0d wrong", c));
      end
    end

    // decided and unanswered snoops
    for (int m = 0; m < M; m++) begin
      for (int c = 0; c < C; c++) begin
        bit exp;
        exp = (req_plan[m][c].planned && !req_plan[m][c].answered)
              || (vic_plan[m][c].planned && !vic_plan[m][c].answered);
        if (snp_pending_o[m][c] != exp) begin
          fail($sformatf("snp_pending[%0d][%0d] = %0d, expected %0d", m, c, snp_pending_o[m][c], exp
               ));
        end
      end
    end
  endtask

  // an op taken by the pipe
  task automatic take_op();
    int m;
    svl2_mshr_op_t op;
    bit want_line;
    svl2_line_t want;
    want_line = 1'b0;
    want = '0;
    op = op_o;
    m  = int'(op.mshr);
    if (op.rsv && is_core(op.req.src) && !(grant_ok_i[op.req.src] && rsp_ok_i[op.req.src])) begin
      fail("pass with a reservation for a core that has no grant entry or response slot");
    end
    unique case (op.kind)
      OP_VREAD: begin
        if (!(ent[m].busy && ent[m].vic && ent[m].l2_dirty && ent[m].wbuf_held
              && ent[m].wbuf_cyc < cyc && !ent[m].vread_done)) begin
          fail($sformatf("unexpected VREAD of mshr %0d", m));
        end
        if (int'(op.wbuf) != ent[m].wbuf || op.victim_line != ent[m].vic_line
            || int'(op.way) != ent[m].way || op.rsv) begin
          fail($sformatf("VREAD of mshr %0d carries wrong buffer, line or way", m));
        end
        ent[m].vread_done = 1'b1;
        ent[m].vread_cyc  = cyc;
      end
      OP_FILL: begin
        if (!(ent[m].busy && ent[m].needs_fill && ent[m].beats == 2'b11
              && ent[m].beat_cyc < cyc && !ent[m].pass_taken && !ent[m].deferred)) begin
          fail($sformatf("unexpected FILL of mshr %0d", m));
        end
        if (op.fill_err != ent[m].fill_err || int'(op.way) != ent[m].way
            || op.req != ent[m].req) begin
          fail($sformatf("FILL of mshr %0d carries wrong error, way or request", m));
        end
        want_line = 1'b1;
        want = ent[m].fill_line;
        if (op.rsv != core_ok_now(op.req.src)) begin
          fail($sformatf(
               "FILL of mshr %0d rsv %0d while the requester may be granted %0d",
               m,
               op.rsv,
               core_ok_now(
                   op.req.src
               )
               ));
        end
        ent[m].pass_taken = 1'b1;
        ent[m].pass_inflight = 1'b1;
      end
      OP_SNPDONE: begin
        if (!(ent[m].busy && ent[m].needs_snoop && !ent[m].needs_fill
              && ent[m].snp_answered == ent[m].snp_targets && ent[m].snp_done_cyc < cyc
              && !ent[m].pass_taken && !ent[m].deferred)) begin
          fail($sformatf("unexpected SNPDONE of mshr %0d", m));
        end
        if (C'(op.snp_keep) != ent[m].snp_keep || op.snp_dirty != ent[m].snp_dirty
            || op.req != ent[m].req || int'(op.way) != ent[m].way) begin
          fail($sformatf(
               "SNPDONE of mshr %0d: keep %b dirty %0d, expected keep %b dirty %0d",
               m,
               op.snp_keep,
               op.snp_dirty,
               ent[m].snp_keep,
               ent[m].snp_dirty
               ));
        end
        if (op.rsv != core_ok_now(op.req.src)) begin
          fail($sformatf(
               "SNPDONE of mshr %0d rsv %0d, expected %0d", m, op.rsv, core_ok_now(op.req.src)));
        end
        want_line = ent[m].snp_dirty;
        want = ent[m].snp_dirty_data;
        if (ent[m].snp_keep != '0) cov_keep++;
        if (ent[m].snp_dirty) cov_req_dirty++;
        ent[m].pass_taken = 1'b1;
        ent[m].pass_inflight = 1'b1;
      end
      OP_GRANT: begin
        if (!(ent[m].busy && ent[m].deferred && !ent[m].pass_inflight) || !op.rsv
            || op.req != ent[m].req) begin
          fail($sformatf("unexpected GRANT of mshr %0d", m));
        end
        ent[m].pass_inflight = 1'b1;
      end
      OP_REQ: begin
        if (!op.rsv) fail("replay without a reservation");
        if (op.replay) begin
          if (!(ent[m].busy && ent[m].done && (!ent[m].vic || ent[m].vic_elig)
                && !ent[m].replay_inflight)) begin
            fail($sformatf("request-line replay of mshr %0d before its transaction ended", m));
          end
          if (ent[m].vic && !ent[m].vic_elig) begin
            fail($sformatf("mshr %0d replays while its victim lock must be held", m));
          end
          if (lists[m][KindLine].size() == 0 || lists[m][KindLine][0].req != op.req) begin
            fail($sformatf("replay of mshr %0d is not the head of its line list", m));
          end else begin
            if (lists[m][KindLine][0].late) cov_replay_late++;
            void'(lists[m][KindLine].pop_front());
          end
          ent[m].replay_inflight = 1'b1;
          ent[m].free_elig = 1'b0;
          cov_replay_line++;
        end else begin
          // ordinary replay: the head of some list whose holder released
          bit found;
          int fh;
          int fk;
          int fi;
          found = 1'b0;
          fh = 0;
          fk = 0;
          fi = 0;
          for (int h = 0; h < M; h++) begin
            for (int k = 0; k < 3; k++) begin
              for (int i = 0; i < lists[h][k].size(); i++) begin
                if (!found && lists[h][k][i].req == op.req) begin
                  found = 1'b1;
                  fh = h;
                  fk = k;
                  fi = i;
                end
              end
            end
          end
          if (found) begin
            if (fi != 0) fail($sformatf("replay out of order on list %0d of mshr %0d", fk, fh));
            if (fk == KindVictim) begin
              if (ent[fh].busy && ent[fh].vic && !ent[fh].vic_elig) begin
                fail($sformatf("victim waiter of mshr %0d replayed under the lock", fh));
              end
              cov_replay_victim++;
            end else begin
              if (ent[fh].busy && !ent[fh].free_elig) begin
                fail($sformatf("waiter kind %0d of mshr %0d replayed before the free", fk, fh));
              end
              confirm_free(fh);
              if (fk == KindPinned) cov_replay_pinned++;
              else cov_replay_late++;
            end
            lists[fh][fk].delete(fi);
          end
          if (!found) fail("replay of a request that is not waiting");
        end
      end
      default: fail("op of unknown kind");
    endcase

    // into the pipe
    st_new = EmptyStage;
    st_new.valid = 1'b1;
    st_new.from_mshr = 1'b1;
    st_new.op = op;
    st_new.req = op.req;
    st_new.set = set_of(op.kind == OP_VREAD ? op.victim_line : op.req.line);
    st_new.rsv_core = op.rsv && is_core(op.req.src);
    st_new.way = int'(op.way);
    st_new.allowed = '1;
    st_new.line_check = want_line;
    st_new.line_want = want;
  endtask

  // the command of the op in s4, applied to the model
  task automatic apply_s4();
    stage_t s;
    int m;
    s = st[2];
    if (!s.valid) return;
    m = int'(cmd_i.mshr);
    if (s.rsv_core && !s4_grant) gcnt[s.req.src]++;
    if (s4_grant && is_core(s.req.src)) begin
      int c;
      int e;
      c = int'(s.req.src);
      e = int'(grant_wr_entry_i);
      if (gt[c][e].valid) fail($sformatf("grant written to busy entry %0d of core %0d", e, c));
      ghist[c].push_back('{entry: e, line: s.req.line, wr_cyc: cyc, ack_cyc: -1});
      gt[c][e].valid = 1'b1;
      gt[c][e].line = s.req.line;
      gt[c][e].wr_cyc = cyc;
      gt[c][e].ack_cyc = -1;
      acks.push_back('{due: cyc + (chance(p_long_ack) ? 60 + urand(200) : 1 + urand(8)), core: c,
                     entry: e});
    end
    unique case (s.dec)
      D_GRANT, D_RETRY: begin
        if (s.dec == D_RETRY) cov_retry++;
        finish_request(s.req);
        if (s.from_mshr && s.op.replay) begin
          ent[int'(s.op.mshr)].replay_inflight = 1'b0;
          update_elig(int'(s.op.mshr));
        end
      end
      D_WAIT: begin
        int h;
        witem_t item;
        h = s.wait_holder;
        item.req = s.req;
        item.enq_cyc = cyc;
        item.late = 1'b0;
        if (s.wait_kind == WAIT_LINE) begin
          // the holder may have freed between the lookup and this enqueue
          item.late = !ent[h].busy || ent[h].free_elig || ent[h].req.line != s.req.line;
        end
        if (s.wait_kind == WAIT_VICTIM) cov_wait_victim++;
        if (s.wait_kind == WAIT_PINNED) cov_wait_pinned++;
        lists[h][int'(s.wait_kind)].push_back(item);
        if (s.from_mshr && s.op.replay) begin
          ent[int'(s.op.mshr)].replay_inflight = 1'b0;
          update_elig(int'(s.op.mshr));
        end
        if (int'(free_wait_count_o) == 0) fail("wait enqueued with no free wait entry");
      end
      D_ALLOC, D_TAKEOVER: begin
        int old_seq;
        if (s.dec == D_ALLOC) begin
          if (free_mshr_count_o == 0) fail("allocation with a zero free count");
          if (ent[m].busy && !ent[m].free_elig) begin
            fail($sformatf("alloc index %0d points at a busy mshr", m));
          end
          if (ent[m].busy && ent[m].vic && !ent[m].vic_elig) begin
            fail($sformatf("alloc index %0d points at an mshr under victim lock", m));
          end
          confirm_free(m);
          confirm_vic_release(m);
        end else begin
          if (!(ent[m].busy && ent[m].replay_inflight)) fail("takeover of an idle mshr");
          if (ent[m].vic && !ent[m].vic_elig) fail("takeover while the victim lock is held");
          cov_takeover++;
        end
        if (ent[m].busy && ent[m].wbuf_held && !ent[m].wbuf_done_seen) begin
          owed_done.push_back('{idx: ent[m].wbuf, dirty: ent[m].l2_dirty || ent[m].l1_dirty,
                              elig: ent[m].vic_elig_cyc});
        end
        for (int c = 0; c < C; c++) begin
          req_plan[m][c] = EmptyPlan;
          vic_plan[m][c] = EmptyPlan;
        end
        ent[m] = EmptyEntry;
        ent[m].busy = 1'b1;
        ent[m].seq = ++seq_counter;
        ent[m].alloc_cyc = cyc;
        ent[m].req = s.req;
        ent[m].way = s.way;
        ent[m].needs_fill = s.needs_fill;
        ent[m].needs_snoop = s.needs_snoop;
        ent[m].snp_op = s.snp_op;
        ent[m].snp_targets = s.needs_snoop ? s.targets : '0;
        ent[m].vic = s.vic;
        ent[m].vic_line = s.vic_line;
        ent[m].vic_part = s.vic_part;
        ent[m].wbuf_need = s.vic && (s.vic_dirty || s.vic_excl);
        ent[m].l2_dirty = s.vic && s.vic_dirty;
        ent[m].excl = s.vic_excl;
        ent[m].vic_targets = s.vic ? s.vic_pres : '0;
        ent[m].wbuf = -1;
        if (s.needs_snoop) begin
          int dirty_core;
          dirty_core = chance(50) ? urand(C) : -1;
          for (int c = 0; c < C; c++) begin
            if (s.targets[c]) begin
              bit held;
              held = 1'b0;
              for (int e = 0; e < G; e++) begin
                if (gt[c][e].valid && gt[c][e].line == s.req.line) held = 1'b1;
              end
              if (held) cov_snoop_held++;
              req_plan[m][c].planned = 1'b1;
              req_plan[m][c].final_state = (s.snp_op == SNP_SHARED && chance(50)) ? FINAL_S :
                  FINAL_I;
              req_plan[m][c].dirty = (c == dirty_core);
              req_plan[m][c].data = rand_line();
              req_plan[m][c].data.poison = WordsPerLine'($urandom);
            end
          end
        end
        if (s.vic) begin
          for (int c = 0; c < C; c++) begin
            if (s.vic_pres[c]) begin
              vic_plan[m][c].planned = 1'b1;
              vic_plan[m][c].final_state = FINAL_I;
              vic_plan[m][c].dirty = s.vic_excl && chance(60);
              vic_plan[m][c].data = rand_line();
            end
          end
        end
        update_elig(m);
      end
      D_DONE: begin
        if (!ent[m].pass_inflight) fail($sformatf("done for mshr %0d without a pass", m));
        ent[m].pass_inflight = 1'b0;
        ent[m].deferred = 1'b0;
        ent[m].done = 1'b1;
        ent[m].done_cyc = cyc;
        if (ent[m].vic && !ent[m].vic_elig) cov_done_before_vic++;
        finish_request(ent[m].req);
        update_elig(m);
      end
      D_DEFER: begin
        ent[m].pass_inflight = 1'b0;
        ent[m].deferred = 1'b1;
        cov_deferred++;
      end
      D_VREAD: begin
        lands.push_back('{due: cyc + 2 + urand(3), idx: ent[m].wbuf});
      end
      default: ;
    endcase
  endtask

  task automatic step_c();
    check_lookups();

    // line data of the pass read two cycles ago
    if (st[2].valid && st[2].line_check) begin
      cov_line_checked++;
      if (line_o != st[2].line_want) begin
        fail($sformatf("line data of the %s pass of mshr %0d wrong", st[2].op.kind.name(),
                       int'(st[2].op.mshr)));
      end
    end
    snp_hold_prev = snp_hold_o || (snprsp_valid_i && snprsp_i.dirty);

    // inputs delivered this cycle
    if (fill_valid_i) begin
      int m;
      m = int'(fill_mshr_i);
      if (!(ent[m].busy && ent[m].needs_fill && ent[m].rd_done)) fail("fill for a quiet mshr");
      ent[m].beats[fill_beat_i] = 1'b1;
      ent[m].beat_cyc = cyc;
      ent[m].fill_line.data[int'(fill_beat_i)*BeatBits+:BeatBits] = fill_data_i;
      ent[m].fill_line.poison[int'(fill_beat_i)*WordsPerBeat+:WordsPerBeat] =
          {WordsPerBeat{fill_err_i || fill_poison_i}};
      ent[m].fill_err |= fill_err_i;
      foreach (fills[i]) begin
        if (fills[i].due <= cyc) begin
          fills.delete(i);
          break;
        end
      end
    end
    if (wbuf_l2_valid_i) begin
      for (int m = 0; m < M; m++) begin
        if (ent[m].busy && ent[m].wbuf_held && ent[m].wbuf == int'(wbuf_l2_idx_i)
            && ent[m].vread_done && !ent[m].vread_landed) begin
          ent[m].vread_landed = 1'b1;
          update_elig(m);
        end
      end
      foreach (lands[i]) begin
        if (lands[i].due <= cyc) begin
          lands.delete(i);
          break;
        end
      end
    end
    if (snprsp_valid_i) begin
      int m;
      int c;
      m = int'(snprsp_i.id.mshr);
      c = int'(snprsp_i.core);
      if (snprsp_i.id.victim) begin
        vic_plan[m][c].answered = 1'b1;
        ent[m].vic_answered[c]  = 1'b1;
        if (snprsp_i.dirty) begin
          ent[m].l1_dirty = 1'b1;
          cov_vic_l1_dirty++;
        end
        if (wbuf_snp_valid_o != snprsp_i.dirty
            || (snprsp_i.dirty && (int'(wbuf_snp_idx_o) != ent[m].wbuf
                                   || wbuf_snp_data_o != snprsp_i.line_data))) begin
          fail($sformatf("victim snoop data of mshr %0d not written to its buffer", m));
        end
        update_elig(m);
      end else begin
        req_plan[m][c].answered = 1'b1;
        ent[m].snp_answered[c]  = 1'b1;
        if (snprsp_i.final_state == FINAL_S) ent[m].snp_keep[c] = 1'b1;
        if (snprsp_i.dirty) begin
          ent[m].snp_dirty = 1'b1;
          ent[m].snp_dirty_data = snprsp_i.line_data;
        end
        if (ent[m].snp_answered == ent[m].snp_targets) ent[m].snp_done_cyc = cyc;
        if (wbuf_snp_valid_o) fail("request snoop data sent to a write-back buffer");
      end
      foreach (rsps[i]) begin
        if (rsps[i].due <= cyc) begin
          rsps.delete(i);
          break;
        end
      end
    end else if (wbuf_snp_valid_o) begin
      fail("write-back buffer snoop write without a response");
    end
    if (ack_valid_i) begin
      int c;
      int e;
      c = int'(ack_core_i);
      e = int'(ack_entry_i);
      if (!gt[c][e].valid) fail("acknowledge of a free grant entry");
      gt[c][e].valid   = 1'b0;
      gt[c][e].ack_cyc = cyc;
      foreach (ghist[c][i]) begin
        if (ghist[c][i].entry == e && ghist[c][i].ack_cyc < 0) ghist[c][i].ack_cyc = cyc;
      end
      while (ghist[c].size() > 64) void'(ghist[c].pop_front());
      gcnt[c]++;
      cov_grant_ack_clear++;
      foreach (acks[i]) begin
        if (acks[i].due <= cyc) begin
          acks.delete(i);
          break;
        end
      end
    end

    // memory side outputs
    if (rd_req_valid_o && rd_req_ready_i) begin
      int m;
      m = int'(rd_req_mshr_o);
      if (!(ent[m].busy && ent[m].needs_fill && !ent[m].rd_done && !ent[m].pass_taken)) begin
        fail($sformatf("memory read for mshr %0d that needs none", m));
      end
      if (rd_req_line_o != ent[m].req.line) fail("memory read of the wrong line");
      if (ent[m].l2_dirty && !(ent[m].vread_done && ent[m].vread_cyc < cyc)) begin
        fail($sformatf("memory read of mshr %0d before its dirty victim was read", m));
      end
      if (ent[m].l2_dirty) cov_read_after_vread++;
      for (int k = 0; k < M; k++) begin
        longint elig;
        elig = ent[k].l2_dirty ? ent[k].vread_cyc + 1 : ent[k].alloc_cyc + 1;
        if (k != m && ent[k].busy && ent[k].needs_fill && !ent[k].rd_done
            && ent[k].seq < ent[m].seq && (!ent[k].l2_dirty || ent[k].vread_done)
            && elig <= cyc) begin
          fail($sformatf("memory read of mshr %0d passed older mshr %0d", m, k));
        end
      end
      ent[m].rd_done = 1'b1;
      ent[m].rd_cyc  = cyc;
      begin
        longint due;
        bit err;
        due = cyc + 4 + urand(40);
        err = chance(5);
        fills.push_back('{due: due, mshr: m, beat: 0, data: {8{$urandom}}, err: err,
                        poison: chance(5)});
        fills.push_back('{due: due + urand(4), mshr: m, beat: 1, data: {8{$urandom}}, err: err,
                        poison: 1'b0});
      end
    end
    if (wbuf_req_valid_o && wbuf_gnt_valid_i) begin
      int found;
      found = -1;
      // no maintenance step reaches this bench
      if (wbuf_req_cmo_o) fail("write-back buffer request marked as maintenance");
      for (int m = 0; m < M; m++) begin
        if (ent[m].busy && ent[m].vic && ent[m].wbuf_need && !ent[m].wbuf_held
            && ent[m].vic_line == wbuf_req_line_o && ent[m].req.part == wbuf_req_part_o) begin
          found = m;
        end
      end
      if (found < 0) begin
        fail("write-back buffer request for no victim");
      end else begin
        ent[found].wbuf_held = 1'b1;
        ent[found].wbuf = int'(wbuf_gnt_idx_i);
        ent[found].wbuf_cyc = cyc;
        update_elig(found);
      end
      wbuf_busy[wbuf_gnt_idx_i] = 1'b1;
    end
    if (wbuf_done_valid_o) begin
      int found;
      found = -1;
      for (int m = 0; m < M; m++) begin
        if (ent[m].busy && ent[m].vic && ent[m].wbuf_held && !ent[m].wbuf_done_seen
            && ent[m].wbuf == int'(wbuf_done_idx_o)) begin
          found = m;
        end
      end
      if (found >= 0) begin
        if (!(ent[found].vic_elig && ent[found].vic_elig_cyc < cyc)) begin
          fail($sformatf("buffer of mshr %0d completed before its victim was safe", found));
        end
        if (wbuf_done_dirty_o != (ent[found].l2_dirty || ent[found].l1_dirty)) begin
          fail($sformatf("buffer of mshr %0d completed with dirty %0d", found, wbuf_done_dirty_o));
        end
        ent[found].wbuf_done_seen = 1'b1;
        confirm_vic_release(found);
      end else begin
        bit owed;
        owed = 1'b0;
        foreach (owed_done[i]) begin
          if (!owed && owed_done[i].idx == int'(wbuf_done_idx_o)) begin
            owed = 1'b1;
            if (owed_done[i].dirty != wbuf_done_dirty_o) fail("owed buffer completion dirty");
            owed_done.delete(i);
          end
        end
        if (!owed) fail("buffer completion for no victim");
      end
      wbuf_busy[wbuf_done_idx_o] = 1'b0;
    end

    // snoops toward the l1s
    for (int c = 0; c < C; c++) begin
      if (snp_valid_o[c] && !head_seen[c]) begin
        head_seen[c]  = 1'b1;
        head_first[c] = cyc;
      end
      if (snp_pop_i[c]) begin
        svl2_snp_t s;
        int m;
        bit victim;
        s = snp_o[c];
        m = int'(s.id.mshr);
        victim = s.id.victim;
        if (victim) begin
          if (!(vic_plan[m][c].planned && !vic_plan[m][c].issued) || s.line != ent[m].vic_line
              || s.op != SNP_INV) begin
            fail($sformatf("unexpected victim snoop of mshr %0d to core %0d", m, c));
          end
          if (ent[m].wbuf_need && !(ent[m].wbuf_held && ent[m].wbuf_cyc < head_first[c])) begin
            fail($sformatf("victim snoop of mshr %0d sent before its buffer was held", m));
          end
          vic_plan[m][c].issued = 1'b1;
        end else begin
          if (!(req_plan[m][c].planned && !req_plan[m][c].issued) || s.line != ent[m].req.line
              || s.op != ent[m].snp_op) begin
            fail($sformatf("unexpected request snoop of mshr %0d to core %0d", m, c));
          end
          req_plan[m][c].issued = 1'b1;
        end
        if (s.id.bank != 1'b0) fail("snoop id names the wrong bank");
        // no snoop for a line overtakes an unacknowledged grant of that line
        foreach (ghist[c][i]) begin
          if (ghist[c][i].line == s.line && ghist[c][i].wr_cyc <= ent[m].alloc_cyc
              && (ghist[c][i].ack_cyc < 0 || ghist[c][i].ack_cyc >= head_first[c] - 1)) begin
            fail($sformatf(
                 "snoop of %h to core %0d overtook grant entry %0d", s.line, c, ghist[c][i].entry));
          end
        end
        // some back-invalidations answer late, so a fill can finish under the victim lock
        rsps.push_back('{due: cyc + ((victim && chance(25)) ? 30 + urand(80) : 1 + urand(12)),
                       core: c, mshr: m, victim: victim});
        head_seen[c] = 1'b0;
      end
    end

    // op into the pipe, or a port op
    st_new = EmptyStage;
    if (op_valid_o && op_ready_i) begin
      take_op();
    end else if (inject_now) begin
      st_new = inject_stage;
      txn_busy[st_new.req.txn] = 1'b1;
      out_lines.push_back(st_new.req.line);
      out_srcs.push_back(st_new.req.src);
    end
    if (st_new.valid && st_new.rsv_core) begin
      if (gcnt[st_new.req.src] == 0) fail("reservation with no free grant entry");
      gcnt[st_new.req.src]--;
    end

    // s4 command applied, then s3 and s2 lookups recorded
    apply_s4();
    if (st[1].valid) begin
      if (st[1].from_mshr) st[1] = decide_pass(st[1]);
      else st[1] = decide_request(st[1], 1'b0, 0);
    end
    if (st[0].valid) begin
      st[0].pin_ways   = pin_ways_o;
      st[0].pin_holder = int'(pin_holder_o);
      if (!st[0].from_mshr) begin
        st[0].allowed = chance(50) ? Ways'(1) << urand(Ways) : Ways'($urandom);
        if (st[0].allowed == '0) st[0].allowed = '1;
      end
    end
    st[2] = st[1];
    st[1] = st[0];
    st[0] = st_new;
  endtask

  // waiters that should have been replayed, and the final drain
  task automatic check_timeouts();
    for (int h = 0; h < M; h++) begin
      for (int k = 0; k < 3; k++) begin
        if (lists[h][k].size() > 0 && cyc - lists[h][k][0].enq_cyc > WaitTimeout) begin
          fail($sformatf(
               "waiter on list %0d of mshr %0d not replayed for %0d cycles", k, h, WaitTimeout));
          lists[h][k][0].enq_cyc = cyc;
        end
      end
    end
  endtask

  function automatic bit quiet();
    if (wait_items() != 0) return 1'b0;
    if (fills.size() != 0 || lands.size() != 0 || rsps.size() != 0 || acks.size() != 0) begin
      return 1'b0;
    end
    if (st[0].valid || st[1].valid || st[2].valid) return 1'b0;
    for (int m = 0; m < M; m++) begin
      if (ent[m].busy && !ent[m].free_elig) return 1'b0;
      if (ent[m].busy && ent[m].wbuf_need && !ent[m].wbuf_done_seen) return 1'b0;
    end
    if (owed_done.size() != 0) return 1'b0;
    return int'(free_mshr_count_o) == M;
  endfunction

  task automatic idle_inputs();
    line_rd_i = 1'b0;
    line_rd_mshr_i = '0;
    cmd_valid_i = 1'b0;
    cmd_i = '0;
    snoop_cmd_i = '0;
    grant_wr_valid_i = 1'b0;
    grant_wr_core_i = '0;
    grant_wr_entry_i = '0;
    grant_wr_line_i = '0;
    lock_line_i = '0;
    pin_set_i = '0;
    op_ready_i = 1'b0;
    grant_ok_i = '0;
    rsp_ok_i = '0;
    pipe_set_valid_i = '0;
    pipe_set_i = '0;
    rd_req_ready_i = 1'b0;
    fill_valid_i = 1'b0;
    fill_mshr_i = '0;
    fill_beat_i = 1'b0;
    fill_data_i = '0;
    fill_err_i = 1'b0;
    fill_poison_i = 1'b0;
    wbuf_gnt_valid_i = 1'b0;
    wbuf_gnt_idx_i = '0;
    wbuf_l2_valid_i = 1'b0;
    wbuf_l2_idx_i = '0;
    snp_pop_i = '0;
    snprsp_valid_i = 1'b0;
    snprsp_i = '0;
    ack_valid_i = 1'b0;
    ack_core_i = '0;
    ack_entry_i = '0;
  endtask

  initial begin
    int seed;
    int drain;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 20000;
    void'($urandom(seed));
    p_inject = 30 + urand(60);
    p_op_ready = 50 + urand(50);
    p_rd_ready = 30 + urand(70);
    p_wbuf_gnt = 20 + urand(80);
    p_pop = 20 + urand(80);
    p_rsp_ok = 70 + urand(30);
    p_long_ack = 2 + urand(10);
    $display("tb_mshr cfg %0d seed %0d: inject %0d ready %0d rd %0d wbuf %0d pop %0d rsp_ok %0d",
             CfgSel, seed, p_inject, p_op_ready, p_rd_ready, p_wbuf_gnt, p_pop, p_rsp_ok);

    num_sets = (Cfg.sets > 1) ? 2 : 1;
    for (int s = 0; s < num_sets; s++) begin
      for (int t = 1; t <= 6; t++) pool.push_back(mk_line(s, t));
    end
    wbuf_busy = new[Cfg.wbufs];
    for (int m = 0; m < M; m++) ent[m] = EmptyEntry;
    for (int c = 0; c < C; c++) begin
      gcnt[c] = G;
      for (int e = 0; e < G; e++) gt[c][e] = '{valid: 1'b0, line: '0, wr_cyc: 0, ack_cyc: -1};
    end
    rsp_block = '0;
    for (int i = 0; i < 3; i++) st[i] = EmptyStage;
    cyc = 0;
    errors = 0;
    injecting = 1'b1;

    idle_inputs();

    repeat (3) @(posedge clk_i);
    #1 rst_ni = 1'b1;

    drain = 0;
    while (1) begin
      @(posedge clk_i);
      #1;
      cyc++;
      step_a();
      #1;
      step_b();
      @(negedge clk_i);
      step_c();
      check_timeouts();
      if (cyc == max_cycles) injecting = 1'b0;
      if (!injecting) begin
        drain++;
        if (quiet()) break;
        if (drain > 20000) begin
          fail("traffic did not drain");
          break;
        end
      end
    end

    // every resource returned, with the inputs idle
    @(posedge clk_i);
    #1;
    idle_inputs();
    repeat (4) @(posedge clk_i);
    #1;
    if (int'(free_mshr_count_o) != M)
      fail($sformatf("free mshr count %0d at end", free_mshr_count_o));
    if (int'(free_wait_count_o) != W)
      fail($sformatf("free wait count %0d at end", free_wait_count_o));
    if (snp_pending_o != '0) fail("snoops pending at end");
    if (snp_valid_o != '0) fail("snoops queued at end");
    foreach (txn_busy[t]) if (txn_busy[t]) fail($sformatf("request txn %0d never finished", t));

    $display("coverage: takeover %0d replay_line %0d replay_late %0d replay_victim %0d",
             cov_takeover, cov_replay_line, cov_replay_late, cov_replay_victim);
    $display("coverage: replay_pinned %0d wait_victim %0d wait_pinned %0d snoop_held %0d",
             cov_replay_pinned, cov_wait_victim, cov_wait_pinned, cov_snoop_held);
    $display("coverage: keep %0d req_dirty %0d vic_l1_dirty %0d read_after_vread %0d", cov_keep,
             cov_req_dirty, cov_vic_l1_dirty, cov_read_after_vread);
    $display("coverage: done_before_vic %0d deferred %0d lock_victim_probe %0d retry %0d",
             cov_done_before_vic, cov_deferred, cov_lock_victim_probe, cov_retry);
    $display("coverage: ack_clear %0d closed_wait %0d", cov_grant_ack_clear, cov_closed_wait);
    $display("coverage: lines checked %0d snoop data held %0d", cov_line_checked,
             cov_snp_data_held);
    if (cov_takeover == 0 || cov_replay_line == 0 || cov_replay_victim == 0
        || cov_replay_pinned == 0 || cov_snoop_held == 0 || cov_keep == 0 || cov_req_dirty == 0
        || cov_vic_l1_dirty == 0 || cov_read_after_vread == 0 || cov_done_before_vic == 0
        || cov_deferred == 0 || cov_lock_victim_probe == 0 || cov_grant_ack_clear == 0
        || cov_closed_wait == 0 || cov_line_checked == 0) begin
      fail("a required scenario was not exercised");
    end
    if (errors == 0) $display("PASS tb_mshr cfg %0d seed %0d cycles %0d", CfgSel, seed, cyc);
    else $display("FAIL tb_mshr cfg %0d seed %0d: %0d errors", CfgSel, seed, errors);
    $finish;
  end

endmodule
