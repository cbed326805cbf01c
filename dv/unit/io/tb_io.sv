module tb_io;
  import svl2_pkg::*;

  parameter int CfgSel = 0;
  localparam svl2_cfg_t Cfg = (CfgSel == 0) ? CfgSmallIo : CfgFullIo;
  localparam int Cores = Cfg.cores;
  localparam int MemLatency = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // io slave
  logic [3:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [3:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [3:0] rid;
  logic [127:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // memory side
  logic [AxiIdBits-1:0] m_awid;
  logic [39:0] m_awaddr;
  logic m_awvalid;
  logic m_awready;
  logic [255:0] m_wdata;
  logic m_wlast;
  logic m_wvalid;
  logic m_wready;
  logic [AxiIdBits-1:0] m_bid;
  logic m_bvalid;
  logic m_bready;
  logic [AxiIdBits-1:0] m_arid;
  logic [39:0] m_araddr;
  logic m_arvalid;
  logic m_arready;
  logic [AxiIdBits-1:0] m_rid;
  logic [255:0] m_rdata;
  logic m_rlast;
  logic m_rvalid;
  logic m_rready;

  // cores stay idle
  logic [Cores-1:0] core_rd_credit;
  logic [Cores-1:0] core_wr_credit;
  logic [Cores-1:0] core_rsp_valid;
  svl2_rsp_t [Cores-1:0] core_rsp;
  logic [Cores-1:0] core_snp_valid;
  svl2_snp_t [Cores-1:0] core_snp;
  logic [Cores-1:0] core_snprsp_credit;
  logic [Cores-1:0] core_ack_credit;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic irq;

  /* verilator lint_off PINCONNECTEMPTY */
  svl2_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .core_req_valid_i('0),
      .core_req_i('0),
      .core_req_rd_credit_o(core_rd_credit),
      .core_req_wr_credit_o(core_wr_credit),
      .core_rsp_valid_o(core_rsp_valid),
      .core_rsp_o(core_rsp),
      .core_rsp_credit_i('0),
      .core_snp_valid_o(core_snp_valid),
      .core_snp_o(core_snp),
      .core_snp_credit_i('0),
      .core_snprsp_valid_i('0),
      .core_snprsp_i('0),
      .core_snprsp_credit_o(core_snprsp_credit),
      .core_ack_valid_i('0),
      .core_ack_i('0),
      .core_ack_credit_o(core_ack_credit),
      .m_axi_awid_o(m_awid),
      .m_axi_awaddr_o(m_awaddr),
      .m_axi_awlen_o(),
      .m_axi_awsize_o(),
      .m_axi_awburst_o(),
      .m_axi_awcache_o(),
      .m_axi_awprot_o(),
      .m_axi_awvalid_o(m_awvalid),
      .m_axi_awready_i(m_awready),
      .m_axi_wdata_o(m_wdata),
      .m_axi_wstrb_o(),
      .m_axi_wlast_o(m_wlast),
      .m_axi_wvalid_o(m_wvalid),
      .m_axi_wready_i(m_wready),
      .m_axi_bid_i(m_bid),
      .m_axi_bresp_i(2'b00),
      .m_axi_bvalid_i(m_bvalid),
      .m_axi_bready_o(m_bready),
      .m_axi_arid_o(m_arid),
      .m_axi_araddr_o(m_araddr),
      .m_axi_arlen_o(),
      .m_axi_arsize_o(),
      .m_axi_arburst_o(),
      .m_axi_arcache_o(),
      .m_axi_arprot_o(),
      .m_axi_arvalid_o(m_arvalid),
      .m_axi_arready_i(m_arready),
      .m_axi_rid_i(m_rid),
      .m_axi_rdata_i(m_rdata),
      .m_axi_rresp_i(2'b00),
      .m_axi_rlast_i(m_rlast),
      .m_axi_rvalid_i(m_rvalid),
      .m_axi_rready_o(m_rready),
      .s_axi_awid_i(awid),
      .s_axi_awaddr_i(awaddr),
      .s_axi_awlen_i(awlen),
      .s_axi_awsize_i(awsize),
      .s_axi_awburst_i(awburst),
      .s_axi_awlock_i(1'b0),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_wdata_i(wdata),
      .s_axi_wstrb_i(wstrb),
      .s_axi_wlast_i(wlast),
      .s_axi_wvalid_i(wvalid),
      .s_axi_wready_o(wready),
      .s_axi_bid_o(bid),
      .s_axi_bresp_o(bresp),
      .s_axi_bvalid_o(bvalid),
      .s_axi_bready_i(bready),
      .s_axi_arid_i(arid),
      .s_axi_araddr_i(araddr),
      .s_axi_arlen_i(arlen),
      .s_axi_arsize_i(arsize),
      .s_axi_arburst_i(arburst),
      .s_axi_arlock_i(1'b0),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_rid_o(rid),
      .s_axi_rdata_o(rdata),
      .s_axi_rresp_o(rresp),
      .s_axi_rlast_o(rlast),
      .s_axi_rvalid_o(rvalid),
      .s_axi_rready_i(rready),
      .apb_psel_i(1'b0),
      .apb_penable_i(1'b0),
      .apb_pwrite_i(1'b0),
      .apb_paddr_i('0),
      .apb_pwdata_i('0),
      .apb_pready_o(apb_pready),
      .apb_prdata_o(apb_prdata),
      .apb_pslverr_o(apb_pslverr),
      .irq_o(irq)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  int errors;
  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
    if (errors > 10) begin
      $display("FAIL");
      $finish;
    end
  endtask

  // memory: unwritten bytes read as a function of their address
  byte unsigned memory[longint];

  function automatic byte unsigned initial_byte(longint addr);
    return 8'(addr * 37 + (addr >> 8) * 11 + 5);
  endfunction

  function automatic byte unsigned mem_byte(longint addr);
    return memory.exists(addr) ? memory[addr] : initial_byte(addr);
  endfunction

  typedef struct {
    longint ready_at;
    logic [AxiIdBits-1:0] id;
    longint addr;
  } mem_read_t;

  mem_read_t reads[$];
  int read_beat;
  logic [AxiIdBits-1:0] bids[$];
  logic [AxiIdBits-1:0] aw_ids[$];
  longint aw_addrs[$];
  logic [511:0] w_lines[$];
  logic [511:0] w_line;
  int w_beat;

  assign m_arready = rst_n;
  assign m_awready = rst_n;
  assign m_wready  = rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_rvalid <= 1'b0;
      m_bvalid <= 1'b0;
      read_beat = 0;
      w_beat = 0;
    end else begin
      if (m_arvalid && m_arready) begin
        reads.push_back('{cycle + MemLatency, m_arid, longint'(m_araddr)});
      end
      // w may come ahead of its aw
      if (m_awvalid && m_awready) begin
        aw_addrs.push_back(longint'(m_awaddr));
        aw_ids.push_back(m_awid);
      end
      if (m_wvalid && m_wready) begin
        w_line[256*w_beat+:256] = m_wdata;
        w_beat++;
        if (m_wlast) begin
          w_beat = 0;
          w_lines.push_back(w_line);
        end
      end
      while (aw_addrs.size() > 0 && w_lines.size() > 0) begin
        automatic longint addr = aw_addrs.pop_front();
        automatic logic [511:0] line = w_lines.pop_front();
        for (int k = 0; k < 64; k++) memory[addr+k] = line[8*k+:8];
        bids.push_back(aw_ids.pop_front());
      end
      if (m_rvalid && m_rready) begin
        read_beat++;
        if (read_beat == 2) begin
          read_beat = 0;
          void'(reads.pop_front());
        end
      end
      if (!m_rvalid || m_rready) begin
        m_rvalid <= 1'b0;
        if (reads.size() > 0 && reads[0].ready_at <= cycle) begin
          m_rvalid <= 1'b1;
          m_rid <= reads[0].id;
          m_rlast <= (read_beat == 1);
          for (int k = 0; k < 32; k++) begin
            m_rdata[8*k+:8] <= mem_byte(reads[0].addr + 32 * read_beat + k);
          end
        end
      end
      if (m_bvalid && m_bready) m_bvalid <= 1'b0;
      if ((!m_bvalid || m_bready) && bids.size() > 0) begin
        m_bvalid <= 1'b1;
        m_bid <= bids.pop_front();
      end
    end
  end

  // reference of what the io master has written, in the order of its bursts
  byte unsigned golden[longint];

  function automatic byte unsigned expect_byte(longint addr);
    return golden.exists(addr) ? golden[addr] : initial_byte(addr);
  endfunction

  // beat addresses of an axi burst
  function automatic void beat_addrs(longint start, int len, int size, bit wrap,
                                     ref longint addrs[$]);
    longint bytes = 1 << size;
    longint total = bytes * (len + 1);
    longint lower = (start / total) * total;
    longint addr = start;
    addrs.delete();
    for (int i = 0; i <= len; i++) begin
      addrs.push_back(addr);
      addr = (addr / bytes) * bytes + bytes;
      if (wrap && addr >= lower + total) addr = lower;
    end
  endfunction

  typedef struct {
    logic [3:0] id;
    longint addr;
    int len;
    int size;
    bit wrap;
  } burst_t;

  burst_t ar_queue[$];
  burst_t r_expect[16][$];
  burst_t aw_queue[$];
  burst_t w_queue[$];
  int b_expect[16];
  int writes_open;
  int reads_open;
  longint read_beats_seen;

  // ar driver
  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        r_expect[arid].push_back(ar_queue.pop_front());
        arvalid <= 1'b0;
      end
      if ((!arvalid || arready) && ar_queue.size() > 0) begin
        arvalid <= 1'b1;
        arid <= ar_queue[0].id;
        araddr <= 40'(ar_queue[0].addr);
        arlen <= 8'(ar_queue[0].len);
        arsize <= 3'(ar_queue[0].size);
        arburst <= ar_queue[0].wrap ? 2'b10 : 2'b01;
      end
    end
  end

  // r checker, with the beat index of each open burst per id
  int r_index[16];

  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      automatic burst_t burst;
      automatic longint addrs[$];
      automatic bit poisoned = 0;
      if (r_expect[rid].size() == 0) begin
        fail($sformatf("r beat for id %0d with no burst open", rid));
      end else begin
        burst = r_expect[rid][0];
        beat_addrs(burst.addr, burst.len, burst.size, burst.wrap, addrs);
        for (
            longint a = addrs[r_index[rid]];
            a < (addrs[r_index[rid]] / (1 << burst.size) + 1) * (1 << burst.size);
            a++
        ) begin
          if (rdata[8*(a%16)+:8] != expect_byte(a)) begin
            fail($sformatf(
                 "id %0d addr %h: read %h, expected %h", rid, a, rdata[8*(a%16)+:8], expect_byte(a)
                 ));
          end
        end
        if (rresp != 2'b00) fail($sformatf("id %0d: rresp %0d", rid, rresp));
        if (rlast != (r_index[rid] == burst.len)) fail($sformatf("id %0d: rlast misplaced", rid));
        read_beats_seen++;
        r_index[rid]++;
        if (r_index[rid] > burst.len) begin
          r_index[rid] = 0;
          void'(r_expect[rid].pop_front());
          reads_open--;
        end
      end
    end
  end

  // aw and w drivers; w data is random, with random strobes
  int w_index;
  int strobe_percent;

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      w_index = 0;
    end else begin
      if (awvalid && awready) begin
        awvalid <= 1'b0;
        b_expect[awid]++;
      end
      if ((!awvalid || awready) && aw_queue.size() > 0) begin
        automatic burst_t next = aw_queue.pop_front();
        awvalid <= 1'b1;
        awid <= next.id;
        awaddr <= 40'(next.addr);
        awlen <= 8'(next.len);
        awsize <= 3'(next.size);
        awburst <= next.wrap ? 2'b10 : 2'b01;
      end
      if (wvalid && wready) begin
        automatic burst_t burst = w_queue[0];
        automatic longint addrs[$];
        beat_addrs(burst.addr, burst.len, burst.size, burst.wrap, addrs);
        for (int k = 0; k < 16; k++) begin
          if (wstrb[k]) golden[(addrs[w_index]/16)*16+k] = wdata[8*k+:8];
        end
        wvalid <= 1'b0;
        w_index++;
        if (wlast) begin
          w_index = 0;
          void'(w_queue.pop_front());
        end
      end
      if ((!wvalid || wready) && w_queue.size() > 0) begin
        automatic burst_t burst = w_queue[0];
        automatic longint addrs[$];
        automatic longint a;
        automatic logic [15:0] strb;
        beat_addrs(burst.addr, burst.len, burst.size, burst.wrap, addrs);
        a = addrs[w_index];
        strb = '0;
        for (longint b = a; b < (a / (1 << burst.size) + 1) * (1 << burst.size); b++) begin
          strb[b%16] = ($urandom_range(99) < strobe_percent);
        end
        for (int k = 0; k < 16; k++) begin
          wdata[8*k+:8] <= 8'($urandom);
        end
        wvalid <= 1'b1;
        wstrb  <= strb;
        wlast  <= (w_index == burst.len);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && bvalid && bready) begin
      if (b_expect[bid] == 0) fail($sformatf("b for id %0d with no write open", bid));
      else b_expect[bid]--;
      if (bresp != 2'b00) fail("bresp not OKAY");
      writes_open--;
    end
  end

  // optional trace of the io requests in both banks
  bit trace;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && rst_n) begin
      for (int b = 0; b < Cfg.banks; b++) begin
        if (u_dut.bank_op_valid[b] && u_dut.bank_op_ready[b] && u_dut.bank_op[b].req.src == 4) begin
          $display("%0d bank %0d op %0d txn %0d line %h strb %h cred %0d", cycle, b,
                   u_dut.bank_op[b].req.op, u_dut.bank_op[b].req.txn, u_dut.bank_op[b].req.line,
                   u_dut.bank_op[b].strb, u_dut.bank_op[b].req.credited);
        end
        if (u_dut.bank_io_rsp_valid[b]) begin
          $display("%0d bank %0d rsp %0d txn %0d part %0d", cycle, b, u_dut.bank_io_rsp[b].op,
                   u_dut.bank_io_rsp[b].txn, u_dut.bank_io_rsp[b].part);
        end
      end
      if (wvalid && wready) $display("%0d w strb %h data %h", cycle, wstrb, wdata);
      if (awvalid && awready)
        $display(
            "%0d aw id %0d addr %h len %0d size %0d burst %0d",
            cycle,
            awid,
            awaddr,
            awlen,
            awsize,
            awburst
        );
      if (arvalid && arready)
        $display(
            "%0d ar id %0d addr %h len %0d size %0d burst %0d",
            cycle,
            arid,
            araddr,
            arlen,
            arsize,
            arburst
        );
      if (m_arvalid && m_arready) $display("%0d mem ar %h", cycle, m_araddr);
      if (m_awvalid && m_awready) $display("%0d mem aw %h", cycle, m_awaddr);
    end
  end

  assign rready = 1'b1;
  assign bready = 1'b1;

  function automatic burst_t random_burst(int lines, bit full);
    burst_t b;
    b.id   = 4'($urandom_range(15));
    b.wrap = !full && ($urandom_range(3) == 0);
    b.size = full ? 4 : $urandom_range(4);
    if (b.wrap) begin
      b.len = (1 << $urandom_range(1, 4)) - 1;
    end else begin
      b.len = full ? 4 * $urandom_range(1, 4) - 1 : $urandom_range(0, (128 >> b.size) - 1);
    end
    b.addr = 64 * longint'($urandom_range(lines - 1));
    if (!full) b.addr += $urandom_range(63);
    if (b.wrap) b.addr = (b.addr >> b.size) << b.size;
    // keep an incr burst inside its 4 KiB page
    if (!b.wrap && (b.addr % 4096) + (longint'(b.len) + 1) * (1 << b.size) > 4096) begin
      b.addr = (b.addr / 4096) * 4096;
    end
    return b;
  endfunction

  task automatic wait_idle(int limit);
    automatic longint start = cycle;
    while ((writes_open != 0 || reads_open != 0) && cycle - start < limit) @(posedge clk);
    if (writes_open != 0 || reads_open != 0) begin
      fail($sformatf("%0d writes and %0d reads still open", writes_open, reads_open));
    end
  endtask

  task automatic push_write(burst_t b);
    aw_queue.push_back(b);
    w_queue.push_back(b);
    writes_open++;
  endtask

  task automatic push_read(burst_t b);
    ar_queue.push_back(b);
    reads_open++;
  endtask

  initial begin
    automatic int seed = 1;
    automatic int rounds = 200;
    automatic int lines = (CfgSel == 0) ? 24 : 256;
    automatic longint start;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rounds=%d", rounds));
    void'($urandom(seed));
    strobe_percent = 100;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (u_dut.init_done == '1);
    repeat (4) @(posedge clk);

    // random writes then reads, with narrow, wrapping and partial bursts
    for (int round = 0; round < rounds; round++) begin
      strobe_percent = ($urandom_range(1) == 0) ? 100 : 60;
      for (int i = 0; i < 4; i++) push_write(random_burst(lines, 0));
      wait_idle(20000);
      for (int i = 0; i < 4; i++) push_read(random_burst(lines, 0));
      wait_idle(20000);
    end

    // throughput: whole-line reads that hit, then whole-line writes that hit
    strobe_percent = 100;
    for (int i = 0; i < 64; i++) begin
      automatic burst_t b;
      b.id   = 4'(i);
      b.wrap = 0;
      b.size = 4;
      b.len  = 15;
      b.addr = 256 * longint'(i % ((lines * 64) / 256 > 0 ? (lines * 64) / 256 : 1));
      push_write(b);
    end
    wait_idle(50000);
    start = cycle;
    read_beats_seen = 0;
    for (int i = 0; i < 64; i++) begin
      automatic burst_t b;
      b.id   = 4'(i);
      b.wrap = 0;
      b.size = 4;
      b.len  = 15;
      b.addr = 256 * longint'(i % ((lines * 64) / 256 > 0 ? (lines * 64) / 256 : 1));
      push_read(b);
    end
    wait_idle(50000);
    $display("io read throughput: %0d beats in %0d cycles, %.3f lines per cycle", read_beats_seen,
             cycle - start, real'(read_beats_seen) / 4.0 / real'(cycle - start));
    start = cycle;
    for (int i = 0; i < 64; i++) begin
      automatic burst_t b;
      b.id   = 4'(i);
      b.wrap = 0;
      b.size = 4;
      b.len  = 15;
      b.addr = 256 * longint'(i % ((lines * 64) / 256 > 0 ? (lines * 64) / 256 : 1));
      push_write(b);
    end
    wait_idle(50000);
    $display("io write throughput: 256 lines in %0d cycles, %.3f lines per cycle", cycle - start,
             256.0 / real'(cycle - start));

    // lines that are in neither the l2 nor the record of writes: reads fill from memory, and
    // whole-line writes allocate without a fill
    start = cycle;
    read_beats_seen = 0;
    for (int i = 0; i < 64; i++) begin
      automatic burst_t b;
      b.id   = 4'(i);
      b.wrap = 0;
      b.size = 4;
      b.len  = 15;
      b.addr = 64'h10_0000 + 256 * longint'(i);
      push_read(b);
    end
    wait_idle(50000);
    $display("io read miss throughput: %0d beats in %0d cycles, %.3f lines per cycle",
             read_beats_seen, cycle - start, real'(read_beats_seen) / 4.0 / real'(cycle - start));
    start = cycle;
    for (int i = 0; i < 64; i++) begin
      automatic burst_t b;
      b.id   = 4'(i);
      b.wrap = 0;
      b.size = 4;
      b.len  = 15;
      b.addr = 64'h20_0000 + 256 * longint'(i);
      push_write(b);
    end
    wait_idle(50000);
    $display("io write miss throughput: 256 lines in %0d cycles, %.3f lines per cycle",
             cycle - start, 256.0 / real'(cycle - start));

    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    automatic int limit = 5000000;
    void'($value$plusargs("timeout=%d", limit));
    #(limit * 3);
    $display("FAIL timeout");
    $finish;
  end

endmodule
