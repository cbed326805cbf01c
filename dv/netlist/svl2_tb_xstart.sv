`timescale 1ns / 10ps

module svl2_tb_xstart #(
    parameter int Cores = 0,
    parameter int CoreReqWidth = 0,
    parameter int CoreSnprspWidth = 0,
    parameter int CoreAckWidth = 0,
    parameter int AxiIdWidth = 0,
    parameter int PowerUpCycles = 4,
    parameter int ResetCycles = 8,
    parameter int WatchCycles = 600
);

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [31:0] IdValue = 32'h5356_4c32;

  logic clk = 1'b0;
  logic rst_n;

  always #1.5 clk = ~clk;

  // inputs, idle and known from the start
  logic [Cores-1:0] core_req_valid = '0;
  logic [CoreReqWidth-1:0] core_req = '0;
  logic [Cores-1:0] core_rsp_credit = '0;
  logic [Cores-1:0] core_snp_credit = '0;
  logic [Cores-1:0] core_snprsp_valid = '0;
  logic [CoreSnprspWidth-1:0] core_snprsp = '0;
  logic [Cores-1:0] core_ack_valid = '0;
  logic [CoreAckWidth-1:0] core_ack = '0;
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [11:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;

  // control outputs
  wire [Cores-1:0] core_req_rd_credit;
  wire [Cores-1:0] core_req_wr_credit;
  wire [Cores-1:0] core_rsp_valid;
  wire [Cores-1:0] core_snp_valid;
  wire [Cores-1:0] core_snprsp_credit;
  wire [Cores-1:0] core_ack_credit;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire s_axi_awready;
  wire s_axi_wready;
  wire s_axi_bvalid;
  wire s_axi_arready;
  wire s_axi_rvalid;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;
  wire [31:0] apb_prdata;

  svl2_top dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .core_req_valid_i    (core_req_valid),
      .core_req_i          (core_req),
      .core_req_rd_credit_o(core_req_rd_credit),
      .core_req_wr_credit_o(core_req_wr_credit),
      .core_rsp_valid_o    (core_rsp_valid),
      .core_rsp_o          (),
      .core_rsp_credit_i   (core_rsp_credit),
      .core_snp_valid_o    (core_snp_valid),
      .core_snp_o          (),
      .core_snp_credit_i   (core_snp_credit),
      .core_snprsp_valid_i (core_snprsp_valid),
      .core_snprsp_i       (core_snprsp),
      .core_snprsp_credit_o(core_snprsp_credit),
      .core_ack_valid_i    (core_ack_valid),
      .core_ack_i          (core_ack),
      .core_ack_credit_o   (core_ack_credit),
      .m_axi_awid_o        (),
      .m_axi_awaddr_o      (),
      .m_axi_awlen_o       (),
      .m_axi_awsize_o      (),
      .m_axi_awburst_o     (),
      .m_axi_awcache_o     (),
      .m_axi_awprot_o      (),
      .m_axi_awvalid_o     (m_axi_awvalid),
      .m_axi_awready_i     (1'b0),
      .m_axi_wdata_o       (),
      .m_axi_wstrb_o       (),
      .m_axi_wlast_o       (),
      .m_axi_wvalid_o      (m_axi_wvalid),
      .m_axi_wready_i      (1'b0),
      .m_axi_bid_i         ({AxiIdWidth{1'b0}}),
      .m_axi_bresp_i       (2'b00),
      .m_axi_bvalid_i      (1'b0),
      .m_axi_bready_o      (m_axi_bready),
      .m_axi_arid_o        (),
      .m_axi_araddr_o      (),
      .m_axi_arlen_o       (),
      .m_axi_arsize_o      (),
      .m_axi_arburst_o     (),
      .m_axi_arcache_o     (),
      .m_axi_arprot_o      (),
      .m_axi_arvalid_o     (m_axi_arvalid),
      .m_axi_arready_i     (1'b0),
      .m_axi_rid_i         ({AxiIdWidth{1'b0}}),
      .m_axi_rdata_i       (256'b0),
      .m_axi_rresp_i       (2'b00),
      .m_axi_rlast_i       (1'b0),
      .m_axi_rvalid_i      (1'b0),
      .m_axi_rready_o      (m_axi_rready),
      .s_axi_awid_i        (4'b0),
      .s_axi_awaddr_i      (40'b0),
      .s_axi_awlen_i       (8'b0),
      .s_axi_awsize_i      (3'b0),
      .s_axi_awburst_i     (2'b0),
      .s_axi_awlock_i      (1'b0),
      .s_axi_awvalid_i     (1'b0),
      .s_axi_awready_o     (s_axi_awready),
      .s_axi_wdata_i       (128'b0),
      .s_axi_wstrb_i       (16'b0),
      .s_axi_wlast_i       (1'b0),
      .s_axi_wvalid_i      (1'b0),
      .s_axi_wready_o      (s_axi_wready),
      .s_axi_bid_o         (),
      .s_axi_bresp_o       (),
      .s_axi_bvalid_o      (s_axi_bvalid),
      .s_axi_bready_i      (1'b0),
      .s_axi_arid_i        (4'b0),
      .s_axi_araddr_i      (40'b0),
      .s_axi_arlen_i       (8'b0),
      .s_axi_arsize_i      (3'b0),
      .s_axi_arburst_i     (2'b0),
      .s_axi_arlock_i      (1'b0),
      .s_axi_arvalid_i     (1'b0),
      .s_axi_arready_o     (s_axi_arready),
      .s_axi_rid_o         (),
      .s_axi_rdata_o       (),
      .s_axi_rresp_o       (),
      .s_axi_rlast_o       (),
      .s_axi_rvalid_o      (s_axi_rvalid),
      .s_axi_rready_i      (1'b0),
      .apb_psel_i          (apb_psel),
      .apb_penable_i       (apb_penable),
      .apb_pwrite_i        (apb_pwrite),
      .apb_paddr_i         (apb_paddr),
      .apb_pwdata_i        (apb_pwdata),
      .apb_pready_o        (apb_pready),
      .apb_prdata_o        (apb_prdata),
      .apb_pslverr_o       (apb_pslverr),
      .irq_o               (irq)
  );

  int errors = 0;
  int checks = 0;
  int cycle = 0;
  bit in_reset = 0;
  bit watching = 0;
  int rd_credits[Cores];
  int wr_credits[Cores];
  int snprsp_credits[Cores];
  int ack_credits[Cores];

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, what);
  endtask

  // known everywhere, and low as well while reset is asserted when must_be_low is set
  task automatic check(input logic [63:0] value, input int width, input string name,
                       input bit must_be_low);
    logic [63:0] mask;
    mask = (64'd1 << width) - 64'd1;
    checks++;
    if (^(value & mask) === 1'bx) begin
      fail($sformatf("%s is %b %s", name, value[31:0], in_reset ? "in reset" : "after reset"));
    end else if (in_reset && must_be_low && (value & mask) != 0) begin
      fail($sformatf("%s is %b in reset", name, value[31:0]));
    end
  endtask

  task automatic check_outputs();
    check(64'(core_req_rd_credit), Cores, "core_req_rd_credit_o", 1);
    check(64'(core_req_wr_credit), Cores, "core_req_wr_credit_o", 1);
    check(64'(core_rsp_valid), Cores, "core_rsp_valid_o", 1);
    check(64'(core_snp_valid), Cores, "core_snp_valid_o", 1);
    check(64'(core_snprsp_credit), Cores, "core_snprsp_credit_o", 1);
    check(64'(core_ack_credit), Cores, "core_ack_credit_o", 1);
    check(64'(m_axi_awvalid), 1, "m_axi_awvalid_o", 1);
    check(64'(m_axi_wvalid), 1, "m_axi_wvalid_o", 1);
    check(64'(m_axi_bready), 1, "m_axi_bready_o", 1);
    check(64'(m_axi_arvalid), 1, "m_axi_arvalid_o", 1);
    check(64'(m_axi_rready), 1, "m_axi_rready_o", 1);
    check(64'(s_axi_awready), 1, "s_axi_awready_o", 1);
    check(64'(s_axi_wready), 1, "s_axi_wready_o", 1);
    check(64'(s_axi_bvalid), 1, "s_axi_bvalid_o", 1);
    check(64'(s_axi_arready), 1, "s_axi_arready_o", 1);
    check(64'(s_axi_rvalid), 1, "s_axi_rvalid_o", 1);
    check(64'(apb_pready), 1, "apb_pready_o", 1);
    check(64'(apb_pslverr), 1, "apb_pslverr_o", 0);
    check(64'(irq), 1, "irq_o", 1);
  endtask

  function automatic int count_unknown();
    logic [6*Cores+14-1:0] control;
    int unknown = 0;
    control = {
      core_req_rd_credit,
      core_req_wr_credit,
      core_rsp_valid,
      core_snp_valid,
      core_snprsp_credit,
      core_ack_credit,
      m_axi_awvalid,
      m_axi_wvalid,
      m_axi_bready,
      m_axi_arvalid,
      m_axi_rready,
      s_axi_awready,
      s_axi_wready,
      s_axi_bvalid,
      s_axi_arready,
      s_axi_rvalid,
      apb_pready,
      apb_pslverr,
      irq
    };
    foreach (control[i]) unknown += int'(control[i] !== 1'b0 && control[i] !== 1'b1);
    return unknown;
  endfunction

  // outputs settle in zero time after each edge, so they are sampled between edges
  always @(negedge clk) begin
    if (watching) begin
      check_outputs();
      if (!in_reset) begin
        for (int c = 0; c < Cores; c++) begin
          rd_credits[c] += int'(core_req_rd_credit[c] === 1'b1);
          wr_credits[c] += int'(core_req_wr_credit[c] === 1'b1);
          snprsp_credits[c] += int'(core_snprsp_credit[c] === 1'b1);
          ack_credits[c] += int'(core_ack_credit[c] === 1'b1);
        end
      end
    end
  end

  always @(posedge clk) cycle++;

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    int waited = 0;
    bit ready = 0;
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_paddr = addr;
    @(negedge clk);
    apb_penable = 1'b1;
    while (!ready && waited < 64) begin
      #0.5;
      ready = (apb_pready === 1'b1);
      data  = apb_prdata;
      if (ready && apb_pslverr !== 1'b0) begin
        fail($sformatf("APB read of 0x%03h: PSLVERR %b", addr, apb_pslverr));
      end
      @(negedge clk);
      waited++;
    end
    if (!ready) fail($sformatf("APB read of 0x%03h without PREADY", addr));
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  initial begin
    logic [31:0] value;
    int released;
    int unknown_at_power_up;
    bit init_done;

    if (Cores == 0 || CoreReqWidth == 0 || CoreSnprspWidth == 0 || CoreAckWidth == 0 ||
        AxiIdWidth == 0) begin
      $display("XSTART FAILED: port widths of the netlist not given");
      $fatal(1);
    end
    for (int c = 0; c < Cores; c++) begin
      rd_credits[c] = 0;
      wr_credits[c] = 0;
      snprsp_credits[c] = 0;
      ack_credits[c] = 0;
    end

    // power up with the clock running and rst_ni unknown
    repeat (PowerUpCycles) @(negedge clk);
    unknown_at_power_up = count_unknown();
    $display("[%0d] %0d control output bits unknown before reset", cycle, unknown_at_power_up);
    if (unknown_at_power_up == 0)
      fail("no control output unknown before reset, so X start is not simulated");
    rst_n = 1'b0;
    #0.1;
    in_reset = 1;
    watching = 1;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 0;
    released = cycle;
    init_done = 0;

    while (!init_done && cycle - released < WatchCycles) begin
      apb_read(RegStatus, value);
      init_done = (value[0] === 1'b1);
    end
    if (!init_done) fail($sformatf("STATUS.INIT_DONE not set within %0d cycles", WatchCycles));
    $display("[%0d] STATUS.INIT_DONE %0d cycles after reset", cycle, cycle - released);
    apb_read(RegId, value);
    if (value !== IdValue) fail($sformatf("ID reads %h, expected %h", value, IdValue));

    while (cycle - released < WatchCycles) @(negedge clk);
    watching = 0;

    for (int c = 0; c < Cores; c++) begin
      $display("core %0d credits after reset: REQ read %0d, REQ write %0d, SNPRSP %0d, ACK %0d", c,
               rd_credits[c], wr_credits[c], snprsp_credits[c], ack_credits[c]);
      if (rd_credits[c] == 0 || wr_credits[c] == 0 || snprsp_credits[c] == 0 ||
          ack_credits[c] == 0) begin
        fail($sformatf("core %0d was given no credit of some kind after reset", c));
      end
    end
    $display("%0d output checks from reset on", checks);
    if (errors == 0) begin
      $display("XSTART PASSED");
      $finish;
    end
    $display("XSTART FAILED: %0d errors", errors);
    $fatal(1);
  end

endmodule
