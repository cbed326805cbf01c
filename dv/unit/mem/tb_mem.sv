module tb_mem
  import svl2_pkg::*;
#(
    parameter int unsigned CfgSel = 0
);

  localparam svl2_cfg_t Cfg = (CfgSel == 1) ? CfgFull : (CfgSel == 2) ? CfgPnr : CfgSmall;
  localparam int Banks = Cfg.banks;
  localparam int Mshrs = Cfg.mshrs;
  localparam int Wbufs = Cfg.wbufs;
  localparam int PendEntries = 2 * Cfg.wbufs;
  localparam int FailEntries = Cfg.failed_wr_entries;
  localparam int MshrBits = idx_bits(Cfg.mshrs);
  localparam int WbufBits = idx_bits(Cfg.wbufs);
  localparam int PoolLines = 6;
  localparam longint Never = 64'h7fff_ffff_ffff_ffff;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // error sources as the unit reports them
  localparam int SrcFill = 0;
  localparam int SrcWb = 1;
  localparam int SrcOvf = 2;

  typedef logic [AxiIdBits-1:0] axi_id_t;

  // clock, reset and the random source
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  longint cycle = 0;
  longint unsigned rng_state;
  int errors = 0;
  bit live_prev = 1'b0;
  bit model_live;

  always #5 clk_i = ~clk_i;

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int rand_below(int n);
    return int'(rand64() % longint'(n));
  endfunction

  function automatic bit chance(int percent);
    return rand_below(100) < percent;
  endfunction

  function automatic line_data_t rand_data();
    line_data_t d;
    for (int w = 0; w < WordsPerLine; w++) d[w*64+:64] = rand64();
    return d;
  endfunction

  function automatic line_addr_t pool_line(int bank, int i);
    return line_addr_t'(34'h2_4000_0000) | line_addr_t'((i * 37 + 5) << 1) | line_addr_t'(bank);
  endfunction

  function automatic line_data_t init_data(line_addr_t line);
    return {16{line[31:0] ^ 32'h5a5a_0f0f}};
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("too many errors");
      $finish;
    end
  endtask

  // dut
  logic [Banks-1:0] rd_req_valid;
  logic [Banks-1:0][MshrBits-1:0] rd_req_mshr;
  line_addr_t [Banks-1:0] rd_req_line;
  logic [Banks-1:0] rd_req_ready;
  logic [Banks-1:0] fill_valid;
  logic [Banks-1:0][MshrBits-1:0] fill_mshr;
  logic [Banks-1:0] fill_beat;
  beat_data_t [Banks-1:0] fill_data;
  logic [Banks-1:0] fill_err;
  logic [Banks-1:0] fill_poison;
  logic [Banks-1:0] wbuf_req_valid;
  line_addr_t [Banks-1:0] wbuf_req_line;
  part_id_t [Banks-1:0] wbuf_req_part;
  logic [Banks-1:0] wbuf_req_cmo;
  logic wr_resp_err;
  logic [Banks-1:0] wbuf_gnt_valid;
  logic [Banks-1:0][WbufBits-1:0] wbuf_gnt_idx;
  logic [Banks-1:0] wbuf_l2_valid;
  logic [Banks-1:0][WbufBits-1:0] wbuf_l2_idx;
  svl2_line_t [Banks-1:0] wbuf_l2_data;
  logic [Banks-1:0] wbuf_snp_valid;
  logic [Banks-1:0][WbufBits-1:0] wbuf_snp_idx;
  svl2_line_t [Banks-1:0] wbuf_snp_data;
  logic [Banks-1:0] wbuf_done_valid;
  logic [Banks-1:0][WbufBits-1:0] wbuf_done_idx;
  logic [Banks-1:0] wbuf_done_dirty;
  logic failed_wr_clear;
  logic err_valid;
  err_type_e err_type;
  line_addr_t err_line;

  axi_id_t awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  axi_id_t bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  axi_id_t arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  axi_id_t rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  svl2_mem #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_req_valid_i   (rd_req_valid),
      .rd_req_mshr_i    (rd_req_mshr),
      .rd_req_line_i    (rd_req_line),
      .rd_req_ready_o   (rd_req_ready),
      .fill_valid_o     (fill_valid),
      .fill_mshr_o      (fill_mshr),
      .fill_beat_o      (fill_beat),
      .fill_data_o      (fill_data),
      .fill_err_o       (fill_err),
      .fill_poison_o    (fill_poison),
      .wbuf_req_valid_i (wbuf_req_valid),
      .wbuf_req_line_i  (wbuf_req_line),
      .wbuf_req_cmo_i   (wbuf_req_cmo),
      .wbuf_req_part_i  (wbuf_req_part),
      .wbuf_gnt_valid_o (wbuf_gnt_valid),
      .wbuf_gnt_idx_o   (wbuf_gnt_idx),
      .wbuf_l2_valid_i  (wbuf_l2_valid),
      .wbuf_l2_idx_i    (wbuf_l2_idx),
      .wbuf_l2_data_i   (wbuf_l2_data),
      .wbuf_snp_valid_i (wbuf_snp_valid),
      .wbuf_snp_idx_i   (wbuf_snp_idx),
      .wbuf_snp_data_i  (wbuf_snp_data),
      .wbuf_done_valid_i(wbuf_done_valid),
      .wbuf_done_idx_i  (wbuf_done_idx),
      .wbuf_done_dirty_i(wbuf_done_dirty),
      .failed_wr_clear_i(failed_wr_clear),
      .err_valid_o      (err_valid),
      .err_type_o       (err_type),
      .err_line_o       (err_line),
      .pend_valid_o     (),
      .wr_resp_err_o    (wr_resp_err),
      .m_axi_awid_o     (awid),
      .m_axi_awaddr_o   (awaddr),
      .m_axi_awlen_o    (awlen),
      .m_axi_awsize_o   (awsize),
      .m_axi_awburst_o  (awburst),
      .m_axi_awcache_o  (awcache),
      .m_axi_awprot_o   (awprot),
      .m_axi_awvalid_o  (awvalid),
      .m_axi_awready_i  (awready),
      .m_axi_wdata_o    (wdata),
      .m_axi_wstrb_o    (wstrb),
      .m_axi_wlast_o    (wlast),
      .m_axi_wvalid_o   (wvalid),
      .m_axi_wready_i   (wready),
      .m_axi_bid_i      (bid),
      .m_axi_bresp_i    (bresp),
      .m_axi_bvalid_i   (bvalid),
      .m_axi_bready_o   (bready),
      .m_axi_arid_o     (arid),
      .m_axi_araddr_o   (araddr),
      .m_axi_arlen_o    (arlen),
      .m_axi_arsize_o   (arsize),
      .m_axi_arburst_o  (arburst),
      .m_axi_arcache_o  (arcache),
      .m_axi_arprot_o   (arprot),
      .m_axi_arvalid_o  (arvalid),
      .m_axi_arready_i  (arready),
      .m_axi_rid_i      (rid),
      .m_axi_rdata_i    (rdata),
      .m_axi_rresp_i    (rresp),
      .m_axi_rlast_i    (rlast),
      .m_axi_rvalid_i   (rvalid),
      .m_axi_rready_o   (rready)
  );

  // knobs
  int p_read = 30;
  int p_wbuf = 20;
  int p_buf_step = 50;
  int p_arready = 70;
  int p_awready = 60;
  int p_wready = 70;
  int p_rvalid = 80;
  int p_bvalid = 80;
  int p_rerr = 3;
  int p_berr = 3;
  int p_poison = 3;
  int p_clear = 0;
  int lat_min = 2;
  int lat_max = 40;
  bit gen_on = 1'b0;
  bit force_clear_pulse = 1'b0;
  bit hold_awready_low = 1'b0;
  bit hold_wready_high = 1'b0;

  // one-shot responses forced for a line
  logic [1:0] force_bresp[line_addr_t];
  logic [1:0] force_rresp0[line_addr_t];
  logic [1:0] force_rresp1[line_addr_t];

  // reference model state

  // golden memory, what a read must return once no write of the line is pending
  line_data_t golden[line_addr_t];

  function automatic line_data_t golden_of(line_addr_t line);
    return golden.exists(line) ? golden[line] : init_data(line);
  endfunction

  // write-back records, one per buffer allocation
  typedef struct {
    int bank;
    int wbuf;
    line_addr_t line;
    longint alloc_cycle;
    longint done_cycle;
    longint pick_cycle;
    longint leave_cycle;
    bit dirty;
    bit done;
    svl2_line_t content;
    bit snooped;
    bit has_data;
    bit w_done;
    bit aw_done;
    bit cmo;
  } wr_rec_t;

  wr_rec_t recs[$];
  int active_recs[Banks][$];
  int buf_rec[Banks][Wbufs];
  bit buf_busy[Banks][Wbufs];
  int await_aw[Banks][Wbufs][$];

  // failed-write table model
  line_addr_t fail_set[Banks][$];

  // scripted write-back requests
  typedef struct {
    line_addr_t line;
    bit want_l2;
    bit want_snp;
    bit dirty;
    svl2_line_t l2_data;
    svl2_line_t snp_data;
    int done_delay;
    bit directed;
    bit cmo;
  } wb_script_t;

  wb_script_t wq[Banks][$];
  wb_script_t buf_script[Banks][Wbufs];
  int buf_wait[Banks][Wbufs];

  // reads
  typedef struct {
    int mshr;
    line_addr_t line;
    bit directed;
  } rd_t;

  rd_t rq[Banks][$];
  bit mshr_busy[Banks][Mshrs];
  line_addr_t mshr_line[Banks][Mshrs];
  bit mshr_err_seen[Banks][Mshrs];
  bit hold_busy[Banks];
  typedef struct {
    int bank;
    int mshr;
    line_addr_t line;
  } acc_t;
  acc_t accept_order[$];

  // directed observations
  int dir_fills_poisoned[line_addr_t];
  int dir_fills_clean[line_addr_t];
  line_data_t dir_fill_data[line_addr_t];

  // expected fill outputs, one cycle after the r beat
  typedef struct {
    int bank;
    int mshr;
    bit beat;
    beat_data_t data;
    bit err;
    bit poison;
    bit check_data;
  } fill_exp_t;

  fill_exp_t fill_exp[$];
  longint fill_exp_cycle[$];

  // expected error events per source
  typedef struct {
    err_type_e kind;
    line_addr_t line;
    longint arrival;
  } err_exp_t;

  err_exp_t err_exp[3][$];
  longint err_last_arrival[3];
  int err_seen[8];
  int err_dropped = 0;

  // coverage counters
  int cov_gated_cycles = 0;
  int cov_s1b_gated = 0;
  int cov_order_choice = 0;
  int cov_line_blocked = 0;
  int cov_same_id_inflight = 0;
  int cov_fill_poison = 0;
  int cov_fill_err = 0;
  int cov_wb_fail = 0;
  int cov_wr_resp_cmo = 0;
  int cov_ovf = 0;
  int cov_reads = 0;
  int cov_writes = 0;
  int cov_drop_l2 = 0;
  int cov_both_banks_ar = 0;
  int cov_grant_refused = 0;

  function automatic bit line_read_active(int b, line_addr_t line);
    foreach (rq[b][i]) if (rq[b][i].line == line) return 1'b1;
    for (int m = 0; m < Mshrs; m++) if (mshr_busy[b][m] && (mshr_line[b][m] == line)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit line_wq_queued(int b, line_addr_t line);
    foreach (wq[b][i]) if (wq[b][i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  // a pending-write entry is valid from the cycle after its grant through its leave cycle
  function automatic bit line_pending(int b, line_addr_t line, longint c);
    foreach (active_recs[b][i]) begin
      wr_rec_t r;
      r = recs[active_recs[b][i]];
      if ((r.line == line) && (r.alloc_cycle < c) && (r.leave_cycle >= c)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int pend_count(int b, longint c);
    int n;
    n = 0;
    foreach (active_recs[b][i]) begin
      wr_rec_t r;
      r = recs[active_recs[b][i]];
      if ((r.alloc_cycle < c) && (r.leave_cycle >= c)) n++;
    end
    return n;
  endfunction

  function automatic bit fail_has(int b, line_addr_t line);
    foreach (fail_set[b][i]) if (fail_set[b][i] == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int src_of(err_type_e t);
    case (t)
      ERR_FILL_SLVERR, ERR_FILL_DECERR: return SrcFill;
      ERR_WB_RESP, ERR_WB_POISON: return SrcWb;
      default: return SrcOvf;
    endcase
  endfunction

  task automatic expect_err(int src, err_type_e kind, line_addr_t line, longint arrival);
    err_exp_t e;
    e.kind = kind;
    e.line = line;
    e.arrival = arrival;
    err_exp[src].push_back(e);
  endtask

  // axi slave state
  typedef struct {
    axi_id_t id;
    line_addr_t line;
    line_data_t data;
    logic [1:0] resp0;
    logic [1:0] resp1;
    longint ready_at;
  } sl_rd_t;

  sl_rd_t sl_rd_q[$];
  bit r_active = 1'b0;
  sl_rd_t r_cur;
  bit r_beat = 1'b0;

  typedef struct {
    axi_id_t id;
    int rec;
    longint ready_at;
  } sl_b_t;

  sl_b_t sl_b_q[$];
  bit b_active = 1'b0;
  sl_b_t b_cur;
  logic [1:0] b_cur_resp;

  int sl_aw_q[$];
  int w_order[$];

  // b responses taken into the tables one cycle later
  longint b_proc_cycle[$];
  int b_proc_rec[$];
  logic [1:0] b_proc_resp[$];
  line_data_t sl_wburst_q[$];
  line_data_t sl_w_acc;
  int sl_w_beats = 0;

  // write records waiting for their b, per id in address order
  int sl_id_order[axi_id_t][$];

  // model reset, every transaction is dropped with the unit
  task automatic model_reset();
    for (int b = 0; b < Banks; b++) begin
      active_recs[b].delete();
      fail_set[b].delete();
      wq[b].delete();
      rq[b].delete();
      hold_busy[b] = 1'b0;
      for (int w = 0; w < Wbufs; w++) begin
        buf_rec[b][w]  = -1;
        buf_busy[b][w] = 1'b0;
        await_aw[b][w].delete();
      end
      for (int m = 0; m < Mshrs; m++) begin
        mshr_busy[b][m] = 1'b0;
        mshr_err_seen[b][m] = 1'b0;
      end
    end
    accept_order.delete();
    fill_exp.delete();
    fill_exp_cycle.delete();
    for (int s = 0; s < 3; s++) begin
      err_exp[s].delete();
      err_last_arrival[s] = -100;
    end
    sl_rd_q.delete();
    sl_b_q.delete();
    sl_aw_q.delete();
    w_order.delete();
    b_proc_cycle.delete();
    b_proc_rec.delete();
    b_proc_resp.delete();
    sl_wburst_q.delete();
    sl_id_order.delete();
    sl_w_beats = 0;
    r_active = 1'b0;
    b_active = 1'b0;
    r_beat = 1'b0;
  endtask

  // stimulus, driven on the falling edge
  task automatic new_script(output wb_script_t s, input line_addr_t line);
    s.line = line;
    s.want_l2 = chance(85);
    s.want_snp = chance(30);
    s.dirty = (s.want_l2 || s.want_snp) ? chance(85) : 1'b0;
    s.l2_data.data = rand_data();
    s.l2_data.poison = chance(p_poison) ? line_poison_t'(rand64()) : '0;
    s.snp_data.data = rand_data();
    s.snp_data.poison = chance(p_poison) ? line_poison_t'(rand64()) : '0;
    s.done_delay = rand_below(6);
    s.directed = 1'b0;
    s.cmo = chance(50);
  endtask

  task automatic drive_bank_side();
    for (int b = 0; b < Banks; b++) begin
      int start;
      bit l2_used;
      bit snp_used;
      bit done_used;

      // new reads
      if (gen_on && chance(p_read) && (rq[b].size() < 3)) begin
        int m;
        m = -1;
        for (int k = 0; k < Mshrs; k++) begin
          int cand;
          cand = (k + rand_below(Mshrs)) % Mshrs;
          if (!mshr_busy[b][cand] && (m < 0)) begin
            bit queued;
            queued = 1'b0;
            foreach (rq[b][i]) if (rq[b][i].mshr == cand) queued = 1'b1;
            if (!queued) m = cand;
          end
        end
        if (m >= 0) begin
          line_addr_t line;
          line = pool_line(b, rand_below(PoolLines));
          if (!line_read_active(b, line) && !line_wq_queued(b, line)) begin
            rd_t r;
            r.mshr = m;
            r.line = line;
            r.directed = 1'b0;
            rq[b].push_back(r);
          end
        end
      end

      // new write-back requests
      if (gen_on && chance(p_wbuf) && (wq[b].size() < 2)) begin
        line_addr_t line;
        line = pool_line(b, rand_below(PoolLines));
        if (!line_read_active(b, line)) begin
          wb_script_t s;
          new_script(s, line);
          wq[b].push_back(s);
        end
      end

      rd_req_valid[b] = (rq[b].size() > 0);
      rd_req_mshr[b] = (rq[b].size() > 0) ? MshrBits'(rq[b][0].mshr) : '0;
      rd_req_line[b] = (rq[b].size() > 0) ? rq[b][0].line : line_addr_t'(rand64());
      wbuf_req_valid[b] = (wq[b].size() > 0);
      wbuf_req_line[b] = (wq[b].size() > 0) ? wq[b][0].line : line_addr_t'(rand64());
      wbuf_req_part[b] = part_id_t'(rand64());
      wbuf_req_cmo[b] = (wq[b].size() > 0) ? wq[b][0].cmo : chance(50);

      // buffer steps, at most one of each kind per bank
      wbuf_l2_valid[b] = 1'b0;
      wbuf_snp_valid[b] = 1'b0;
      wbuf_done_valid[b] = 1'b0;
      wbuf_l2_idx[b] = '0;
      wbuf_snp_idx[b] = '0;
      wbuf_done_idx[b] = '0;
      wbuf_done_dirty[b] = 1'b0;
      wbuf_l2_data[b] = '{poison: '0, data: rand_data()};
      wbuf_snp_data[b] = '{poison: '0, data: rand_data()};
      l2_used = 1'b0;
      snp_used = 1'b0;
      done_used = 1'b0;
      start = rand_below(Wbufs);
      for (int k = 0; k < Wbufs; k++) begin
        int w;
        w = (start + k) % Wbufs;
        if (buf_busy[b][w] && (buf_rec[b][w] >= 0) && !recs[buf_rec[b][w]].done) begin
          if (buf_script[b][w].want_l2 && !l2_used && chance(p_buf_step) && !snp_used) begin
            wbuf_l2_valid[b] = 1'b1;
            wbuf_l2_idx[b] = WbufBits'(w);
            wbuf_l2_data[b] = buf_script[b][w].l2_data;
            l2_used = 1'b1;
          end
          // the bank writes victim data and snoop data in one cycle only into one buffer
          if (buf_script[b][w].want_snp && !snp_used && chance(p_buf_step) &&
              (!l2_used || (wbuf_l2_idx[b] == WbufBits'(w)))) begin
            wbuf_snp_valid[b] = 1'b1;
            wbuf_snp_idx[b] = WbufBits'(w);
            wbuf_snp_data[b] = buf_script[b][w].snp_data;
            snp_used = 1'b1;
          end
          if (!buf_script[b][w].want_l2 && !buf_script[b][w].want_snp && !done_used &&
              (buf_wait[b][w] == 0) && chance(
                  p_buf_step
              )) begin
            wbuf_done_valid[b] = 1'b1;
            wbuf_done_idx[b] = WbufBits'(w);
            wbuf_done_dirty[b] = buf_script[b][w].dirty;
            done_used = 1'b1;
          end
        end
      end
    end
    failed_wr_clear = gen_on && chance(p_clear);
  endtask

  task automatic drive_slave();
    // read address and data
    arready = chance(p_arready);
    if (!r_active) begin
      int cands[$];
      foreach (sl_rd_q[i]) if (sl_rd_q[i].ready_at <= cycle) cands.push_back(i);
      if (cands.size() > 0) begin
        int pick;
        pick  = cands[rand_below(cands.size())];
        r_cur = sl_rd_q[pick];
        sl_rd_q.delete(pick);
        r_active = 1'b1;
        r_beat   = 1'b0;
      end
    end
    if (r_active) begin
      // valid, once raised, stays until accepted
      if (!rvalid || !rready) rvalid = rvalid || chance(p_rvalid);
      else rvalid = chance(p_rvalid);
    end else begin
      rvalid = 1'b0;
    end
    rid   = r_active ? r_cur.id : '0;
    rlast = r_beat;
    rresp = r_beat ? r_cur.resp1 : r_cur.resp0;
    if (r_active && (rresp == RespOkay)) rdata = r_cur.data[r_beat*256+:256];
    else rdata = {4{rand64()}};

    // write channels
    awready = hold_awready_low ? 1'b0 : chance(p_awready);
    wready  = hold_wready_high ? 1'b1 : chance(p_wready);

    // write responses, in address order per id
    if (!b_active) begin
      int cands[$];
      foreach (sl_b_q[i]) begin
        bit first;
        first = 1'b1;
        for (int j = 0; j < i; j++) if (sl_b_q[j].id == sl_b_q[i].id) first = 1'b0;
        if (first && (sl_b_q[i].ready_at <= cycle)) cands.push_back(i);
      end
      if (cands.size() > 0) begin
        int pick;
        line_addr_t line;
        pick  = cands[rand_below(cands.size())];
        b_cur = sl_b_q[pick];
        sl_b_q.delete(pick);
        b_active = 1'b1;
        line = recs[b_cur.rec].line;
        if (force_bresp.exists(line)) begin
          b_cur_resp = force_bresp[line];
          force_bresp.delete(line);
        end else if (chance(p_berr)) begin
          b_cur_resp = chance(50) ? RespSlvErr : RespDecErr;
        end else begin
          b_cur_resp = RespOkay;
        end
      end
    end
    if (b_active) begin
      if (!bvalid || !bready) bvalid = bvalid || chance(p_bvalid);
      else bvalid = chance(p_bvalid);
    end else begin
      bvalid = 1'b0;
    end
    bid   = b_active ? b_cur.id : '0;
    bresp = b_active ? b_cur_resp : 2'b00;
  endtask

  always @(negedge clk_i) begin
    if (rst_ni) begin
      drive_bank_side();
      drive_slave();
    end else begin
      rd_req_valid = '0;
      wbuf_req_valid = '0;
      wbuf_l2_valid = '0;
      wbuf_snp_valid = '0;
      wbuf_done_valid = '0;
      failed_wr_clear = 1'b0;
      arready = 1'b0;
      awready = 1'b0;
      wready = 1'b0;
      rvalid = 1'b0;
      bvalid = 1'b0;
    end
  end

  // checks and model updates, sampled on the rising edge
  bit ar_prev_valid = 1'b0;
  bit ar_prev_fire = 1'b0;
  bit aw_prev_valid = 1'b0;
  bit aw_prev_fire = 1'b0;
  bit reset_quiet_checked = 1'b0;

  task automatic check_reset_quiet();
    if (arvalid || awvalid || wvalid || rready || bready) fail("axi active during reset");
    if ((rd_req_ready != '0) || (wbuf_gnt_valid != '0) || (fill_valid != '0) || err_valid) begin
      fail("bank side active during reset");
    end
  endtask

  // reads: acceptance, address order, gating
  task automatic sample_reads();
    // a new address on ar means its bank's holding slot emptied in the cycle before
    if (arvalid && (!ar_prev_valid || ar_prev_fire)) begin
      int b;
      int m;
      line_addr_t line;
      b = (Banks > 1) ? int'(arid[AxiIdBits-1]) : 0;
      m = int'(arid[MshrBits-1:0]);
      line = araddr[39:6];
      if (araddr[5:0] != 0) fail("araddr not line aligned");
      if (accept_order.size() == 0) begin
        fail("read address with no accepted read");
      end else begin
        acc_t a;
        a = accept_order.pop_front();
        if ((a.bank != b) || (a.mshr != m) || (a.line != line)) begin
          fail($sformatf(
               "read out of age order: got bank %0d mshr %0d line %h, want %0d %0d %h",
               b,
               m,
               line,
               a.bank,
               a.mshr,
               a.line
               ));
        end
        if (accept_order.size() > 0) cov_both_banks_ar++;
      end
      hold_busy[b] = 1'b0;
      if (line_pending(b, line, cycle)) fail($sformatf("read of line %h sent while pending", line));
    end
    if (arvalid) begin
      if ((arlen != 8'd1) || (arsize != 3'd5) || (arburst != 2'b01) || (arcache != 4'b0011) ||
          (arprot != 3'b000)) begin
        fail("read address attributes");
      end
    end
    if (arvalid && arready) begin
      sl_rd_t r;
      line_addr_t line;
      line = araddr[39:6];
      r.id = arid;
      r.line = line;
      r.data = golden_of(line);
      r.resp0 = force_rresp0.exists(line) ?
          force_rresp0[line] : (chance(p_rerr) ? (chance(50) ? RespSlvErr : RespDecErr) : RespOkay);
      r.resp1 = force_rresp1.exists(line) ?
          force_rresp1[line] : (chance(p_rerr) ? (chance(50) ? RespSlvErr : RespDecErr) : RespOkay);
      force_rresp0.delete(line);
      force_rresp1.delete(line);
      r.ready_at = cycle + lat_min + rand_below(lat_max - lat_min + 1);
      sl_rd_q.push_back(r);
    end
    ar_prev_valid = arvalid;
    ar_prev_fire  = arvalid && arready;

    // acceptance at the bank side, exact expected ready
    for (int b = 0; b < Banks; b++) begin
      if (rd_req_valid[b]) begin
        bit pending;
        bit exp_ready;
        pending   = line_pending(b, rd_req_line[b], cycle);
        exp_ready = model_live && !hold_busy[b] && !pending;
        if (pending) cov_gated_cycles++;
        if (rd_req_ready[b] != exp_ready) begin
          fail($sformatf(
               "bank %0d read ready %0b, model %0b (pending %0b hold %0b)",
               b,
               rd_req_ready[b],
               exp_ready,
               pending,
               hold_busy[b]
               ));
        end
      end
    end
  endtask

  task automatic accept_reads();
    for (int b = 0; b < Banks; b++) begin
      if (rd_req_valid[b] && rd_req_ready[b]) begin
        rd_t  r;
        acc_t a;
        r = rq[b].pop_front();
        mshr_busy[b][r.mshr] = 1'b1;
        mshr_line[b][r.mshr] = r.line;
        mshr_err_seen[b][r.mshr] = 1'b0;
        hold_busy[b] = 1'b1;
        a.bank = b;
        a.mshr = r.mshr;
        a.line = r.line;
        accept_order.push_back(a);
        cov_reads++;
      end
    end
  endtask

  // read data into the unit, expected fill one cycle later
  task automatic sample_rdata();
    if (rvalid && !rready && model_live) fail("rready low out of reset");
    if (rvalid && rready) begin
      int b;
      int m;
      fill_exp_t f;
      line_data_t gold;
      b = (Banks > 1) ? int'(rid[AxiIdBits-1]) : 0;
      m = int'(rid[MshrBits-1:0]);
      if (!mshr_busy[b][m]) fail("r beat for an idle mshr");
      f.bank = b;
      f.mshr = m;
      f.beat = r_beat;
      f.data = rdata;
      f.err = rresp[1];
      f.poison = fail_has(b, mshr_line[b][m]);
      f.check_data = (rresp == RespOkay);
      gold = golden_of(mshr_line[b][m]);
      if (f.check_data && (rdata != gold[r_beat*256+:256])) begin
        fail($sformatf("read of line %h returned stale data", mshr_line[b][m]));
      end
      fill_exp.push_back(f);
      fill_exp_cycle.push_back(cycle + 1);
      if (f.err && !mshr_err_seen[b][m]) begin
        expect_err(SrcFill, (rresp == RespDecErr) ? ERR_FILL_DECERR : ERR_FILL_SLVERR,
                   mshr_line[b][m], cycle + 1);
      end
      mshr_err_seen[b][m] = mshr_err_seen[b][m] || f.err;
      if (r_beat) begin
        r_active = 1'b0;
        mshr_err_seen[b][m] = 1'b0;
      end
      r_beat = !r_beat;
    end
  endtask

  task automatic check_fills();
    logic [Banks-1:0] want;
    want = '0;
    while ((fill_exp.size() > 0) && (fill_exp_cycle[0] == cycle)) begin
      fill_exp_t f;
      f = fill_exp.pop_front();
      void'(fill_exp_cycle.pop_front());
      want[f.bank] = 1'b1;
      if (!fill_valid[f.bank] || (fill_mshr[f.bank] != MshrBits'(f.mshr)) ||
          (fill_beat[f.bank] != f.beat) || (fill_err[f.bank] != f.err) ||
          (fill_poison[f.bank] != f.poison) || (f.check_data && (fill_data[f.bank] != f.data))) begin
        fail($sformatf(
             "fill bank %0d mshr %0d beat %0d: valid %0b mshr %0d err %0b/%0b poison %0b/%0b",
             f.bank,
             f.mshr,
             f.beat,
             fill_valid[f.bank],
             fill_mshr[f.bank],
             fill_err[f.bank],
             f.err,
             fill_poison[f.bank],
             f.poison
             ));
      end
      if (f.poison) cov_fill_poison++;
      if (f.err) cov_fill_err++;
      if (f.beat) begin
        line_addr_t line;
        line = mshr_line[f.bank][f.mshr];
        if (dir_fills_poisoned.exists(line) && f.poison) dir_fills_poisoned[line]++;
        if (dir_fills_clean.exists(line) && !f.poison && !f.err) dir_fills_clean[line]++;
        mshr_busy[f.bank][f.mshr] = 1'b0;
      end else begin
        dir_fill_data[mshr_line[f.bank][f.mshr]] = {256'(0), f.data};
      end
    end
    if ((fill_valid & ~want) != '0) fail("unexpected fill");
  endtask

  // write-backs: grants, buffer data, done
  task automatic sample_bank_writes();
    for (int b = 0; b < Banks; b++) begin
      bit free_found;
      int lowest;
      bit exp_gnt;
      free_found = 1'b0;
      lowest = 0;
      for (int w = Wbufs - 1; w >= 0; w--) begin
        if (!buf_busy[b][w]) begin
          free_found = 1'b1;
          lowest = w;
        end
      end
      exp_gnt = model_live && wbuf_req_valid[b] && free_found &&
          (pend_count(b, cycle) < PendEntries);
      if (wbuf_req_valid[b] && model_live && !exp_gnt) cov_grant_refused++;
      if ((wbuf_gnt_valid[b] != exp_gnt) ||
          (exp_gnt && (wbuf_gnt_idx[b] != WbufBits'(lowest)))) begin
        fail($sformatf(
             "bank %0d grant %0b idx %0d, model %0b idx %0d",
             b,
             wbuf_gnt_valid[b],
             wbuf_gnt_idx[b],
             exp_gnt,
             lowest
             ));
      end
    end
  endtask

  task automatic apply_bank_writes();
    for (int b = 0; b < Banks; b++) begin
      // data writes, snoop data wins
      if (wbuf_snp_valid[b]) begin
        int w;
        w = int'(wbuf_snp_idx[b]);
        recs[buf_rec[b][w]].content = wbuf_snp_data[b];
        recs[buf_rec[b][w]].snooped = 1'b1;
        recs[buf_rec[b][w]].has_data = 1'b1;
        buf_script[b][w].want_snp = 1'b0;
        if (wbuf_l2_valid[b] && (wbuf_l2_idx[b] == wbuf_snp_idx[b])) cov_drop_l2++;
      end
      if (wbuf_l2_valid[b]) begin
        int w;
        w = int'(wbuf_l2_idx[b]);
        if (!recs[buf_rec[b][w]].snooped) begin
          recs[buf_rec[b][w]].content  = wbuf_l2_data[b];
          recs[buf_rec[b][w]].has_data = 1'b1;
        end else begin
          cov_drop_l2++;
        end
        buf_script[b][w].want_l2 = 1'b0;
      end

      for (int w = 0; w < Wbufs; w++) begin
        if (buf_busy[b][w] && (buf_wait[b][w] > 0) && !buf_script[b][w].want_l2 &&
            !buf_script[b][w].want_snp) begin
          buf_wait[b][w]--;
        end
      end

      // done, dirty goes to memory and clean frees the buffer and its entry
      if (wbuf_done_valid[b]) begin
        int w;
        int ri;
        w = int'(wbuf_done_idx[b]);
        ri = buf_rec[b][w];
        recs[ri].done = 1'b1;
        recs[ri].done_cycle = cycle;
        recs[ri].dirty = wbuf_done_dirty[b];
        if (wbuf_done_dirty[b]) begin
          await_aw[b][w].push_back(ri);
        end else begin
          recs[ri].leave_cycle = cycle;
          buf_busy[b][w] = 1'b0;
          buf_rec[b][w] = -1;
        end
      end

      // grant
      if (wbuf_gnt_valid[b] && (wq[b].size() > 0)) begin
        wr_rec_t r;
        int w;
        w = int'(wbuf_gnt_idx[b]);
        buf_script[b][w] = wq[b].pop_front();
        buf_wait[b][w] = buf_script[b][w].done_delay;
        r.bank = b;
        r.wbuf = w;
        r.line = buf_script[b][w].line;
        r.alloc_cycle = cycle;
        r.done_cycle = Never;
        r.pick_cycle = Never;
        r.leave_cycle = Never;
        r.dirty = 1'b0;
        r.done = 1'b0;
        r.content = '0;
        r.snooped = 1'b0;
        r.has_data = 1'b0;
        r.w_done = 1'b0;
        r.aw_done = 1'b0;
        r.cmo = buf_script[b][w].cmo;
        recs.push_back(r);
        buf_rec[b][w]  = recs.size() - 1;
        buf_busy[b][w] = 1'b1;
        active_recs[b].push_back(recs.size() - 1);
      end
    end
  endtask

  // an entry blocks a younger write of its line until the cycle after it leaves
  function automatic bit rec_blocked(int ri, longint p);
    wr_rec_t r;
    r = recs[ri];
    foreach (active_recs[r.bank][i]) begin
      int oi;
      oi = active_recs[r.bank][i];
      if ((oi < ri) && (recs[oi].line == r.line) && (recs[oi].leave_cycle >= p)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit rec_eligible(int ri, longint p);
    wr_rec_t r;
    r = recs[ri];
    return r.done && r.dirty && (r.done_cycle <= p - 1) && (r.pick_cycle == Never) && !rec_blocked(
        ri, p
    );
  endfunction

  function automatic bit rec_before(int ai, int bi);
    if (recs[ai].done_cycle != recs[bi].done_cycle)
      return recs[ai].done_cycle < recs[bi].done_cycle;
    return (recs[ai].bank * Wbufs + recs[ai].wbuf) < (recs[bi].bank * Wbufs + recs[bi].wbuf);
  endfunction

  task automatic sample_aw();
    if (awvalid) begin
      if ((awlen != 8'd1) || (awsize != 3'd5) || (awburst != 2'b01) || (awcache != 4'b0011) ||
          (awprot != 3'b000) || (awaddr[5:0] != 0)) begin
        fail("write address attributes");
      end
    end
    if (awvalid && (!aw_prev_valid || aw_prev_fire)) begin
      int b;
      int w;
      longint p;
      b = (Banks > 1) ? int'(awid[AxiIdBits-1]) : 0;
      w = int'(awid[WbufBits-1:0]);
      p = cycle - 1;
      if (await_aw[b][w].size() == 0) begin
        fail("write address for a buffer with no done write");
      end else begin
        int ri;
        ri = await_aw[b][w][0];
        if (recs[ri].line != awaddr[39:6]) fail("write address line");
        if (!rec_eligible(ri, p)) begin
          fail($sformatf(
               "write of line %h sent while not eligible (blocked %0b)",
               recs[ri].line,
               rec_blocked(
                   ri, p
               )
               ));
        end
        for (int bb = 0; bb < Banks; bb++) begin
          foreach (active_recs[bb][j]) begin
            int oi;
            oi = active_recs[bb][j];
            if ((oi != ri) && rec_eligible(oi, p)) begin
              if (rec_before(oi, ri)) begin
                fail($sformatf(
                     "write of line %h sent ahead of older line %h", recs[ri].line, recs[oi].line));
              end else begin
                cov_order_choice++;
              end
            end
            if ((oi != ri) && recs[oi].done && recs[oi].dirty && (recs[oi].pick_cycle == Never) &&
                rec_blocked(
                    oi, p
                )) begin
              cov_line_blocked++;
            end
          end
        end
        // one write of a line in flight
        foreach (active_recs[b][i]) begin
          int oi;
          oi = active_recs[b][i];
          if ((oi != ri) && (recs[oi].line == recs[ri].line) && (recs[oi].pick_cycle != Never) &&
              (recs[oi].leave_cycle >= p)) begin
            fail($sformatf("two writes of line %h in flight", recs[ri].line));
          end
        end
        recs[ri].pick_cycle = p;
        w_order.push_back(ri);
      end
    end
    if (awvalid && awready) begin
      int b;
      int w;
      b = (Banks > 1) ? int'(awid[AxiIdBits-1]) : 0;
      w = int'(awid[WbufBits-1:0]);
      if (await_aw[b][w].size() > 0) begin
        int ri;
        ri = await_aw[b][w].pop_front();
        recs[ri].aw_done = 1'b1;
        sl_aw_q.push_back(ri);
        if (sl_id_order.exists(awid) && (sl_id_order[awid].size() > 0)) cov_same_id_inflight++;
        sl_id_order[awid].push_back(ri);
        cov_writes++;
      end
    end
    aw_prev_valid = awvalid;
    aw_prev_fire  = awvalid && awready;
  endtask

  task automatic sample_w();
    if (wvalid && wready) begin
      if (wstrb != '1) fail("wstrb not all ones");
      if (wlast != (sl_w_beats == 1)) fail("wlast not on the second beat");
      sl_w_acc[sl_w_beats*256+:256] = wdata;
      sl_w_beats++;
      if (wlast) begin
        sl_wburst_q.push_back(sl_w_acc);
        sl_w_beats = 0;
      end
    end
    // pair address and data in order, schedule the response
    while ((sl_aw_q.size() > 0) && (sl_wburst_q.size() > 0)) begin
      int ri;
      line_data_t d;
      sl_b_t bq;
      ri = sl_aw_q.pop_front();
      d  = sl_wburst_q.pop_front();
      if (d != recs[ri].content.data) fail($sformatf("write data of line %h", recs[ri].line));
      bq.id = AxiIdBits'({(recs[ri].bank != 0), 4'(recs[ri].wbuf)});
      bq.rec = ri;
      bq.ready_at = cycle + lat_min + rand_below(lat_max - lat_min + 1);
      sl_b_q.push_back(bq);
    end
  endtask

  // a buffer frees on its last w beat, and w bursts follow the address picks in order
  task automatic track_w_free();
    if (wvalid && wready && wlast) begin
      if (w_order.size() == 0) begin
        fail("last w beat with no write picked");
      end else begin
        int ri;
        ri = w_order.pop_front();
        recs[ri].w_done = 1'b1;
        buf_busy[recs[ri].bank][recs[ri].wbuf] = 1'b0;
        buf_rec[recs[ri].bank][recs[ri].wbuf] = -1;
      end
    end
  endtask


  task automatic sample_b();
    if (bvalid && !bready && model_live) fail("bready low out of reset");
    if (bvalid && bready) begin
      int ri;
      ri = b_cur.rec;
      if ((sl_id_order[bid].size() == 0) || (sl_id_order[bid][0] != ri)) begin
        fail("slave b order");
      end else begin
        void'(sl_id_order[bid].pop_front());
      end
      if (bresp == RespOkay) golden[recs[ri].line] = recs[ri].content.data;
      b_proc_cycle.push_back(cycle + 1);
      b_proc_rec.push_back(ri);
      b_proc_resp.push_back(bresp);
      b_active = 1'b0;
    end
  endtask

  // the unit takes a b response into its tables one cycle after the handshake
  task automatic process_b();
    bit resp_err_expected = 1'b0;
    if (failed_wr_clear) begin
      for (int b = 0; b < Banks; b++) fail_set[b].delete();
    end
    while ((b_proc_cycle.size() > 0) && (b_proc_cycle[0] == cycle)) begin
      int ri;
      int b;
      logic [1:0] resp;
      bit poisoned;
      bit failed;
      void'(b_proc_cycle.pop_front());
      ri = b_proc_rec.pop_front();
      resp = b_proc_resp.pop_front();
      b = recs[ri].bank;
      if (resp[1] && recs[ri].cmo) begin
        resp_err_expected = 1'b1;
        cov_wr_resp_cmo++;
      end
      poisoned = (recs[ri].content.poison != '0);
      failed = resp[1] || poisoned;
      recs[ri].leave_cycle = cycle;
      if (failed) begin
        cov_wb_fail++;
        expect_err(SrcWb, resp[1] ? ERR_WB_RESP : ERR_WB_POISON, recs[ri].line, cycle);
        if (!fail_has(b, recs[ri].line)) begin
          if (fail_set[b].size() < FailEntries) begin
            fail_set[b].push_back(recs[ri].line);
          end else begin
            cov_ovf++;
            expect_err(SrcOvf, ERR_FAILED_WR_OVF, recs[ri].line, cycle);
          end
        end
      end else begin
        foreach (fail_set[b][i]) begin
          if (fail_set[b][i] == recs[ri].line) begin
            fail_set[b].delete(i);
            break;
          end
        end
      end
    end
    // only a maintenance write-back reports its response error to the sequencer
    if (wr_resp_err !== resp_err_expected) begin
      fail($sformatf("maintenance write response error %0b, expected %0b", wr_resp_err,
                     resp_err_expected));
    end
  endtask

  // an event may be lost only behind a waiting one of its own source
  task automatic check_err_out();
    if (err_valid) begin
      int s;
      bit matched;
      s = src_of(err_type);
      matched = 1'b0;
      err_seen[err_type]++;
      while (!matched && (err_exp[s].size() > 0) && (err_exp[s][0].arrival < cycle)) begin
        err_exp_t e;
        e = err_exp[s].pop_front();
        if ((e.kind == err_type) && (e.line == err_line)) begin
          matched = 1'b1;
          err_last_arrival[s] = e.arrival;
        end else if (e.arrival - err_last_arrival[s] <= 3) begin
          err_dropped++;
          err_last_arrival[s] = e.arrival;
        end else begin
          fail($sformatf("error event %s line %h lost", e.kind.name(), e.line));
        end
      end
      if (!matched) fail($sformatf("unexpected error event %s line %h", err_type.name(), err_line));
    end
    // anything older than the arbiter bound must have come out or be droppable
    for (int s = 0; s < 3; s++) begin
      while ((err_exp[s].size() > 0) && (err_exp[s][0].arrival + 4 < cycle)) begin
        err_exp_t e;
        e = err_exp[s].pop_front();
        if (e.arrival - err_last_arrival[s] <= 3) begin
          err_dropped++;
          err_last_arrival[s] = e.arrival;
        end else begin
          fail($sformatf("error event %s line %h never reported", e.kind.name(), e.line));
        end
      end
    end
  endtask

  // retire records that left before this cycle
  task automatic prune_records();
    for (int b = 0; b < Banks; b++) begin
      for (int i = active_recs[b].size() - 1; i >= 0; i--) begin
        if (recs[active_recs[b][i]].leave_cycle < cycle - 1) active_recs[b].delete(i);
      end
    end
  endtask

  always @(posedge clk_i) begin
    cycle++;
    model_live = rst_ni && live_prev;
    if (!rst_ni) begin
      check_reset_quiet();
      ar_prev_valid = 1'b0;
      ar_prev_fire  = 1'b0;
      aw_prev_valid = 1'b0;
      aw_prev_fire  = 1'b0;
    end else begin
      sample_reads();
      sample_rdata();
      check_fills();
      sample_bank_writes();
      sample_aw();
      sample_w();
      track_w_free();
      sample_b();
      process_b();
      check_err_out();
      accept_reads();
      apply_bank_writes();
      prune_records();
    end
    live_prev = rst_ni;
  end

  // sequences
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk_i);
  endtask

  function automatic bit idle();
    for (int b = 0; b < Banks; b++) begin
      if ((rq[b].size() > 0) || (wq[b].size() > 0) || (active_recs[b].size() > 0)) return 1'b0;
      for (int m = 0; m < Mshrs; m++) if (mshr_busy[b][m]) return 1'b0;
      for (int w = 0; w < Wbufs; w++) if (buf_busy[b][w]) return 1'b0;
    end
    return (sl_rd_q.size() == 0) && !r_active && (sl_b_q.size() == 0) && !b_active;
  endfunction

  task automatic drain(string what);
    int n;
    gen_on = 1'b0;
    n = 0;
    while (!idle()) begin
      @(posedge clk_i);
      n++;
      if (n > 20000) begin
        fail({"no progress while draining after ", what});
        return;
      end
    end
    wait_cycles(8);
  endtask

  task automatic dir_read(int b, line_addr_t line);
    rd_t r;
    int  m;
    m = -1;
    for (int k = Mshrs - 1; k >= 0; k--) if (!mshr_busy[b][k]) m = k;
    r.mshr = m;
    r.line = line;
    r.directed = 1'b1;
    @(negedge clk_i);
    rq[b].push_back(r);
  endtask

  task automatic dir_write(int b, line_addr_t line, line_data_t data, line_poison_t poison,
                           int done_delay);
    wb_script_t s;
    s.line = line;
    s.want_l2 = 1'b1;
    s.want_snp = 1'b0;
    s.dirty = 1'b1;
    s.l2_data.data = data;
    s.l2_data.poison = poison;
    s.snp_data = '0;
    s.done_delay = done_delay;
    s.directed = 1'b1;
    s.cmo = chance(50);
    @(negedge clk_i);
    wq[b].push_back(s);
  endtask

  task automatic wait_read_done(int b, line_addr_t line);
    int n;
    n = 0;
    while (line_read_active(
        b, line
    )) begin
      @(posedge clk_i);
      n++;
      if (n > 5000) begin
        fail($sformatf("read of line %h never completed", line));
        return;
      end
    end
  endtask

  task automatic wait_write_done(int b, line_addr_t line);
    int n;
    bit busy;
    n = 0;
    busy = 1'b1;
    while (busy) begin
      @(posedge clk_i);
      busy = line_wq_queued(b, line);
      foreach (active_recs[b][i]) if (recs[active_recs[b][i]].line == line) busy = 1'b1;
      n++;
      if (n > 5000) begin
        fail($sformatf("write of line %h never completed", line));
        return;
      end
    end
  endtask

  task automatic quiet_knobs();
    p_rerr = 0;
    p_berr = 0;
    p_poison = 0;
    p_clear = 0;
    p_buf_step = 100;
  endtask

  // a read of a victim line while its write waits for AWREADY
  task automatic test_s1b();
    line_addr_t v;
    line_data_t d;
    int accepted_before;
    $display("test s1b: read of a victim line while AWREADY is low");
    quiet_knobs();
    v = pool_line(0, 1);
    d = rand_data();
    hold_awready_low = 1'b1;
    hold_wready_high = 1'b1;
    dir_write(0, v, d, '0, 0);
    wait_cycles(30);
    begin
      bit w_sent;
      w_sent = 1'b0;
      foreach (active_recs[0][i]) begin
        if ((recs[active_recs[0][i]].line == v) && recs[active_recs[0][i]].w_done) w_sent = 1'b1;
        if ((recs[active_recs[0][i]].line == v) && recs[active_recs[0][i]].aw_done) begin
          fail("s1b: address accepted while AWREADY low");
        end
      end
      if (!w_sent) fail("s1b: data beats not sent ahead of the address");
      if (buf_busy[0][0]) fail("s1b: buffer not freed after its last beat");
    end
    accepted_before = cov_reads;
    dir_read(0, v);
    wait_cycles(50);
    if (cov_reads != accepted_before) fail("s1b: read of the pending line accepted");
    if (!line_read_active(0, v)) fail("s1b: read vanished");
    cov_s1b_gated++;
    hold_awready_low = 1'b0;
    hold_wready_high = 1'b0;
    wait_read_done(0, v);
    if (dir_fill_data.exists(v) && (dir_fill_data[v][255:0] != d[255:0])) begin
      fail("s1b: fill did not return the written data");
    end
    drain("s1b");

    // the same race with the read issued while the buffer still fills
    $display("test s1b: read issued while the victim buffer fills");
    v = pool_line(1, 2);
    d = rand_data();
    hold_awready_low = 1'b1;
    dir_write(1, v, d, '0, 20);
    wait_cycles(3);
    dir_read(1, v);
    wait_cycles(40);
    if (!line_read_active(1, v)) fail("s1b: read vanished");
    hold_awready_low = 1'b0;
    wait_read_done(1, v);
    if (dir_fill_data.exists(v) && (dir_fill_data[v][255:0] != d[255:0])) begin
      fail("s1b: fill did not return the written data");
    end
    drain("s1b filling");
  endtask

  task automatic test_failed_table();
    line_addr_t a;
    line_addr_t p;
    int seen_resp;
    int seen_poison;
    int seen_ovf;
    int seen_fill;
    $display("test failed-write table");
    quiet_knobs();
    a = pool_line(0, 3);
    p = pool_line(0, 4);

    // slverr on a write-back poisons the next fill
    seen_resp = err_seen[ERR_WB_RESP];
    force_bresp[a] = RespSlvErr;
    dir_write(0, a, rand_data(), '0, 0);
    wait_write_done(0, a);
    dir_fills_poisoned[a] = 0;
    dir_read(0, a);
    wait_read_done(0, a);
    wait_cycles(4);
    if (dir_fills_poisoned[a] != 1) fail("failed write did not poison the fill");
    if (err_seen[ERR_WB_RESP] != seen_resp + 1) fail("no ERR_WB_RESP event");

    // a good write of the line removes the entry
    dir_write(0, a, rand_data(), '0, 0);
    wait_write_done(0, a);
    dir_fills_clean[a] = 0;
    dir_read(0, a);
    wait_read_done(0, a);
    wait_cycles(4);
    if (dir_fills_clean[a] != 1) fail("good write did not remove the failed entry");

    // poisoned data with an okay response
    seen_poison = err_seen[ERR_WB_POISON];
    dir_write(0, p, rand_data(), 8'h10, 0);
    wait_write_done(0, p);
    dir_fills_poisoned[p] = 0;
    dir_read(0, p);
    wait_read_done(0, p);
    wait_cycles(4);
    if (dir_fills_poisoned[p] != 1) fail("poisoned write did not poison the fill");
    if (err_seen[ERR_WB_POISON] != seen_poison + 1) fail("no ERR_WB_POISON event");
    drain("poison");

    // one failed line more than the table holds, spaced so no event is dropped
    seen_ovf = err_seen[ERR_FAILED_WR_OVF];
    for (int i = 0; i <= FailEntries; i++) begin
      line_addr_t l;
      l = pool_line(1, i);
      force_bresp[l] = RespDecErr;
      dir_write(1, l, rand_data(), '0, 0);
      wait_write_done(1, l);
      wait_cycles(6);
    end
    if ((FailEntries + 1 < PoolLines) && (err_seen[ERR_FAILED_WR_OVF] < seen_ovf + 1)) begin
      fail("no ERR_FAILED_WR_OVF event");
    end
    begin
      line_addr_t last;
      last = pool_line(1, FailEntries);
      dir_fills_clean[last] = 0;
      dir_read(1, last);
      wait_read_done(1, last);
      wait_cycles(4);
      if (dir_fills_clean[last] != 1) fail("overflowed line was recorded");
    end

    // software clear
    @(negedge clk_i);
    force_clear_pulse = 1'b1;
    @(negedge clk_i);
    force_clear_pulse = 1'b0;
    begin
      line_addr_t first;
      first = pool_line(1, 0);
      dir_fills_clean[first] = 0;
      dir_read(1, first);
      wait_read_done(1, first);
      wait_cycles(4);
      if (dir_fills_clean[first] != 1) fail("clear left the failed entry");
    end

    // fill errors
    seen_fill = err_seen[ERR_FILL_SLVERR] + err_seen[ERR_FILL_DECERR];
    force_rresp0[p] = RespSlvErr;
    dir_read(0, p);
    wait_read_done(0, p);
    force_rresp0[a] = RespDecErr;
    force_rresp1[a] = RespDecErr;
    dir_read(0, a);
    wait_read_done(0, a);
    wait_cycles(6);
    if (err_seen[ERR_FILL_SLVERR] + err_seen[ERR_FILL_DECERR] != seen_fill + 2) begin
      fail("fill error events");
    end
    drain("failed table");
  endtask

  task automatic test_random(int cycles, string name);
    $display("test random: %s, %0d cycles", name, cycles);
    gen_on = 1'b1;
    wait_cycles(cycles);
    drain(name);
  endtask

  task automatic reset_in_traffic(int cycles);
    $display("test reset in mid-traffic");
    gen_on = 1'b1;
    wait_cycles(cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    gen_on = 1'b0;
    model_reset();
    wait_cycles(3);
    @(negedge clk_i);
    rst_ni = 1'b1;
    // an access in the first cycle after reset
    begin
      rd_t r;
      wb_script_t s;
      r.mshr = 0;
      r.line = pool_line(0, 0);
      r.directed = 1'b1;
      rq[0].push_back(r);
      new_script(s, pool_line(Banks - 1, 5));
      wq[Banks-1].push_back(s);
      #1;
      drive_bank_side();
    end
    drain("reset");
  endtask

  always @(negedge clk_i) begin
    #1;
    if (force_clear_pulse) failed_wr_clear = 1'b1;
  end

  initial begin
    longint unsigned seed;
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    rng_state = seed * 64'h9e37_79b9_7f4a_7c15 + 64'h1234_5678;
    if (rng_state == 0) rng_state = 1;
    $display("tb_mem: banks %0d mshrs %0d wbufs %0d failed entries %0d seed %0d", Banks, Mshrs,
             Wbufs, FailEntries, seed);
    model_reset();
    rd_req_valid = '0;
    wbuf_req_valid = '0;
    wbuf_l2_valid = '0;
    wbuf_snp_valid = '0;
    wbuf_done_valid = '0;
    failed_wr_clear = 1'b0;
    arready = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    wait_cycles(4);
    @(negedge clk_i);
    rst_ni = 1'b1;
    wait_cycles(2);

    test_s1b();
    test_failed_table();

    p_rerr = 3;
    p_berr = 3;
    p_poison = 3;
    p_clear = 1;
    p_buf_step = 50;
    test_random(cycles / 2, "mixed");

    p_awready = 15;
    p_wready = 30;
    p_read = 40;
    test_random(cycles / 4, "write back-pressure");

    p_awready = 60;
    p_wready  = 70;
    reset_in_traffic(400 + rand_below(400));
    test_random(cycles / 4, "after reset");

    $display("coverage: reads %0d writes %0d gated %0d s1b %0d order choices %0d line blocked %0d",
             cov_reads, cov_writes, cov_gated_cycles, cov_s1b_gated, cov_order_choice,
             cov_line_blocked);
    $display("coverage: same-id in flight %0d fill poison %0d fill err %0d wb fail %0d ovf %0d",
             cov_same_id_inflight, cov_fill_poison, cov_fill_err, cov_wb_fail, cov_ovf);
    $display("coverage: l2 dropped %0d grant refused %0d errors dropped %0d", cov_drop_l2,
             cov_grant_refused, err_dropped);
    $display("coverage: maintenance write response errors %0d", cov_wr_resp_cmo);
    if ((cov_gated_cycles == 0) || (cov_order_choice == 0) || (cov_line_blocked == 0) ||
        (cov_same_id_inflight == 0) || (cov_fill_poison == 0) || (cov_ovf == 0) ||
        (cov_drop_l2 == 0) || (cov_grant_refused == 0) || (cov_wr_resp_cmo == 0)) begin
      fail("a coverage goal was not reached");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
