module tb_tagpipe #(
    parameter int unsigned CfgSel = 0
);
  import svl2_pkg::*;

  localparam svl2_cfg_t Cfg = (CfgSel == 1) ? CfgFormal : (CfgSel == 2) ? CfgPnr :
      (CfgSel == 3) ? CfgFull : CfgSmall;
  localparam int unsigned Bank = (Cfg.banks > 1) ? 1 : 0;
  localparam int Cores = int'(Cfg.cores);
  localparam int Sets = int'(Cfg.sets);
  localparam int Ways = int'(Cfg.ways);
  localparam int Mshrs = int'(Cfg.mshrs);
  localparam int Parts = int'(Cfg.partitions);
  localparam int WaitEntries = int'(Cfg.wait_entries);
  localparam int GrantEntries = int'(Cfg.grant_entries);
  localparam int RspSlots = int'(Cfg.rsp_slots);
  localparam int SetBits = int'(idx_bits(Cfg.sets));
  localparam int WayBits = int'(idx_bits(Cfg.ways));
  localparam int MshrBits = int'(idx_bits(Cfg.mshrs));
  localparam int GrantBits = int'(idx_bits(Cfg.grant_entries));
  localparam int BankBits = int'(bank_bits(Cfg.banks));
  localparam int TagBits = int'(tag_bits(Cfg.pa_bits, Cfg.banks, Cfg.sets));
  localparam int OccBits = $clog2(Sets * Ways + 1);
  localparam int MshrCountBits = $clog2(Mshrs + 1);
  localparam int WaitCountBits = $clog2(WaitEntries + 1);
  // tags used per set: more than the ways, so that misses evict; traffic stays on a few sets
  localparam int TagsPerSet = Ways + 3;
  localparam int TrafficSets = (Sets < 4) ? Sets : 4;
  // larger pools see longer transactions, so that they fill up as in the small builds
  localparam int Pressure = ((Mshrs > WaitEntries) ? Mshrs : WaitEntries) / 2;

  typedef logic [Cores-1:0] cores_t;
  typedef logic [Ways-1:0] ways_t;

  typedef struct packed {
    logic [TagBits-1:0] tag;
    logic valid;
    logic dirty;
    logic excl;
    cores_t pres;
    part_id_t part;
  } dir_way_t;

  // decision tables of the specification (first matching row wins, -1 matches anything)

  localparam int Any = -1;
  localparam int ClsRs = 0;
  localparam int ClsRu = 1;
  localparam int ClsCuPresent = 2;
  localparam int ClsCuAbsent = 3;

  typedef enum int {
    ActWaitLock,
    ActRetry,
    ActGrant,
    ActTxnSnoop,
    ActTxnFill,
    ActWaitPinned
  } req_act_e;

  // GkReadShared: S if another core stays present, else E
  typedef enum int {
    GkReadShared,
    GkExclusive,
    GkDataless,
    GkNone
  } grant_kind_e;

  typedef struct {
    int lock;
    int wait_free;
    int hit;
    int cls;
    int excl;
    int others;
    int victim_ok;
    int pinned;
    req_act_e act;
    grant_kind_e gk;
    snp_op_e snoop;
    string name;
  } req_row_t;

  typedef enum int {
    TxnTakeover,
    TxnAlloc,
    TxnRetryQuota,
    TxnRetryMshr,
    TxnRetryToken
  } txn_act_e;

  typedef struct {
    int replay;
    int part_ok;
    int mshr_free;
    int fill;
    int token_ok;
    txn_act_e act;
    string name;
  } txn_row_t;

  typedef enum int {
    WrPark,
    WrAccept,
    WrStale,
    WrEvict
  } wr_act_e;

  typedef struct {
    int lock_pending;
    int hit;
    int writeback;
    int owner;
    wr_act_e act;
    string name;
  } wr_row_t;

  req_row_t req_table[$];
  txn_row_t txn_table[$];
  wr_row_t  wr_table [$];

  function automatic void add_req(int lock, int wait_free, int hit, int cls, int excl, int others,
                                  int victim_ok, int pinned, req_act_e act, grant_kind_e gk,
                                  snp_op_e snoop, string name);
    req_row_t r;
    r.lock = lock;
    r.wait_free = wait_free;
    r.hit = hit;
    r.cls = cls;
    r.excl = excl;
    r.others = others;
    r.victim_ok = victim_ok;
    r.pinned = pinned;
    r.act = act;
    r.gk = gk;
    r.snoop = snoop;
    r.name = name;
    req_table.push_back(r);
  endfunction

  function automatic void add_txn(int replay, int part_ok, int mshr_free, int fill, int token_ok,
                                  txn_act_e act, string name);
    txn_row_t r;
    r.replay = replay;
    r.part_ok = part_ok;
    r.mshr_free = mshr_free;
    r.fill = fill;
    r.token_ok = token_ok;
    r.act = act;
    r.name = name;
    txn_table.push_back(r);
  endfunction

  function automatic void add_wr(int lock_pending, int hit, int writeback, int owner, wr_act_e act,
                                 string name);
    wr_row_t r;
    r.lock_pending = lock_pending;
    r.hit = hit;
    r.writeback = writeback;
    r.owner = owner;
    r.act = act;
    r.name = name;
    wr_table.push_back(r);
  endfunction

  function automatic void build_tables();
    //      lock wfree hit cls           excl others vok  pin
    add_req(1, 1, Any, Any, Any, Any, Any, Any, ActWaitLock, GkNone, SNP_INV, "req_lock_wait");
    add_req(1, 0, Any, Any, Any, Any, Any, Any, ActRetry, GkNone, SNP_INV, "req_lock_retry");
    add_req(0, Any, 1, ClsRs, 0, 0, Any, Any, ActGrant, GkReadShared, SNP_SHARED, "rs_hit_grant_e");
    add_req(0, Any, 1, ClsRs, 0, 1, Any, Any, ActGrant, GkReadShared, SNP_SHARED, "rs_hit_grant_s");
    add_req(0, Any, 1, ClsRs, 1, 0, Any, Any, ActGrant, GkReadShared, SNP_SHARED,
            "rs_hit_own_stale_excl");
    add_req(0, Any, 1, ClsRs, 1, 1, Any, Any, ActTxnSnoop, GkNone, SNP_SHARED, "rs_hit_snoop");
    add_req(0, Any, 1, ClsRu, Any, 0, Any, Any, ActGrant, GkExclusive, SNP_INV, "ru_hit_grant");
    add_req(0, Any, 1, ClsRu, Any, 1, Any, Any, ActTxnSnoop, GkNone, SNP_INV, "ru_hit_snoop");
    add_req(0, Any, 1, ClsCuAbsent, Any, 0, Any, Any, ActGrant, GkExclusive, SNP_INV,
            "cu_absent_grant");
    add_req(0, Any, 1, ClsCuAbsent, Any, 1, Any, Any, ActTxnSnoop, GkNone, SNP_INV,
            "cu_absent_snoop");
    add_req(0, Any, 1, ClsCuPresent, Any, 0, Any, Any, ActGrant, GkDataless, SNP_INV,
            "cu_present_dataless");
    add_req(0, Any, 1, ClsCuPresent, Any, 1, Any, Any, ActTxnSnoop, GkNone, SNP_INV,
            "cu_present_snoop");
    add_req(0, Any, 0, Any, Any, Any, 1, Any, ActTxnFill, GkNone, SNP_INV, "miss");
    add_req(0, 1, 0, Any, Any, Any, 0, 1, ActWaitPinned, GkNone, SNP_INV, "miss_pinned_wait");
    add_req(0, Any, 0, Any, Any, Any, 0, Any, ActRetry, GkNone, SNP_INV, "miss_no_way_retry");

    //      replay part mshr fill token
    add_txn(1, 0, Any, Any, Any, TxnRetryQuota, "takeover_refused");
    add_txn(1, 1, Any, 1, 0, TxnRetryToken, "takeover_no_token");
    add_txn(1, 1, Any, Any, Any, TxnTakeover, "takeover");
    add_txn(0, 0, Any, Any, Any, TxnRetryQuota, "alloc_refused_quota");
    add_txn(0, 1, 0, Any, Any, TxnRetryMshr, "alloc_no_mshr");
    add_txn(0, 1, 1, 1, 0, TxnRetryToken, "alloc_no_token");
    add_txn(0, 1, 1, Any, Any, TxnAlloc, "alloc");

    add_wr(1, Any, Any, Any, WrPark, "write_park");
    add_wr(0, 1, 1, 1, WrAccept, "writeback_owner");
    add_wr(0, 1, 1, 0, WrStale, "writeback_stale_hit");
    add_wr(0, 1, 0, Any, WrEvict, "evict_hit");
    add_wr(0, 0, Any, Any, WrStale, "write_miss");
  endfunction

  function automatic bit field_match(int want, int have);
    return (want == Any) || (want == have);
  endfunction

  // tree plru of the specification: node n has children 2n+1 and 2n+2, a clear bit sends the
  // victim search to the lower half, a touch points every node on the path away from the way

  bit plru[Sets][Ways];

  function automatic int plru_pick(int set, ways_t cand, int node, int lo, int hi);
    int mid;
    bit lower_has;
    bit upper_has;
    if (hi - lo == 1) return lo;
    mid = (lo + hi) / 2;
    lower_has = 0;
    upper_has = 0;
    for (int w = lo; w < mid; w++) lower_has |= cand[w];
    for (int w = mid; w < hi; w++) upper_has |= cand[w];
    if ((plru[set][node] && upper_has) || !lower_has) begin
      return plru_pick(set, cand, 2 * node + 2, mid, hi);
    end
    return plru_pick(set, cand, 2 * node + 1, lo, mid);
  endfunction

  function automatic void plru_touch(int set, int way);
    int node = 0;
    int lo = 0;
    int hi = Ways;
    while (hi - lo > 1) begin
      int mid = (lo + hi) / 2;
      if (way < mid) begin
        plru[set][node] = 1;
        node = 2 * node + 1;
        hi = mid;
      end else begin
        plru[set][node] = 0;
        node = 2 * node + 2;
        lo = mid;
      end
    end
  endfunction

  // clock, reset, design under test

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic init_done;
  logic port_valid;
  svl2_port_op_t port_op;
  logic port_ready;
  logic [2:0] busy_valid;
  logic [2:0][15:0] busy_set;
  logic [Cores-1:0] grant_ok;
  logic [Cores-1:0] rsp_ok;
  logic [Cores-1:0] rsp_pop;
  logic wr_valid;
  wr_outcome_e wr_outcome;
  logic [1:0] wr_core;
  logic mshr_valid;
  svl2_mshr_op_t mshr_op;
  logic mshr_ready;
  logic mshr_line_rd;
  logic [MshrBits-1:0] mshr_line_rd_mshr;
  svl2_line_t mshr_line;
  logic [SetBits-1:0] pin_set;
  logic [Ways-1:0] pin_ways;
  logic [MshrBits-1:0] pin_holder;
  line_addr_t lock_line;
  logic lock_hit;
  logic [MshrBits-1:0] lock_idx;
  logic lock_victim;
  logic lock_closed;
  logic [Mshrs-1:0] mshr_closed;
  logic [MshrCountBits-1:0] free_mshr_count;
  logic [WaitCountBits-1:0] free_wait_count;
  logic [MshrBits-1:0] alloc_idx;
  logic mshr_cmd_valid;
  svl2_mshr_cmd_t mshr_cmd;
  logic [Mshrs-1:0][Cores-1:0] snp_pending;
  logic [Cores-1:0][GrantBits-1:0] grant_free_idx;
  logic [Cores-1:0] ack_free;
  svl2_snoop_cmd_t snoop_cmd;
  logic grant_wr_valid;
  logic [1:0] grant_wr_core;
  logic [GrantBits-1:0] grant_wr_entry;
  line_addr_t grant_wr_line;
  logic data_cmd_valid;
  svl2_data_cmd_t data_cmd;
  logic scrub_valid;
  logic [SetBits-1:0] scrub_set;
  logic [WayBits-1:0] scrub_way;
  svl2_line_t scrub_line;
  logic scrub_ready;
  logic [Parts-1:0][Ways-1:0] part_ways;
  logic [Parts-1:0] part_admit;
  logic [Parts-1:0] token_ok;
  logic [Parts-1:0] retry_pending;
  logic wait_hold;
  logic [MshrCountBits-1:0] rsv_mshr_count;
  logic [WaitCountBits-1:0] rsv_wait_count;
  logic credit_valid;
  part_id_t credit_part;
  requester_t credit_src;
  logic credit_ready;
  logic credit_requeue;
  svl2_adm_event_t adm_s4;
  svl2_adm_hint_t adm_s3;
  logic [Parts-1:0][OccBits-1:0] part_occ;
  logic miss_valid;
  part_id_t miss_part;
  logic retry_valid;
  part_id_t retry_part;
  requester_t retry_src;
  logic cmo_step_valid;
  svl2_cmo_step_t cmo_step;
  logic cmo_step_ready;
  logic cmo_rsp_valid;
  svl2_cmo_rsp_t cmo_rsp;

  svl2_tagpipe #(
      .Cfg (Cfg),
      .Bank(Bank)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .init_done_o       (init_done),
      .port_op_valid_i   (port_valid),
      .port_op_i         (port_op),
      .port_op_ready_o   (port_ready),
      .stage_set_valid_o (busy_valid),
      .stage_set_o       (busy_set),
      .grant_ok_o        (grant_ok),
      .rsp_ok_o          (rsp_ok),
      .rsp_pop_i         (rsp_pop),
      .wr_outcome_valid_o(wr_valid),
      .wr_outcome_o      (wr_outcome),
      .wr_outcome_core_o (wr_core),
      .mshr_op_valid_i   (mshr_valid),
      .mshr_op_i         (mshr_op),
      .mshr_op_ready_o   (mshr_ready),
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
      .ram_valid_o       (),
      .ram_write_o       (),
      .ram_set_o         (),
      .ram_way_o         (),
      .ram_wdata_o       (),
      .data_cmd_valid_o  (data_cmd_valid),
      .data_cmd_o        (data_cmd),
      .scrub_valid_i     (scrub_valid),
      .scrub_set_i       (scrub_set),
      .scrub_way_i       (scrub_way),
      .scrub_line_i      (scrub_line),
      .scrub_ready_o     (scrub_ready),
      .scrub_check_o     (),
      .scrub_cancel_i    (1'b0),
      .part_ways_i       (part_ways),
      .part_occ_o        (part_occ),
      .miss_valid_o      (miss_valid),
      .miss_part_o       (miss_part),
      .retry_valid_o     (retry_valid),
      .retry_part_o      (retry_part),
      .retry_src_o       (retry_src),
      .part_admit_i      (part_admit),
      .token_ok_i        (token_ok),
      .retry_gate_i      (retry_pending),
      .wait_hold_i       (wait_hold),
      .rsv_mshr_count_i  (rsv_mshr_count),
      .rsv_wait_count_i  (rsv_wait_count),
      .credit_valid_i    (credit_valid),
      .credit_part_i     (credit_part),
      .credit_src_i      (credit_src),
      .credit_ready_o    (credit_ready),
      .credit_requeue_o  (credit_requeue),
      .cmo_step_valid_i  (cmo_step_valid),
      .cmo_step_i        (cmo_step),
      .cmo_step_ready_o  (cmo_step_ready),
      .cmo_rsp_valid_o   (cmo_rsp_valid),
      .cmo_rsp_o         (cmo_rsp),
      .adm_s4_o          (adm_s4),
      .adm_s3_o          (adm_s3),
      .io_rsp_ok_o       (),
      .io_rsp_pop_i      (1'b0),
      .io_fetch_txn_o    (),
      .io_fetch_line_i   ('0),
      .io_fetch_strb_i   ('0),
      .io_base_busy_i    (1'b0)
  );

  // address helpers

  function automatic line_addr_t make_line(int tag, int set);
    line_addr_t line;
    line = line_addr_t'(tag);
    line = (line << SetBits) | line_addr_t'(set);
    line = (line << BankBits) | line_addr_t'(Bank);
    return line;
  endfunction

  function automatic int line_set(line_addr_t line);
    return int'((line >> BankBits) & line_addr_t'((1 << SetBits) - 1));
  endfunction

  function automatic int line_tag(line_addr_t line);
    return int'(line >> (BankBits + SetBits));
  endfunction

  function automatic svl2_line_t random_line();
    svl2_line_t l;
    for (int i = 0; i < 18; i++) l[i*32+:32] = $urandom();
    l.poison = line_poison_t'($urandom());
    return l;
  endfunction

  // reference state

  dir_way_t dir[Sets][Ways];
  int occ_ref[Parts];
  int grant_cnt[Cores];
  int rsp_cnt[Cores];

  // expected s4 result of one op
  typedef struct {
    string row;
    bit grant;
    bit rsp_valid;
    rsp_op_e rsp_op;
    bit has_data;
    data_kind_e dkind;
    bit wr_valid;
    wr_outcome_e wr;
    bit wait_valid;
    wait_kind_e wkind;
    int wholder;
    bit alloc;
    bit takeover;
    bit needs_fill;
    bit needs_snoop;
    snp_op_e sop;
    cores_t stargets;
    bit victim_valid;
    dir_way_t victim;
    bit done;
    bit deferred;
    bit replay_done;
    int way;
    bit upd;
    dir_way_t entry;
    bit touch;
    bit occ_inc;
    bit occ_dec;
    part_id_t occ_dec_part;
  } exp_t;

  typedef enum int {
    SrcPort,
    SrcScrub,
    SrcMshr,
    SrcCredit,
    SrcCmo
  } src_e;

  typedef struct {
    bit valid;
    int id;
    src_e src;
    pipe_kind_e kind;
    svl2_bank_req_t req;
    int set;
    int mshr;
    bit replay;
    bit rsv;
    bit credited;
    bit fresh;
    cores_t keep;
    bit sdirty;
    int way;
    int wbuf;
    svl2_line_t data;
    line_addr_t vline;
    bit is_core;
    int core;
    bit rsv_grant;
    bit rsv_rsp;
    ways_t pinned;
    int pin_holder;
    ways_t allowed;
    exp_t exp;
  } top_t;

  top_t stage1;
  top_t stage2;
  top_t stage3;
  top_t stage4;

  function automatic exp_t exp_none();
    exp_t e;
    e.row = "";
    e.grant = 0;
    e.rsp_valid = 0;
    e.rsp_op = RSP_COMP;
    e.has_data = 0;
    e.dkind = DATA_NONE;
    e.wr_valid = 0;
    e.wr = WR_DONE;
    e.wait_valid = 0;
    e.wkind = WAIT_LINE;
    e.wholder = 0;
    e.alloc = 0;
    e.takeover = 0;
    e.needs_fill = 0;
    e.needs_snoop = 0;
    e.sop = SNP_SHARED;
    e.stargets = '0;
    e.victim_valid = 0;
    e.victim = '0;
    e.done = 0;
    e.deferred = 0;
    e.replay_done = 0;
    e.way = 0;
    e.upd = 0;
    e.entry = '0;
    e.touch = 0;
    e.occ_inc = 0;
    e.occ_dec = 0;
    e.occ_dec_part = '0;
    return e;
  endfunction

  function automatic top_t top_none();
    top_t t;
    t.valid = 0;
    t.id = 0;
    t.src = SrcPort;
    t.kind = OP_REQ;
    t.req = '0;
    t.set = 0;
    t.mshr = 0;
    t.replay = 0;
    t.rsv = 0;
    t.credited = 0;
    t.fresh = 0;
    t.keep = '0;
    t.sdirty = 0;
    t.way = 0;
    t.wbuf = 0;
    t.data = '0;
    t.vline = '0;
    t.is_core = 0;
    t.core = 0;
    t.rsv_grant = 0;
    t.rsv_rsp = 0;
    t.pinned = '0;
    t.pin_holder = 0;
    t.allowed = '0;
    t.exp = exp_none();
    return t;
  endfunction

  // neighbour models

  // mshr unit
  bit mb_busy[Mshrs];
  svl2_bank_req_t mb_req[Mshrs];
  int mb_set[Mshrs];
  int mb_way[Mshrs];
  bit mb_fill[Mshrs];
  bit mb_snoop[Mshrs];
  snp_op_e mb_sop[Mshrs];
  bit mb_done[Mshrs];
  bit mb_deferred[Mshrs];
  bit mb_inflight[Mshrs];
  bit mb_replaying[Mshrs];
  bit mb_vlock[Mshrs];
  line_addr_t mb_vline[Mshrs];
  bit mb_vread_needed[Mshrs];
  bit mb_vread_issued[Mshrs];
  bit mb_vread_done[Mshrs];
  longint mb_fill_at[Mshrs];
  cores_t mb_keep[Mshrs];
  bit mb_sdirty[Mshrs];
  // a maintenance entry locks its line through the victim lock alone
  bit mb_cmo[Mshrs];
  svl2_bank_req_t wl_line[Mshrs][$];
  svl2_bank_req_t wl_victim[Mshrs][$];
  svl2_bank_req_t wl_pinned[Mshrs][$];
  svl2_bank_req_t ordinary[$];
  int wait_used;
  // storms: back-to-back requests on locked lines with pools down to their last entry
  bit storm;
  // directed phases: the mshr and snoop models stand still and the port plays a script
  bit directed;
  svl2_port_op_t script[$];
  string row_of_line[line_addr_t];
  // retry credit reservations: random ones, and those of credited requests in flight
  int reserve_mshr;
  int reserve_wait;
  bit reserve_mode;
  int hold_mshr;
  int hold_wait;

  // snoop unit
  cores_t req_pend[Mshrs];
  cores_t vic_pend[Mshrs];
  bit gt_valid[Cores][GrantEntries];
  line_addr_t gt_line[Cores][GrantEntries];
  int ack_pick[Cores];

  // data unit
  int rsp_queue[Cores];
  bit pop_pick[Cores];

  // current offers
  bit offer_mshr;
  svl2_mshr_op_t offer_mshr_op;
  svl2_line_t offer_mshr_line;
  // the line of each mshr as its ram holds it, written when a pass that carries it is taken
  svl2_line_t mshr_line_store[Mshrs];
  int offer_mshr_kind;
  int offer_mshr_entry;
  bit offer_port;
  svl2_port_op_t offer_port_op;
  bit offer_scrub;
  int offer_scrub_set;
  int offer_scrub_way;
  svl2_line_t offer_scrub_line;
  svl2_port_op_t parked[$];
  longint parked_due[$];
  ways_t part_ways_ref[Parts];
  bit part_admit_ref[Parts];
  bit token_ref[Parts];
  bit pending_ref[Parts];
  bit wait_hold_ref;
  bit offer_credit;
  bit offer_cmo;
  svl2_cmo_step_t offer_cmo_step;
  longint cmo_taken_at;
  // directed phases: mshr passes played in order, and the s4 rows of every op in order
  svl2_cmo_step_t cmo_script[$];
  svl2_mshr_op_t mshr_script[$];
  int mshr_script_kind[$];
  int mshr_script_entry[$];
  string s4_rows[$];
  part_id_t offer_credit_part;
  requester_t offer_credit_src;

  localparam int OfferVread = 0;
  localparam int OfferFill = 1;
  localparam int OfferSnpdone = 2;
  localparam int OfferGrant = 3;
  localparam int OfferReplay = 4;
  localparam int OfferOrdinary = 5;

  // bookkeeping

  longint cycle;
  longint since_reset;
  bit model_init;
  bit need_cover;
  int errors;
  longint checks;
  int op_ids;
  int cov[string];
  int max_cycles;
  int port_rate;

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

  // lookups the mshr unit answers

  function automatic void lock_lookup(line_addr_t line, output bit hit, output int idx,
                                      output bit victim);
    hit = 0;
    idx = 0;
    victim = 0;
    for (int m = 0; m < Mshrs; m++) begin
      if (mb_busy[m] && !mb_cmo[m] && mb_req[m].line == line) begin
        hit = 1;
        idx = m;
        return;
      end
    end
    for (int m = 0; m < Mshrs; m++) begin
      if (mb_vlock[m] && mb_vline[m] == line) begin
        hit = 1;
        idx = m;
        victim = 1;
        return;
      end
    end
  endfunction

  // internal passes since the port last entered s1, and the bound of the tag pipe arbitration
  int port_losses = 0;
  localparam int PortLosses = 4;

  // a request-line holder with a pinned waiter, counting the one that s4 queues now
  function automatic bit holder_closed(int m);
    return wl_pinned[m].size() != 0 || (stage4.valid && stage4.exp.wait_valid &&
                                        stage4.exp.wkind == WAIT_PINNED && stage4.exp.wholder == m);
  endfunction

  function automatic void pin_lookup(int set, output ways_t ways, output int holder);
    ways   = '0;
    holder = 0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (mb_busy[m] && mb_set[m] == set) begin
        ways[mb_way[m]] = 1'b1;
        holder = m;
      end
    end
  endfunction

  function automatic int lowest_free_mshr();
    for (int m = 0; m < Mshrs; m++) if (!mb_busy[m]) return m;
    return 0;
  endfunction

  function automatic int free_mshrs();
    int n = 0;
    for (int m = 0; m < Mshrs; m++) if (!mb_busy[m]) n++;
    return n;
  endfunction

  function automatic int lowest_free_grant(int c);
    for (int e = 0; e < GrantEntries; e++) if (!gt_valid[c][e]) return e;
    return 0;
  endfunction

  // s3 decision of the reference model

  function automatic cores_t self_of(top_t op);
    cores_t s = '0;
    if (op.is_core) s[op.core] = 1'b1;
    return s;
  endfunction

  function automatic rsp_op_e grant_op(grant_kind_e gk, cores_t remaining);
    case (gk)
      GkDataless: return RSP_GRANT_E_DATALESS;
      GkReadShared: return (remaining != '0) ? RSP_GRANT_S : RSP_GRANT_E;
      default: return RSP_GRANT_E;
    endcase
  endfunction

  // grant kind of a completion pass, from the request on the current row
  function automatic grant_kind_e completion_kind(req_op_e op, bit self_present);
    if (op == REQ_READ_SHARED) return GkReadShared;
    if (op == REQ_CLEAN_UNIQUE && self_present) return GkDataless;
    return GkExclusive;
  endfunction

  // presence and exclusive bit after a grant
  function automatic void apply_grant(ref exp_t e, input rsp_op_e op, input cores_t base,
                                      input cores_t self);
    e.grant = 1;
    e.rsp_valid = 1;
    e.rsp_op = op;
    e.has_data = (op != RSP_GRANT_E_DATALESS);
    e.touch = 1;
    e.upd = 1;
    if (op == RSP_GRANT_S) begin
      e.entry.pres = base | self;
      e.entry.excl = 0;
    end else begin
      e.entry.pres = self;
      e.entry.excl = 1;
    end
  endfunction

  function automatic exp_t predict(top_t op, int s4_mshr_delta, int s4_wait_delta);
    exp_t e;
    dir_way_t row[Ways];
    cores_t self;
    ways_t cand;
    ways_t free_cand;
    int hit_way;
    bit hit;
    int victim;
    bit victim_ok;
    bit lhit;
    int lidx;
    bit lvic;
    int mshr_count;
    int wait_count;
    bit wait_free;
    bit mshr_free;
    bit part_ok;
    bit token_ok_now;
    bit gate;

    e = exp_none();
    self = self_of(op);
    for (int w = 0; w < Ways; w++) row[w] = dir[op.set][w];

    hit = 0;
    hit_way = 0;
    for (int w = 0; w < Ways; w++) begin
      if (row[w].valid && int'(row[w].tag) == line_tag(op.req.line)) begin
        hit = 1;
        hit_way = w;
      end
    end

    // victim of the specification: lowest invalid allowed unpinned way, else plru among them
    cand = op.allowed & ~op.pinned;
    free_cand = '0;
    for (int w = 0; w < Ways; w++) free_cand[w] = cand[w] && !row[w].valid;
    victim_ok = (cand != '0);
    victim = 0;
    if (free_cand != '0) begin
      for (int w = Ways - 1; w >= 0; w--) if (free_cand[w]) victim = w;
    end else if (victim_ok) begin
      victim = plru_pick(op.set, cand, 0, 0, Ways);
    end

    // a credited request is always admitted; a new request of a partition with retries
    // pending gets nothing that it would have to take
    lock_lookup(op.req.line, lhit, lidx, lvic);
    mshr_count = int'(free_mshr_count) - int'(rsv_mshr_count) + s4_mshr_delta;
    wait_count = int'(free_wait_count) - int'(rsv_wait_count) + s4_wait_delta;
    gate = op.fresh && retry_pending[op.req.part];
    mshr_free = op.credited || (mshr_count > 0 && !gate);
    wait_free = op.credited || (wait_count > 0 && !gate && !(op.fresh && wait_hold));
    part_ok = op.credited || (part_admit[op.req.part] && !gate);
    token_ok_now = op.credited || (token_ok[op.req.part] && !gate);
    if (op.kind == OP_CREDIT) begin
      e.row = "credit_pass";
      e.rsp_valid = 1;
      e.rsp_op = RSP_CREDIT;
      return e;
    end

    case (op.kind)
      OP_REQ: begin
        dir_way_t h;
        cores_t others;
        int cls;
        int lock;
        req_row_t r;
        bit found;
        h = row[hit?hit_way : victim];
        others = h.pres & ~self;
        if (op.req.op == REQ_READ_SHARED) cls = ClsRs;
        else if (op.req.op == REQ_READ_UNIQUE) cls = ClsRu;
        else if ((h.pres & self) != '0) cls = ClsCuPresent;
        else cls = ClsCuAbsent;
        lock = lhit && !(op.replay && lidx == op.mshr);
        if (lhit && op.replay && lidx == op.mshr) covered("replay_ignores_own_lock");
        found = 0;
        foreach (req_table[i]) begin
          if (!found && field_match(
                  req_table[i].lock, lock
              ) && field_match(
                  req_table[i].wait_free, wait_free
              ) && field_match(
                  req_table[i].hit, hit
              ) && field_match(
                  req_table[i].cls, cls
              ) && field_match(
                  req_table[i].excl, h.excl
              ) && field_match(
                  req_table[i].others, others != '0
              ) && field_match(
                  req_table[i].victim_ok, victim_ok
              ) && field_match(
                  req_table[i].pinned, op.pinned != '0
              )) begin
            r = req_table[i];
            found = 1;
          end
        end
        if (!found) $fatal(1, "request decision table has no row");
        e.row = r.name;
        e.replay_done = op.replay;
        e.way = hit ? hit_way : victim;
        e.entry = row[e.way];
        case (r.act)
          ActWaitLock: begin
            e.wait_valid = 1;
            e.wkind = lvic ? WAIT_VICTIM : (holder_closed(lidx) ? WAIT_PINNED : WAIT_LINE);
            e.wholder = lidx;
            if (lvic) e.row = {e.row, "_victim"};
            else if (holder_closed(lidx)) begin
              e.row = {e.row, "_closed"};
              covered("req_lock_wait_closed");
            end
          end
          ActRetry: begin
            e.rsp_valid = 1;
            e.rsp_op = RSP_RETRY;
          end
          ActWaitPinned: begin
            e.wait_valid = 1;
            e.wkind = WAIT_PINNED;
            e.wholder = op.pin_holder;
          end
          ActGrant: begin
            apply_grant(e, grant_op(r.gk, others), others, self);
            e.dkind = e.has_data ? DATA_READ : DATA_NONE;
          end
          default: begin
            txn_row_t t;
            bit tfound = 0;
            // a replay whose holder has a pinned waiter queues behind that waiter
            if (op.replay && holder_closed(op.mshr)) begin
              if (wait_free) begin
                e.wait_valid = 1;
                e.wkind = WAIT_PINNED;
                e.wholder = op.mshr;
                e.row = {e.row, "_closed_wait"};
                covered("replay_closed_wait");
              end else begin
                e.rsp_valid = 1;
                e.rsp_op = RSP_RETRY;
                e.row = {e.row, "_closed_retry"};
              end
              return e;
            end
            foreach (txn_table[i]) begin
              if (!tfound && field_match(
                      txn_table[i].replay, op.replay
                  ) && field_match(
                      txn_table[i].part_ok, part_ok
                  ) && field_match(
                      txn_table[i].mshr_free, mshr_free
                  ) && field_match(
                      txn_table[i].fill, r.act == ActTxnFill
                  ) && field_match(
                      txn_table[i].token_ok, token_ok_now
                  )) begin
                t = txn_table[i];
                tfound = 1;
              end
            end
            e.row = {e.row, "_", t.name};
            if (t.act == TxnRetryMshr && !gate &&
                int'(free_mshr_count) - int'(rsv_mshr_count) > 0) begin
              covered("bypass_mshr_taken_by_s4");
            end
            if (t.act == TxnRetryMshr && !gate && mshr_count > 0) begin
              fail("reference: mshr refused with room");
            end
            if (gate && t.act != TxnAlloc && t.act != TxnTakeover) covered("gated_retry");
            if (t.act == TxnRetryQuota || t.act == TxnRetryMshr || t.act == TxnRetryToken) begin
              e.rsp_valid = 1;
              e.rsp_op = RSP_RETRY;
            end else begin
              e.replay_done = 0;
              e.alloc = (t.act == TxnAlloc);
              e.takeover = (t.act == TxnTakeover);
              if (r.act == ActTxnSnoop) begin
                e.needs_snoop = 1;
                e.sop = r.snoop;
                e.stargets = others;
              end else begin
                e.needs_fill = 1;
                e.sop = SNP_INV;
                e.victim_valid = h.valid;
                e.victim = h;
                e.upd = 1;
                e.entry = '0;
                e.entry.tag = h.tag;
                e.entry.part = h.part;
                e.occ_dec = h.valid;
                e.occ_dec_part = h.part;
                if (h.valid) e.row = {e.row, "_evict"};
              end
            end
          end
        endcase
        // the op would have waited on the count it saw, but s4 took that entry
        if (!wait_free && !gate && !(op.fresh && wait_hold) &&
            int'(free_wait_count) - int'(rsv_wait_count) > 0 &&
            (lock || (!hit && !victim_ok && op.pinned != '0))) begin
          covered("bypass_wait_taken_by_s4");
        end
        if (op.credited) begin
          if (e.alloc) covered("credited_alloc");
          if (e.takeover) covered("credited_takeover");
          if (e.wait_valid) covered("credited_wait");
          if (e.grant) covered("credited_grant");
          if (e.rsp_valid && e.rsp_op == RSP_RETRY) fail("reference: credited request retried");
        end
      end

      // A replayed step that needs a transaction while its holder has a pinned waiter waits
      // behind that waiter, as a replayed request does.
      OP_CMO: begin
        svl2_cmo_txn_t txn;
        dir_way_t h;
        bit inval;
        bit work;
        bit lock;
        bit held;
        txn = svl2_cmo_txn_t'(op.req.txn);
        inval = (txn.op != CMO_CLEAN);
        h = row[hit_way];
        case (txn.op)
          CMO_CLEAN: work = h.excl || h.dirty;
          CMO_INV: work = (h.pres != '0);
          default: work = (h.pres != '0) || h.dirty;
        endcase
        lock = lhit && !(op.replay && lidx == op.mshr);
        held = op.replay && work && holder_closed(op.mshr);
        e.replay_done = op.replay;
        e.way = hit ? hit_way : victim;
        e.entry = row[e.way];
        e.rsp_valid = 1;
        e.rsp_op = RSP_COMP;
        if (!hit) begin
          e.row = "cmo_miss";
        end else if ((lock || held) && !wait_free) begin
          e.rsp_op = RSP_RETRY;
          e.row = lock ? "cmo_lock_retry" : "cmo_replay_closed_retry";
        end else if (lock) begin
          e.rsp_valid = 0;
          e.wait_valid = 1;
          e.wholder = lidx;
          e.wkind = lvic ? WAIT_VICTIM : (holder_closed(lidx) ? WAIT_PINNED : WAIT_LINE);
          e.row = lvic ? "cmo_lock_wait_victim" :
              (holder_closed(lidx) ? "cmo_lock_wait_closed" : "cmo_lock_wait");
        end else if (held) begin
          e.rsp_valid = 0;
          e.wait_valid = 1;
          e.wholder = op.mshr;
          e.wkind = WAIT_PINNED;
          e.row = "cmo_replay_closed_wait";
        end else if (!work) begin
          e.row = inval ? "cmo_nothing_inval" : "cmo_nothing";
          if (op.replay && holder_closed(op.mshr)) e.row = {e.row, "_closed"};
        end else if (part_ok && (op.replay || mshr_free)) begin
          e.replay_done = 0;
          e.alloc = !op.replay;
          e.takeover = op.replay;
          e.victim_valid = 1;
          e.victim = h;
          e.victim.pres = inval ? h.pres : '0;
          e.victim.dirty = (txn.op != CMO_INV) && h.dirty;
          e.victim.excl = (txn.op != CMO_INV) && h.excl;
          e.needs_snoop = !inval && h.excl;
          e.sop = SNP_SHARED;
          e.stargets = e.needs_snoop ? h.pres : '0;
          e.row = op.replay ? "cmo_takeover" : "cmo_alloc";
        end else begin
          e.rsp_op = RSP_RETRY;
          e.row = "cmo_refused";
        end
        if (hit && inval && !e.wait_valid && e.rsp_op == RSP_COMP) begin
          e.upd = 1;
          e.entry.valid = 0;
          e.entry.dirty = 0;
          e.entry.excl = 0;
          e.entry.pres = '0;
          e.occ_dec = 1;
          e.occ_dec_part = h.part;
        end
        if (op.credited && e.rsp_valid && e.rsp_op == RSP_RETRY) begin
          fail("reference: credited step retried");
        end
      end

      OP_WRITE: begin
        dir_way_t h;
        wr_row_t r;
        bit found;
        bit pend;
        bit owner;
        h = row[hit_way];
        pend = lhit && ((snp_pending[lidx] & self) != '0);
        owner = h.excl && h.pres == self && self != '0;
        found = 0;
        foreach (wr_table[i]) begin
          if (!found && field_match(
                  wr_table[i].lock_pending, pend
              ) && field_match(
                  wr_table[i].hit, hit
              ) && field_match(
                  wr_table[i].writeback, op.req.op == REQ_WRITE_BACK
              ) && field_match(
                  wr_table[i].owner, owner
              )) begin
            r = wr_table[i];
            found = 1;
          end
        end
        e.row = r.name;
        if (lhit && !pend) e.row = {e.row, "_locked"};
        e.wr_valid = 1;
        e.way = hit_way;
        e.entry = h;
        case (r.act)
          WrPark: e.wr = WR_PARK;
          WrAccept: begin
            e.rsp_valid = 1;
            e.rsp_op = RSP_COMP;
            e.dkind = DATA_WRITE;
            e.upd = 1;
            e.entry.dirty = 1;
            e.entry.pres = '0;
            e.entry.excl = 0;
          end
          WrEvict: begin
            e.rsp_valid = 1;
            e.rsp_op = RSP_COMP;
            e.upd = 1;
            e.entry.pres = h.pres & ~self;
            if ((h.pres & self) != '0) e.entry.excl = 0;
          end
          default: begin
            e.rsp_valid = 1;
            e.rsp_op = RSP_COMP;
          end
        endcase
      end

      OP_FILL: begin
        e.way = op.way;
        e.upd = 1;
        e.entry = '0;
        e.entry.tag = TagBits'(line_tag(op.req.line));
        e.entry.valid = 1;
        e.entry.part = op.req.part;
        e.occ_inc = 1;
        if (op.rsv) begin
          e.row = "fill_grant";
          apply_grant(e, RSP_GRANT_E, '0, self);
          e.dkind = DATA_WRITE_FWD;
          e.done  = 1;
        end else begin
          e.row = "fill_deferred";
          e.dkind = DATA_WRITE;
          e.deferred = 1;
        end
      end

      OP_SNPDONE: begin
        dir_way_t h;
        cores_t kept;
        bit self_present;
        h = row[hit_way];
        if (!hit) fail("reference: completion pass misses");
        e.way = hit_way;
        kept = h.pres & ~self & op.keep;
        self_present = (h.pres & self) != '0;
        e.upd = 1;
        e.entry = h;
        e.entry.pres = kept | (h.pres & self);
        e.entry.excl = 0;
        e.entry.dirty = h.dirty | op.sdirty;
        if (op.rsv) begin
          rsp_op_e g;
          g = grant_op(completion_kind(op.req.op, self_present), kept);
          apply_grant(e, g, kept, self);
          e.done = 1;
          if (op.sdirty) e.dkind = e.has_data ? DATA_WRITE_FWD : DATA_WRITE;
          else e.dkind = e.has_data ? DATA_READ : DATA_NONE;
          e.row = (g == RSP_GRANT_S) ? "snpdone_grant_s" :
              (g == RSP_GRANT_E) ? "snpdone_grant_e" : "snpdone_dataless";
          if (op.sdirty) e.row = {e.row, "_dirty"};
        end else begin
          e.deferred = 1;
          e.dkind = op.sdirty ? DATA_WRITE : DATA_NONE;
          e.row = op.sdirty ? "snpdone_deferred_dirty" : "snpdone_deferred";
        end
      end

      OP_GRANT: begin
        dir_way_t h;
        cores_t   others;
        rsp_op_e  g;
        h = row[hit_way];
        if (!hit) fail("reference: grant pass misses");
        others = h.pres & ~self;
        e.way = hit_way;
        e.entry = h;
        g = grant_op(completion_kind(op.req.op, (h.pres & self) != '0), others);
        apply_grant(e, g, others, self);
        e.dkind = e.has_data ? DATA_READ : DATA_NONE;
        e.done  = 1;
        e.row   = "grant_pass";
      end

      OP_VREAD: begin
        e.way   = op.way;
        e.dkind = DATA_READ;
        e.row   = "victim_read";
      end

      OP_SCRUB: begin
        e.way   = op.way;
        e.entry = row[op.way];
        e.dkind = row[op.way].valid ? DATA_WRITE : DATA_NONE;
        e.row   = row[op.way].valid ? "scrub_write" : "scrub_dropped";
      end

      default: ;
    endcase
    return e;
  endfunction

  // s4 check against the prediction, then its effects on the reference state and the models

  function automatic void check_s4(top_t op);
    exp_t e = op.exp;
    cores_t self = self_of(op);
    int idx;
    int gentry;
    bit exp_cmd;
    bit exp_snoop;
    bit exp_data;
    bit cmo_src;
    string tag;

    tag = $sformatf("op %0d (%s, %s)", op.id, op.kind.name(), e.row);
    cmo_src = (op.req.src == requester_t'(RequesterCmo));
    covered(e.row);
    if (op.src == SrcPort || op.src == SrcCmo) row_of_line[op.req.line] = e.row;
    if (directed) s4_rows.push_back(e.row);
    if (e.takeover) covered("takeover");

    idx = e.alloc ? lowest_free_mshr() : op.mshr;
    gentry = op.is_core ? lowest_free_grant(op.core) : 0;

    // mshr command
    exp_cmd = e.alloc || e.takeover || e.wait_valid || e.done || e.deferred || e.replay_done;
    check(mshr_cmd_valid == exp_cmd, {tag, ": mshr command valid"});
    if (exp_cmd && mshr_cmd_valid) begin
      check(mshr_cmd.alloc == e.alloc && mshr_cmd.takeover == e.takeover, {tag, ": alloc/takeover"
            });
      check(
          mshr_cmd.done == e.done && mshr_cmd.deferred == e.deferred &&
            mshr_cmd.replay_done == e.replay_done,
          {tag, ": done/deferred/replay_done"});
      check(mshr_cmd.kind == op.kind, {tag, ": command kind"});
      check(mshr_cmd.wait_valid == e.wait_valid, {tag, ": wait"});
      if (e.wait_valid) begin
        check(mshr_cmd.wait_kind == e.wkind && int'(mshr_cmd.wait_holder) == e.wholder, $sformatf(
              "%s: wait kind %s holder %0d, expected %s %0d",
              tag,
              mshr_cmd.wait_kind.name(),
              mshr_cmd.wait_holder,
              e.wkind.name(),
              e.wholder
              ));
        check(mshr_cmd.req == op.req, {tag, ": waiting request"});
      end
      if (e.alloc || e.takeover || e.done || e.deferred || e.replay_done) begin
        check(int'(mshr_cmd.mshr) == idx, $sformatf(
              "%s: mshr %0d, expected %0d", tag, mshr_cmd.mshr, idx));
      end
      // fields that only an allocation or takeover uses stay zero on every other command
      if (!(e.alloc || e.takeover)) begin
        check(!mshr_cmd.needs_fill && !mshr_cmd.needs_snoop && !mshr_cmd.victim_valid, {
              tag, ": allocation fields on a command that allocates nothing"});
      end
      if (e.alloc || e.takeover) begin
        check(mshr_cmd.req == op.req, {tag, ": allocated request"});
        check(int'(mshr_cmd.way) == e.way, $sformatf(
              "%s: way %0d, expected %0d", tag, mshr_cmd.way, e.way));
        check(mshr_cmd.needs_fill == e.needs_fill && mshr_cmd.needs_snoop == e.needs_snoop, {
              tag, ": needs fill/snoop"});
        check(mshr_cmd.victim_valid == e.victim_valid, {tag, ": victim valid"});
        if (e.victim_valid) begin
          check(mshr_cmd.victim_line == make_line(int'(e.victim.tag), op.set
                ) && mshr_cmd.victim_part == e.victim.part && mshr_cmd.victim_dirty ==
                    e.victim.dirty && mshr_cmd.victim_excl == e.victim.excl &&
                    mshr_cmd.victim_pres == MaxCores'(e.victim.pres) &&
                    mshr_cmd.victim_needs_snoop == (e.victim.pres != '0) &&
                    mshr_cmd.victim_needs_wbuf == (e.victim.dirty || e.victim.excl),
                {tag, ": victim record"});
        end
      end
    end

    // snoop command
    exp_snoop = (e.alloc || e.takeover) &&
        ((e.needs_snoop && e.stargets != '0) || (e.victim_valid && e.victim.pres != '0));
    check(snoop_cmd.valid == exp_snoop, {tag, ": snoop command valid"});
    if (exp_snoop && snoop_cmd.valid) begin
      check(int'(snoop_cmd.mshr) == idx && snoop_cmd.line == op.req.line, {tag, ": snoop mshr/line"
            });
      check(snoop_cmd.targets == MaxCores'(e.needs_snoop ? e.stargets : '0), {tag, ": snoop targets"
            });
      if (e.needs_snoop) check(snoop_cmd.op == e.sop, {tag, ": snoop op"});
      check(snoop_cmd.victim_valid == (e.victim_valid && e.victim.pres != '0), {
            tag, ": victim snoop valid"});
      if (e.victim_valid && e.victim.pres != '0) begin
        check(snoop_cmd.victim_line == make_line(int'(e.victim.tag), op.set
              ) && snoop_cmd.victim_targets == MaxCores'(e.victim.pres), {tag, ": victim snoop"});
      end
    end

    // grant table write
    check(grant_wr_valid == (e.grant && op.is_core), {tag, ": grant table write"});
    if (e.grant && op.is_core && grant_wr_valid) begin
      check(
          int'(grant_wr_core) == op.core && int'(grant_wr_entry) == gentry &&
            grant_wr_line == op.req.line,
          $sformatf(
          "%s: grant write core %0d entry %0d, expected %0d %0d",
          tag,
          grant_wr_core,
          grant_wr_entry,
          op.core,
          gentry
          ));
    end

    // data command and response
    exp_data = (e.dkind != DATA_NONE) || (e.rsp_valid && !cmo_src);
    check(cmo_rsp_valid == (e.rsp_valid && cmo_src), {tag, ": maintenance response valid"});
    if (e.rsp_valid && cmo_src && cmo_rsp_valid) begin
      svl2_cmo_txn_t txn = svl2_cmo_txn_t'(op.req.txn);
      check(
          cmo_rsp.op == e.rsp_op && cmo_rsp.part == op.req.part && cmo_rsp.cmo == txn.op &&
            cmo_rsp.line == op.req.line,
          $sformatf("%s: maintenance response %s, expected %s", tag, cmo_rsp.op.name(),
                    e.rsp_op.name()));
    end
    check(data_cmd_valid == exp_data, {tag, ": data command valid"});
    if (exp_data && data_cmd_valid) begin
      check(data_cmd.kind == e.dkind, $sformatf(
            "%s: data kind %s, expected %s", tag, data_cmd.kind.name(), e.dkind.name()));
      if (e.dkind != DATA_NONE) begin
        line_addr_t dline;
        dline = (op.kind == OP_SCRUB) ?
            make_line(int'(e.entry.tag), op.set) : (op.kind == OP_VREAD) ? op.vline : op.req.line;
        check(int'(data_cmd.set) == op.set && int'(data_cmd.way) == e.way, $sformatf(
              "%s: data set/way %0d/%0d, expected %0d/%0d",
              tag,
              data_cmd.set,
              data_cmd.way,
              op.set,
              e.way
              ));
        check(data_cmd.line == dline, {tag, ": data line"});
        check(data_cmd.wbuf_valid == (op.kind == OP_VREAD), {tag, ": wbuf valid"});
        if (op.kind == OP_VREAD) check(int'(data_cmd.wbuf) == op.wbuf, {tag, ": wbuf index"});
      end
      if (e.dkind == DATA_WRITE || e.dkind == DATA_WRITE_FWD) begin
        check(data_cmd.wdata == op.data, {tag, ": write data"});
      end
      check(data_cmd.rsp_valid == e.rsp_valid, {tag, ": response valid"});
      if (e.rsp_valid) begin
        check(data_cmd.rsp.op == e.rsp_op, $sformatf(
              "%s: response %s, expected %s", tag, data_cmd.rsp.op.name(), e.rsp_op.name()));
        check(
            data_cmd.rsp_dest == op.req.src && data_cmd.rsp.txn == op.req.txn &&
              data_cmd.rsp.part == op.req.part,
            {tag, ": response routing"});
        check(data_cmd.rsp.has_data == e.has_data, {tag, ": response has data"});
        if (e.grant) begin
          check(int'(data_cmd.rsp.grant.entry) == gentry && data_cmd.rsp.grant.bank == 1'(Bank), {
                tag, ": grant id"});
        end
      end
    end

    // write outcome
    check(wr_valid == e.wr_valid, {tag, ": write outcome valid"});
    if (e.wr_valid && wr_valid) begin
      check(wr_outcome == e.wr && int'(wr_core) == op.core, {tag, ": write outcome"});
    end

    // admission event
    check(
        adm_s4.credited == op.credited && adm_s4.alloc == e.alloc &&
          adm_s4.takeover == e.takeover && adm_s4.wait_entry == e.wait_valid &&
          adm_s4.fill == ((e.alloc || e.takeover) && e.needs_fill) && adm_s4.done == e.done &&
          adm_s4.part == op.req.part,
        {tag, ": admission event"});
    if (e.alloc || e.takeover || e.done) check(int'(adm_s4.mshr) == idx, {tag, ": event mshr"});

    // events
    check(miss_valid == ((e.alloc || e.takeover) && e.needs_fill), {tag, ": miss event"});
    check(retry_valid == (e.rsp_valid && e.rsp_op == RSP_RETRY), {tag, ": retry event"});
  endfunction

  function automatic void enqueue_wait(exp_t e, svl2_bank_req_t req);
    int h = e.wholder;
    wait_used++;
    case (e.wkind)
      WAIT_LINE: begin
        if (mb_busy[h] && mb_req[h].line == req.line) wl_line[h].push_back(req);
        else ordinary.push_back(req);
      end
      WAIT_VICTIM: begin
        if (mb_vlock[h] && mb_vline[h] == req.line) wl_victim[h].push_back(req);
        else ordinary.push_back(req);
      end
      default: begin
        if (mb_busy[h] && mb_set[h] == line_set(req.line)) wl_pinned[h].push_back(req);
        else ordinary.push_back(req);
      end
    endcase
  endfunction

  function automatic void apply_s4(top_t op);
    exp_t e = op.exp;
    int   idx;

    idx = e.alloc ? lowest_free_mshr() : op.mshr;

    // directory
    if (e.upd) dir[op.set][e.way] = e.entry;
    if (e.touch) plru_touch(op.set, e.way);
    if (e.occ_inc) occ_ref[op.req.part]++;
    if (e.occ_dec) occ_ref[e.occ_dec_part]--;

    // a credited request gives back its reservation, and keeps the mshr one while it waits
    if (op.credited) begin
      hold_wait--;
      if (!e.wait_valid) hold_mshr--;
    end

    // counters: releases of unused reservations
    if (op.is_core) begin
      if (op.rsv_grant && !e.grant) grant_cnt[op.core]++;
      if (op.rsv_rsp && !e.rsp_valid) rsp_cnt[op.core]++;
    end

    // grant table and response slots
    if (e.grant && op.is_core) begin
      int g = lowest_free_grant(op.core);
      gt_valid[op.core][g] = 1;
      gt_line[op.core][g]  = op.req.line;
    end
    if (e.rsp_valid && op.is_core) rsp_queue[op.core]++;

    // mshr unit
    if (e.alloc || e.takeover) begin
      mb_busy[idx] = 1;
      mb_req[idx] = op.req;
      mb_set[idx] = op.set;
      mb_way[idx] = e.way;
      mb_fill[idx] = e.needs_fill;
      mb_snoop[idx] = e.needs_snoop;
      mb_sop[idx] = e.sop;
      mb_done[idx] = 0;
      mb_deferred[idx] = 0;
      mb_inflight[idx] = 0;
      mb_replaying[idx] = 0;
      mb_vlock[idx] = e.victim_valid;
      mb_vline[idx] = make_line(int'(e.victim.tag), op.set);
      mb_vread_needed[idx] = e.victim_valid && e.victim.dirty;
      mb_vread_issued[idx] = 0;
      mb_vread_done[idx] = 0;
      mb_fill_at[idx] = -1;
      mb_keep[idx] = '0;
      mb_sdirty[idx] = 0;
      mb_cmo[idx] = (op.kind == OP_CMO);
      req_pend[idx] = e.needs_snoop ? e.stargets : '0;
      vic_pend[idx] = e.victim_valid ? e.victim.pres : '0;
    end
    if (e.wait_valid) enqueue_wait(e, op.req);
    if (op.src == SrcMshr) begin
      case (op.kind)
        OP_VREAD: begin
          mb_vread_done[op.mshr] = 1;
          mb_inflight[op.mshr]   = 0;
        end
        OP_FILL, OP_SNPDONE, OP_GRANT: begin
          mb_inflight[op.mshr] = 0;
          if (e.done) mb_done[op.mshr] = 1;
          if (e.deferred) mb_deferred[op.mshr] = 1;
        end
        default: ;
      endcase
      if ((op.kind == OP_REQ || op.kind == OP_CMO) && op.replay) mb_replaying[op.mshr] = 0;
    end

    // port: a parked write comes back later
    if (e.wr_valid && e.wr == WR_PARK) begin
      svl2_port_op_t p;
      p.req = op.req;
      p.line_data = op.data;
      parked.push_back(p);
      parked_due.push_back(cycle + longint'($urandom_range(24, 4)));
    end
  endfunction

  // arbiter of the specification

  function automatic bit holds_set(top_t t, int set);
    return t.valid && t.kind != OP_CREDIT && t.set == set;
  endfunction

  function automatic bit set_in_pipe(int set);
    return holds_set(stage1, set) || holds_set(stage2, set) || holds_set(stage3, set);
  endfunction

  // the port checks its own set and slots before it offers, on the state of the cycle
  function automatic bit port_eligible();
    top_t t;
    if (!model_init || !offer_port) return 0;
    t = op_from_port(offer_port_op);
    return !set_in_pipe(t.set) && credits_for(t.is_core, t.core, t.rsv_grant, t.rsv_rsp);
  endfunction

  function automatic bit credits_for(bit is_core, int core, bit need_grant, bit need_rsp);
    if (!is_core) return 1;
    return (!need_grant || grant_cnt[core] > 0) && (!need_rsp || rsp_cnt[core] > 0);
  endfunction

  function automatic top_t op_from_mshr(svl2_mshr_op_t m, svl2_line_t line);
    top_t t = top_none();
    t.valid = 1;
    t.src   = SrcMshr;
    t.kind  = m.kind;
    t.req   = m.req;
    if (m.kind == OP_VREAD) t.req.line = m.victim_line;
    t.vline = m.victim_line;
    t.set = line_set(t.req.line);
    t.mshr = int'(m.mshr);
    t.replay = m.replay;
    t.rsv = m.rsv;
    t.credited = (m.kind == OP_REQ) && m.req.credited;
    if (m.kind == OP_REQ && m.req.src == requester_t'(RequesterCmo)) t.kind = OP_CMO;
    t.keep = m.snp_keep[Cores-1:0];
    t.sdirty = m.snp_dirty;
    t.way = int'(m.way);
    t.wbuf = int'(m.wbuf);
    t.data = (m.kind == OP_FILL || m.kind == OP_SNPDONE) ? line : '0;
    if (m.kind == OP_FILL && m.fill_err) t.data.poison = '1;
    t.is_core = int'(m.req.src) < Cores;
    t.core = int'(m.req.src);
    t.rsv_grant = t.rsv && t.is_core;
    t.rsv_rsp = t.rsv && t.is_core;
    return t;
  endfunction

  function automatic top_t op_from_port(svl2_port_op_t p);
    top_t t = top_none();
    bit   write = (p.req.op == REQ_WRITE_BACK) || (p.req.op == REQ_EVICT);
    t.valid = 1;
    t.src = SrcPort;
    t.kind = write ? OP_WRITE : OP_REQ;
    t.req = p.req;
    t.set = line_set(p.req.line);
    t.data = p.line_data;
    t.is_core = int'(p.req.src) < Cores;
    t.core = int'(p.req.src);
    t.rsv = t.is_core;
    t.rsv_grant = t.is_core && !write;
    t.rsv_rsp = t.is_core;
    t.credited = !write && p.req.credited;
    t.fresh = !write && !p.req.credited;
    return t;
  endfunction

  function automatic top_t op_from_credit(part_id_t part, requester_t src);
    top_t t = top_none();
    t.valid = 1;
    t.src = SrcCredit;
    t.kind = OP_CREDIT;
    t.req.src = src;
    t.req.part = part;
    t.is_core = int'(src) < Cores;
    t.core = int'(src);
    t.rsv = t.is_core;
    t.rsv_rsp = t.is_core;
    return t;
  endfunction

  function automatic top_t op_from_cmo(svl2_cmo_step_t c);
    top_t t = top_none();
    svl2_cmo_txn_t txn;
    txn = '0;
    txn.op = c.op;
    t.valid = 1;
    t.src = SrcCmo;
    t.kind = OP_CMO;
    t.req.src = requester_t'(RequesterCmo);
    t.req.txn = txn_id_t'(txn);
    t.req.line = c.line;
    t.req.part = c.part;
    t.req.credited = c.credited;
    t.set = line_set(c.line);
    t.credited = c.credited;
    t.fresh = !c.credited;
    return t;
  endfunction

  function automatic top_t op_from_scrub(int set, int way, svl2_line_t data);
    top_t t = top_none();
    t.valid = 1;
    t.src = SrcScrub;
    t.kind = OP_SCRUB;
    t.set = set;
    t.way = way;
    t.data = data;
    t.req.line = make_line(0, set);
    return t;
  endfunction

  // one clock edge: checks on the cycle that ends, then the models step

  task automatic reset_models();
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < Ways; w++) begin
        dir[s][w]  = '0;
        plru[s][w] = 0;
      end
    end
    for (int p = 0; p < Parts; p++) occ_ref[p] = 0;
    for (int c = 0; c < Cores; c++) begin
      grant_cnt[c] = GrantEntries;
      rsp_cnt[c]   = RspSlots;
      rsp_queue[c] = 0;
      pop_pick[c]  = 0;
      ack_pick[c]  = -1;
      for (int g = 0; g < GrantEntries; g++) gt_valid[c][g] = 0;
    end
    for (int m = 0; m < Mshrs; m++) begin
      mb_busy[m] = 0;
      mb_vlock[m] = 0;
      mb_inflight[m] = 0;
      mb_replaying[m] = 0;
      mb_set[m] = 0;
      mb_way[m] = 0;
      req_pend[m] = '0;
      vic_pend[m] = '0;
      wl_line[m].delete();
      wl_victim[m].delete();
      wl_pinned[m].delete();
      mb_cmo[m] = 0;
    end
    ordinary.delete();
    parked.delete();
    parked_due.delete();
    wait_used = 0;
    reserve_mshr = 0;
    reserve_wait = 0;
    reserve_mode = 0;
    hold_mshr = 0;
    hold_wait = 0;
    offer_credit = 0;
    offer_cmo = 0;
    cmo_taken_at = -8;
    storm = 0;
    directed = 0;
    model_init = 0;
    script.delete();
    cmo_script.delete();
    mshr_script.delete();
    mshr_script_kind.delete();
    mshr_script_entry.delete();
    s4_rows.delete();
    row_of_line.delete();
    stage1 = top_none();
    stage2 = top_none();
    stage3 = top_none();
    stage4 = top_none();
    offer_mshr = 0;
    offer_port = 0;
    offer_scrub = 0;
    since_reset = 0;
    port_losses = 0;
  endtask

  task automatic step();
    top_t accepted;
    bit   take_m;
    bit   take_cm;
    bit   ok_m;
    bit   ok_cm;
    bit   ok_c;
    bit   ok_s;
    bit   ok_p;
    bit   port_due;
    bit   port_first;
    bit   take_c;
    bit   take_s;
    bit   take_p;
    int   s4_mshr_delta;
    int   s4_wait_delta;

    since_reset++;

    // init walk, one set per cycle
    model_init = (since_reset > Sets);
    check(init_done == model_init, $sformatf(
          "init_done %0d after %0d cycles", init_done, since_reset));

    // counters and occupancy
    for (int c = 0; c < Cores; c++) begin
      check(grant_ok[c] == (grant_cnt[c] > 0) && rsp_ok[c] == (rsp_cnt[c] > 0), $sformatf(
            "core %0d grant_ok %0d rsp_ok %0d, counts %0d %0d",
            c,
            grant_ok[c],
            rsp_ok[c],
            grant_cnt[c],
            rsp_cnt[c]
            ));
    end
    for (int p = 0; p < Parts; p++) begin
      check(int'(part_occ[p]) == occ_ref[p], $sformatf(
            "partition %0d occupancy %0d, expected %0d", p, part_occ[p], occ_ref[p]));
    end

    // s2 lookups of the op in s2 this cycle
    if (stage2.valid) begin
      ways_t pinned;
      int holder;
      pin_lookup(stage2.set, pinned, holder);
      stage2.pinned = pinned;
      stage2.pin_holder = holder;
      stage2.allowed = part_ways_ref[stage2.req.part];
    end

    // s3 decision with what s4 takes and gives back in this cycle
    s4_mshr_delta = 0;
    s4_wait_delta = 0;
    if (stage4.valid && stage4.credited) begin
      if (!stage4.exp.alloc && !stage4.exp.wait_valid) s4_mshr_delta = 1;
      if (!stage4.exp.wait_valid) s4_wait_delta = 1;
    end else if (stage4.valid) begin
      if (stage4.exp.alloc) s4_mshr_delta = -1;
      if (stage4.exp.wait_valid) s4_wait_delta = -1;
    end
    if (stage3.valid) stage3.exp = predict(stage3, s4_mshr_delta, s4_wait_delta);

    // what s3 may take, for the credit and token units
    // (a new request that waits behind its partition's retries takes nothing)
    if (stage3.valid && stage3.kind inside {OP_REQ, OP_CMO} && !stage3.credited &&
        !(stage3.fresh && retry_pending[stage3.req.part])) begin
      bit hit3 = 0;
      for (int w = 0; w < Ways; w++) begin
        if (dir[stage3.set][w].valid && int'(dir[stage3.set][w].tag) == line_tag(stage3.req.line))
          hit3 = 1;
      end
      check(
          adm_s3.alloc && adm_s3.wait_entry == !(stage3.fresh && wait_hold) &&
            adm_s3.fill == (!hit3 && stage3.kind == OP_REQ) &&
            adm_s3.part == stage3.req.part,
          "s3 admission hint");
    end else begin
      check(adm_s3 == '0, "s3 admission hint without a request");
    end

    // s4 results
    if (stage4.valid) begin
      check_s4(stage4);
    end else begin
      check(
          !mshr_cmd_valid && !snoop_cmd.valid && !grant_wr_valid && !data_cmd_valid &&
            !wr_valid && !miss_valid && !retry_valid && adm_s4 == '0 && !cmo_rsp_valid,
          "s4 output without an op");
    end

    // arbiter: mshr op, then maintenance step, then credit pass, then scrub, then port, none on
    // a set in s1 to s3 (a scrub also waits for s4); after PortLossLimit internal passes in a
    // row the port goes first
    take_m = 0;
    take_cm = 0;
    ok_cm = 0;
    take_c = 0;
    take_s = 0;
    take_p = 0;
    port_due = (port_losses == PortLosses);
    ok_m = 0;
    ok_c = 0;
    ok_s = 0;
    ok_p = 0;
    if (model_init && offer_mshr) begin
      top_t t = op_from_mshr(offer_mshr_op, offer_mshr_line);
      ok_m = !set_in_pipe(t.set) && credits_for(t.is_core, t.core, t.rsv_grant, t.rsv_rsp);
      if (!ok_m && set_in_pipe(t.set)) covered("same_set_stall_mshr");
    end
    if (model_init && offer_cmo) begin
      top_t t = op_from_cmo(offer_cmo_step);
      ok_cm = !set_in_pipe(t.set);
    end
    if (model_init && offer_credit) begin
      top_t t = op_from_credit(offer_credit_part, offer_credit_src);
      ok_c = credits_for(t.is_core, t.core, 0, 1);
      if (!ok_c && !ok_m) covered("credit_held_for_slot");
    end
    if (model_init && offer_scrub) begin
      ok_s = !set_in_pipe(offer_scrub_set) && !holds_set(stage4, offer_scrub_set);
      if (!ok_s && !ok_m && !ok_c) covered("same_set_stall_scrub");
    end
    ok_p = port_eligible();
    port_first = port_due && ok_p;
    if (port_first && (ok_m || ok_cm || ok_c || ok_s)) covered("port_first_after_losses");
    take_m = ok_m && !port_first;
    take_cm = ok_cm && !ok_m && !port_first;
    take_c = ok_c && !ok_m && !ok_cm && !port_first;
    take_s = ok_s && !ok_m && !ok_cm && !ok_c && !port_first;
    take_p = ok_p && (port_first || (!ok_m && !ok_cm && !ok_c && !ok_s));
    if (take_m) begin
      accepted = op_from_mshr(offer_mshr_op, offer_mshr_line);
      if (accepted.kind == OP_FILL || accepted.kind == OP_SNPDONE) begin
        mshr_line_store[accepted.mshr] = offer_mshr_line;
      end
    end
    if (take_cm) accepted = op_from_cmo(offer_cmo_step);
    if (take_c) accepted = op_from_credit(offer_credit_part, offer_credit_src);
    if (take_s) accepted = op_from_scrub(offer_scrub_set, offer_scrub_way, offer_scrub_line);
    if (take_p) accepted = op_from_port(offer_port_op);
    if (model_init && offer_port && !take_m && !take_cm && !take_c && !take_s) begin
      top_t t = op_from_port(offer_port_op);
      if (!set_in_pipe(t.set) && !take_p) covered("port_held_for_credit");
      if (set_in_pipe(t.set)) covered("same_set_stall_port");
    end
    if (offer_port && (take_m || take_cm || take_c || take_s)) covered("port_lost_to_priority");
    if (take_p) port_losses = 0;
    else if ((take_m || take_cm || take_c || take_s) && !port_due) port_losses++;
    check(
        mshr_ready == take_m && cmo_step_ready == take_cm && credit_ready == take_c &&
          scrub_ready == take_s &&
          port_ready == (model_init && (port_due || !(ok_m || ok_cm || ok_c || ok_s))),
        $sformatf(
        "ready mshr/step/credit/scrub/port %0d%0d%0d%0d%0d, expected %0d%0d%0d%0d%0d",
        mshr_ready,
        cmo_step_ready,
        credit_ready,
        scrub_ready,
        port_ready,
        take_m,
        take_cm,
        take_c,
        take_s,
        model_init && (port_due || !(ok_m || ok_cm || ok_c || ok_s))
        ));
    check(credit_requeue == (take_m && accepted.credited), "credited waiter leaves the pool");
    check(
        busy_valid == {
          stage3.valid && stage3.kind != OP_CREDIT,
          stage2.valid && stage2.kind != OP_CREDIT,
          stage1.valid && stage1.kind != OP_CREDIT
          },
        "busy set valid");
    if (stage1.valid) check(int'(busy_set[0]) == stage1.set, "busy set s1");
    if (stage2.valid) check(int'(busy_set[1]) == stage2.set, "busy set s2");
    if (stage3.valid) check(int'(busy_set[2]) == stage3.set, "busy set s3");

    // s4 effects
    if (stage4.valid) apply_s4(stage4);

    // reservations, acknowledges, response pops
    if (take_m && accepted.credited) hold_wait++;
    if (take_m || take_cm || take_c || take_s || take_p) begin
      accepted.id = op_ids++;
      if ($test$plusargs("trace")) begin
        $display("trace %0d accept %s src %0d line %0h core %0d", cycle, accepted.kind.name(),
                 accepted.src, accepted.req.line, accepted.core);
      end
      if (accepted.is_core) begin
        if (accepted.rsv_grant) grant_cnt[accepted.core]--;
        if (accepted.rsv_rsp) rsp_cnt[accepted.core]--;
      end
    end
    for (int c = 0; c < Cores; c++) begin
      if (ack_pick[c] >= 0) begin
        gt_valid[c][ack_pick[c]] = 0;
        grant_cnt[c]++;
      end
      if (pop_pick[c]) begin
        rsp_queue[c]--;
        rsp_cnt[c]++;
      end
    end

    // consumed offers
    if (take_m) begin
      int m = offer_mshr_entry;
      case (offer_mshr_kind)
        OfferVread: begin
          mb_vread_issued[m] = 1;
          mb_inflight[m] = 1;
        end
        OfferFill, OfferSnpdone, OfferGrant: mb_inflight[m] = 1;
        OfferReplay: begin
          void'(wl_line[m].pop_front());
          wait_used--;
          mb_replaying[m] = 1;
        end
        default: begin
          void'(ordinary.pop_front());
          wait_used--;
        end
      endcase
      offer_mshr = 0;
    end
    if (take_cm) begin
      offer_cmo = 0;
      cmo_taken_at = cycle;
    end
    if (take_c) offer_credit = 0;
    if (take_s) offer_scrub = 0;
    if (take_p) offer_port = 0;

    // pipe advances
    stage4 = stage3;
    stage3 = stage2;
    stage2 = stage1;
    stage1 = top_none();
    if (take_m || take_cm || take_c || take_s || take_p) stage1 = accepted;

    stimulus();
  endtask

  // neighbour behaviour and new traffic

  function automatic void release_victim_waiters(int m);
    while (wl_victim[m].size() > 0) ordinary.push_back(wl_victim[m].pop_front());
  endfunction

  function automatic void release_pinned_waiters(int m);
    while (wl_pinned[m].size() > 0) ordinary.push_back(wl_pinned[m].pop_front());
  endfunction

  task automatic stimulus();
    int cands[$];
    int kinds[$];

    // snoop responses
    for (int m = 0; m < Mshrs && !directed; m++) begin
      for (int c = 0; c < Cores; c++) begin
        if (req_pend[m][c] && $urandom_range(4 * Pressure - 1) == 0) begin
          req_pend[m][c] = 0;
          if (mb_sop[m] == SNP_SHARED && $urandom_range(1) == 0) mb_keep[m][c] = 1;
          if ($urandom_range(2) == 0) mb_sdirty[m] = 1;
        end
        if (vic_pend[m][c] && $urandom_range(4 * Pressure - 1) == 0) vic_pend[m][c] = 0;
      end
    end

    // acknowledges and response pops for the next cycle
    for (int c = 0; c < Cores; c++) begin
      ack_pick[c] = -1;
      for (int g = 0; g < GrantEntries; g++) begin
        if (ack_pick[c] < 0 && gt_valid[c][g] && $urandom_range(5) == 0) ack_pick[c] = g;
      end
      // outside the directed cases the port stops taking responses for 64 of every 512 cycles,
      // so that deep response slots also fill
      pop_pick[c] = (rsp_queue[c] > 0) && (directed || cycle % 512 >= 64) && ($urandom_range(2) == 0);
    end

    // mshr lifecycles
    for (int m = 0; m < Mshrs && !directed; m++) begin
      if (!mb_busy[m]) continue;
      if (mb_vlock[m] && vic_pend[m] == '0 && (!mb_vread_needed[m] || mb_vread_done[m])) begin
        mb_vlock[m] = 0;
        release_victim_waiters(m);
      end
      if (mb_fill[m] && !mb_done[m] && !mb_deferred[m] && mb_fill_at[m] < 0 &&
          (!mb_vread_needed[m] || mb_vread_done[m])) begin
        mb_fill_at[m] = cycle + longint'($urandom_range(10 * Pressure, 2));
      end
      if (mb_done[m] && !mb_vlock[m] && !mb_replaying[m] && !mb_inflight[m] &&
          wl_line[m].size() == 0 && !(offer_mshr && offer_mshr_entry == m)) begin
        mb_busy[m] = 0;
        release_pinned_waiters(m);
      end
    end

    // next mshr pass
    if (!directed && !offer_mshr && $urandom_range(3) != 0) begin
      for (int m = 0; m < Mshrs; m++) begin
        if (!mb_busy[m] || mb_inflight[m]) continue;
        if (mb_vread_needed[m] && !mb_vread_issued[m]) begin
          cands.push_back(m);
          kinds.push_back(OfferVread);
        end
        if (mb_fill[m] && !mb_done[m] && !mb_deferred[m] && mb_fill_at[m] >= 0 &&
            cycle >= mb_fill_at[m]) begin
          cands.push_back(m);
          kinds.push_back(OfferFill);
        end
        if (mb_snoop[m] && !mb_done[m] && !mb_deferred[m] && req_pend[m] == '0) begin
          cands.push_back(m);
          kinds.push_back(OfferSnpdone);
        end
        if (mb_deferred[m] && !mb_done[m]) begin
          cands.push_back(m);
          kinds.push_back(OfferGrant);
        end
        if (mb_done[m] && !mb_vlock[m] && !mb_replaying[m] && wl_line[m].size() > 0) begin
          cands.push_back(m);
          kinds.push_back(OfferReplay);
        end
      end
      if (ordinary.size() > 0) begin
        cands.push_back(0);
        kinds.push_back(OfferOrdinary);
      end
      if (cands.size() > 0) begin
        int pick = $urandom_range(cands.size() - 1);
        int m = cands[pick];
        int c;
        svl2_mshr_op_t o;
        o = '0;
        o.mshr = MaxMshrIdBits'(m);
        o.req = mb_req[m];
        o.way = 16'(mb_way[m]);
        o.victim_line = mb_vline[m];
        offer_mshr_line = random_line();
        c = int'(mb_req[m].src);
        case (kinds[pick])
          OfferVread: begin
            o.kind = OP_VREAD;
            o.wbuf = MaxWbufIdBits'($urandom_range(Cfg.wbufs - 1));
          end
          OfferFill: begin
            o.kind = OP_FILL;
            o.rsv  = credits_for(1, c, 1, 1) && ($urandom_range(3) != 0);
            o.fill_err = ($urandom_range(3) == 0);
          end
          OfferSnpdone: begin
            o.kind = OP_SNPDONE;
            o.snp_keep = MaxCores'(mb_keep[m]);
            o.snp_dirty = mb_sdirty[m];
            o.rsv = credits_for(1, c, 1, 1) ? ($urandom_range(3) != 0) : ($urandom_range(3) == 0);
          end
          OfferGrant: begin
            o.kind = OP_GRANT;
            o.rsv  = 1;
          end
          OfferReplay: begin
            o.kind = OP_REQ;
            o.rsv = 1;
            o.replay = 1;
            o.req = wl_line[m][0];
          end
          default: begin
            o.kind = OP_REQ;
            o.rsv  = 1;
            o.req  = ordinary[0];
            o.mshr = MaxMshrIdBits'($urandom_range(Mshrs - 1));
          end
        endcase
        offer_mshr = 1;
        offer_mshr_op = o;
        offer_mshr_kind = kinds[pick];
        offer_mshr_entry = m;
      end
    end

    // directed steps; the sequencer sends at most one step in eight cycles
    if (directed && !offer_cmo && cmo_script.size() > 0 && cycle >= cmo_taken_at + 8) begin
      offer_cmo_step = cmo_script.pop_front();
      offer_cmo = 1;
    end

    // directed mshr passes
    if (directed && !offer_mshr && mshr_script.size() > 0) begin
      int m = mshr_script_entry.pop_front();
      offer_mshr_op = mshr_script.pop_front();
      offer_mshr_kind = mshr_script_kind.pop_front();
      offer_mshr_entry = m;
      offer_mshr_line = random_line();
      if (offer_mshr_kind == OfferReplay) offer_mshr_op.req = wl_line[m][0];
      offer_mshr = 1;
    end

    // next port op
    if (directed) begin
      if (!offer_port && script.size() > 0) begin
        offer_port = 1;
        offer_port_op = script.pop_front();
      end
    end else if (!offer_port) begin
      if (parked.size() > 0 && cycle >= parked_due[0]) begin
        offer_port = 1;
        offer_port_op = parked.pop_front();
        void'(parked_due.pop_front());
      end else if (storm || $urandom_range(99) < port_rate) begin
        svl2_port_op_t p;
        int c = $urandom_range(Cores - 1);
        int kind = $urandom_range(9);
        bit write;
        p = '0;
        p.req.src = requester_t'(c);
        p.req.op = (kind < 3) ? REQ_READ_SHARED : (kind < 5) ? REQ_READ_UNIQUE :
            (kind < 7) ? REQ_CLEAN_UNIQUE : (kind < 9) ? REQ_WRITE_BACK : REQ_EVICT;
        p.req.txn = txn_id_t'($urandom());
        // a third of the requests go to two hot lines per set, to meet on locks
        p.req.line = make_line(
            ($urandom_range(
                2
            ) == 0) ? $urandom_range(
                1
            ) : $urandom_range(
                TagsPerSet - 1
            ),
            $urandom_range(
                TrafficSets - 1)
        );
        p.req.part = part_id_t'($urandom_range(Parts - 1));
        p.line_data = random_line();
        write = (p.req.op == REQ_WRITE_BACK) || (p.req.op == REQ_EVICT);
        if (storm && $urandom_range(3) != 0) begin
          line_addr_t locked[$];
          for (int m = 0; m < Mshrs; m++) begin
            if (mb_busy[m]) locked.push_back(mb_req[m].line);
            if (mb_vlock[m]) locked.push_back(mb_vline[m]);
          end
          if (locked.size() > 0) begin
            p.req.line = locked[$urandom_range(locked.size()-1)];
            if (write) begin
              p.req.op = REQ_READ_SHARED;
              write = 0;
            end
          end
        end
        // writes and clean-uniques mostly name a line that the core holds
        if (p.req.op inside {REQ_WRITE_BACK, REQ_EVICT, REQ_CLEAN_UNIQUE} && $urandom_range(
                1
            ) == 0) begin
          line_addr_t held[$];
          for (int hs = 0; hs < TrafficSets; hs++) begin
            for (int w = 0; w < Ways; w++) begin
              if (dir[hs][w].valid && dir[hs][w].pres[c] &&
                  (p.req.op != REQ_WRITE_BACK || dir[hs][w].excl)) begin
                held.push_back(make_line(int'(dir[hs][w].tag), hs));
              end
            end
          end
          if (held.size() > 0) p.req.line = held[$urandom_range(held.size()-1)];
          // now and then the owner's WriteBack meets a transaction that has no snoop to it
          if (p.req.op == REQ_WRITE_BACK && $urandom_range(1) == 0) begin
            line_addr_t quiet[$];
            foreach (held[i]) begin
              for (int m = 0; m < Mshrs; m++) begin
                if (((mb_busy[m] && mb_req[m].line == held[i]) ||
                     (mb_vlock[m] && mb_vline[m] == held[i])) && !req_pend[m][c] &&
                    !vic_pend[m][c]) begin
                  quiet.push_back(held[i]);
                end
              end
            end
            if (quiet.size() > 0) p.req.line = quiet[$urandom_range(quiet.size()-1)];
          end
        end
        // a credited resend carries a reservation, taken here when there is room for it; it
        // goes to partition 0, whose way mask is never empty, because a request that can
        // allocate nowhere is refused even with a reservation
        if (!write && $urandom_range(5) == 0 && credit_room()) begin
          p.req.credited = 1'b1;
          p.req.part = '0;
          hold_mshr++;
          hold_wait++;
        end
        // the port queues an op only with credits, except now and then one that waits for them
        if (credits_for(1, c, !write, 1) || $urandom_range(7) == 0 || p.req.credited) begin
          offer_port = 1;
          offer_port_op = p;
        end
      end
    end

    // credit passes
    if (!directed && !offer_credit && $urandom_range(30) == 0) begin
      offer_credit = 1;
      offer_credit_part = part_id_t'($urandom_range(Parts - 1));
      offer_credit_src = requester_t'($urandom_range(Cores - 1));
    end

    // scrub ops
    if (!directed && !offer_scrub && $urandom_range(40) == 0) begin
      offer_scrub = 1;
      offer_scrub_set = $urandom_range(TrafficSets - 1);
      offer_scrub_way = $urandom_range(Ways - 1);
      offer_scrub_line = random_line();
    end

    // reservations never take the entry that the next s4 allocates
    if (cycle % 64 == 0) reserve_mode = ($urandom_range(1) == 0);
    if (cycle % 128 == 0) storm = ($urandom_range(2) == 0);
    if (directed) begin
    end else if (storm) begin
      int room_m = free_mshrs() - ((stage4.valid && stage4.exp.alloc) ? 1 : 0) - hold_mshr;
      int room_w = WaitEntries - wait_used - ((stage4.valid && stage4.exp.wait_valid) ? 1 : 0) -
          hold_wait;
      reserve_mshr = (room_m > 1) ? room_m - 1 : 0;
      reserve_wait = (room_w > 1) ? room_w - 1 : 0;
    end else if (!reserve_mode) begin
      reserve_mshr = 0;
      reserve_wait = 0;
    end else if ($urandom_range(3) == 0) begin
      int room_m = free_mshrs() - ((stage4.valid && stage4.exp.alloc) ? 1 : 0) - hold_mshr;
      int room_w = WaitEntries - wait_used - ((stage4.valid && stage4.exp.wait_valid) ? 1 : 0) -
          hold_wait;
      reserve_mshr = (room_m > 0) ? $urandom_range(room_m) : 0;
      reserve_wait = (room_w > 0) ? $urandom_range(room_w) : 0;
    end

    // register file changes now and then
    if (!directed && $urandom_range(299) == 0) begin
      for (int p = 0; p < Parts; p++) begin
        int k = $urandom_range(9);
        part_ways_ref[p] = (k < 5 || (p == 0 && k == 9)) ? '1 :
            (k < 9) ? (ways_t'($urandom()) | ways_t'(p == 0)) : '0;
      end
    end
    if (!directed && $urandom_range(199) == 0) begin
      for (int p = 0; p < Parts; p++) begin
        part_admit_ref[p] = ($urandom_range(5) != 0);
        token_ref[p] = ($urandom_range(5) != 0);
        pending_ref[p] = ($urandom_range(7) == 0);
      end
      wait_hold_ref = ($urandom_range(7) == 0);
    end
  endtask

  // room for one more credited request: every op in the pipe may still take an mshr and a
  // wait entry
  function automatic bit credit_room();
    int busy = 0;
    if (stage1.valid) busy++;
    if (stage2.valid) busy++;
    if (stage3.valid) busy++;
    if (stage4.valid) busy++;
    return (free_mshrs() - reserve_mshr - hold_mshr - busy > 0) &&
        (WaitEntries - wait_used - reserve_wait - hold_wait - busy > 0);
  endfunction

  // inputs change on the falling edge, from the model state and the design's lookup requests

  always @(negedge clk) begin
    ways_t pw;
    int holder;
    bit lh;
    int li;
    bit lv;

    mshr_valid <= offer_mshr;
    mshr_op <= offer_mshr_op;
    port_valid <= port_eligible();
    port_op <= offer_port_op;
    scrub_valid <= offer_scrub;
    scrub_set <= SetBits'(offer_scrub_set);
    scrub_way <= WayBits'(offer_scrub_way);
    scrub_line <= offer_scrub_line;
    free_mshr_count <= MshrCountBits'(free_mshrs());
    free_wait_count <= WaitCountBits'(WaitEntries - wait_used);
    rsv_mshr_count <= MshrCountBits'(reserve_mshr + hold_mshr);
    rsv_wait_count <= WaitCountBits'(reserve_wait + hold_wait);
    credit_valid <= offer_credit;
    cmo_step_valid <= offer_cmo;
    cmo_step <= offer_cmo_step;
    credit_part <= offer_credit_part;
    credit_src <= offer_credit_src;
    wait_hold <= wait_hold_ref;
    alloc_idx <= MshrBits'(lowest_free_mshr());
    for (int m = 0; m < Mshrs; m++) snp_pending[m] <= req_pend[m] | vic_pend[m];
    for (int c = 0; c < Cores; c++) begin
      grant_free_idx[c] <= GrantBits'(lowest_free_grant(c));
      ack_free[c] <= (ack_pick[c] >= 0);
      rsp_pop[c] <= pop_pick[c];
    end
    for (int p = 0; p < Parts; p++) begin
      part_ways[p] <= part_ways_ref[p];
      part_admit[p] <= part_admit_ref[p];
      token_ok[p] <= token_ref[p];
      retry_pending[p] <= pending_ref[p];
    end
    pin_lookup(int'(pin_set), pw, holder);
    pin_ways   <= pw;
    pin_holder <= MshrBits'(holder);
    lock_lookup(lock_line, lh, li, lv);
    lock_hit <= lh;
    lock_idx <= MshrBits'(li);
    lock_victim <= lv;
    lock_closed <= lh && !lv && holder_closed(li);
    for (int m = 0; m < Mshrs; m++) mshr_closed[m] <= holder_closed(m);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      step();
    end
    cycle++;
  end

  // the mshr line ram with registered pins: read in s1, the line in s3
  logic mshr_line_rd_q;
  logic [MshrBits-1:0] mshr_line_rd_mshr_q;

  always @(posedge clk) begin
    mshr_line_rd_q <= mshr_line_rd;
    mshr_line_rd_mshr_q <= mshr_line_rd_mshr;
    if (mshr_line_rd_q) begin
      mshr_line <= mshr_line_store[mshr_line_rd_mshr_q];
    end
  end

  // run

  string required[$] = '{
      "req_lock_wait",
      "req_lock_wait_victim",
      "req_lock_retry",
      "rs_hit_grant_e",
      "rs_hit_grant_s",
      "rs_hit_own_stale_excl",
      "rs_hit_snoop_alloc",
      "ru_hit_grant",
      "ru_hit_snoop_alloc",
      "cu_absent_grant",
      "cu_absent_snoop_alloc",
      "cu_present_dataless",
      "cu_present_snoop_alloc",
      "miss_alloc",
      "miss_alloc_evict",
      "miss_pinned_wait",
      "miss_no_way_retry",
      "miss_alloc_no_mshr",
      "miss_alloc_refused_quota",
      "miss_alloc_no_token",
      "gated_retry",
      "credit_pass",
      "credit_held_for_slot",
      "credited_alloc",
      "credited_wait",
      "credited_grant",
      "takeover",
      "port_first_after_losses",
      "write_park",
      "writeback_owner",
      "writeback_owner_locked",
      "writeback_stale_hit",
      "evict_hit",
      "write_miss",
      "fill_grant",
      "fill_deferred",
      "snpdone_grant_s",
      "snpdone_grant_e",
      "snpdone_grant_e_dirty",
      "snpdone_dataless",
      "snpdone_deferred",
      "snpdone_deferred_dirty",
      "grant_pass",
      "victim_read",
      "scrub_write",
      "scrub_dropped",
      "replay_ignores_own_lock",
      "bypass_mshr_taken_by_s4",
      "bypass_wait_taken_by_s4",
      "same_set_stall_mshr",
      "same_set_stall_port",
      "port_held_for_credit",
      "port_lost_to_priority",
      "cmo_miss",
      "cmo_lock_wait",
      "cmo_lock_wait_closed",
      "cmo_lock_wait_victim",
      "cmo_lock_retry",
      "cmo_replay_closed_wait",
      "cmo_replay_closed_retry",
      "cmo_nothing",
      "cmo_nothing_inval",
      "cmo_nothing_inval_closed",
      "cmo_takeover",
      "cmo_alloc",
      "cmo_refused"
  };

  function automatic svl2_port_op_t port_read(int core, req_op_e op, line_addr_t line);
    svl2_port_op_t p = '0;
    p.req.src  = requester_t'(core);
    p.req.op   = op;
    p.req.txn  = txn_id_t'($urandom());
    p.req.line = line;
    return p;
  endfunction

  task automatic idle(int n);
    repeat (n) @(negedge clk);
    #1;
  endtask

  function automatic void expect_row(line_addr_t line, string want, string what);
    string got = row_of_line.exists(line) ? row_of_line[line] : "none";
    check(got == want, $sformatf("%s: %s, expected %s", what, got, want));
  endfunction

  // directed maintenance steps

  task automatic restart();
    @(negedge clk);
    rst_n = 0;
    reset_models();
    directed = 1;
    repeat (3) @(negedge clk);
    rst_n = 1;
    wait (model_init);
    idle(2);
  endtask

  task automatic send_step(cmo_op_e op, line_addr_t line, bit credited);
    svl2_cmo_step_t c = '0;
    c.op = op;
    c.line = line;
    c.credited = credited;
    if (credited) begin
      hold_mshr++;
      hold_wait++;
    end
    cmo_script.push_back(c);
  endtask

  task automatic send_pass(pipe_kind_e kind, int m);
    svl2_mshr_op_t o = '0;
    o.kind = kind;
    o.mshr = MaxMshrIdBits'(m);
    o.req = mb_req[m];
    o.way = 16'(mb_way[m]);
    o.victim_line = mb_vline[m];
    o.rsv = 1;
    o.replay = (kind == OP_REQ);
    mshr_script.push_back(o);
    mshr_script_kind.push_back((kind == OP_REQ) ? OfferReplay : OfferFill);
    mshr_script_entry.push_back(m);
  endtask

  task automatic expect_s4_row(string want, string what);
    int waited = 0;
    string got;
    while (s4_rows.size() == 0 && waited < 400) begin
      idle(1);
      waited++;
    end
    if (s4_rows.size() == 0) begin
      fail($sformatf("%s: no op reached s4, expected %s", what, want));
      return;
    end
    got = s4_rows.pop_front();
    check(got == want, $sformatf("%s: %s, expected %s", what, got, want));
  endtask

  // the maintenance entry has ended its victim work and replays its line waiters
  function automatic void end_victim(int m);
    vic_pend[m] = '0;
    req_pend[m] = '0;
    mb_vlock[m] = 0;
    mb_done[m] = 1;
    release_victim_waiters(m);
  endfunction

  // Core 0 holds line A in E from a fill by entry 0, whose way is the only one of partition 1.
  // A miss of partition 1 then waits for entry 0 as a pinned miss, and steps on A meet entry 0
  // before and after it.
  task automatic run_cmo_directed();
    line_addr_t line_a;
    line_addr_t line_b;
    svl2_port_op_t pinned_miss;
    svl2_port_op_t pinned_miss_core0;
    svl2_port_op_t evict;

    line_a = make_line(TagsPerSet + 20, Sets - 1);
    line_b = make_line(TagsPerSet + 21, Sets - 1);
    pinned_miss = port_read(1, REQ_READ_SHARED, line_b);
    pinned_miss.req.part = 1;
    pinned_miss_core0 = pinned_miss;
    pinned_miss_core0.req.src = requester_t'(0);
    evict = port_read(0, REQ_EVICT, line_a);
    for (int episode = 0; episode < 10; episode++) begin
      string what = $sformatf("maintenance episode %0d", episode);
      restart();
      for (int p = 0; p < Parts; p++) begin
        part_ways_ref[p] = '1;
        part_admit_ref[p] = 1;
        token_ref[p] = 1;
        pending_ref[p] = 0;
      end
      part_ways_ref[1] = ways_t'(1);
      wait_hold_ref = 0;
      reserve_wait = 0;
      reserve_mshr = 0;
      idle(4);

      script.push_back(port_read(0, REQ_READ_SHARED, line_a));
      expect_s4_row("miss_alloc", what);
      if (episode == 1) begin
        // a line being filled is not yet held
        send_step(CMO_CLEAN_INV, line_a, 0);
        expect_s4_row("cmo_miss", what);
      end
      send_pass(OP_FILL, 0);
      expect_s4_row("fill_grant", what);

      case (episode)
        0: begin
          // a step queued before the pinned miss is held when it is replayed
          send_step(CMO_CLEAN, line_a, 0);
          expect_s4_row("cmo_lock_wait", what);
          script.push_back(pinned_miss);
          expect_s4_row("miss_pinned_wait", what);
          reserve_wait = WaitEntries;
          send_step(CMO_INV, line_a, 0);
          expect_s4_row("cmo_lock_retry", what);
          reserve_wait = 0;
          send_pass(OP_REQ, 0);
          expect_s4_row("cmo_replay_closed_wait", what);
        end
        1: begin
          script.push_back(pinned_miss);
          expect_s4_row("miss_pinned_wait", what);
          send_step(CMO_CLEAN_INV, line_a, 0);
          expect_s4_row("cmo_lock_wait_closed", what);
        end
        2: begin
          send_step(CMO_CLEAN, line_a, 0);
          expect_s4_row("cmo_lock_wait", what);
          script.push_back(pinned_miss);
          expect_s4_row("miss_pinned_wait", what);
          reserve_wait = WaitEntries;
          send_pass(OP_REQ, 0);
          expect_s4_row("cmo_replay_closed_retry", what);
          reserve_wait = 0;
        end
        3: begin
          // with no core present the replayed INV has nothing to do and is served in place
          script.push_back(evict);
          expect_s4_row("evict_hit_locked", what);
          send_step(CMO_INV, line_a, 0);
          expect_s4_row("cmo_lock_wait", what);
          script.push_back(pinned_miss);
          expect_s4_row("miss_pinned_wait", what);
          send_pass(OP_REQ, 0);
          expect_s4_row("cmo_nothing_inval_closed", what);
        end
        4: begin
          // a credited step keeps its reservation and is never refused
          send_step(CMO_CLEAN, line_a, 1);
          expect_s4_row("cmo_lock_wait", what);
          script.push_back(pinned_miss);
          expect_s4_row("miss_pinned_wait", what);
          send_pass(OP_REQ, 0);
          expect_s4_row("cmo_replay_closed_wait", what);
        end
        5: begin
          // with no pinned waiter the step takes the entry over and locks A as its victim
          send_step(CMO_CLEAN, line_a, 0);
          expect_s4_row("cmo_lock_wait", what);
          send_pass(OP_REQ, 0);
          expect_s4_row("cmo_takeover", what);
          send_step(CMO_CLEAN_INV, line_a, 0);
          expect_s4_row("cmo_lock_wait_victim", what);
          script.push_back(port_read(1, REQ_READ_SHARED, line_a));
          expect_s4_row("req_lock_wait_victim", what);
        end
        6: begin
          mb_busy[0] = 0;
          script.push_back(evict);
          expect_s4_row("evict_hit", what);
          send_step(CMO_CLEAN, line_a, 0);
          expect_s4_row("cmo_nothing", what);
          send_step(CMO_INV, line_a, 0);
          expect_s4_row("cmo_nothing_inval", what);
          send_step(CMO_CLEAN_INV, line_a, 0);
          expect_s4_row("cmo_miss", what);
        end
        7: begin
          mb_busy[0] = 0;
          reserve_mshr = Mshrs;
          send_step(CMO_CLEAN_INV, line_a, 0);
          expect_s4_row("cmo_refused", what);
          reserve_mshr = 0;
          send_step(CMO_CLEAN_INV, line_a, 0);
          expect_s4_row("cmo_alloc", what);
        end
        8: begin
          // the maintenance entry's victim lock closes to a new step and is joined as usual
          mb_busy[0] = 0;
          send_step(CMO_CLEAN, line_a, 0);
          expect_s4_row("cmo_alloc", what);
          script.push_back(pinned_miss);
          expect_s4_row("miss_pinned_wait", what);
          send_step(CMO_INV, line_a, 0);
          expect_s4_row("cmo_lock_wait_victim", what);
        end
        default: begin
          // A request that waited on entry 0 before a step took it over is still a line
          // waiter of the maintenance entry, which has no request lock. Once the pinned miss
          // waits for the entry, the request's replay needs a transaction and must queue
          // behind the pinned miss.
          send_step(CMO_CLEAN_INV, line_a, 0);
          expect_s4_row("cmo_lock_wait", what);
          script.push_back(port_read(1, REQ_READ_SHARED, line_a));
          expect_s4_row("req_lock_wait", what);
          send_pass(OP_REQ, 0);
          expect_s4_row("cmo_takeover", what);
          script.push_back(pinned_miss_core0);
          expect_s4_row("miss_pinned_wait", what);
          end_victim(0);
          send_pass(OP_REQ, 0);
          expect_s4_row("miss_closed_wait", what);
        end
      endcase
      idle(8);
    end
    restart();
  endtask

  // S3 counts the mshr and the wait entry that S4 takes in the same cycle
  task automatic run_directed();
    line_addr_t line_a;
    line_addr_t line_b;
    line_a = make_line(TagsPerSet + 1, 0);
    line_b = make_line(TagsPerSet + 2, 1);
    wait (model_init);
    idle(1);
    for (int p = 0; p < Parts; p++) begin
      part_ways_ref[p] = '1;
      part_admit_ref[p] = 1;
      token_ref[p] = 1;
      pending_ref[p] = 0;
    end
    wait_hold_ref = 0;
    reserve_wait  = 0;
    reserve_mshr  = 0;
    idle(40);
    check(!stage1.valid && !stage2.valid && !stage3.valid && !stage4.valid && !offer_port &&
          !offer_mshr,
          "directed phase starts on an idle pipe");

    // one free mshr, two misses in consecutive cycles from two cores
    reserve_mshr = free_mshrs() - 1;
    script.push_back(port_read(0, REQ_READ_UNIQUE, line_a));
    script.push_back(port_read(1, REQ_READ_UNIQUE, line_b));
    idle(12);
    check(row_of_line.exists(line_a
          ) && row_of_line[line_a] inside {"miss_alloc", "miss_alloc_evict"},
          "directed: first miss allocates");
    expect_row(line_b, "miss_alloc_no_mshr", "directed: second miss sees the mshr s4 took");

    // both lines locked, one free wait entry, two waiters in consecutive cycles
    reserve_mshr = 0;
    script.push_back(port_read(1, REQ_READ_UNIQUE, line_b));
    idle(12);
    check(row_of_line[line_b] inside {"miss_alloc", "miss_alloc_evict"},
          "directed: second line allocates");
    reserve_wait = WaitEntries - wait_used - 1;
    script.push_back(port_read(0, REQ_READ_SHARED, line_a));
    script.push_back(port_read(1, REQ_READ_SHARED, line_b));
    idle(12);
    expect_row(line_a, "req_lock_wait", "directed: first waiter");
    expect_row(line_b, "req_lock_retry", "directed: second waiter sees the entry s4 took");
    reserve_wait = 0;
    directed = 0;
  endtask

  initial begin
    int seed;
    int reset_at;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 40000;
    void'($urandom(seed));
    build_tables();
    port_rate = 70;
    cycle = 0;
    errors = 0;
    checks = 0;
    op_ids = 0;
    for (int p = 0; p < Parts; p++) begin
      part_ways_ref[p] = '1;
      part_admit_ref[p] = 1;
      token_ref[p] = 1;
      pending_ref[p] = 0;
    end
    wait_hold_ref = 0;
    reset_models();
    directed = 1;

    // reset in mid-traffic at a random point of the second half
    reset_at = max_cycles / 2 + $urandom_range(max_cycles / 4);
    repeat (3) @(negedge clk);
    rst_n = 1;
    run_cmo_directed();
    run_directed();
    wait (cycle >= reset_at);
    @(negedge clk);
    rst_n = 0;
    reset_models();
    directed = 1;
    repeat (3) @(negedge clk);
    rst_n = 1;
    run_directed();
    wait (cycle >= max_cycles);

    // coverage of the decision rows
    foreach (cov[name]) $display("cover %-34s %0d", name, cov[name]);
    need_cover = !$test$plusargs("nocover");
    if (need_cover)
      foreach (required[i]) begin
        if (!cov.exists(required[i]) || cov[required[i]] == 0) begin
          fail({"not covered: ", required[i]});
        end
      end
    $display("seed %0d cycles %0d ops %0d checks %0d errors %0d", seed, cycle, op_ids, checks,
             errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
