module svl2_sram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    parameter bit InputFlops = 1'b0,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                en_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o
);

`ifdef SVL2_ASAP7
  // arrays above this size are refused as flops by the synthesis flow
  localparam longint unsigned MaxFlopBits = 4096;
  localparam bit UseMacro = (longint'(Depth) * longint'(Width) > MaxFlopBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  // asap7 single-port macros
  localparam int unsigned NumKinds = 5;
  localparam int unsigned Fakeram256x256 = 0;
  localparam int unsigned Fakeram2048x39 = 1;
  localparam int unsigned Fakeram256x34 = 2;
  localparam int unsigned Fakeram256x32 = 3;
  localparam int unsigned Fakeram128x64 = 4;
  localparam int unsigned KindDepth[NumKinds] = '{256, 2048, 256, 256, 128};
  localparam int unsigned KindWidth[NumKinds] = '{256, 39, 34, 32, 64};
  localparam longint unsigned KindSizeXNm[NumKinds] = '{33250, 20330, 8930, 8360, 16720};
  localparam longint unsigned KindSizeYNm[NumKinds] = '{84000, 166600, 42000, 42000, 21600};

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

    logic [TileAddrBits-1:0] tile_addr;
    logic [  SelectBits-1:0] tile_select;
    logic [  SelectBits-1:0] read_select_q;
    logic [ PaddedWidth-1:0] wdata_padded;
    logic [ PaddedWidth-1:0] tile_rdata    [DepthTiles];
    logic                    ram_read;
    logic [  SelectBits-1:0] ram_select;

    assign tile_addr = TileAddrBits'(addr_i);
    assign wdata_padded = PaddedWidth'(wdata_i);

    if (DepthTiles > 1) begin : gen_select
      assign tile_select = SelectBits'(addr_i >> TileAddrBits);
    end else begin : gen_single
      assign tile_select = '0;
    end

    // with input flops the ram works one cycle after its inputs, and every macro pin comes
    // straight from a flop. Address, write enable and data have one copy per column, the enable
    // one per macro, and keep stops synthesis from merging the copies back into one flop. The
    // enable flops hold the inverted value, because the platform's resettable flop has only a
    // QN output, which then drives the pin without an inverter.
    logic [ DepthTiles-1:0][  WidthTiles-1:0] macro_enable;
    logic [ WidthTiles-1:0]                   macro_write;
    logic [ WidthTiles-1:0][TileAddrBits-1:0] macro_addr;
    logic [PaddedWidth-1:0]                   macro_wdata;

    if (InputFlops) begin : gen_pins
      logic                  read_q;
      logic [SelectBits-1:0] select_q;

      for (genvar column = 0; column < WidthTiles; column++) begin : gen_column
        localparam int unsigned Low = column * TileWidth;

        logic                    no_write_q;
        logic [TileAddrBits-1:0] addr_q;
        logic [   TileWidth-1:0] wdata_q;

        (* keep *)
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            no_write_q <= 1'b1;
          end else begin
            no_write_q <= !(en_i && we_i);
          end
        end

        (* keep *)
        always_ff @(posedge clk_i) begin
          addr_q  <= tile_addr;
          wdata_q <= wdata_padded[Low+:TileWidth];
        end

        assign macro_write[column] = !no_write_q;
        assign macro_addr[column] = addr_q;
        assign macro_wdata[Low+:TileWidth] = wdata_q;

        for (genvar row = 0; row < DepthTiles; row++) begin : gen_row
          logic idle_q;

          (* keep *)
          always_ff @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              idle_q <= 1'b1;
            end else begin
              idle_q <= !(en_i && (tile_select == SelectBits'(row)));
            end
          end

          assign macro_enable[row][column] = !idle_q;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_q   <= 1'b0;
          select_q <= '0;
        end else begin
          read_q   <= en_i && !we_i;
          select_q <= tile_select;
        end
      end

      assign ram_read   = read_q;
      assign ram_select = select_q;
    end else begin : gen_no_pins
      for (genvar column = 0; column < WidthTiles; column++) begin : gen_column
        assign macro_write[column] = we_i;
        assign macro_addr[column]  = tile_addr;
        for (genvar row = 0; row < DepthTiles; row++) begin : gen_row
          assign macro_enable[row][column] = en_i && (tile_select == SelectBits'(row));
        end
      end
      assign macro_wdata = wdata_padded;
      assign ram_read    = en_i && !we_i;
      assign ram_select  = tile_select;
    end

    // depth mux select, held from the read to the data
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_select_q <= '0;
      end else if (ram_read) begin
        read_select_q <= ram_select;
      end
    end

    assign rdata_o = tile_rdata[read_select_q][Width-1:0];

    for (genvar row = 0; row < DepthTiles; row++) begin : gen_row
      for (genvar column = 0; column < WidthTiles; column++) begin : gen_column
        localparam int unsigned Low = column * TileWidth;

        if (Kind == Fakeram256x256) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (macro_enable[row][column]),
              .we_in  (macro_write[column]),
              .addr_in(macro_addr[column]),
              .wd_in  (macro_wdata[Low+:TileWidth]),
              .rd_out (tile_rdata[row][Low+:TileWidth])
          );
        end else if (Kind == Fakeram2048x39) begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (macro_enable[row][column]),
              .we_in  (macro_write[column]),
              .addr_in(macro_addr[column]),
              .wd_in  (macro_wdata[Low+:TileWidth]),
              .rd_out (tile_rdata[row][Low+:TileWidth])
          );
        end else if (Kind == Fakeram256x34) begin : gen_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (macro_enable[row][column]),
              .we_in  (macro_write[column]),
              .addr_in(macro_addr[column]),
              .wd_in  (macro_wdata[Low+:TileWidth]),
              .rd_out (tile_rdata[row][Low+:TileWidth])
          );
        end else if (Kind == Fakeram256x32) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (macro_enable[row][column]),
              .we_in  (macro_write[column]),
              .addr_in(macro_addr[column]),
              .wd_in  (macro_wdata[Low+:TileWidth]),
              .rd_out (tile_rdata[row][Low+:TileWidth])
          );
        end else if (Kind == Fakeram128x64) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (macro_enable[row][column]),
              .we_in  (macro_write[column]),
              .addr_in(macro_addr[column]),
              .wd_in  (macro_wdata[Low+:TileWidth]),
              .rd_out (tile_rdata[row][Low+:TileWidth])
          );
        end
      end
    end

  end else begin : gen_model
    // storage is payload only; testbenches reach it as gen_model.mem_q to inject bit errors
    logic [   Width-1:0] mem_q      [Depth];
    logic [   Width-1:0] rdata_q;
    logic                ram_enable;
    logic                ram_write;
    logic [AddrBits-1:0] ram_addr;
    logic [   Width-1:0] ram_wdata;

    if (InputFlops) begin : gen_pins
      logic                pin_enable_q;
      logic                pin_write_q;
      logic [AddrBits-1:0] pin_addr_q;
      logic [   Width-1:0] pin_wdata_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          pin_enable_q <= 1'b0;
          pin_write_q  <= 1'b0;
        end else begin
          pin_enable_q <= en_i;
          pin_write_q  <= en_i && we_i;
        end
      end

      always_ff @(posedge clk_i) begin
        pin_addr_q  <= addr_i;
        pin_wdata_q <= wdata_i;
      end

      assign ram_enable = pin_enable_q;
      assign ram_write  = pin_write_q;
      assign ram_addr   = pin_addr_q;
      assign ram_wdata  = pin_wdata_q;
    end else begin : gen_no_pins
      assign ram_enable = en_i;
      assign ram_write  = we_i;
      assign ram_addr   = addr_i;
      assign ram_wdata  = wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (ram_enable && ram_write) begin
        mem_q[ram_addr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ram_enable && !ram_write) begin
        rdata_q <= mem_q[ram_addr];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  addr_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i |-> (longint'(addr_i) < longint'(Depth)));
`endif

endmodule
