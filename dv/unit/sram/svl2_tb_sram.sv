module svl2_tb_sram;

  // single-port cases: data arrays of the full, pnr, small and formal builds, partial last
  // tiles, the narrow macro kinds and flops, then three with input flops, which take one
  // cycle more from the inputs to the data
  localparam int SpCases = 12;
  localparam int unsigned SpDepth[SpCases] = '{
      8192,
      1024,
      600,
      300,
      16,
      200,
      256,
      4,
      7,
      8192,
      300,
      7
  };
  localparam int unsigned SpWidth[SpCases] = '{
      576,
      576,
      576,
      64,
      576,
      34,
      32,
      576,
      33,
      576,
      64,
      33
  };
  // address stride at which the stimulus makes aliases, the expected macro depth
  localparam int unsigned SpStride[SpCases] = '{
      2048,
      256,
      256,
      128,
      128,
      256,
      256,
      4,
      7,
      2048,
      128,
      7
  };
  localparam bit SpInputFlops[SpCases] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1};

  // expected asap7 tiling; kind follows the order of the wrapper's macro list, -1 is flops
  localparam int SpKind[SpCases] = '{1, 0, 0, 4, 4, 2, 3, -1, -1, 1, 4, -1};
  localparam int SpDepthTiles[SpCases] = '{4, 4, 3, 3, 1, 1, 1, 0, 0, 4, 3, 0};
  localparam int SpWidthTiles[SpCases] = '{15, 3, 3, 1, 9, 1, 1, 0, 0, 15, 1, 0};

  // 1r1w cases: tag arrays of the full and pnr builds, a partial last tile, the two smaller
  // register file kinds and the flop arrays of the small and formal builds, then the tag arrays
  // and a flop array again with their pins registered
  localparam int TwoPortCases = 10;
  localparam int unsigned TwoPortDepth[TwoPortCases] = '{
      512, 128, 300, 64, 32, 4, 2, 512, 128, 4
  };
  localparam int unsigned TwoPortWidth[TwoPortCases] = '{
      559, 295, 100, 100, 138, 167, 61, 559, 295, 167
  };
  localparam int unsigned TwoPortStride[TwoPortCases] = '{
      128, 128, 128, 64, 32, 4, 2, 128, 128, 4
  };
  localparam bit TwoPortPins[TwoPortCases] = '{0, 0, 0, 0, 0, 0, 0, 1, 1, 1};

  localparam int TwoPortKind[TwoPortCases] = '{0, 0, 0, 1, 2, -1, -1, 0, 0, -1};
  localparam int TwoPortDepthTiles[TwoPortCases] = '{4, 1, 3, 1, 1, 0, 0, 4, 1, 0};
  localparam int TwoPortWidthTiles[TwoPortCases] = '{9, 5, 2, 2, 3, 0, 0, 9, 5, 0};

  // stimulus mix in percent
  localparam int unsigned SpWritePercent = 45;
  localparam int unsigned SpReadPercent = 45;
  localparam int unsigned ReadPercent = 70;
  localparam int unsigned WritePercent = 60;
  localparam int unsigned SameAddressPercent = 25;
  localparam int unsigned HotPercent = 60;
  localparam int unsigned EdgePercent = 15;
  localparam int HotOffsets = 4;

  // minimum checked reads that make a run count
  localparam int MinChecks = 200;
  localparam int MinStrideChecks = 10;
  localparam int MinCollisions = 10;
  localparam int MaxReports = 5;

