module svl2_mshr_line #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgDefault,
    localparam int unsigned MshrBits = svl2_pkg::idx_bits(Cfg.mshrs)
) (
    input logic clk_i,
    input logic rst_ni,

    // a new transaction in an entry
    input logic [Cfg.mshrs-1:0] start_i,

    // fill beats, which cannot wait
    input logic                                fill_valid_i,
    input logic                 [MshrBits-1:0] fill_mshr_i,
    input logic                                fill_beat_i,
    input svl2_pkg::beat_data_t                fill_data_i,
    input logic                                fill_poison_i,

    // dirty data of a request snoop
    input logic                                snp_valid_i,
    input logic                 [MshrBits-1:0] snp_mshr_i,
    input svl2_pkg::svl2_line_t                snp_line_i,

    // old line of a partial io write
    input logic                                base_valid_i,
    input logic                 [MshrBits-1:0] base_mshr_i,
    input svl2_pkg::svl2_line_t                base_line_i,

    // read-out, with the line two cycles later
    input  logic                                rd_en_i,
    input  logic                 [MshrBits-1:0] rd_mshr_i,
    output svl2_pkg::svl2_line_t                rd_line_o,

    // staged data not yet written, per entry, and whether each staging is in use
    output logic [Cfg.mshrs-1:0] busy_o,
    output logic                 snp_hold_o,
    output logic                 base_busy_o
);

  import svl2_pkg::*;

  localparam int unsigned Beats = BeatsPerLine;
  localparam int unsigned RowBits = WordsPerBeat + BeatBits;

  typedef logic [RowBits-1:0] row_t;

  function automatic row_t row_of(svl2_line_t line, int unsigned beat);
    return {line.poison[beat*WordsPerBeat+:WordsPerBeat], line.data[beat*BeatBits+:BeatBits]};
  endfunction

  // staging, one line per source with a pending bit per beat
  logic [Beats-1:0] base_pend_q;
  logic [MshrBits-1:0] base_mshr_q;
  svl2_line_t base_line_q;
  logic [Beats-1:0] snp_pend_q;
  logic [MshrBits-1:0] snp_mshr_q;
  svl2_line_t snp_line_q;

  // Snoop data is newer than the old line read at allocation, so once an entry's snoop data
  // has arrived its old line is dropped, staged or not.
  logic [Cfg.mshrs-1:0][Beats-1:0] newer_q;

  // write port of each beat: fill, then old line, then snoop data
  logic [Beats-1:0] fill_here;
  logic [Beats-1:0] base_drop;
  logic [Beats-1:0] base_write;
  logic [Beats-1:0] snp_write;
  logic [Beats-1:0] wr_en;
  logic [Beats-1:0][MshrBits-1:0] wr_addr;
  row_t [Beats-1:0] wr_data;
  row_t [Beats-1:0] rd_row;

  always_comb begin
    for (int unsigned b = 0; b < Beats; b++) begin
      fill_here[b] = fill_valid_i && (fill_beat_i == 1'(b));
      base_drop[b] = base_pend_q[b] && newer_q[base_mshr_q][b];
      base_write[b] = base_pend_q[b] && !base_drop[b] && !fill_here[b];
      snp_write[b] = snp_pend_q[b] && !fill_here[b] && !base_write[b];
      wr_en[b] = fill_here[b] || base_write[b] || snp_write[b];
      if (fill_here[b]) begin
        wr_addr[b] = fill_mshr_i;
        wr_data[b] = {{WordsPerBeat{fill_poison_i}}, fill_data_i};
      end else if (base_write[b]) begin
        wr_addr[b] = base_mshr_q;
        wr_data[b] = row_of(base_line_q, b);
      end else begin
        wr_addr[b] = snp_mshr_q;
        wr_data[b] = row_of(snp_line_q, b);
      end
    end
  end

  // The pins are registered, so the line comes two cycles after its read, and a write made in
  // the cycle of the read is not seen by it.
  for (genvar b = 0; b < Beats; b++) begin : gen_beat
    svl2_sram_1r1w #(
        .Depth   (Cfg.mshrs),
        .Width   (RowBits),
        .PinFlops(1'b1)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_mshr_i),
        .rd_data_o(rd_row[b]),
        .wr_en_i  (wr_en[b]),
        .wr_addr_i(wr_addr[b]),
        .wr_data_i(wr_data[b])
    );

    assign rd_line_o.data[b*BeatBits+:BeatBits] = rd_row[b][BeatBits-1:0];
    assign rd_line_o.poison[b*WordsPerBeat+:WordsPerBeat] = rd_row[b][RowBits-1:BeatBits];
  end

  // staging state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_pend_q <= '0;
      snp_pend_q <= '0;
      newer_q <= '0;
    end else begin
      base_pend_q <= base_pend_q & ~(base_write | base_drop);
      if (base_valid_i) begin
        base_pend_q <= ~newer_q[base_mshr_i];
      end
      snp_pend_q <= snp_pend_q & ~snp_write;
      if (snp_valid_i) begin
        snp_pend_q <= '1;
      end
      for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
        if (start_i[m]) begin
          newer_q[m] <= '0;
        end
      end
      if (snp_valid_i) begin
        newer_q[snp_mshr_i] <= '1;
      end
    end
  end

  // staged lines are payload
  always_ff @(posedge clk_i) begin
    if (base_valid_i) begin
      base_mshr_q <= base_mshr_i;
      base_line_q <= base_line_i;
    end
    if (snp_valid_i) begin
      snp_mshr_q <= snp_mshr_i;
      snp_line_q <= snp_line_i;
    end
  end

  always_comb begin
    for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
      busy_o[m] = (base_pend_q != '0 && base_mshr_q == MshrBits'(m)) ||
          (snp_pend_q != '0 && snp_mshr_q == MshrBits'(m));
    end
  end

  assign snp_hold_o  = (snp_pend_q != '0);
  assign base_busy_o = (base_pend_q != '0);

`ifndef SYNTHESIS
  base_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      base_valid_i |-> (base_pend_q & ~(base_write | base_drop)) == '0);
  snp_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snp_valid_i |-> (snp_pend_q & ~snp_write) == '0);
  no_start_while_staged_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (start_i & busy_o) == '0);

  // a staged beat stays until it is written, or until newer snoop data replaces it
  for (genvar b = 0; b < Beats; b++) begin : gen_kept_a
    base_beat_kept_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        base_pend_q[b] && !base_write[b] && !base_drop[b]
        |=> base_pend_q[b] && $stable(
        base_mshr_q
    ) && $stable(
        base_line_q
    ));
    snp_beat_kept_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        snp_pend_q[b] && !snp_write[b]
        |=> snp_pend_q[b] && $stable(
        snp_mshr_q
    ) && $stable(
        snp_line_q
    ));
    base_drop_only_for_snoop_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        base_drop[b] |-> newer_q[base_mshr_q][b]);

    // a read would return the row from before a write that is still in the pin flops with it
    read_not_behind_write_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_en_i && wr_en[b] |-> wr_addr[b] != rd_mshr_i);
  end

  // the entry read stays unwritten until its line is out
  logic [1:0] rd_pend_q;
  logic [1:0][MshrBits-1:0] rd_pend_mshr_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q <= '0;
      rd_pend_mshr_q <= '0;
    end else begin
      rd_pend_q <= {rd_pend_q[0], rd_en_i};
      rd_pend_mshr_q <= {rd_pend_mshr_q[0], rd_mshr_i};
    end
  end

  for (genvar b = 0; b < Beats; b++) begin : gen_read_a
    for (genvar s = 0; s < 2; s++) begin : gen_stage
      no_write_under_read_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          rd_pend_q[s] && wr_en[b] |-> wr_addr[b] != rd_pend_mshr_q[s]);
    end
  end
`endif

endmodule
