module svl2_csr
  import svl2_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // apb
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [11:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    output logic        apb_pready_o,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pslverr_o,

    // configuration out
    output logic     [NumParts-1:0][15:0] part_ways_o,
    output part_id_t [ Cfg.cores:0]       port_part_o,
    output logic     [ Cfg.cores:0][ 3:0] port_weight_o,
    output logic                          failed_wr_clear_o,
    output logic     [NumParts-1:0][ 7:0] part_mshr_min_o,
    output logic     [NumParts-1:0][ 7:0] part_mshr_max_o,
    output logic                          part_mshr_wr_o,
    output logic     [NumParts-1:0][ 8:0] part_bw_tokens_o,
    output logic     [NumParts-1:0][15:0] part_bw_burst_o,

    // status in
    input logic                                           init_done_i,
    input logic       [Cfg.banks-1:0][NumParts-1:0][15:0] part_occ_i,
    input logic       [Cfg.banks-1:0]                     miss_valid_i,
    input part_id_t   [Cfg.banks-1:0]                     miss_part_i,
    input logic       [Cfg.banks-1:0]                     retry_valid_i,
    input part_id_t   [Cfg.banks-1:0]                     retry_part_i,
    input logic       [Cfg.banks-1:0]                     corr_err_i,
    input logic       [Cfg.banks-1:0]                     scrub_drop_i,
    input logic       [Cfg.banks-1:0]                     data_err_valid_i,
    input line_addr_t [Cfg.banks-1:0]                     data_err_line_i,
    input logic                                           mem_err_valid_i,
    input err_type_e                                      mem_err_type_i,
    input line_addr_t                                     mem_err_line_i,
    input logic       [ NumParts-1:0]                     bw_stall_i,

    // maintenance
    output logic            cmo_cmd_valid_o,
    output cmo_op_e         cmo_op_o,
    output cmo_by_e         cmo_by_o,
    output part_id_t        cmo_part_o,
    output logic     [31:0] cmo_addr_lo_o,
    output logic     [ 7:0] cmo_addr_hi_o,
    output logic            cmo_clear_done_o,
    output logic            cmo_clear_error_o,
    input  logic            cmo_busy_i,
    input  logic            cmo_done_i,
    input  logic            cmo_error_i,
    input  logic            cmo_err_event_i,

    // error injection
    output svl2_ecc_inject_t [Cfg.banks-1:0] ecc_inject_o,
    input  logic             [Cfg.banks-1:0] ecc_inject_done_i,

    output logic irq_o
);

  // register offsets
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrConfig = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrIrqEnable = 12'h010;
  localparam logic [11:0] AddrErrStatus = 12'h014;
  localparam logic [11:0] AddrErrAddrLo = 12'h018;
  localparam logic [11:0] AddrErrAddrHi = 12'h01c;
  localparam logic [11:0] AddrEccCorrCount = 12'h020;
  localparam logic [11:0] AddrFailedWrClear = 12'h024;
  localparam logic [11:0] AddrScrubDropCount = 12'h028;
  localparam logic [11:0] AddrEccInject = 12'h02c;
  localparam logic [11:0] AddrCmoCtrl = 12'h030;
  localparam logic [11:0] AddrCmoAddrLo = 12'h034;
  localparam logic [11:0] AddrCmoAddrHi = 12'h038;
  localparam logic [11:0] AddrCmoStatus = 12'h03c;
  localparam logic [11:0] AddrPortPart = 12'h040;
  localparam logic [11:0] AddrPortWeight = 12'h060;
  localparam logic [11:0] AddrPartWays = 12'h100;
  localparam logic [11:0] AddrPartMshr = 12'h120;
  localparam logic [11:0] AddrPartBw = 12'h140;
  localparam logic [11:0] AddrPartOcc = 12'h180;
  localparam logic [11:0] AddrPartMiss = 12'h1a0;
  localparam logic [11:0] AddrPartBwStall = 12'h1c0;
  localparam logic [11:0] AddrPartRetry = 12'h1e0;

  localparam logic [31:0] IdValue = 32'h5356_4c32;
  localparam int unsigned NumPorts = Cfg.cores + 1;
  localparam int unsigned NumErrTypes = 8;
  localparam logic [15:0] AllWays = 16'((32'd1 << Cfg.ways) - 1);
  localparam int unsigned MaxTokens = 256;
  localparam logic [15:0] ResetBurst = 16'd64;

  logic access;
  logic wr_access;
  logic rd_access;
  logic [31:0] rd_data;
  logic rd_ok;
  logic wr_ok;

  logic [NumParts-1:0][15:0] part_ways_q;
  part_id_t [NumPorts-1:0] port_part_q;
  logic [NumPorts-1:0][3:0] port_weight_q;
  logic irq_enable_q;
  logic err_valid_q;
  err_type_e err_type_q;
  line_addr_t err_line_q;
  logic [NumErrTypes-1:0] err_sticky_q;
  logic [31:0] corr_count_q;
  logic [31:0] scrub_drop_count_q;
  logic [NumParts-1:0][31:0] part_miss_q;
  logic [NumParts-1:0][31:0] part_retry_q;
  logic [NumParts-1:0][31:0] part_bw_stall_q;
  logic [NumParts-1:0][7:0] part_mshr_min_q;
  logic [NumParts-1:0][7:0] part_mshr_max_q;
  logic [NumParts-1:0][8:0] part_bw_tokens_q;
  logic [NumParts-1:0][15:0] part_bw_burst_q;
  logic [NumParts-1:0][15:0] part_occ_sum;
  logic [6:0] cmo_ctrl_q;
  logic [31:0] cmo_addr_lo_q;
  logic [7:0] cmo_addr_hi_q;
  svl2_ecc_inject_t ecc_inject_q;
  logic ecc_inject_bank_q;

  // no transfer completes while the register file is in reset
  logic ready_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  function automatic logic in_block(logic [11:0] addr, logic [11:0] base, int unsigned count);
    return (addr >= base) && (addr < base + 12'(4 * count)) && (addr[1:0] == 2'b00);
  endfunction

  // a PART_MSHR write waits one cycle while its minimum-sum check is registered
  logic mshr_write;
  logic mshr_checked_q;

  assign mshr_write = apb_psel_i && apb_penable_i && apb_pwrite_i && in_block(
      apb_paddr_i, AddrPartMshr, NumParts
  );

  // a read waits one cycle, in which its data and error are registered
  logic read_phase;
  logic read_waited_q;
  logic read_capture;

  assign read_phase   = apb_psel_i && apb_penable_i && !apb_pwrite_i;
  assign read_capture = read_phase && ready_q && !read_waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_waited_q <= 1'b0;
    end else begin
      read_waited_q <= read_capture;
    end
  end

  // apb decode
  assign apb_pready_o = ready_q && !(mshr_write && !mshr_checked_q) && !read_capture;
  assign access = apb_psel_i && apb_penable_i && apb_pready_o;
  assign wr_access = access && apb_pwrite_i;
  assign rd_access = access && !apb_pwrite_i;

  logic [2:0] word_index;
  assign word_index = apb_paddr_i[4:2];

  always_comb begin
    for (int unsigned p = 0; p < NumParts; p++) begin
      part_occ_sum[p] = '0;
      for (int unsigned b = 0; b < Cfg.banks; b++) begin
        part_occ_sum[p] = part_occ_sum[p] + part_occ_i[b][p];
      end
    end
  end

  // read mux
  always_comb begin
    rd_data = '0;
    rd_ok   = 1'b1;
    unique case (1'b1)
      apb_paddr_i == AddrId: rd_data = IdValue;
      apb_paddr_i == AddrConfig: begin
        rd_data[3:0]   = 4'(Cfg.cores);
        rd_data[7:4]   = 4'(Cfg.banks);
        rd_data[15:8]  = 8'(Cfg.ways);
        rd_data[23:16] = 8'(Cfg.mshrs);
        rd_data[27:24] = 4'(idx_bits(Cfg.sets));
        rd_data[28]    = (Cfg.io_enable != 0);
      end
      apb_paddr_i == AddrStatus: rd_data[0] = init_done_i;
      apb_paddr_i == AddrIrqEnable: rd_data[0] = irq_enable_q;
      apb_paddr_i == AddrErrStatus: begin
        rd_data[2:0] = err_type_q;
        rd_data[8] = err_valid_q;
        rd_data[23:16] = err_sticky_q;
      end
      apb_paddr_i == AddrErrAddrLo: rd_data = {err_line_q[25:0], 6'b0};
      apb_paddr_i == AddrErrAddrHi: rd_data[7:0] = err_line_q[33:26];
      apb_paddr_i == AddrEccCorrCount: rd_data = corr_count_q;
      apb_paddr_i == AddrFailedWrClear: rd_data = '0;
      apb_paddr_i == AddrScrubDropCount: rd_data = scrub_drop_count_q;
      apb_paddr_i == AddrEccInject: begin
        rd_data[0] = ecc_inject_q.arm;
        rd_data[1] = ecc_inject_q.two_bits;
        rd_data[2] = ecc_inject_q.check;
        rd_data[3] = ecc_inject_bank_q;
        rd_data[6:4] = ecc_inject_q.word;
        rd_data[13:8] = ecc_inject_q.bit_index;
      end
      apb_paddr_i == AddrCmoCtrl: rd_data[6:0] = cmo_ctrl_q;
      apb_paddr_i == AddrCmoAddrLo: rd_data = cmo_addr_lo_q;
      apb_paddr_i == AddrCmoAddrHi: rd_data[7:0] = cmo_addr_hi_q;
      apb_paddr_i == AddrCmoStatus: rd_data[2:0] = {cmo_error_i, cmo_done_i, cmo_busy_i};
      in_block(apb_paddr_i, AddrPortPart, NumPorts): rd_data[2:0] = port_part_q[word_index];
      in_block(apb_paddr_i, AddrPortWeight, NumPorts): rd_data[3:0] = port_weight_q[word_index];
      in_block(apb_paddr_i, AddrPartWays, NumParts): rd_data[15:0] = part_ways_q[word_index];
      in_block(
          apb_paddr_i, AddrPartMshr, NumParts
      ):
      rd_data[15:0] = {part_mshr_max_q[word_index], part_mshr_min_q[word_index]};
      in_block(
          apb_paddr_i, AddrPartBw, NumParts
      ): begin
        rd_data[8:0]   = part_bw_tokens_q[word_index];
        rd_data[31:16] = part_bw_burst_q[word_index];
      end
      in_block(apb_paddr_i, AddrPartOcc, NumParts): rd_data[15:0] = part_occ_sum[word_index];
      in_block(apb_paddr_i, AddrPartMiss, NumParts): rd_data = part_miss_q[word_index];
      in_block(apb_paddr_i, AddrPartBwStall, NumParts): rd_data = part_bw_stall_q[word_index];
      in_block(apb_paddr_i, AddrPartRetry, NumParts): rd_data = part_retry_q[word_index];
      default: rd_ok = 1'b0;
    endcase
  end

  // mshr limits: one mshr per bank always stays outside the minimums
  logic [7:0] wr_min;
  logic [7:0] wr_max;
  logic [11:0] min_total;
  logic [11:0] min_total_q;
  logic [11:0] min_sum;
  logic mshr_check;
  logic mshr_ok_q;
  logic mshr_ok;
  logic bw_ok;

  assign wr_min = apb_pwdata_i[7:0];
  assign wr_max = apb_pwdata_i[15:8];

  // the total trails a PART_MSHR write by one cycle, which the next access phase cannot meet
  always_comb begin
    min_total = '0;
    for (int unsigned p = 0; p < NumParts; p++) begin
      min_total = min_total + 12'(part_mshr_min_q[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_total_q <= '0;
    end else begin
      min_total_q <= min_total;
    end
  end

  assign min_sum = min_total_q - 12'(part_mshr_min_q[word_index]) + 12'(wr_min);
  assign mshr_check = (wr_min <= wr_max) && (wr_max != '0) && (32'(wr_max) <= Cfg.mshrs) &&
      (32'(min_sum) <= Cfg.mshrs - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_checked_q <= 1'b0;
      mshr_ok_q <= 1'b0;
    end else begin
      mshr_checked_q <= mshr_write && !mshr_checked_q;
      mshr_ok_q <= mshr_check;
    end
  end

  assign mshr_ok = mshr_ok_q;
  assign bw_ok   = (32'(apb_pwdata_i[8:0]) <= MaxTokens) && (apb_pwdata_i[31:16] != '0);

  // an op or by value outside its enumeration is refused
  logic cmo_ctrl_ok;
  assign cmo_ctrl_ok = (apb_pwdata_i[1:0] != 2'd3) && (apb_pwdata_i[3:2] != 2'd3);

  // writable offsets and refused values
  always_comb begin
    wr_ok = 1'b0;
    unique case (1'b1)
      apb_paddr_i == AddrIrqEnable: wr_ok = 1'b1;
      apb_paddr_i == AddrErrStatus: wr_ok = 1'b1;
      apb_paddr_i == AddrEccCorrCount: wr_ok = 1'b1;
      apb_paddr_i == AddrScrubDropCount: wr_ok = 1'b1;
      apb_paddr_i == AddrEccInject: wr_ok = 1'b1;
      apb_paddr_i == AddrFailedWrClear: wr_ok = 1'b1;
      apb_paddr_i == AddrCmoCtrl: wr_ok = cmo_ctrl_ok;
      apb_paddr_i == AddrCmoAddrLo: wr_ok = 1'b1;
      apb_paddr_i == AddrCmoAddrHi: wr_ok = 1'b1;
      apb_paddr_i == AddrCmoStatus: wr_ok = 1'b1;
      in_block(apb_paddr_i, AddrPortPart, NumPorts): wr_ok = 1'b1;
      in_block(apb_paddr_i, AddrPortWeight, NumPorts): wr_ok = 1'b1;
      // a mask without an existing way would leave the partition nowhere to allocate
      in_block(apb_paddr_i, AddrPartWays, NumParts): wr_ok = (apb_pwdata_i[15:0] & AllWays) != '0;
      in_block(apb_paddr_i, AddrPartMshr, NumParts): wr_ok = mshr_ok;
      in_block(apb_paddr_i, AddrPartBw, NumParts): wr_ok = bw_ok;
      default: wr_ok = 1'b0;
    endcase
  end

  // read data and error are zero outside the cycle that ends the read
  logic [31:0] rd_data_q;
  logic        rd_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_q <= '0;
      rd_err_q  <= 1'b0;
    end else begin
      rd_data_q <= read_capture ? rd_data : '0;
      rd_err_q  <= read_capture && !rd_ok;
    end
  end

  assign apb_prdata_o = rd_data_q;
  assign apb_pslverr_o = rd_err_q || (wr_access && !wr_ok);
  assign failed_wr_clear_o = wr_access && (apb_paddr_i == AddrFailedWrClear) && apb_pwdata_i[0];
  assign part_mshr_wr_o = wr_access && wr_ok && in_block(apb_paddr_i, AddrPartMshr, NumParts);

  // configuration registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_ways_q      <= {NumParts{AllWays}};
      port_part_q      <= '0;
      port_weight_q    <= {NumPorts{4'd1}};
      irq_enable_q     <= 1'b0;
      part_mshr_min_q  <= '0;
      part_mshr_max_q  <= {NumParts{8'(Cfg.mshrs)}};
      part_bw_tokens_q <= {NumParts{9'(MaxTokens)}};
      part_bw_burst_q  <= {NumParts{ResetBurst}};
    end else if (wr_access && wr_ok) begin
      if (apb_paddr_i == AddrIrqEnable) begin
        irq_enable_q <= apb_pwdata_i[0];
      end
      if (in_block(apb_paddr_i, AddrPortPart, NumPorts)) begin
        port_part_q[word_index] <= apb_pwdata_i[2:0];
      end
      if (in_block(apb_paddr_i, AddrPortWeight, NumPorts)) begin
        port_weight_q[word_index] <= apb_pwdata_i[3:0];
      end
      if (in_block(apb_paddr_i, AddrPartWays, NumParts)) begin
        part_ways_q[word_index] <= apb_pwdata_i[15:0] & AllWays;
      end
      if (in_block(apb_paddr_i, AddrPartMshr, NumParts)) begin
        part_mshr_min_q[word_index] <= wr_min;
        part_mshr_max_q[word_index] <= wr_max;
      end
      if (in_block(apb_paddr_i, AddrPartBw, NumParts)) begin
        part_bw_tokens_q[word_index] <= apb_pwdata_i[8:0];
        part_bw_burst_q[word_index]  <= apb_pwdata_i[31:16];
      end
    end
  end

  // maintenance registers; a command written while an operation runs is ignored
  logic cmo_ctrl_wr;
  assign cmo_ctrl_wr = wr_access && cmo_ctrl_ok && (apb_paddr_i == AddrCmoCtrl);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmo_ctrl_q <= '0;
      cmo_addr_lo_q <= '0;
      cmo_addr_hi_q <= '0;
    end else if (wr_access) begin
      if (cmo_ctrl_wr && !cmo_busy_i) begin
        cmo_ctrl_q <= apb_pwdata_i[6:0];
      end
      if (apb_paddr_i == AddrCmoAddrLo) begin
        cmo_addr_lo_q <= apb_pwdata_i;
      end
      if (apb_paddr_i == AddrCmoAddrHi) begin
        cmo_addr_hi_q <= apb_pwdata_i[7:0];
      end
    end
  end

  assign cmo_cmd_valid_o = cmo_ctrl_wr;
  assign cmo_op_o = cmo_op_e'(apb_pwdata_i[1:0]);
  assign cmo_by_o = cmo_by_e'(apb_pwdata_i[3:2]);
  assign cmo_part_o = apb_pwdata_i[6:4];
  assign cmo_addr_lo_o = cmo_addr_lo_q;
  assign cmo_addr_hi_o = cmo_addr_hi_q;
  assign cmo_clear_done_o = wr_access && (apb_paddr_i == AddrCmoStatus) && apb_pwdata_i[1];
  assign cmo_clear_error_o = wr_access && (apb_paddr_i == AddrCmoStatus) && apb_pwdata_i[2];

  assign part_ways_o = part_ways_q;
  assign port_part_o = port_part_q;
  assign port_weight_o = port_weight_q;
  assign part_mshr_min_o = part_mshr_min_q;
  assign part_mshr_max_o = part_mshr_max_q;
  assign part_bw_tokens_o = part_bw_tokens_q;
  assign part_bw_burst_o = part_bw_burst_q;

  // error injection; ARM clears when the selected bank writes its data ram, unless software
  // writes the register in that cycle
  logic ecc_inject_wr;
  logic ecc_inject_done;

  assign ecc_inject_wr   = wr_access && (apb_paddr_i == AddrEccInject);
  assign ecc_inject_done = |ecc_inject_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_inject_q <= '0;
      ecc_inject_bank_q <= 1'b0;
    end else if (ecc_inject_wr) begin
      ecc_inject_q.arm <= apb_pwdata_i[0];
      ecc_inject_q.two_bits <= apb_pwdata_i[1];
      ecc_inject_q.check <= apb_pwdata_i[2];
      ecc_inject_bank_q <= apb_pwdata_i[3];
      ecc_inject_q.word <= apb_pwdata_i[6:4];
      ecc_inject_q.bit_index <= apb_pwdata_i[13:8];
    end else if (ecc_inject_done) begin
      ecc_inject_q.arm <= 1'b0;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < Cfg.banks; b++) begin
      ecc_inject_o[b] = ecc_inject_q;
      ecc_inject_o[b].arm = ecc_inject_q.arm && (32'(ecc_inject_bank_q) == b);
    end
  end

  // error capture, first error wins
  logic new_err;
  err_type_e new_err_type;
  line_addr_t new_err_line;
  logic [NumErrTypes-1:0] new_sticky;
  logic err_clear;
  logic [NumErrTypes-1:0] sticky_clear;

  always_comb begin
    new_err = 1'b0;
    new_err_type = ERR_NONE;
    new_err_line = '0;
    new_sticky = '0;
    for (int b = Cfg.banks - 1; b >= 0; b--) begin
      if (data_err_valid_i[b]) begin
        new_err = 1'b1;
        new_err_type = ERR_ECC_UNCORR;
        new_err_line = data_err_line_i[b];
        new_sticky[ERR_ECC_UNCORR] = 1'b1;
      end
    end
    if (cmo_err_event_i) begin
      new_err = 1'b1;
      new_err_type = ERR_CMO;
      new_err_line = {cmo_addr_hi_q, cmo_addr_lo_q[31:LineOffsetBits]};
      new_sticky[ERR_CMO] = 1'b1;
    end
    if (mem_err_valid_i) begin
      new_err = 1'b1;
      new_err_type = mem_err_type_i;
      new_err_line = mem_err_line_i;
      new_sticky[mem_err_type_i] = 1'b1;
    end
  end

  assign err_clear = wr_access && (apb_paddr_i == AddrErrStatus) && apb_pwdata_i[8];
  assign sticky_clear = (wr_access && (apb_paddr_i == AddrErrStatus)) ? apb_pwdata_i[23:16] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q  <= 1'b0;
      err_type_q   <= ERR_NONE;
      err_line_q   <= '0;
      err_sticky_q <= '0;
    end else begin
      if (new_err && (!err_valid_q || err_clear)) begin
        err_valid_q <= 1'b1;
        err_type_q  <= new_err_type;
        err_line_q  <= new_err_line;
      end else if (err_clear) begin
        err_valid_q <= 1'b0;
      end
      err_sticky_q <= (err_sticky_q & ~sticky_clear) | new_sticky;
    end
  end

  assign irq_o = irq_enable_q && (err_sticky_q != '0);

  // counters
  function automatic logic [31:0] sat_add(logic [31:0] value, logic [1:0] step);
    logic [32:0] sum;
    sum = {1'b0, value} + 33'(step);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // the drop pulse comes from the scrub queue's compaction logic, so it is counted a cycle late
  logic [Cfg.banks-1:0] scrub_drop_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_drop_q <= '0;
    end else begin
      scrub_drop_q <= scrub_drop_i;
    end
  end

  logic [1:0] corr_step;
  logic [1:0] drop_step;
  always_comb begin
    corr_step = '0;
    drop_step = '0;
    for (int unsigned b = 0; b < Cfg.banks; b++) begin
      corr_step = corr_step + 2'(corr_err_i[b]);
      drop_step = drop_step + 2'(scrub_drop_q[b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_count_q <= '0;
      scrub_drop_count_q <= '0;
    end else begin
      if (wr_access && apb_paddr_i == AddrEccCorrCount) begin
        corr_count_q <= '0;
      end else begin
        corr_count_q <= sat_add(corr_count_q, corr_step);
      end
      if (wr_access && apb_paddr_i == AddrScrubDropCount) begin
        scrub_drop_count_q <= '0;
      end else begin
        scrub_drop_count_q <= sat_add(scrub_drop_count_q, drop_step);
      end
    end
  end

  function automatic logic [1:0] event_count(logic [Cfg.banks-1:0] valid,
                                             part_id_t [Cfg.banks-1:0] part, part_id_t p);
    logic [1:0] count;
    count = '0;
    for (int unsigned b = 0; b < Cfg.banks; b++) begin
      count = count + 2'(valid[b] && (part[b] == p));
    end
    return count;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_miss_q <= '0;
      part_retry_q <= '0;
      part_bw_stall_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumParts; p++) begin
        part_miss_q[p] <= sat_add(
            part_miss_q[p], event_count(miss_valid_i, miss_part_i, part_id_t'(p))
        );
        part_retry_q[p] <= sat_add(
            part_retry_q[p], event_count(retry_valid_i, retry_part_i, part_id_t'(p))
        );
        part_bw_stall_q[p] <= sat_add(part_bw_stall_q[p], 2'(bw_stall_i[p]));
      end
    end
  end

`ifndef SYNTHESIS
  pready_after_reset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && !(mshr_write && !mshr_checked_q) && !read_capture |-> apb_pready_o);
  read_one_wait_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_capture |-> !apb_pready_o ##1 read_phase && apb_pready_o);
  read_ends_after_wait_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_access |-> read_waited_q);
  read_outputs_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rd_access |-> (apb_prdata_o == '0) && (apb_pslverr_o == (wr_access && !wr_ok)));
  mshr_write_one_wait_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_write && !apb_pready_o |=> mshr_write && apb_pready_o);
  penable_after_psel_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_penable_i |-> apb_psel_i);
  part_ways_nonzero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> (part_ways_q[0] != '0));
  min_sum_reserves_one_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> 32'(part_mshr_min_q[0]) + 32'(part_mshr_min_q[1]) + 32'(part_mshr_min_q[2]) +
      32'(part_mshr_min_q[3]) + 32'(part_mshr_min_q[4]) + 32'(part_mshr_min_q[5]) +
      32'(part_mshr_min_q[6]) + 32'(part_mshr_min_q[7]) <= Cfg.mshrs - 1);
  cmo_ctrl_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmo_busy_i |=> $stable(cmo_ctrl_q));
  cmo_cmd_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmo_cmd_valid_o |-> cmo_op_o inside {CMO_CLEAN, CMO_INV, CMO_CLEAN_INV} &&
      cmo_by_o inside {CMO_BY_ADDR, CMO_BY_SET_WAY, CMO_BY_ALL});
  ecc_inject_done_armed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ecc_inject_done |-> ecc_inject_q.arm && $onehot(
      ecc_inject_done_i
  ));
  irq_needs_error_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o |-> (err_sticky_q != '0));
`endif

endmodule
