module svl2_tb_top;
  import svl2_pkg::*;
  import svl2_tb_pkg::*;

`ifdef SVL2_CFG
  localparam svl2_cfg_t Cfg = svl2_pkg::`SVL2_CFG;
`else
  localparam svl2_cfg_t Cfg = svl2_pkg::CfgSmall;
`endif
  localparam int Cores = Cfg.cores;
  localparam int BankBits = bank_bits(Cfg.banks);
  localparam int SetBits = idx_bits(Cfg.sets);

  // register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegConfig = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegIrqEnable = 12'h010;
  localparam logic [11:0] RegErrStatus = 12'h014;
  localparam logic [11:0] RegErrAddrLo = 12'h018;
  localparam logic [11:0] RegErrAddrHi = 12'h01c;
  localparam logic [11:0] RegEccCorrCount = 12'h020;
  localparam logic [11:0] RegFailedWrClear = 12'h024;
  localparam logic [11:0] RegScrubDropCount = 12'h028;
  localparam logic [11:0] RegEccInject = 12'h02c;
  localparam logic [11:0] RegCmoCtrl = 12'h030;
  localparam logic [11:0] RegCmoAddrLo = 12'h034;
  localparam logic [11:0] RegCmoAddrHi = 12'h038;
  localparam logic [11:0] RegCmoStatus = 12'h03c;
  localparam logic [11:0] RegPortPart = 12'h040;
  localparam logic [11:0] RegPortWeight = 12'h060;
  localparam logic [11:0] RegPartWays = 12'h100;
  localparam logic [11:0] RegPartMshr = 12'h120;
  localparam logic [11:0] RegPartBw = 12'h140;
  localparam logic [11:0] RegPartOcc = 12'h180;
  localparam logic [11:0] RegPartMiss = 12'h1a0;
  localparam logic [11:0] RegPartBwStall = 12'h1c0;
  localparam logic [11:0] RegPartRetry = 12'h1e0;
  localparam logic [31:0] IdValue = 32'h5356_4c32;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1.5 clk = ~clk;

  // core links
  logic [Cores-1:0] core_req_valid;
  svl2_req_t [Cores-1:0] core_req;
  logic [Cores-1:0] core_req_rd_credit;
  logic [Cores-1:0] core_req_wr_credit;
  logic [Cores-1:0] core_rsp_valid;
  svl2_rsp_t [Cores-1:0] core_rsp;
  logic [Cores-1:0] core_rsp_credit;
  logic [Cores-1:0] core_snp_valid;
  svl2_snp_t [Cores-1:0] core_snp;
  logic [Cores-1:0] core_snp_credit;
  logic [Cores-1:0] core_snprsp_valid;
  svl2_snprsp_t [Cores-1:0] core_snprsp;
  logic [Cores-1:0] core_snprsp_credit;
  logic [Cores-1:0] core_ack_valid;
  svl2_ack_t [Cores-1:0] core_ack;
  logic [Cores-1:0] core_ack_credit;

  // memory master
  logic [AxiIdBits-1:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [255:0] m_axi_wdata;
  logic [31:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AxiIdBits-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AxiIdBits-1:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AxiIdBits-1:0] m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  // io slave
  logic [3:0] s_axi_awid;
  logic [39:0] s_axi_awaddr;
  logic [7:0] s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_awlock;
  logic s_axi_awvalid;
  logic [127:0] s_axi_wdata;
  logic [15:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_wvalid;
  logic s_axi_bready;
  logic [3:0] s_axi_arid;
  logic [39:0] s_axi_araddr;
  logic [7:0] s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;
  logic s_axi_arlock;
  logic s_axi_arvalid;
  logic s_axi_rready;
  logic s_axi_awready;
  logic s_axi_wready;
  logic [3:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_arready;
  logic [3:0] s_axi_rid;
  logic [127:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;

  // register file
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [11:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic irq;

  // the netlist has its parameters bound by synthesis
  svl2_top #(
`ifndef SVL2_TB_NETLIST
      .Cfg(Cfg)
`endif
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .core_req_valid_i(core_req_valid),
      .core_req_i(core_req),
      .core_req_rd_credit_o(core_req_rd_credit),
      .core_req_wr_credit_o(core_req_wr_credit),
      .core_rsp_valid_o(core_rsp_valid),
      .core_rsp_o(core_rsp),
      .core_rsp_credit_i(core_rsp_credit),
      .core_snp_valid_o(core_snp_valid),
      .core_snp_o(core_snp),
      .core_snp_credit_i(core_snp_credit),
      .core_snprsp_valid_i(core_snprsp_valid),
      .core_snprsp_i(core_snprsp),
      .core_snprsp_credit_o(core_snprsp_credit),
      .core_ack_valid_i(core_ack_valid),
      .core_ack_i(core_ack),
      .core_ack_credit_o(core_ack_credit),
      .m_axi_awid_o(m_axi_awid),
      .m_axi_awaddr_o(m_axi_awaddr),
      .m_axi_awlen_o(m_axi_awlen),
      .m_axi_awsize_o(m_axi_awsize),
      .m_axi_awburst_o(m_axi_awburst),
      .m_axi_awcache_o(m_axi_awcache),
      .m_axi_awprot_o(m_axi_awprot),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(m_axi_awready),
      .m_axi_wdata_o(m_axi_wdata),
      .m_axi_wstrb_o(m_axi_wstrb),
      .m_axi_wlast_o(m_axi_wlast),
      .m_axi_wvalid_o(m_axi_wvalid),
      .m_axi_wready_i(m_axi_wready),
      .m_axi_bid_i(m_axi_bid),
      .m_axi_bresp_i(m_axi_bresp),
      .m_axi_bvalid_i(m_axi_bvalid),
      .m_axi_bready_o(m_axi_bready),
      .m_axi_arid_o(m_axi_arid),
      .m_axi_araddr_o(m_axi_araddr),
      .m_axi_arlen_o(m_axi_arlen),
      .m_axi_arsize_o(m_axi_arsize),
      .m_axi_arburst_o(m_axi_arburst),
      .m_axi_arcache_o(m_axi_arcache),
      .m_axi_arprot_o(m_axi_arprot),
      .m_axi_arvalid_o(m_axi_arvalid),
      .m_axi_arready_i(m_axi_arready),
      .m_axi_rid_i(m_axi_rid),
      .m_axi_rdata_i(m_axi_rdata),
      .m_axi_rresp_i(m_axi_rresp),
      .m_axi_rlast_i(m_axi_rlast),
      .m_axi_rvalid_i(m_axi_rvalid),
      .m_axi_rready_o(m_axi_rready),
      .s_axi_awid_i(s_axi_awid),
      .s_axi_awaddr_i(s_axi_awaddr),
      .s_axi_awlen_i(s_axi_awlen),
      .s_axi_awsize_i(s_axi_awsize),
      .s_axi_awburst_i(s_axi_awburst),
      .s_axi_awlock_i(s_axi_awlock),
      .s_axi_awvalid_i(s_axi_awvalid),
      .s_axi_awready_o(s_axi_awready),
      .s_axi_wdata_i(s_axi_wdata),
      .s_axi_wstrb_i(s_axi_wstrb),
      .s_axi_wlast_i(s_axi_wlast),
      .s_axi_wvalid_i(s_axi_wvalid),
      .s_axi_wready_o(s_axi_wready),
      .s_axi_bid_o(s_axi_bid),
      .s_axi_bresp_o(s_axi_bresp),
      .s_axi_bvalid_o(s_axi_bvalid),
      .s_axi_bready_i(s_axi_bready),
      .s_axi_arid_i(s_axi_arid),
      .s_axi_araddr_i(s_axi_araddr),
      .s_axi_arlen_i(s_axi_arlen),
      .s_axi_arsize_i(s_axi_arsize),
      .s_axi_arburst_i(s_axi_arburst),
      .s_axi_arlock_i(s_axi_arlock),
      .s_axi_arvalid_i(s_axi_arvalid),
      .s_axi_arready_o(s_axi_arready),
      .s_axi_rid_o(s_axi_rid),
      .s_axi_rdata_o(s_axi_rdata),
      .s_axi_rresp_o(s_axi_rresp),
      .s_axi_rlast_o(s_axi_rlast),
      .s_axi_rvalid_o(s_axi_rvalid),
      .s_axi_rready_i(s_axi_rready),
      .apb_psel_i(apb_psel),
      .apb_penable_i(apb_penable),
      .apb_pwrite_i(apb_pwrite),
      .apb_paddr_i(apb_paddr),
      .apb_pwdata_i(apb_pwdata),
      .apb_pready_o(apb_pready),
      .apb_prdata_o(apb_prdata),
      .apb_pslverr_o(apb_pslverr),
      .irq_o(irq)
  );

  // models
  svl2_tb_memory memory;
  svl2_tb_ref model;
  svl2_tb_cmo cmo;
  svl2_tb_l1 l1[Cores];
  svl2_tb_axi_mem mem;
  svl2_tb_io_ref io_model;
  svl2_tb_io_master io_master;
  bit models_ready;
  longint cycle;
  longint last_activity;
  int quiet_limit;
  bit abort;
  bit irq_expected_low;
  bit spin_enable;
  bit was_in_reset;
  string test_name;

  function automatic int arg_int(string name, int value);
    int parsed;
    if ($value$plusargs({name, "=%d"}, parsed)) return parsed;
    return value;
  endfunction

  function automatic line_addr_t line_at(int bank, int set, int tag);
    return (line_addr_t'(tag) << (BankBits + SetBits)) | (line_addr_t'(set) << BankBits) |
        line_addr_t'(bank);
  endfunction

  function automatic bit all_idle();
    for (int c = 0; c < Cores; c++) if (!l1[c].idle()) return 0;
    return mem.idle() && io_master.idle();
  endfunction

  function automatic void dump_state();
    for (int c = 0; c < Cores; c++) $display("  %s", l1[c].describe());
    $display("  %s", mem.describe());
    $display("  %s", io_master.describe());
  endfunction

  // nothing leaves the block while it is in reset
  function automatic void check_reset_outputs();
    if (core_req_rd_credit != '0 || core_req_wr_credit != '0 || core_rsp_valid != '0 ||
        core_snp_valid != '0 || core_snprsp_credit != '0 || core_ack_credit != '0) begin
      model.fail("core link output active during reset");
    end
    if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready || m_axi_bready) begin
      model.fail("AXI valid or ready during reset");
    end
    if (apb_pready || irq) model.fail("PREADY or irq_o during reset");
  endfunction

  function automatic void check_io_idle();
    if (s_axi_awready || s_axi_wready || s_axi_arready || s_axi_bvalid || s_axi_rvalid) begin
      model.fail("io slave active in the cpu build");
    end
  endfunction

  always @(posedge clk) begin
    if (models_ready) begin
      cycle++;
      model.now = cycle;
      mem.now = cycle;
      if (!Cfg.io_enable) check_io_idle();
      if (irq_expected_low && irq) model.fail("irq_o raised with IRQ_ENABLE clear");
      if (!rst_n) begin
        check_reset_outputs();
        for (int c = 0; c < Cores; c++) begin
          l1[c].now = cycle;
          l1[c].reset();
        end
        mem.reset();
        model.reset();
        io_reset();
        core_req_valid <= '0;
        core_req <= '0;
        core_rsp_credit <= '0;
        core_snp_credit <= '0;
        core_snprsp_valid <= '0;
        core_snprsp <= '0;
        core_ack_valid <= '0;
        core_ack <= '0;
        m_axi_arready <= 1'b0;
        m_axi_awready <= 1'b0;
        m_axi_wready <= 1'b0;
        m_axi_rvalid <= 1'b0;
        m_axi_bvalid <= 1'b0;
        last_activity = cycle;
        was_in_reset = 1;
      end else begin
        if (!was_in_reset && (!m_axi_rready || !m_axi_bready)) model.fail("RREADY or BREADY low");
        was_in_reset = 0;
        for (int c = 0; c < Cores; c++) begin
          l1[c].in_rd_credit = core_req_rd_credit[c];
          l1[c].in_wr_credit = core_req_wr_credit[c];
          l1[c].in_rsp_valid = core_rsp_valid[c];
          l1[c].in_rsp = core_rsp[c];
          l1[c].in_snp_valid = core_snp_valid[c];
          l1[c].in_snp = core_snp[c];
          l1[c].in_snprsp_credit = core_snprsp_credit[c];
          l1[c].in_ack_credit = core_ack_credit[c];
          l1[c].tick(cycle);
          core_req_valid[c] <= l1[c].out_req_valid;
          core_req[c] <= l1[c].out_req;
          core_rsp_credit[c] <= l1[c].out_rsp_credit;
          core_snp_credit[c] <= l1[c].out_snp_credit;
          core_snprsp_valid[c] <= l1[c].out_snprsp_valid;
          core_snprsp[c] <= l1[c].out_snprsp;
          core_ack_valid[c] <= l1[c].out_ack_valid;
          core_ack[c] <= l1[c].out_ack;
        end
        mem.in_arvalid = m_axi_arvalid;
        mem.in_arid = m_axi_arid;
        mem.in_araddr = m_axi_araddr;
        mem.in_arlen = m_axi_arlen;
        mem.in_arsize = m_axi_arsize;
        mem.in_arburst = m_axi_arburst;
        mem.in_rready = m_axi_rready;
        mem.in_awvalid = m_axi_awvalid;
        mem.in_awid = m_axi_awid;
        mem.in_awaddr = m_axi_awaddr;
        mem.in_awlen = m_axi_awlen;
        mem.in_awsize = m_axi_awsize;
        mem.in_awburst = m_axi_awburst;
        mem.in_wvalid = m_axi_wvalid;
        mem.in_wdata = m_axi_wdata;
        mem.in_wstrb = m_axi_wstrb;
        mem.in_wlast = m_axi_wlast;
        mem.in_bready = m_axi_bready;
        mem.tick(cycle);
        m_axi_arready <= mem.out_arready;
        m_axi_awready <= mem.out_awready;
        m_axi_wready <= mem.out_wready;
        m_axi_rvalid <= mem.out_rvalid;
        m_axi_rid <= mem.out_rid;
        m_axi_rdata <= mem.out_rdata;
        m_axi_rresp <= mem.out_rresp;
        m_axi_rlast <= mem.out_rlast;
        m_axi_bvalid <= mem.out_bvalid;
        m_axi_bid <= mem.out_bid;
        m_axi_bresp <= mem.out_bresp;
        io_tick();

        // progress watchdog
        if (core_req_valid != '0 || core_rsp_valid != '0 || core_snp_valid != '0 ||
            core_snprsp_valid != '0 || core_ack_valid != '0 || m_axi_arvalid || m_axi_rvalid ||
            m_axi_awvalid || m_axi_wvalid || m_axi_bvalid || io_active() || all_idle()) begin
          last_activity = cycle;
        end
        if (!abort && cycle - last_activity > quiet_limit && !all_idle()) begin
          model.fail($sformatf("no progress for %0d cycles with work outstanding", quiet_limit));
          dump_state();
          abort = 1;
        end
      end
      if (model.errors >= model.max_errors) abort = 1;
    end
  end

  // +apb_trace prints every APB cycle with PSEL high
  bit apb_trace;
  always @(posedge clk) begin
    if (apb_trace && apb_psel) begin
      $display("[%0d] APB %s 0x%03h PENABLE %0b PREADY %0b wdata %08h rdata %08h PSLVERR %0b",
               cycle, apb_pwrite ? "write" : "read", apb_paddr, apb_penable, apb_pready,
               apb_pwdata, apb_prdata, apb_pslverr);
    end
  end

  // register access; APB inputs change at the falling edge, so that no two assignments meet
  // at a rising edge, and the outputs of the access phase are sampled before the rising edge
  // that completes it. A reset cuts the transfer short, as it would reset the master.
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              output logic [31:0] rdata, output bit error, output bit cut);
    bit ready = 0;
    int waited = 0;
    rdata = '0;
    error = 0;
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    @(negedge clk);
    apb_penable = 1'b1;
    while (rst_n && !ready && waited < 64) begin
      #0.5;
      ready = apb_pready;
      rdata = apb_prdata;
      error = apb_pslverr;
      @(negedge clk);
      waited++;
    end
    cut = !rst_n;
    if (!cut && !ready) model.fail($sformatf("APB access to 0x%03h without PREADY", addr));
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
  endtask

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    bit cut;
    apb_transfer(write, addr, wdata, rdata, error, cut);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_error = 0);
    logic [31:0] unused;
    bit error;
    apb_access(1, addr, data, unused, error);
    if (error != expect_error) begin
      model.fail($sformatf("APB write 0x%08h to 0x%03h: PSLVERR %0b, expected %0b", data, addr,
                           error, expect_error));
    end
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb_access(0, addr, '0, data, error);
    if (error) model.fail($sformatf("APB read of 0x%03h: PSLVERR", addr));
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_op(int core, int ticket, int limit = 20000);
    int waited = 0;
    while (!l1[core].done(ticket) && waited < limit && !abort) begin
      @(posedge clk);
      waited++;
    end
    if (!l1[core].done(ticket) && !abort) begin
      model.fail($sformatf("core %0d operation %0d not done after %0d cycles", core, ticket, limit));
      dump_state();
      abort = 1;
    end
  endtask

  task automatic wait_quiet(int limit);
    int waited = 0;
    int calm = 0;
    while (calm < 20 && waited < limit && !abort) begin
      @(posedge clk);
      waited++;
      calm = all_idle() ? calm + 1 : 0;
    end
    if (calm < 20 && !abort) begin
      model.fail($sformatf("work still outstanding after %0d cycles of drain", limit));
      dump_state();
      abort = 1;
    end
  endtask

  task automatic wait_line_free(int core, line_addr_t line, int limit = 20000);
    int waited = 0;
    while (l1[core].busy(line) && waited < limit && !abort) begin
      @(posedge clk);
      waited++;
    end
    if (l1[core].busy(line) && !abort) begin
      model.fail($sformatf("core %0d line 0x%09h still busy after %0d cycles", core, line, limit));
      abort = 1;
    end
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic expect_true(bit condition, string what);
    if (!condition) model.fail(what);
  endtask

  `include "svl2_tb_io_glue.svh"
  `include "svl2_tb_tests.svh"
  `include "svl2_tb_cmo_tests.svh"
  `include "svl2_tb_io_tests.svh"
`ifdef SVL2_TB_NETLIST
  // the cover tests force flops by hierarchy, which the netlist does not keep
  task automatic run_cover_test(string name, output bit found);
    found = 0;
  endtask
`else
  `include "svl2_tb_cover_tests.svh"
`endif
  `include "svl2_tb_mix_tests.svh"
  `include "svl2_tb_miss_tests.svh"
  `include "svl2_tb_stages.svh"

  initial begin
    int seed;
    memory = new();
    model = new(Cores, Cfg.banks, Cfg.failed_wr_entries, memory);
    model.set_mshrs(Cfg.mshrs);
    cmo = new(model, memory, Cfg.banks, Cfg.sets);
    model.cmo = cmo;
    for (int c = 0; c < Cores; c++) l1[c] = new(c, Cfg, model);
    mem = new(Cfg.banks, model, memory);
    io_model = new(model);
    model.io = io_model;
    io_master = new(model, io_model, Cfg.sets);
    seed = arg_int("seed", 1);
    quiet_limit = arg_int("quiet", 3000);
    model.max_errors = arg_int("max_errors", 20);
    model.verbose = $test$plusargs("verbose");
    apb_trace = $test$plusargs("apb_trace");
    model.trace_on = $value$plusargs("trace_line=%h", model.trace_line);
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    configure_models();
    io_configure();
    $display("svl2_tb_top: test %s seed %0d cores %0d sets %0d ways %0d mshrs %0d", test_name,
             seed, Cores, Cfg.sets, Cfg.ways, Cfg.mshrs);
    models_ready = 1;
    irq_expected_low = 1;

    core_req_valid = '0;
    core_req = '0;
    core_rsp_credit = '0;
    core_snp_credit = '0;
    core_snprsp_valid = '0;
    core_snprsp = '0;
    core_ack_valid = '0;
    core_ack = '0;
    m_axi_arready = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    io_drive();

    // the first assertion comes before the first clock edge, so that it is a real edge
    #0.2;
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      run_test(test_name);
      begin
        wait (abort);
      end
      begin
        wait_cycles(arg_int("max_cycles", 400000));
        model.fail("test ran past +max_cycles");
        // the test still runs, and end checks beside it would make a second APB master
        abort = 1;
      end
    join_any
    if (!abort) end_checks();
    finish_test();
  end
endmodule
