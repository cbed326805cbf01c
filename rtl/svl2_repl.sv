module svl2_repl #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgFull,
    localparam int unsigned WayBits = svl2_pkg::idx_bits(Cfg.ways),
    localparam int unsigned PlruBits = Cfg.ways - 1,
    localparam int unsigned OccBits = $clog2(Cfg.sets * Cfg.ways + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // victim choice for the row in s2
    input  logic [Cfg.ways-1:0] valid_i,
    input  logic [PlruBits-1:0] plru_i,
    input  logic [Cfg.ways-1:0] allowed_i,
    input  logic [Cfg.ways-1:0] pinned_i,
    output logic [ WayBits-1:0] victim_o,
    output logic                victim_ok_o,

    // plru touch
    input  logic [PlruBits-1:0] touch_plru_i,
    input  logic [ WayBits-1:0] touch_way_i,
    output logic [PlruBits-1:0] touch_plru_o,

    // occupancy per partition
    input  logic                                                 occ_inc_i,
    input  svl2_pkg::part_id_t                                   occ_inc_part_i,
    input  logic                                                 occ_dec_i,
    input  svl2_pkg::part_id_t                                   occ_dec_part_i,
    output logic               [Cfg.partitions-1:0][OccBits-1:0] part_occ_o
);

  // plru bit n is tree node n in heap order (children 2n+1 and 2n+2); a clear bit sends the
  // victim search to the lower half of the node's ways
  localparam int unsigned Levels = $clog2(Cfg.ways);
  localparam int unsigned Nodes = 2 * Cfg.ways - 1;

  logic [Cfg.ways-1:0] candidate;
  logic [Cfg.ways-1:0] free_candidate;
  logic [   Nodes-1:0] subtree_any;
  logic [ WayBits-1:0] free_way;
  logic [ WayBits-1:0] plru_way;

  assign candidate = allowed_i & ~pinned_i;
  assign free_candidate = candidate & ~valid_i;

  // candidates below each node
  always_comb begin
    subtree_any = '0;
    for (int unsigned w = 0; w < Cfg.ways; w++) begin
      subtree_any[PlruBits+w] = candidate[w];
    end
    for (int n = int'(PlruBits) - 1; n >= 0; n--) begin
      subtree_any[n] = subtree_any[2*n+1] | subtree_any[2*n+2];
    end
  end

  // restricted tree walk
  always_comb begin
    int unsigned node;
    logic go_upper;
    node = 0;
    plru_way = '0;
    for (int unsigned level = 0; level < Levels; level++) begin
      if (plru_i[node]) begin
        go_upper = subtree_any[2*node+2];
      end else begin
        go_upper = !subtree_any[2*node+1];
      end
      plru_way[Levels-1-level] = go_upper;
      node = 2 * node + (go_upper ? 2 : 1);
    end
  end

  // lowest invalid candidate
  always_comb begin
    free_way = '0;
    for (int w = int'(Cfg.ways) - 1; w >= 0; w--) begin
      if (free_candidate[w]) begin
        free_way = WayBits'(w);
      end
    end
  end

  assign victim_o = (free_candidate != '0) ? free_way : plru_way;
  assign victim_ok_o = (candidate != '0);

  // touch points every node on the path away from the way
  always_comb begin
    int unsigned node;
    logic upper;
    touch_plru_o = touch_plru_i;
    node = 0;
    for (int unsigned level = 0; level < Levels; level++) begin
      upper = touch_way_i[Levels-1-level];
      touch_plru_o[node] = !upper;
      node = 2 * node + (upper ? 2 : 1);
    end
  end

  // occupancy counters
  logic [Cfg.partitions-1:0][OccBits-1:0] occ_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q <= '0;
    end else begin
      for (int unsigned p = 0; p < Cfg.partitions; p++) begin
        case ({
          occ_inc_i && (occ_inc_part_i == svl2_pkg::part_id_t'(p)),
          occ_dec_i && (occ_dec_part_i == svl2_pkg::part_id_t'(p))
        })
          2'b10:   occ_q[p] <= occ_q[p] + 1'b1;
          2'b01:   occ_q[p] <= occ_q[p] - 1'b1;
          default: occ_q[p] <= occ_q[p];
        endcase
      end
    end
  end

  assign part_occ_o = occ_q;

`ifndef SYNTHESIS
  victim_is_candidate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_ok_o |-> candidate[victim_o]);
  for (genvar p = 0; p < Cfg.partitions; p++) begin : gen_occ_a
    logic inc_here;
    logic dec_here;
    assign inc_here = occ_inc_i && (occ_inc_part_i == svl2_pkg::part_id_t'(p));
    assign dec_here = occ_dec_i && (occ_dec_part_i == svl2_pkg::part_id_t'(p));
    occ_no_underflow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dec_here && !inc_here |-> occ_q[p] != '0);
    occ_no_overflow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        inc_here && !dec_here |-> occ_q[p] != OccBits'(Cfg.sets * Cfg.ways));
  end
`endif

endmodule
