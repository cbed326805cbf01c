module tb_csr
  import svl2_pkg::*;
#(
    parameter int unsigned CfgSel = 0
);

  localparam svl2_cfg_t Cfg = (CfgSel == 1) ? CfgFull : CfgSmall;
  localparam int Banks = Cfg.banks;
  localparam int NumErrTypes = 8;

  // offsets of the register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrIrqEnable = 12'h010;
  localparam logic [11:0] AddrErrStatus = 12'h014;
  localparam logic [11:0] AddrErrAddrLo = 12'h018;
  localparam logic [11:0] AddrErrAddrHi = 12'h01c;
  localparam logic [11:0] AddrEccCorrCount = 12'h020;
  localparam logic [11:0] AddrScrubDropCount = 12'h028;
  localparam logic [11:0] AddrCmoAddrLo = 12'h034;
  localparam logic [11:0] AddrCmoAddrHi = 12'h038;
  localparam logic [11:0] AddrPortWeight = 12'h060;
  localparam logic [11:0] AddrPartMshr = 12'h120;
  localparam logic [11:0] AddrUnmapped = 12'h0fc;
  localparam logic [31:0] IdValue = 32'h5356_4c32;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  int errors = 0;
  longint checks = 0;
  int cov[string];

  always @(posedge clk) cycle <= cycle + 1;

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

  // design under test
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic [Banks-1:0] corr_err;
  logic [Banks-1:0] scrub_drop;
  logic [Banks-1:0] data_err_valid;
  line_addr_t [Banks-1:0] data_err_line;
  logic mem_err_valid;
  err_type_e mem_err_type;
  line_addr_t mem_err_line;
  logic cmo_err_event;
  logic irq;

  /* verilator lint_off PINCONNECTEMPTY */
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
      .part_ways_o      (),
      .port_part_o      (),
      .port_weight_o    (),
      .failed_wr_clear_o(),
      .part_mshr_min_o  (),
      .part_mshr_max_o  (),
      .part_mshr_wr_o   (),
      .part_bw_tokens_o (),
      .part_bw_burst_o  (),
      .init_done_i      (1'b1),
      .part_occ_i       ('0),
      .miss_valid_i     ('0),
      .miss_part_i      ('0),
      .retry_valid_i    ('0),
      .retry_part_i     ('0),
      .corr_err_i       (corr_err),
      .scrub_drop_i     (scrub_drop),
      .data_err_valid_i (data_err_valid),
      .data_err_line_i  (data_err_line),
      .mem_err_valid_i  (mem_err_valid),
      .mem_err_type_i   (mem_err_type),
      .mem_err_line_i   (mem_err_line),
      .bw_stall_i       ('0),
      .cmo_cmd_valid_o  (),
      .cmo_op_o         (),
      .cmo_by_o         (),
      .cmo_part_o       (),
      .cmo_addr_lo_o    (),
      .cmo_addr_hi_o    (),
      .cmo_clear_done_o (),
      .cmo_clear_error_o(),
      .cmo_busy_i       (1'b0),
      .cmo_done_i       (1'b0),
      .cmo_error_i      (1'b0),
      .cmo_err_event_i  (cmo_err_event),
      .ecc_inject_o     (),
      .ecc_inject_done_i('0),
      .irq_o            (irq)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // reference model of the error status and the counters
  bit m_valid;
  logic [2:0] m_type;
  line_addr_t m_line;
  logic [NumErrTypes-1:0] m_sticky;
  longint m_corr;
  longint m_drop;
  bit m_irq_enable;
  logic [31:0] m_cmo_lo;
  logic [7:0] m_cmo_hi;

  function automatic void model_reset();
    m_valid = 0;
    m_type = '0;
    m_line = '0;
    m_sticky = '0;
    m_corr = 0;
    m_drop = 0;
    m_irq_enable = 0;
    m_cmo_lo = '0;
    m_cmo_hi = '0;
  endfunction

  function automatic void model_error(logic [2:0] kind, line_addr_t line);
    m_sticky[kind] = 1'b1;
    if (!m_valid) begin
      m_valid = 1;
      m_type  = kind;
      m_line  = line;
      covered("first_error");
    end else begin
      covered("later_error_kept");
    end
  endfunction

  function automatic line_addr_t random_line();
    return line_addr_t'({$urandom(), $urandom()});
  endfunction

  task automatic quiet_inputs();
    corr_err = '0;
    scrub_drop = '0;
    data_err_valid = '0;
    data_err_line = '0;
    mem_err_valid = 1'b0;
    mem_err_type = ERR_NONE;
    mem_err_line = '0;
    cmo_err_event = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
  endtask

  // apb master, sampling pready in the access phase before the edge that ends it. A read has
  // one wait state, a PART_MSHR write one and every other write none, and PRDATA and PSLVERR
  // stay low until PREADY.
  task automatic apb_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit slverr);
    int waits = 0;
    int expected_waits;
    expected_waits = (!write || (addr >= AddrPartMshr && addr < AddrPartMshr + 12'h20)) ? 1 : 0;
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    while (!apb_pready) begin
      check(apb_prdata == '0 && !apb_pslverr, $sformatf(
            "access to %h: PRDATA %h PSLVERR %0d before PREADY", addr, apb_prdata, apb_pslverr));
      waits++;
      if (waits > 8) begin
        fail($sformatf("access to %h: no PREADY in 8 cycles", addr));
        break;
      end
      @(negedge clk);
      #1;
    end
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    check(waits == expected_waits, $sformatf(
          "%s of %h: %0d wait states, expected %0d",
          write ? "write" : "read",
          addr,
          waits,
          expected_waits
          ));
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] wdata, bit refused = 0);
    logic [31:0] rdata;
    bit slverr;
    apb_access(1, addr, wdata, rdata, slverr);
    check(slverr == refused, $sformatf(
          "write %h to %h: PSLVERR %0d, expected %0d", wdata, addr, slverr, refused));
  endtask

  task automatic apb_expect(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] rdata;
    bit slverr;
    apb_access(0, addr, '0, rdata, slverr);
    check(!slverr && (rdata & mask) == (expected & mask), $sformatf(
          "read of %h: %h (PSLVERR %0d), expected %h under mask %h",
          addr,
          rdata,
          slverr,
          expected,
          mask
          ));
  endtask

  // every register this test models, read back against the model
  task automatic check_registers();
    logic [31:0] status;
    logic [31:0] mask;
    status = {8'b0, m_sticky, 7'b0, m_valid, 5'b0, m_type};
    // TYPE and ERR_ADDR describe the first error only while VALID is set
    mask   = m_valid ? 32'hffff_ffff : 32'hffff_fff8;
    apb_expect(AddrErrStatus, status, mask);
    if (m_valid) begin
      apb_expect(AddrErrAddrLo, {m_line[25:0], 6'b0});
      apb_expect(AddrErrAddrHi, {24'b0, m_line[33:26]});
    end
    apb_expect(AddrEccCorrCount, 32'(m_corr));
    apb_expect(AddrScrubDropCount, 32'(m_drop));
    apb_expect(AddrIrqEnable, {31'b0, m_irq_enable});
    check(irq == (m_irq_enable && m_sticky != '0), $sformatf(
          "irq_o %0d, expected %0d (enable %0d, sticky %h)",
          irq,
          m_irq_enable && m_sticky != '0,
          m_irq_enable,
          m_sticky
          ));
    if (irq) covered("irq");
  endtask

  // error events and counter pulses, at most one error source a cycle
  task automatic events(int cycles, int error_pct);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      quiet_inputs();
      for (int b = 0; b < Banks; b++) begin
        corr_err[b]   = ($urandom_range(99) < 30);
        scrub_drop[b] = ($urandom_range(99) < 20);
        m_corr += corr_err[b];
        m_drop += scrub_drop[b];
      end
      if (corr_err == '1) covered("corr_both_banks");
      if (scrub_drop == '1) covered("drop_both_banks");
      if ($urandom_range(99) < error_pct) begin
        int unsigned source = $urandom_range(2);
        line_addr_t  line = random_line();
        if (source == 0) begin
          int b = $urandom_range(Banks - 1);
          data_err_valid[b] = 1'b1;
          data_err_line[b]  = line;
          model_error(ERR_ECC_UNCORR, line);
          covered("ecc_uncorr");
        end else if (source == 1) begin
          logic [2:0] kind = 3'($urandom_range(ERR_FAILED_WR_OVF, ERR_FILL_SLVERR));
          mem_err_valid = 1'b1;
          mem_err_type  = err_type_e'(kind);
          mem_err_line  = line;
          model_error(kind, line);
          covered("memory_error");
        end else begin
          cmo_err_event = 1'b1;
          model_error(ERR_CMO, line_addr_t'({m_cmo_hi, m_cmo_lo[31:6]}));
          covered("cmo_error");
        end
      end
    end
    @(negedge clk);
    quiet_inputs();
  endtask

  // register writes with no events in flight
  task automatic writes(int count);
    for (int n = 0; n < count; n++) begin
      int unsigned pick = $urandom_range(7);
      logic [31:0] value = $urandom();
      case (pick)
        0: begin
          apb_write(AddrErrStatus, value);
          if (value[8]) m_valid = 0;
          m_sticky &= ~value[23:16];
          if (value[8] || value[23:16] != '0) covered("status_clear");
        end
        1: begin
          apb_write(AddrIrqEnable, value);
          m_irq_enable = value[0];
        end
        2: begin
          apb_write(AddrEccCorrCount, value);
          if (m_corr != 0) covered("corr_count_clear");
          m_corr = 0;
        end
        3: begin
          apb_write(AddrScrubDropCount, value);
          if (m_drop != 0) covered("drop_count_clear");
          m_drop = 0;
        end
        4: begin
          apb_write(AddrCmoAddrLo, value);
          m_cmo_lo = value;
        end
        5: begin
          apb_write(AddrCmoAddrHi, value);
          m_cmo_hi = value[7:0];
        end
        6: begin
          apb_write(AddrPortWeight + 12'(4 * $urandom_range(Cfg.cores - 1)), value);
          covered("other_write");
        end
        default: begin
          // read-only registers refuse writes and keep their values
          logic [11:0] addr = ($urandom_range(1) == 0) ? AddrErrAddrLo : AddrErrAddrHi;
          apb_write(addr, value, 1);
          covered("read_only_write");
        end
      endcase
    end
  endtask

  // first error wins until VALID is cleared, sticky bits gather every type
  task automatic test_first_error();
    events(20, 0);
    repeat (4) @(negedge clk);
    check_registers();
    apb_write(AddrIrqEnable, 32'h1);
    m_irq_enable = 1;
    for (int kind = ERR_ECC_UNCORR; kind <= ERR_CMO; kind++) begin
      @(negedge clk);
      quiet_inputs();
      if (kind == ERR_ECC_UNCORR) begin
        int b = kind % Banks;
        data_err_valid[b] = 1'b1;
        data_err_line[b]  = random_line();
        model_error(3'(kind), data_err_line[b]);
      end else if (kind == ERR_CMO) begin
        cmo_err_event = 1'b1;
        model_error(3'(kind), line_addr_t'({m_cmo_hi, m_cmo_lo[31:6]}));
      end else begin
        mem_err_valid = 1'b1;
        mem_err_type  = err_type_e'(kind);
        mem_err_line  = random_line();
        model_error(3'(kind), mem_err_line);
      end
      @(negedge clk);
      quiet_inputs();
      check_registers();
    end
    check(m_sticky == 8'hfe, "sticky bits of every type");
    apb_write(AddrErrStatus, 32'h0000_0100);
    m_valid = 0;
    check_registers();
    apb_write(AddrErrStatus, 32'h00fe_0000);
    m_sticky = '0;
    check_registers();
  endtask

  string required[] = '{
      "first_error",
      "later_error_kept",
      "ecc_uncorr",
      "memory_error",
      "cmo_error",
      "corr_both_banks",
      "drop_both_banks",
      "status_clear",
      "corr_count_clear",
      "drop_count_clear",
      "other_write",
      "read_only_write",
      "irq",
      "reset"
  };

  initial begin
    int seed;
    int rounds;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 200;
    void'($urandom(seed));
    model_reset();
    quiet_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);

    apb_expect(AddrId, IdValue);
    begin
      logic [31:0] rdata;
      bit slverr;
      logic [31:0] limits;
      limits = {16'b0, 8'(Cfg.mshrs), 8'd0};
      apb_access(0, AddrUnmapped, '0, rdata, slverr);
      check(slverr && rdata == '0, $sformatf(
            "read of unmapped %h: %h PSLVERR %0d, expected 0 and 1", AddrUnmapped, rdata, slverr));
      apb_write(AddrPartMshr + 12'h4, limits);
      apb_expect(AddrPartMshr + 12'h4, limits, 32'h0000_ffff);
    end
    check_registers();
    test_first_error();

    for (int r = 0; r < rounds; r++) begin
      events($urandom_range(40, 1), (r % 4 == 0) ? 0 : 10);
      // the counters may take a few cycles to show a pulse
      repeat (4) @(negedge clk);
      check_registers();
      writes($urandom_range(6, 1));
      check_registers();
    end

    // reset clears the error status and the counters
    events(50, 20);
    rst_n = 0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);
    check_registers();
    covered("reset");

    foreach (cov[name]) $display("cover %-20s %0d", name, cov[name]);
    foreach (required[i]) begin
      if (!cov.exists(required[i])) fail({"not covered: ", required[i]});
    end
    $display("seed %0d cycles %0d checks %0d errors %0d", seed, cycle, checks, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