`ifdef SVL2_ASAP7
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif

  logic clk;
  logic rst_n;
  logic traffic;
  int   cycle = 0;
  event finish_run;
  int   sp_failures      [     SpCases];
  int   two_port_failures[TwoPortCases];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // single-port instances
  for (genvar index = 0; index < SpCases; index++) begin : gen_sp
    localparam int unsigned Depth = SpDepth[index];
    localparam int unsigned Width = SpWidth[index];
    localparam int unsigned Stride = SpStride[index];
    localparam bit Flops = SpInputFlops[index];
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1;
    localparam int unsigned Strides = (Depth + Stride - 1) / Stride;
    localparam int unsigned Span = (Stride < Depth) ? Stride : Depth;
    localparam int unsigned LastSpan = Depth - (Strides - 1) * Stride;
    localparam int unsigned Chunks = (Width + 31) / 32;

    logic                en;
    logic                we;
    logic [AddrBits-1:0] addr;
    logic [   Width-1:0] wdata;
    logic [   Width-1:0] rdata;

    svl2_sram_sp #(
        .Depth     (Depth),
        .Width     (Width),
        .InputFlops(Flops)
    ) u_ram (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .en_i   (en),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    // reference array
    logic        [Width-1:0] expected_mem         [     Depth];
    bit                      known                [     Depth];
    int unsigned             hot_offset           [HotOffsets];
    bit                      hot_ready;
    bit                      fresh;
    bit                      have_write;
    int unsigned             last_write;
    bit                      check_pending;
    int unsigned             check_address;
    logic        [Width-1:0] check_data;
    bit                      prior_pending;
    int unsigned             prior_address;
    logic        [Width-1:0] prior_data;
    // with input flops a read is checked a cycle later, and a write driven just before a reset
    // is lost with the flops
    bit                      staged_pending;
    int unsigned             staged_address;
    logic        [Width-1:0] staged_data;
    bit                      staged_write;
    int unsigned             staged_write_address;
    bit                      staged_write_known;
    logic        [Width-1:0] staged_write_old;
    bit                      staged_have_write;
    int unsigned             staged_last_write;
    bit                      was_in_reset;
    int                      checks;
    int                      stride_checks        [   Strides];
    int                      post_reset_checks;
    int                      errors;

    function automatic logic [Width-1:0] random_data();
      logic [Chunks*32-1:0] value;
      for (int chunk = 0; chunk < Chunks; chunk++) value[chunk*32+:32] = $urandom();
      return value[Width-1:0];
    endfunction

    // aliases of a few offsets across every stride, the ends of each stride, or anywhere
    function automatic int unsigned pick_address();
      int unsigned choice;
      int unsigned stride;
      int unsigned address;
      choice = $urandom_range(99);
      stride = $urandom_range(Strides - 1);
      if (choice < HotPercent) begin
        address = stride * Stride + hot_offset[$urandom_range(HotOffsets-1)];
        if (address >= Depth) address = address - Stride;
      end else if (choice < HotPercent + EdgePercent) begin
        choice = $urandom_range(3);
        case (choice)
          0: address = stride * Stride;
          1: address = stride * Stride + Stride - 1;
          2: address = 0;
          default: address = Depth - 1;
        endcase
        if (address >= Depth) address = Depth - 1;
      end else begin
        address = $urandom_range(Depth - 1);
      end
      return address;
    endfunction

    initial begin
      hot_ready = 1'b0;
      fresh = 1'b1;
      have_write = 1'b0;
      check_pending = 1'b0;
      staged_pending = 1'b0;
      staged_write = 1'b0;
      was_in_reset = 1'b1;
      checks = 0;
      post_reset_checks = 0;
      errors = 0;
      en = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      for (int entry = 0; entry < Depth; entry++) known[entry] = 1'b0;
      for (int entry = 0; entry < Strides; entry++) stride_checks[entry] = 0;
    end

    always @(negedge clk) begin
      int unsigned address;
      int unsigned choice;

      // the read of the last cycle is checked once this cycle's access is driven, because its
      // data must not depend on the inputs of the cycle that uses it
      if (Flops) begin
        prior_pending  = staged_pending;
        prior_address  = staged_address;
        prior_data     = staged_data;
        staged_pending = check_pending;
        staged_address = check_address;
        staged_data    = check_data;
        if (!rst_n && !was_in_reset && staged_write) begin
          known[staged_write_address] = staged_write_known;
          expected_mem[staged_write_address] = staged_write_old;
          have_write = staged_have_write;
          last_write = staged_last_write;
        end
      end else begin
        prior_pending = check_pending;
        prior_address = check_address;
        prior_data = check_data;
      end
      was_in_reset = !rst_n;
      check_pending = 1'b0;
      staged_write = 1'b0;

      // next access; write enable and data are left random when they must be ignored
      en = 1'b0;
      we = 1'($urandom());
      wdata = random_data();
      if (!rst_n) begin
        fresh = 1'b1;
      end else if (traffic) begin
        if (!hot_ready) begin
          // the first two offsets also exist in a partial last stride
          for (int slot = 0; slot < HotOffsets; slot++) begin
            hot_offset[slot] = $urandom_range(((slot < 2) ? LastSpan : Span) - 1);
          end
          hot_ready = 1'b1;
        end
        choice  = $urandom_range(99);
        address = pick_address();

        // the first cycle after a reset reads back the last write when there is one
        if (fresh && have_write) begin
          choice  = SpWritePercent;
          address = last_write;
          post_reset_checks++;
        end
        fresh = 1'b0;

        addr  = AddrBits'(address);
        if (choice < SpWritePercent) begin
          en = 1'b1;
          we = 1'b1;
          staged_write = 1'b1;
          staged_write_address = address;
          staged_write_known = known[address];
          staged_write_old = expected_mem[address];
          staged_have_write = have_write;
          staged_last_write = last_write;
          expected_mem[address] = wdata;
          known[address] = 1'b1;
          have_write = 1'b1;
          last_write = address;
        end else if (choice < SpWritePercent + SpReadPercent) begin
          en = 1'b1;
          we = 1'b0;
          if (known[address]) begin
            check_pending = 1'b1;
            check_address = address;
            check_data = expected_mem[address];
          end
        end
      end

      // data of the read one cycle back; a reset in between voids it
      #1;
      if (prior_pending && rst_n) begin
        checks++;
        stride_checks[prior_address/Stride]++;
        if (rdata !== prior_data) begin
          errors++;
          if (errors <= MaxReports) begin
            $display("ERROR sp %0dx%0d cycle %0d address %0d: read %h, expected %h", Depth, Width,
                     cycle, prior_address, rdata, prior_data);
          end
        end
      end
    end

    // result of the case
    function automatic int finish_case();
      int failures;
      failures = errors;
      if (checks < MinChecks) begin
        $display("ERROR sp %0dx%0d: %0d reads checked, fewer than %0d", Depth, Width, checks,
                 MinChecks);
        failures++;
      end
      for (int stride = 0; stride < Strides; stride++) begin
        if (stride_checks[stride] < MinStrideChecks) begin
          $display("ERROR sp %0dx%0d: %0d reads checked at addresses %0d to %0d", Depth, Width,
                   stride_checks[stride], stride * Stride, stride * Stride + Stride - 1);
          failures++;
        end
      end
      if (post_reset_checks < 1) begin
        $display("ERROR sp %0dx%0d: no read in the first cycle after a reset", Depth, Width);
        failures++;
      end
      if (int'(u_ram.UseMacro) != int'(MacroBuild && (SpKind[index] >= 0))) begin
        $display("ERROR sp %0dx%0d: macro use %0d, expected %0d", Depth, Width, u_ram.UseMacro,
                 MacroBuild && (SpKind[index] >= 0));
        failures++;
      end
      $display("sp %0dx%0d: %0d reads checked, %0d errors", Depth, Width, checks, errors);
      return failures;
    endfunction

    // the stimulus strides assume this tiling, so a change of it must be seen
    if (MacroBuild && (SpKind[index] >= 0)) begin : gen_tiling
      function automatic int check_tiling();
        if ((int'(u_ram.gen_macro.Kind) != SpKind[index]) ||
            (int'(u_ram.gen_macro.DepthTiles) != SpDepthTiles[index]) ||
            (int'(u_ram.gen_macro.WidthTiles) != SpWidthTiles[index])) begin
          $display("ERROR sp %0dx%0d: tiling kind %0d %0dx%0d, expected kind %0d %0dx%0d", Depth,
                   Width, u_ram.gen_macro.Kind, u_ram.gen_macro.DepthTiles,
                   u_ram.gen_macro.WidthTiles, SpKind[index], SpDepthTiles[index],
                   SpWidthTiles[index]);
          return 1;
        end
        return 0;
      endfunction
    end else begin : gen_tiling
      function automatic int check_tiling();
        return 0;
      endfunction
    end

    always @(finish_run) sp_failures[index] = finish_case() + gen_tiling.check_tiling();
  end

  // 1r1w instances
  for (genvar index = 0; index < TwoPortCases; index++) begin : gen_two_port
    localparam int unsigned Depth = TwoPortDepth[index];
    localparam int unsigned Width = TwoPortWidth[index];
    localparam int unsigned Stride = TwoPortStride[index];
    localparam bit Pins = TwoPortPins[index];
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1;
    localparam int unsigned Strides = (Depth + Stride - 1) / Stride;
    localparam int unsigned Span = (Stride < Depth) ? Stride : Depth;
    localparam int unsigned LastSpan = Depth - (Strides - 1) * Stride;
    localparam int unsigned Chunks = (Width + 31) / 32;

    logic                rd_en;
    logic [AddrBits-1:0] rd_addr;
    logic [   Width-1:0] rd_data;
    logic                wr_en;
    logic [AddrBits-1:0] wr_addr;
    logic [   Width-1:0] wr_data;

    svl2_sram_1r1w #(
        .Depth   (Depth),
        .Width   (Width),
        .PinFlops(Pins)
    ) u_ram (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data)
    );

    // reference array
    logic        [Width-1:0] expected_mem      [     Depth];
    bit                      known             [     Depth];
    int unsigned             hot_offset        [HotOffsets];
    bit                      hot_ready;
    bit                      fresh;
    bit                      have_write;
    int unsigned             last_write;
    bit                      check_pending;
    int unsigned             check_address;
    logic        [Width-1:0] check_data;
    bit                      prior_pending;
    int unsigned             prior_address;
    logic        [Width-1:0] prior_data;
    bit                      queued_pending;
    int unsigned             queued_address;
    logic        [Width-1:0] queued_data;
    bit                      issued_write;
    int unsigned             issued_address;
    logic        [Width-1:0] issued_data;
    bit                      older_write;
    int unsigned             older_address;
    logic        [Width-1:0] older_data;
    bit                      settled_write;
    int unsigned             settled_address;
    logic        [Width-1:0] settled_data;
    bit                      in_reset;
    int                      checks;
    int                      stride_checks     [   Strides];
    int                      collisions;
    int                      post_reset_checks;
    int                      errors;

    function automatic logic [Width-1:0] random_data();
      logic [Chunks*32-1:0] value;
      for (int chunk = 0; chunk < Chunks; chunk++) value[chunk*32+:32] = $urandom();
      return value[Width-1:0];
    endfunction

    function automatic int unsigned pick_address();
      int unsigned choice;
      int unsigned stride;
      int unsigned address;
      choice = $urandom_range(99);
      stride = $urandom_range(Strides - 1);
      if (choice < HotPercent) begin
        address = stride * Stride + hot_offset[$urandom_range(HotOffsets-1)];
        if (address >= Depth) address = address - Stride;
      end else if (choice < HotPercent + EdgePercent) begin
        choice = $urandom_range(3);
        case (choice)
          0: address = stride * Stride;
          1: address = stride * Stride + Stride - 1;
          2: address = 0;
          default: address = Depth - 1;
        endcase
        if (address >= Depth) address = Depth - 1;
      end else begin
        address = $urandom_range(Depth - 1);
      end
      return address;
    endfunction

    initial begin
      hot_ready = 1'b0;
      fresh = 1'b1;
      have_write = 1'b0;
      check_pending = 1'b0;
      queued_pending = 1'b0;
      issued_write = 1'b0;
      older_write = 1'b0;
      settled_write = 1'b0;
      in_reset = 1'b1;
      checks = 0;
      collisions = 0;
      post_reset_checks = 0;
      errors = 0;
      rd_en = 1'b0;
      wr_en = 1'b0;
      rd_addr = '0;
      wr_addr = '0;
      wr_data = '0;
      for (int entry = 0; entry < Depth; entry++) known[entry] = 1'b0;
      for (int entry = 0; entry < Strides; entry++) stride_checks[entry] = 0;
    end

    always @(negedge clk) begin
      int unsigned read_address;
      int unsigned write_address;
      bit          do_read;
      bit          do_write;

      // the read of the last cycle is checked once this cycle's access is driven, because its
      // data must not depend on the inputs of the cycle that uses it; with registered pins it is
      // the read of two cycles back
      if (Pins) begin
        prior_pending  = queued_pending;
        prior_address  = queued_address;
        prior_data     = queued_data;
        queued_pending = check_pending;
        queued_address = check_address;
        queued_data    = check_data;
      end else begin
        prior_pending = check_pending;
        prior_address = check_address;
        prior_data    = check_data;
      end
      check_pending = 1'b0;

      // a reset clears the registered pins, so the write of the cycle before it is lost and the
      // last write is the one of two cycles back or older
      if (older_write) begin
        settled_write   = 1'b1;
        settled_address = older_address;
        settled_data    = older_data;
      end
      if (Pins && !rst_n && !in_reset && issued_write) begin
        known[issued_address] = 1'b0;
        have_write = settled_write;
        last_write = settled_address;
        if (settled_write) begin
          expected_mem[settled_address] = settled_data;
          known[settled_address] = 1'b1;
        end
      end
      in_reset = !rst_n;
      older_write = issued_write;
      older_address = issued_address;
      older_data = issued_data;
      issued_write = 1'b0;

      // next access pair
      rd_en = 1'b0;
      wr_en = 1'b0;
      if (!rst_n) begin
        fresh = 1'b1;
      end else if (traffic) begin
        if (!hot_ready) begin
          for (int slot = 0; slot < HotOffsets; slot++) begin
            hot_offset[slot] = $urandom_range(((slot < 2) ? LastSpan : Span) - 1);
          end
          hot_ready = 1'b1;
        end
        do_read = ($urandom_range(99) < ReadPercent);
        do_write = ($urandom_range(99) < WritePercent);
        read_address = pick_address();
        write_address = pick_address();
        if (do_read && do_write && ($urandom_range(99) < SameAddressPercent)) begin
          write_address = read_address;
        end

        // the first cycle after a reset reads back the last write when there is one
        if (fresh && have_write) begin
          do_read = 1'b1;
          read_address = last_write;
          post_reset_checks++;
        end
        fresh   = 1'b0;

        // a read beside a write of its own address sees the old data
        rd_addr = AddrBits'(read_address);
        if (do_read) begin
          rd_en = 1'b1;
          if (known[read_address]) begin
            check_pending = 1'b1;
            check_address = read_address;
            check_data = expected_mem[read_address];
            if (do_write && (write_address == read_address)) collisions++;
          end
        end

        wr_addr = AddrBits'(write_address);
        wr_data = random_data();
        if (do_write) begin
          wr_en = 1'b1;
          issued_write = 1'b1;
          issued_address = write_address;
          issued_data = wr_data;
          expected_mem[write_address] = wr_data;
          known[write_address] = 1'b1;
          have_write = 1'b1;
          last_write = write_address;
        end
      end

      // data of the read one or two cycles back; a reset in between voids it
      #1;
      if (prior_pending && rst_n) begin
        checks++;
        stride_checks[prior_address/Stride]++;
        if (rd_data !== prior_data) begin
          errors++;
          if (errors <= MaxReports) begin
            $display("ERROR 1r1w %0dx%0d cycle %0d address %0d: read %h, expected %h", Depth,
                     Width, cycle, prior_address, rd_data, prior_data);
          end
        end
      end
    end

    function automatic int finish_case();
      int failures;
      failures = errors;
      if (checks < MinChecks) begin
        $display("ERROR 1r1w %0dx%0d: %0d reads checked, fewer than %0d", Depth, Width, checks,
                 MinChecks);
        failures++;
      end
      for (int stride = 0; stride < Strides; stride++) begin
        if (stride_checks[stride] < MinStrideChecks) begin
          $display("ERROR 1r1w %0dx%0d: %0d reads checked at addresses %0d to %0d", Depth, Width,
                   stride_checks[stride], stride * Stride, stride * Stride + Stride - 1);
          failures++;
        end
      end
      if (collisions < MinCollisions) begin
        $display("ERROR 1r1w %0dx%0d: %0d same-address read and write pairs checked", Depth, Width,
                 collisions);
        failures++;
      end
      if (post_reset_checks < 1) begin
        $display("ERROR 1r1w %0dx%0d: no read in the first cycle after a reset", Depth, Width);
        failures++;
      end
      if (int'(u_ram.UseMacro) != int'(MacroBuild && (TwoPortKind[index] >= 0))) begin
        $display("ERROR 1r1w %0dx%0d: macro use %0d, expected %0d", Depth, Width, u_ram.UseMacro,
                 MacroBuild && (TwoPortKind[index] >= 0));
        failures++;
      end
      $display("1r1w %0dx%0d: %0d reads checked, %0d beside a write of their address, %0d errors",
               Depth, Width, checks, collisions, errors);
      return failures;
    endfunction

    if (MacroBuild && (TwoPortKind[index] >= 0)) begin : gen_tiling
      function automatic int check_tiling();
        if ((int'(u_ram.gen_macro.Kind) != TwoPortKind[index]) ||
            (int'(u_ram.gen_macro.DepthTiles) != TwoPortDepthTiles[index]) ||
            (int'(u_ram.gen_macro.WidthTiles) != TwoPortWidthTiles[index])) begin
          $display("ERROR 1r1w %0dx%0d: tiling kind %0d %0dx%0d, expected kind %0d %0dx%0d", Depth,
                   Width, u_ram.gen_macro.Kind, u_ram.gen_macro.DepthTiles,
                   u_ram.gen_macro.WidthTiles, TwoPortKind[index], TwoPortDepthTiles[index],
                   TwoPortWidthTiles[index]);
          return 1;
        end
        return 0;
      endfunction
    end else begin : gen_tiling
      function automatic int check_tiling();
        return 0;
      endfunction
    end

    always @(finish_run) two_port_failures[index] = finish_case() + gen_tiling.check_tiling();
  end

  // sequence: reset, traffic, a reset in mid-traffic, traffic, drain
  initial begin
    int cycles;
    int failures;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 4000;
    rst_n   = 1'b0;
    traffic = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    traffic = 1'b1;
    repeat (cycles / 2) @(posedge clk);

    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (cycles - cycles / 2) @(posedge clk);

    #1 traffic = 1'b0;
    repeat (3) @(posedge clk);

    failures = 0;
    $display("svl2_tb_sram: %s, %0d cycles",
             MacroBuild ? "asap7 macro tiling" : "behavioural arrays", cycles);
    ->finish_run;
    #1;
    foreach (sp_failures[index]) failures += sp_failures[index];
    foreach (two_port_failures[index]) failures += two_port_failures[index];

    if (failures == 0) begin
      $display("PASS svl2_tb_sram");
    end else begin
      $display("FAIL svl2_tb_sram: %0d failures", failures);
    end
    $finish;
  end

endmodule
