// Where core 0's hits spend their time, for the latency tests. The stamps are taken from the
// bank boundaries inside the design and are diagnostic only: no check depends on them.
typedef struct {
  longint req;
  longint offer;
  longint enter;
  longint grant;
  bit     offered;
  bit     entered;
  bit     granted;
} stage_stamp_t;

stage_stamp_t stage_stamps[int];
longint stage_link[$];
longint stage_arb[$];
longint stage_pipe[$];
longint stage_rsp[$];
longint stage_total[$];

function automatic void clear_stages();
  stage_link.delete();
  stage_arb.delete();
  stage_pipe.delete();
  stage_rsp.delete();
  stage_total.delete();
endfunction

function automatic void print_stages(string what);
  $display("stages %s: %0d hits, cycles as p50 / p99 / max", what, stage_total.size());
  $display("  link and port queue, REQ to offer       : %0d / %0d / %0d", percentile(stage_link, 500),
           percentile(stage_link, 990), percentile(stage_link, 1000));
  $display("  s1 choice, offer to take                : %0d / %0d / %0d", percentile(stage_arb, 500),
           percentile(stage_arb, 990), percentile(stage_arb, 1000));
  $display("  take to s4                              : %0d / %0d / %0d", percentile(stage_pipe, 500),
           percentile(stage_pipe, 990), percentile(stage_pipe, 1000));
  $display("  s4 to first RSP beat                    : %0d / %0d / %0d", percentile(stage_rsp, 500),
           percentile(stage_rsp, 990), percentile(stage_rsp, 1000));
  $display("  REQ to first RSP beat                   : %0d / %0d / %0d", percentile(stage_total, 500),
           percentile(stage_total, 990), percentile(stage_total, 1000));
endfunction

