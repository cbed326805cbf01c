function automatic void io_drive();
  s_axi_awid <= io_master.out_awid;
  s_axi_awaddr <= io_master.out_awaddr;
  s_axi_awlen <= io_master.out_awlen;
  s_axi_awsize <= io_master.out_awsize;
  s_axi_awburst <= io_master.out_awburst;
  s_axi_awlock <= io_master.out_awlock;
  s_axi_awvalid <= io_master.out_awvalid;
  s_axi_wdata <= io_master.out_wdata;
  s_axi_wstrb <= io_master.out_wstrb;
  s_axi_wlast <= io_master.out_wlast;
  s_axi_wvalid <= io_master.out_wvalid;
  s_axi_bready <= io_master.out_bready;
  s_axi_arid <= io_master.out_arid;
  s_axi_araddr <= io_master.out_araddr;
  s_axi_arlen <= io_master.out_arlen;
  s_axi_arsize <= io_master.out_arsize;
  s_axi_arburst <= io_master.out_arburst;
  s_axi_arlock <= io_master.out_arlock;
  s_axi_arvalid <= io_master.out_arvalid;
  s_axi_rready <= io_master.out_rready;
endfunction

// the io master is reset with the block, and the slave shows nothing while reset is low
function automatic void io_reset();
  if (s_axi_awready || s_axi_wready || s_axi_arready || s_axi_bvalid || s_axi_rvalid) begin
    model.fail("io slave ready or valid during reset");
  end
  io_master.now = cycle;
  io_master.reset();
  io_model.reset();
  io_drive();
endfunction

function automatic void io_tick();
  io_model.poll();
  io_master.in_awready = s_axi_awready;
  io_master.in_wready = s_axi_wready;
  io_master.in_bid = s_axi_bid;
  io_master.in_bresp = s_axi_bresp;
  io_master.in_bvalid = s_axi_bvalid;
  io_master.in_arready = s_axi_arready;
  io_master.in_rid = s_axi_rid;
  io_master.in_rdata = s_axi_rdata;
  io_master.in_rresp = s_axi_rresp;
  io_master.in_rlast = s_axi_rlast;
  io_master.in_rvalid = s_axi_rvalid;
  io_master.tick(cycle);
  io_drive();
endfunction

function automatic bit io_active();
  return s_axi_awvalid || s_axi_wvalid || s_axi_arvalid || s_axi_rvalid || s_axi_bvalid;
endfunction

function automatic void io_configure();
  int bp = arg_int("io_bp", 0);
  io_master.addr_gap_pct = bp / 2;
  io_master.w_gap_pct = bp / 2;
  io_master.rready_pct = 100 - bp;
  io_master.bready_pct = 100 - bp;
  io_master.max_reads = arg_int("io_reads", 8);
  io_master.max_writes = arg_int("io_writes", 8);
  io_master.timeout = arg_int("io_timeout", 20000);
  io_master.w_before_aw = arg_int("io_w_first", 1) != 0;
endfunction

// the io bridge's own RETRYs never reach a port, so its partition may count more than the cores'
function automatic bit io_retries_hidden(int part, logic [31:0] value);
  return io_master.bursts_taken != 0 && part == int'(io_model.part) &&
      value > 32'(model.retry_count[part]);
endfunction
