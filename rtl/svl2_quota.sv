module svl2_quota #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgDefault,
    localparam int unsigned MshrBits = svl2_pkg::idx_bits(Cfg.mshrs)
) (
    input logic clk_i,
    input logic rst_ni,

    // register file
    input logic [svl2_pkg::NumParts-1:0][7:0] part_mshr_min_i,
    input logic [svl2_pkg::NumParts-1:0][7:0] part_mshr_max_i,
    input logic                               part_mshr_wr_i,

    // charges and releases; the token fields of the events are for the other units
    /* verilator lint_off UNUSEDSIGNAL */
    input svl2_pkg::svl2_adm_event_t                 adm_s4_i,
    input svl2_pkg::svl2_adm_hint_t                  adm_s3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      [Cfg.mshrs-1:0] entry_free_i,
    input logic                                      rsv_valid_i,
    input svl2_pkg::part_id_t                        rsv_part_i,

    // admission per partition, for s3 and for the credit arbiter
    output logic [Cfg.partitions-1:0] admit_o,
    output logic [Cfg.partitions-1:0] arb_admit_o
);

  import svl2_pkg::*;

  localparam int unsigned Parts = Cfg.partitions;
  localparam int unsigned PartBits = idx_bits(Parts);
  localparam int unsigned UseBits = $clog2(Cfg.mshrs + 1);
  localparam int unsigned WideBits = 12;
  localparam int unsigned Steps = 3;
  localparam int unsigned PauseBits = 2;
  localparam logic [PauseBits-1:0] PauseCycles = 2'd2;

  typedef logic signed [WideBits-1:0] wide_t;

  // admission inputs, registered
  logic     [    Parts-1:0][UseBits-1:0] use_q;
  logic     [    Parts-1:0][  Steps-1:0] below_min_q;
  logic     [    Parts-1:0][  Steps-1:0] below_max_q;
  logic     [    Steps-1:0]              margin_q;
  logic     [PauseBits-1:0]              pause_q;

  // partition charged for each mshr
  logic     [Cfg.mshrs-1:0]              charged_q;
  part_id_t [Cfg.mshrs-1:0]              part_q;

  // a build with fewer than eight partitions folds the upper partition bits away, as the tag
  // pipe does
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PartBits-1:0] pidx(part_id_t part);
    return part[PartBits-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a partition's charge for an mshr ends when the entry becomes free
  logic [Cfg.mshrs-1:0] entry_free_q;
  logic [Cfg.mshrs-1:0] freed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_free_q <= '1;
    end else begin
      entry_free_q <= entry_free_i;
    end
  end

  assign freed = entry_free_i & ~entry_free_q;

  // events of this cycle
  logic s4_charge;
  logic s4_unused;
  logic s4_move;
  logic [MshrBits-1:0] s4_mshr;
  logic [Parts-1:0][1:0] inc;
  logic [Parts-1:0][UseBits:0] dec;

  assign s4_mshr = adm_s4_i.mshr[MshrBits-1:0];
  assign s4_charge = (adm_s4_i.alloc || adm_s4_i.takeover) && !adm_s4_i.credited;
  assign s4_unused = adm_s4_i.credited && !adm_s4_i.alloc && !adm_s4_i.takeover &&
      !adm_s4_i.wait_entry;
  assign s4_move = adm_s4_i.takeover && charged_q[s4_mshr];

  // releases are counted by a tree of pairwise sums, which keeps the chain into the flags short
  localparam int unsigned DecTerms = Cfg.mshrs + 2;

  always_comb begin
    for (int unsigned p = 0; p < Parts; p++) begin
      logic [DecTerms-1:0][UseBits:0] terms;
      inc[p] = 2'(rsv_valid_i && pidx(rsv_part_i) == PartBits'(p)) +
          2'(s4_charge && pidx(adm_s4_i.part) == PartBits'(p));
      for (int unsigned m = 0; m < Cfg.mshrs; m++) begin
        terms[m] = (UseBits + 1)'(freed[m] && charged_q[m] && pidx(part_q[m]) == PartBits'(p));
      end
      terms[Cfg.mshrs]   = (UseBits + 1)'(s4_unused && pidx(adm_s4_i.part) == PartBits'(p));
      terms[Cfg.mshrs+1] = (UseBits + 1)'(s4_move && pidx(part_q[s4_mshr]) == PartBits'(p));
      for (int unsigned count = DecTerms; count > 1; count = (count + 1) >> 1) begin
        for (int unsigned i = 0; i < (count >> 1); i++) begin
          terms[i] = terms[2*i] + terms[2*i+1];
        end
        if (count[0]) begin
          terms[count>>1] = terms[count-1];
        end
      end
      dec[p] = terms[0];
    end
  end

  // next use and the flags derived from it
  logic [Parts-1:0][UseBits-1:0] use_d;
  logic [Parts-1:0][  Steps-1:0] below_min_d;
  logic [Parts-1:0][  Steps-1:0] below_max_d;
  logic [Steps-1:0]              margin_d;

  // the mshrs taken by used and unused minimums are the sum of max(use, min) over the
  // partitions, added as a tree
  always_comb begin
    wide_t [Parts-1:0] held;
    wide_t margin;
    for (int unsigned p = 0; p < Parts; p++) begin
      wide_t use_next;
      wide_t min_value;
      wide_t max_value;
      use_next  = wide_t'(use_q[p]) + wide_t'(inc[p]) - wide_t'(dec[p]);
      min_value = wide_t'(part_mshr_min_i[p]);
      max_value = wide_t'(part_mshr_max_i[p]);
      use_d[p]  = UseBits'(use_next);
      for (int unsigned k = 0; k < Steps; k++) begin
        below_min_d[p][k] = use_next + wide_t'(k) < min_value;
        below_max_d[p][k] = use_next + wide_t'(k) < max_value;
      end
      held[p] = below_min_d[p][0] ? min_value : use_next;
    end
    for (int unsigned count = Parts; count > 1; count = (count + 1) >> 1) begin
      for (int unsigned i = 0; i < (count >> 1); i++) begin
        held[i] = held[2*i] + held[2*i+1];
      end
      if (count[0]) begin
        held[count>>1] = held[count-1];
      end
    end
    margin = wide_t'(Cfg.mshrs) - held[0];
    for (int unsigned k = 0; k < Steps; k++) begin
      margin_d[k] = margin > wide_t'(k);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_q <= '0;
      below_min_q <= '0;
      below_max_q <= '0;
      margin_q <= '0;
      pause_q <= PauseCycles;
      charged_q <= '0;
      part_q <= '0;
    end else begin
      use_q <= use_d;
      below_min_q <= below_min_d;
      below_max_q <= below_max_d;
      margin_q <= margin_d;
      if (part_mshr_wr_i) begin
        pause_q <= PauseCycles;
      end else if (pause_q != '0) begin
        pause_q <= pause_q - 1'b1;
      end
      charged_q <= charged_q & ~freed;
      if (adm_s4_i.alloc || adm_s4_i.takeover) begin
        charged_q[s4_mshr] <= 1'b1;
        part_q[s4_mshr] <= adm_s4_i.part;
      end
    end
  end

  // one compare per partition; extra charges of this cycle move the flags by one step each
  logic [1:0] s4_extra_total;
  logic [1:0] arb_extra_total;

  assign s4_extra_total  = 2'(s4_charge);
  assign arb_extra_total = 2'(s4_charge) + 2'(adm_s3_i.alloc);

  always_comb begin
    for (int unsigned p = 0; p < Parts; p++) begin
      logic [1:0] s4_extra;
      logic [1:0] arb_extra;
      s4_extra = 2'(s4_charge && pidx(adm_s4_i.part) == PartBits'(p));
      arb_extra = s4_extra + 2'(adm_s3_i.alloc && pidx(adm_s3_i.part) == PartBits'(p));
      admit_o[p] = (pause_q == '0) && below_max_q[p][s4_extra] &&
          (below_min_q[p][s4_extra] || margin_q[s4_extra_total]);
      arb_admit_o[p] = (pause_q == '0) && below_max_q[p][arb_extra] &&
          (below_min_q[p][arb_extra] || margin_q[arb_extra_total]);
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < Parts; p++) begin : gen_part_a
    use_no_underflow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(use_q[p]) + 32'(inc[p]) >= 32'(dec[p]));
    use_within_bank_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(use_q[p]) <= Cfg.mshrs);
  end
  alloc_of_free_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adm_s4_i.alloc |-> !charged_q[s4_mshr] || freed[s4_mshr]);
  logic [Parts-1:0] admit_prev_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_prev_q <= '0;
    end else begin
      admit_prev_q <= admit_o;
    end
  end
  charge_needs_admission_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s4_charge |-> admit_prev_q[pidx(
      adm_s4_i.part
  )]);

  // A partition's use rises only up to its ceiling. The check waits two cycles after a
  // ceiling change, because an allocation admitted just before the write still lands, and a
  // lowered ceiling takes nothing back.
  logic [Parts-1:0][1:0][7:0] max_hist_q;
  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < Parts; p++) begin
      max_hist_q[p] <= {max_hist_q[p][0], part_mshr_max_i[p]};
    end
  end
  for (genvar p = 0; p < Parts; p++) begin : gen_ceiling_a
    use_within_ceiling_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        use_d[p] > use_q[p] && max_hist_q[p] == {2{part_mshr_max_i[p]}}
        |-> 32'(use_d[p]) <= 32'(part_mshr_max_i[p]));
  end
`endif

endmodule
