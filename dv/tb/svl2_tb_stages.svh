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
  $display("  link and port queue, REQ to offer at s1 : %0d / %0d / %0d", percentile(stage_link, 500),
           percentile(stage_link, 990), percentile(stage_link, 1000));
  $display("  s1 arbitration, offer to entry          : %0d / %0d / %0d", percentile(stage_arb, 500),
           percentile(stage_arb, 990), percentile(stage_arb, 1000));
  $display("  s1 to s4                                : %0d / %0d / %0d", percentile(stage_pipe, 500),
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
      // a hit is granted in the s4 of the pass that took it from the port
      if (l1[0].sample_hits && s.entered && s.granted && s.grant - s.enter == 3) begin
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

// cycles in which bank 0 takes a snoop response of core 0 while core 0's WriteBack is in S3;
// diagnostic only, to show that the park race is reached
longint park_window_hits = 0;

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