always @(posedge clk) begin
  if (rst_n && models_ready) begin
    if (core_req_valid[0] && core_req[0].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE,
                                                     REQ_CLEAN_UNIQUE}) begin
      stage_stamp_t s;
      s.req = cycle;
      s.offered = 0;
      s.entered = 0;
      s.granted = 0;
      stage_stamps[int'(core_req[0].txn)] = s;
    end
    if (core_rsp_valid[0] && !core_rsp[0].beat && stage_stamps.exists(int'(core_rsp[0].txn)) &&
        core_rsp[0].op inside {RSP_GRANT_S, RSP_GRANT_E}) begin
      stage_stamp_t s;
      s = stage_stamps[int'(core_rsp[0].txn)];
      // a hit is granted in the s4 of the pass that took it from the port, four cycles after
      // the choice
      if (l1[0].sample_hits && s.entered && s.granted && s.grant - s.enter == 4) begin
        stage_link.push_back(s.offer - s.req);
        stage_arb.push_back(s.enter - s.offer);
        stage_pipe.push_back(s.grant - s.enter);
        stage_rsp.push_back(cycle - s.grant);
        stage_total.push_back(cycle - s.req);
      end
      stage_stamps.delete(int'(core_rsp[0].txn));
    end
  end
end

`ifndef SVL2_TB_NETLIST
for (genvar b = 0; b < Cfg.banks; b++) begin : g_stage_bank
  always @(posedge clk) begin
    if (rst_n && models_ready) begin
      if (dut.g_bank[b].u_bank.u_tagpipe.port_op_valid_i &&
          dut.g_bank[b].u_bank.u_tagpipe.port_op_i.req.src == requester_t'(0)) begin
        int txn;
        txn = int'(dut.g_bank[b].u_bank.u_tagpipe.port_op_i.req.txn);
        if (stage_stamps.exists(txn) && !stage_stamps[txn].offered) begin
          stage_stamps[txn].offered = 1;
          stage_stamps[txn].offer = cycle;
        end
        if (stage_stamps.exists(txn) && dut.g_bank[b].u_bank.u_tagpipe.port_op_ready_o &&
            !stage_stamps[txn].entered) begin
          stage_stamps[txn].entered = 1;
          stage_stamps[txn].enter = cycle;
        end
      end
      if (dut.g_bank[b].u_bank.u_tagpipe.data_cmd_valid_o &&
          dut.g_bank[b].u_bank.u_tagpipe.data_cmd_o.rsp_valid &&
          dut.g_bank[b].u_bank.u_tagpipe.data_cmd_o.rsp_dest == requester_t'(0)) begin
        int txn;
        txn = int'(dut.g_bank[b].u_bank.u_tagpipe.data_cmd_o.rsp.txn);
        if (stage_stamps.exists(txn) && !stage_stamps[txn].granted) begin
          stage_stamps[txn].granted = 1;
          stage_stamps[txn].grant = cycle;
        end
      end
    end
  end
end
`endif

// cycles in which bank 0 takes a snoop response of core 0 while core 0's WriteBack is in S3;
// diagnostic only, to show that the park race is reached
longint park_window_hits = 0;

`ifndef SVL2_TB_NETLIST
always @(posedge clk) begin
  if (rst_n && models_ready && dut.bank_snprsp_seen[0][0] &&
      dut.g_bank[0].u_bank.u_tagpipe.s3_valid_q &&
      dut.g_bank[0].u_bank.u_tagpipe.s3_op_q.kind == OP_WRITE &&
      dut.g_bank[0].u_bank.u_tagpipe.s3_op_q.is_core &&
      dut.g_bank[0].u_bank.u_tagpipe.s3_op_q.core == '0 &&
      dut.g_bank[0].u_bank.u_tagpipe.s3_op_q.req.op == REQ_WRITE_BACK) begin
    park_window_hits++;
  end
end
`endif
// Cycles in which partition 0's bucket is full, so that its refill is lost, and what then
// holds back each bank's credit arbiter; diagnostic only, for the fairness tests.
localparam int CreditCauses = 7;
bit credit_sample = 0;
longint credit_full_cycles = 0;
longint credit_sample_cycles = 0;
longint credit_cause[Cfg.banks][CreditCauses];

function automatic void clear_credit_causes();
  credit_full_cycles = 0;
  credit_sample_cycles = 0;
  foreach (credit_cause[b, i]) credit_cause[b][i] = 0;
endfunction

function automatic void print_credit_causes();
  string names[CreditCauses] = '{"no retry pending", "credit given", "response slot of core 0",
                                 "MSHR or quota", "wait entry", "offer queue full",
                                 "another partition"};
  $display("credit causes: partition 0's bucket full in %0d of %0d cycles", credit_full_cycles,
           credit_sample_cycles);
  for (int b = 0; b < Cfg.banks; b++) begin
    for (int i = 0; i < CreditCauses; i++) begin
      $display("  bank %0d, %-24s : %0d", b, names[i], credit_cause[b][i]);
    end
  end
endfunction

`ifndef SVL2_TB_NETLIST
for (genvar b = 0; b < Cfg.banks; b++) begin : g_credit_cause
  always @(posedge clk) begin
    if (rst_n && models_ready && credit_sample) begin
      if (b == 0) begin
        credit_sample_cycles++;
        if (dut.u_tokens.balance_q[0] >= (signed'(32'(dut.u_tokens.part_bw_burst_i[0])) <<< 8)) credit_full_cycles++;
      end
      if (dut.u_tokens.balance_q[0] >= (signed'(32'(dut.u_tokens.part_bw_burst_i[0])) <<< 8)) begin
        if (dut.g_bank[b].u_bank.u_credit.pend_q[0] == '0) credit_cause[b][0]++;
        else if (dut.g_bank[b].u_bank.u_credit.pick && dut.g_bank[b].u_bank.u_credit.part_grant[0]) credit_cause[b][1]++;
        else if (!dut.g_bank[b].u_bank.u_credit.rsp_ok_i[0]) credit_cause[b][2]++;
        else if (!dut.g_bank[b].u_bank.u_credit.arb_admit_i[0] || !dut.g_bank[b].u_bank.u_credit.mshr_room) credit_cause[b][3]++;
        else if (!dut.g_bank[b].u_bank.u_credit.wait_room) credit_cause[b][4]++;
        else if (dut.g_bank[b].u_bank.u_credit.offer_full) credit_cause[b][5]++;
        else credit_cause[b][6]++;
      end
    end
  end
end
`endif

// Cycles in which core 0's read head waits in a bank's arbiter, by what holds it; diagnostic
// only, for the latency tests.
localparam int HeadCauses = 7;
longint head_cause[HeadCauses];

function automatic void clear_head_causes();
  foreach (head_cause[i]) head_cause[i] = 0;
endfunction

function automatic void print_head_causes();
  string names[HeadCauses] = '{"picked, not taken by s1", "no grant entry or response slot",
                               "set busy", "an aged head first", "a write picked",
                               "another read picked", "taken"};
  $display("core 0 read heads, cycles by cause, both banks");
  for (int i = 0; i < HeadCauses; i++) $display("  %-32s : %0d", names[i], head_cause[i]);
endfunction

`ifndef SVL2_TB_NETLIST
for (genvar b = 0; b < Cfg.banks; b++) begin : g_head_cause
  always @(posedge clk) begin
    if (rst_n && models_ready && l1[0].sample_hits &&
        dut.u_port.gen_arb[b].u_arb.head_valid[Cfg.cores]) begin
      if (dut.u_port.gen_arb[b].u_arb.taken[Cfg.cores]) head_cause[6]++;
      else if (dut.u_port.gen_arb[b].u_arb.winner[Cfg.cores]) head_cause[0]++;
      else if (!dut.u_port.gen_arb[b].u_arb.op_ok[Cfg.cores]) head_cause[1]++;
      else if (!dut.u_port.gen_arb[b].u_arb.elig[Cfg.cores]) head_cause[2]++;
      else if (dut.u_port.gen_arb[b].u_arb.age_pick) head_cause[3]++;
      else if (dut.u_port.gen_arb[b].u_arb.winner[Cfg.cores-1:0] != '0) head_cause[4]++;
      else head_cause[5]++;
    end
  end
end
`endif

// Cycles of each bank's S1 by what entered it while core 0's timed requests are outstanding;
// diagnostic only, for the latency tests.
localparam int S1Uses = 7;
longint s1_use[Cfg.banks][S1Uses];

function automatic void clear_s1_uses();
  foreach (s1_use[b, i]) s1_use[b][i] = 0;
endfunction

function automatic void print_s1_uses();
  string names[S1Uses] = '{"cycles", "MSHR pass", "credit pass", "core 0 request",
                           "other core request", "empty", "core 0 offered and not taken"};
  $display("s1 use while core 0 has requests outstanding");
  for (int b = 0; b < Cfg.banks; b++) begin
    for (int i = 0; i < S1Uses; i++) $display("  bank %0d, %-28s : %0d", b, names[i], s1_use[b][i]);
  end
endfunction

`ifndef SVL2_TB_NETLIST
for (genvar b = 0; b < Cfg.banks; b++) begin : g_s1_use
  always @(posedge clk) begin
    if (rst_n && models_ready && l1[0].sample_hits && l1[0].ops_outstanding > 0) begin
      s1_use[b][0]++;
      if (dut.g_bank[b].u_bank.u_tagpipe.u_arb.take_mshr) s1_use[b][1]++;
      if (dut.g_bank[b].u_bank.u_tagpipe.u_arb.take_credit) s1_use[b][2]++;
      if (dut.g_bank[b].u_bank.u_tagpipe.u_arb.take_port) begin
        if (dut.g_bank[b].u_bank.u_tagpipe.port_op_i.req.src == requester_t'(0)) s1_use[b][3]++;
        else s1_use[b][4]++;
      end
      if (!dut.g_bank[b].u_bank.u_tagpipe.choice_valid) s1_use[b][5]++;
      if (dut.g_bank[b].u_bank.u_tagpipe.port_op_valid_i && !dut.g_bank[b].u_bank.u_tagpipe.u_arb.take_port &&
          dut.g_bank[b].u_bank.u_tagpipe.port_op_i.req.src == requester_t'(0)) s1_use[b][6]++;
    end
  end
end
`endif
