  // Phase bounds of an mshr under the bounded environment. Only the pass bound is proved so far.
  // The wait, grant, hold and replay bounds are trial values that the induction does not close
  // yet, and the lemmas task of bank_bound_prove.sby leaves them out.
  localparam int unsigned WaitPhaseBound = 16;
  localparam int unsigned GrantPhaseBound = 8;
  localparam int unsigned PassPhaseBound = 3;
  localparam int unsigned HoldPhaseBound = 16;
  localparam int unsigned ReplayPhaseBound = 16;
  localparam int unsigned PhaseBits = $clog2(WaitPhaseBound + 2);
  localparam int unsigned PipeDepth = 4;

  // mshr phase and transaction ages
  logic [Mshrs-1:0][2:0] phase_prev_q;
  logic [Mshrs-1:0] started_q;
  logic [Mshrs-1:0][PhaseBits-1:0] phase_run_q;
  logic [Mshrs-1:0][PhaseBits-1:0] phase_age;
  logic [Mshrs-1:0][WaitBits-1:0] txn_age_q;
  logic [Mshrs-1:0] fresh_q;

  // ops that the port put into s1 to s4
  logic [PipeDepth-1:0] from_port_q;

  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      phase_age[m] = (started_q[m] || u_bank.u_mshr.phase_q[m] != phase_prev_q[m]) ? '0
          : phase_run_q[m] + PhaseBits'(phase_run_q[m] != '1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      from_port_q <= '0;
      phase_prev_q <= '0;
      started_q <= '0;
      phase_run_q <= '0;
      txn_age_q <= '0;
      fresh_q <= '0;
    end else begin
      from_port_q <= {from_port_q[PipeDepth-2:0], port_take};
      for (int unsigned m = 0; m < Mshrs; m++) begin
        phase_prev_q[m] <= u_bank.u_mshr.phase_q[m];
        started_q[m] <= u_bank.u_mshr.cmd_start[m];
        phase_run_q[m] <= phase_age[m];
        if (u_bank.u_mshr.cmd_start[m]) begin
          txn_age_q[m] <= '0;
          fresh_q[m]   <= !u_bank.u_mshr.cmd_i.takeover && from_port_q[PipeDepth-1];
        end else begin
          txn_age_q[m] <= wait_step(1'b1, txn_age_q[m]);
        end
      end
    end
  end

  // every phase moves on within its bound
  logic [Mshrs-1:0] wait_late;
  logic [Mshrs-1:0] grant_late;
  logic [Mshrs-1:0] pass_late;
  logic [Mshrs-1:0] hold_late;
  logic [Mshrs-1:0] replay_late;
  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      wait_late[m] = u_bank.u_mshr.phase_q[m] == PhWait
          && phase_age[m] > PhaseBits'(WaitPhaseBound);
      grant_late[m] = u_bank.u_mshr.phase_q[m] inside {PhComplete, PhGrant}
          && phase_age[m] > PhaseBits'(GrantPhaseBound);
      pass_late[m] = u_bank.u_mshr.phase_q[m] inside {PhPass, PhReplayPass}
          && phase_age[m] > PhaseBits'(PassPhaseBound);
      hold_late[m] = u_bank.u_mshr.phase_q[m] == PhHold
          && phase_age[m] > PhaseBits'(HoldPhaseBound);
      replay_late[m] = u_bank.u_mshr.phase_q[m] == PhReplay
          && phase_age[m] > PhaseBits'(ReplayPhaseBound);
    end
  end
  lemma_wait_phase_a :
  assert property (@(posedge clk_i) !rst_ni || wait_late == '0);
  lemma_grant_phase_a :
  assert property (@(posedge clk_i) !rst_ni || grant_late == '0);
  lemma_pass_phase_a :
  assert property (@(posedge clk_i) !rst_ni || pass_late == '0);
  lemma_hold_phase_a :
  assert property (@(posedge clk_i) !rst_ni || hold_late == '0);
  lemma_replay_phase_a :
  assert property (@(posedge clk_i) !rst_ni || replay_late == '0);

  // an mshr pass is as old as its stage
  logic [Mshrs-1:0] pass_age_bad;
  always_comb begin
    for (int unsigned m = 0; m < Mshrs; m++) begin
      pass_age_bad[m] = 1'b0;
      for (int unsigned s = 0; s < PipeDepth; s++) begin
        if (stage_valid[s] && stage_mshr[s] == 1'(m)
            && (stage_kind[s] inside {OP_FILL, OP_SNPDONE, OP_GRANT}
                || (stage_kind[s] == OP_REQ && stage_replay[s]))
            && phase_age[m] != PhaseBits'(s)) begin
          pass_age_bad[m] = 1'b1;
        end
      end
    end
  end
  lemma_pass_age_a :
  assert property (@(posedge clk_i) !rst_ni || pass_age_bad == '0);

  // read and credit counters run only while their request is open
  logic [Cores-1:0] counter_bad;
  always_comb begin
    for (int unsigned c = 0; c < Cores; c++) begin
      counter_bad[c] = (rd_wait_q[c] != '0 && rd_state_q[c] != RdInBank)
          || (credit_wait_q[c] != '0 && rd_state_q[c] != RdRetried);
    end
  end
  lemma_wait_counters_a :
  assert property (@(posedge clk_i) !rst_ni || counter_bad == '0);

  // a read from the port is as old as its stage
  logic [Cores-1:0] first_pass_bad;
  always_comb begin
    for (int unsigned c = 0; c < Cores; c++) begin
      first_pass_bad[c] = 1'b0;
      for (int unsigned s = 0; s < PipeDepth; s++) begin
        if (stage_own[c][s] && stage_kind[s] == OP_REQ && from_port_q[s]
            && rd_wait_q[c] != WaitBits'(s)) begin
          first_pass_bad[c] = 1'b1;
        end
      end
    end
  end
  logic port_stage_bad;
  always_comb begin
    port_stage_bad = 1'b0;
    for (int unsigned s = 0; s < PipeDepth; s++) begin
      if (from_port_q[s] && !(stage_valid[s] && stage_kind[s] inside {OP_REQ, OP_WRITE})) begin
        port_stage_bad = 1'b1;
      end
    end
  end
  lemma_port_stage_a :
  assert property (@(posedge clk_i) !rst_ni || !port_stage_bad);
  lemma_first_pass_age_a :
  assert property (@(posedge clk_i) !rst_ni || first_pass_bad == '0);

  // age of a read a pipe's length after the start of its transaction, saturating as its counter
  function automatic logic [WaitBits-1:0] pipe_later(logic [WaitBits-1:0] age);
    logic [WaitBits:0] later;
    later = (WaitBits + 1)'(age) + (WaitBits + 1)'(PipeDepth);
    return later[WaitBits] ? '1 : later[WaitBits-1:0];
  endfunction

  // a read that allocated its mshr from the port is as old as the transaction and the pipe
  logic [Cores-1:0] mshr_age_bad;
  always_comb begin
    for (int unsigned c = 0; c < Cores; c++) begin
      mshr_age_bad[c] = 1'b0;
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (u_bank.u_mshr.phase_q[m] inside {PhWait, PhComplete, PhGrant, PhPass}
            && u_bank.u_mshr.req_q[m].src == requester_t'(c) && fresh_q[m]
            && rd_wait_q[c] != pipe_later(
                txn_age_q[m]
            )) begin
          mshr_age_bad[c] = 1'b1;
        end
      end
    end
  end
  lemma_mshr_age_a :
  assert property (@(posedge clk_i) !rst_ni || mshr_age_bad == '0);

  // responses on their way to the l1 leave it time to take them
  logic [Cores-1:0] response_path_bad;
  always_comb begin
    for (int unsigned c = 0; c < Cores; c++) begin
      response_path_bad[c] = 1'b0;
      for (int unsigned k = 0; k < 2; k++) begin
        if (rsp_is(
                rsp_here[c][k], rsp_here_op[c][k], 2'd0
            ) && rd_wait_q[c] > WaitBits'(ResponseBound - 2 + k)) begin
          response_path_bad[c] = 1'b1;
        end
        if (rsp_is(
                rsp_here[c][k], rsp_here_op[c][k], 2'd1
            ) && credit_wait_q[c] > WaitBits'(ResponseBound - 2 + k)) begin
          response_path_bad[c] = 1'b1;
        end
        if (rsp_is(
                rsp_here[c][k], rsp_here_op[c][k], 2'd2
            ) && wr_wait_q[c] > WaitBits'(ResponseBound - 2 + k)) begin
          response_path_bad[c] = 1'b1;
        end
      end
    end
  end
  lemma_response_path_a :
  assert property (@(posedge clk_i) !rst_ni || response_path_bad == '0);

  // A write is answered at s4 of its pass and its COMP reaches the l1 three cycles later. A
  // write sent back to the port keeps its count one cycle longer.
  localparam int unsigned WriteBound = PipeDepth + 2;
  logic [Cores-1:0] write_path_bad;
  always_comb begin
    for (int unsigned c = 0; c < Cores; c++) begin
      write_path_bad[c] = wr_wait_q[c] > WaitBits'(WriteBound);
      if (!(wr_state_q[c] inside {WrInBank, WrDone}) && wr_wait_q[c] > WaitBits'(PipeDepth)) begin
        write_path_bad[c] = 1'b1;
      end
      for (int unsigned s = 0; s < PipeDepth; s++) begin
        if (stage_own[c][s] && stage_kind[s] == OP_WRITE
            && !(from_port_q[s] && wr_wait_q[c] == WaitBits'(s))) begin
          write_path_bad[c] = 1'b1;
        end
      end
      for (int unsigned k = 0; k < 3; k++) begin
        if (rsp_is(
                rsp_here[c][k], rsp_here_op[c][k], 2'd2
            ) && wr_wait_q[c] != WaitBits'(PipeDepth + k)) begin
          write_path_bad[c] = 1'b1;
        end
      end
    end
  end
  lemma_write_path_a :
  assert property (@(posedge clk_i) !rst_ni || write_path_bad == '0);
