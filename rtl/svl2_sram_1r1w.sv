module svl2_sram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    // every input is registered before the array, so an access takes effect a cycle later
    parameter bit PinFlops = 1'b0,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                rd_en_i,
    input  logic [AddrBits-1:0] rd_addr_i,
    output logic [   Width-1:0] rd_data_o,
    input  logic                wr_en_i,
    input  logic [AddrBits-1:0] wr_addr_i,
    input  logic [   Width-1:0] wr_data_i
);

`ifdef SVL2_ASAP7
  // arrays above this size are refused as flops by the synthesis flow
  localparam longint unsigned MaxFlopBits = 4096;
  localparam bit UseMacro = (longint'(Depth) * longint'(Width) > MaxFlopBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  // asap7 register file macros, one read and one write port each
  localparam int unsigned NumKinds = 3;
  localparam int unsigned Regfile128x64 = 0;
  localparam int unsigned Regfile64x64 = 1;
  localparam int unsigned Regfile32x46 = 2;
  localparam int unsigned KindDepth[NumKinds] = '{128, 64, 32};
  localparam int unsigned KindWidth[NumKinds] = '{64, 64, 46};
  localparam longint unsigned KindSizeXNm[NumKinds] = '{8360, 8360, 6080};
  localparam longint unsigned KindSizeYNm[NumKinds] = '{33600, 28000, 16800};

  // tile cost is the footprint with its 2 um placement halo, plus a fixed 200 um2 per tile that
  // stands for the depth mux and routing, so that a few large macros beat many narrow ones
  localparam longint unsigned HaloNm = 4000;
  localparam longint unsigned TileAllowanceNm2 = 200_000_000;

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic longint unsigned tiling_cost(int unsigned depth, int unsigned width,
                                                  longint unsigned size_x, longint unsigned size_y);
    longint unsigned tiles;
    tiles = longint'(ceil_div(Depth, depth)) * longint'(ceil_div(Width, width));
    return tiles * ((size_x + HaloNm) * (size_y + HaloNm) + TileAllowanceNm2);
  endfunction

  function automatic int unsigned pick_kind();
    int unsigned best;
    longint unsigned best_cost;
    best = 0;
    best_cost = tiling_cost(KindDepth[0], KindWidth[0], KindSizeXNm[0], KindSizeYNm[0]);
    for (int unsigned kind = 1; kind < NumKinds; kind++) begin
      if (tiling_cost(
              KindDepth[kind], KindWidth[kind], KindSizeXNm[kind], KindSizeYNm[kind]
          ) < best_cost) begin
        best = kind;
        best_cost =
            tiling_cost(KindDepth[kind], KindWidth[kind], KindSizeXNm[kind], KindSizeYNm[kind]);
      end
    end
    return best;
  endfunction

  if (UseMacro) begin : gen_macro
    localparam int unsigned Kind = pick_kind();
    localparam int unsigned TileDepth = KindDepth[Kind];
    localparam int unsigned TileWidth = KindWidth[Kind];
    localparam int unsigned TileAddrBits = $clog2(TileDepth);
    localparam int unsigned DepthTiles = ceil_div(Depth, TileDepth);
    localparam int unsigned WidthTiles = ceil_div(Width, TileWidth);
    localparam int unsigned PaddedWidth = WidthTiles * TileWidth;
    localparam int unsigned SelectBits = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;

    logic [TileAddrBits-1:0] tile_rd_addr;
    logic [TileAddrBits-1:0] tile_wr_addr;
    logic [  SelectBits-1:0] rd_select;
    logic [  SelectBits-1:0] wr_select;
    logic [  SelectBits-1:0] rd_select_q;
    logic [ PaddedWidth-1:0] wr_data_padded;
    logic [ PaddedWidth-1:0] tile_rd_data   [DepthTiles];
    logic [  DepthTiles-1:0] rows_rd_enable;
    logic [  DepthTiles-1:0] rows_wr_enable;

    assign tile_rd_addr   = TileAddrBits'(rd_addr_i);
    assign tile_wr_addr   = TileAddrBits'(wr_addr_i);
    assign wr_data_padded = PaddedWidth'(wr_data_i);

    if (DepthTiles > 1) begin : gen_select
      assign rd_select = SelectBits'(rd_addr_i >> TileAddrBits);
      assign wr_select = SelectBits'(wr_addr_i >> TileAddrBits);
    end else begin : gen_single
      assign rd_select = '0;
      assign wr_select = '0;
    end

    for (genvar row = 0; row < DepthTiles; row++) begin : gen_row_enable
      logic row_rd_enable;
      logic row_wr_enable;
      assign row_rd_enable = rd_en_i && (rd_select == SelectBits'(row));
      assign row_wr_enable = wr_en_i && (wr_select == SelectBits'(row));
      assign rows_rd_enable[row] = row_rd_enable;
      assign rows_wr_enable[row] = row_wr_enable;
    end

    // macro pins by column
    logic [  DepthTiles-1:0] pin_rd_enable[WidthTiles];
    logic [  DepthTiles-1:0] pin_wr_enable[WidthTiles];
    logic [TileAddrBits-1:0] pin_rd_addr  [WidthTiles];
    logic [TileAddrBits-1:0] pin_wr_addr  [WidthTiles];
    logic [ PaddedWidth-1:0] pin_wr_data;
    logic                    read_fire;
    logic [  SelectBits-1:0] read_select;

    if (PinFlops) begin : gen_pin_flops
      logic                  rd_en_q;
      logic [SelectBits-1:0] rd_select_pin_q;

      // One copy of the address and enables per column, so that each flop drives the macros of
      // one column only, and the keep attribute stops synthesis from merging the copies. The
      // enable flops hold the inverted value, because the platform's resettable flop has only a
      // QN output, which then drives the pin without an inverter.
      for (genvar column = 0; column < WidthTiles; column++) begin : gen_column
        localparam int unsigned Low = column * TileWidth;
        localparam int unsigned High = (Low + TileWidth < Width) ? Low + TileWidth : Width;

        logic [DepthTiles-1:0] rd_idle_q;
        logic [DepthTiles-1:0] wr_idle_q;

        (* keep *)
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            rd_idle_q <= '1;
            wr_idle_q <= '1;
          end else begin
            rd_idle_q <= ~rows_rd_enable;
            wr_idle_q <= ~rows_wr_enable;
          end
        end

        assign pin_rd_enable[column] = ~rd_idle_q;
        assign pin_wr_enable[column] = ~wr_idle_q;

        logic [TileAddrBits-1:0] rd_addr_q;
        logic [TileAddrBits-1:0] wr_addr_q;

        (* keep *)
        always_ff @(posedge clk_i) begin
          rd_addr_q <= tile_rd_addr;
          wr_addr_q <= tile_wr_addr;
        end

        assign pin_rd_addr[column] = rd_addr_q;
        assign pin_wr_addr[column] = wr_addr_q;

        always_ff @(posedge clk_i) begin
          pin_wr_data[High-1:Low] <= wr_data_i[High-1:Low];
        end

        // padding bits of the last column
        if (High < Low + TileWidth) begin : gen_pad
          assign pin_wr_data[Low+TileWidth-1:High] = '0;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_en_q <= 1'b0;
          rd_select_pin_q <= '0;
        end else begin
          rd_en_q <= rd_en_i;
          rd_select_pin_q <= rd_select;
        end
      end

      assign read_fire   = rd_en_q;
      assign read_select = rd_select_pin_q;
    end else begin : gen_pin_direct
      for (genvar column = 0; column < WidthTiles; column++) begin : gen_column
        assign pin_rd_enable[column] = rows_rd_enable;
        assign pin_wr_enable[column] = rows_wr_enable;
        assign pin_rd_addr[column]   = tile_rd_addr;
        assign pin_wr_addr[column]   = tile_wr_addr;
      end
      assign pin_wr_data = wr_data_padded;
      assign read_fire   = rd_en_i;
      assign read_select = rd_select;
    end

    // depth mux select, held from the read to the data
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_select_q <= '0;
      end else if (read_fire) begin
        rd_select_q <= read_select;
      end
    end

    assign rd_data_o = tile_rd_data[rd_select_q][Width-1:0];

    for (genvar row = 0; row < DepthTiles; row++) begin : gen_row
      for (genvar column = 0; column < WidthTiles; column++) begin : gen_column
        localparam int unsigned Low = column * TileWidth;

        if (Kind == Regfile128x64) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (pin_rd_enable[column][row]),
              .raddr_in (pin_rd_addr[column]),
              .rdata_out(tile_rd_data[row][Low+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (pin_wr_enable[column][row]),
              .waddr_in (pin_wr_addr[column]),
              .wdata_in (pin_wr_data[Low+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}})
          );
        end else if (Kind == Regfile64x64) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (pin_rd_enable[column][row]),
              .raddr_in (pin_rd_addr[column]),
              .rdata_out(tile_rd_data[row][Low+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (pin_wr_enable[column][row]),
              .waddr_in (pin_wr_addr[column]),
              .wdata_in (pin_wr_data[Low+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}})
          );
        end else if (Kind == Regfile32x46) begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (pin_rd_enable[column][row]),
              .raddr_in (pin_rd_addr[column]),
              .rdata_out(tile_rd_data[row][Low+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (pin_wr_enable[column][row]),
              .waddr_in (pin_wr_addr[column]),
              .wdata_in (pin_wr_data[Low+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}})
          );
        end
      end
    end

  end else begin : gen_model
    // a read and a write of one address in one cycle return the old data;
    // testbenches reach the storage as gen_model.mem_q
    logic [   Width-1:0] mem_q       [Depth];
    logic [   Width-1:0] rd_data_q;
    logic                pin_rd_en;
    logic [AddrBits-1:0] pin_rd_addr;
    logic                pin_wr_en;
    logic [AddrBits-1:0] pin_wr_addr;
    logic [   Width-1:0] pin_wr_data;

    if (PinFlops) begin : gen_pin_flops
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          pin_rd_en <= 1'b0;
          pin_wr_en <= 1'b0;
        end else begin
          pin_rd_en <= rd_en_i;
          pin_wr_en <= wr_en_i;
        end
      end

      always_ff @(posedge clk_i) begin
        pin_rd_addr <= rd_addr_i;
        pin_wr_addr <= wr_addr_i;
        pin_wr_data <= wr_data_i;
      end
    end else begin : gen_pin_direct
      assign pin_rd_en   = rd_en_i;
      assign pin_rd_addr = rd_addr_i;
      assign pin_wr_en   = wr_en_i;
      assign pin_wr_addr = wr_addr_i;
      assign pin_wr_data = wr_data_i;
    end

    always_ff @(posedge clk_i) begin
      if (pin_wr_en) begin
        mem_q[pin_wr_addr] <= pin_wr_data;
      end
    end

    always_ff @(posedge clk_i) begin
      if (pin_rd_en) begin
        rd_data_q <= mem_q[pin_rd_addr];
      end
    end

    assign rd_data_o = rd_data_q;
  end

`ifndef SYNTHESIS
  rd_addr_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> (longint'(rd_addr_i) < longint'(Depth)));
  wr_addr_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> (longint'(wr_addr_i) < longint'(Depth)));
`endif

endmodule
