module svl2_tagpipe_admit #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgDefault,
    parameter type pipe_op_t = logic,
    localparam int unsigned MshrCountBits = $clog2(Cfg.mshrs + 1),
    localparam int unsigned WaitCountBits = $clog2(Cfg.wait_entries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // s3 op
    input logic     s3_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_op_t s3_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     s3_hit_i,

    // s4 decision of this cycle, not yet in the counts
    input logic s4_valid_i,
    input logic s4_credited_i,
    input logic s4_alloc_i,
    input logic s4_wait_i,

    // free and reserved mshrs and wait entries
    input logic [MshrCountBits-1:0] free_mshr_count_i,
    input logic [WaitCountBits-1:0] free_wait_count_i,
    input logic [MshrCountBits-1:0] rsv_mshr_count_i,
    input logic [WaitCountBits-1:0] rsv_wait_count_i,

    // partition admission, tokens and retry gate
    input logic [Cfg.partitions-1:0] part_admit_i,
    input logic [Cfg.partitions-1:0] token_ok_i,
    input logic [Cfg.partitions-1:0] retry_gate_i,
    input logic                      wait_hold_i,

    output logic                     gate_o,
    output logic                     mshr_free_o,
    output logic                     wait_free_o,
    output logic                     part_ok_o,
    output logic                     token_ok_o,
    output svl2_pkg::svl2_adm_hint_t adm_s3_o
);


  import svl2_pkg::*;

  localparam int unsigned PartBits = idx_bits(Cfg.partitions);

  logic s4_plain;
  logic s4_credited;
  logic mshr_avail;
  logic wait_avail;

  // S4 takes or gives back an mshr or a wait entry this cycle that the registered counts do
  // not show yet. A credited request uses its reservation, keeps it while it waits and
  // gives back what it did not use.
  assign s4_credited = s4_valid_i && s4_credited_i;
  assign s4_plain = s4_valid_i && !s4_credited_i;
  assign mshr_avail = (MshrCountBits + 1)'(free_mshr_count_i) +
      (MshrCountBits + 1)'(s4_credited && !s4_alloc_i && !s4_wait_i) >
      (MshrCountBits + 1)'(rsv_mshr_count_i) + (MshrCountBits + 1)'(s4_plain && s4_alloc_i);
  assign wait_avail = (WaitCountBits + 1)'(free_wait_count_i) +
      (WaitCountBits + 1)'(s4_credited && !s4_wait_i) >
      (WaitCountBits + 1)'(rsv_wait_count_i) + (WaitCountBits + 1)'(s4_plain && s4_wait_i);

  // A new request of a partition whose retries wait too long gets no mshr, wait entry or
  // token, so that the credits are served first. A credited request is always admitted.
  assign gate_o = s3_op_i.fresh && retry_gate_i[s3_op_i.req.part[PartBits-1:0]];
  assign mshr_free_o = s3_op_i.credited || (mshr_avail && !gate_o);
  assign wait_free_o = s3_op_i.credited ||
      (wait_avail && !gate_o && !(s3_op_i.fresh && wait_hold_i));
  assign part_ok_o = s3_op_i.credited || (part_admit_i[s3_op_i.req.part[PartBits-1:0]] && !gate_o);
  assign token_ok_o = s3_op_i.credited || (token_ok_i[s3_op_i.req.part[PartBits-1:0]] && !gate_o);

  // admission hint for the credit, quota and token units
  always_comb begin
    adm_s3_o = '0;
    if (s3_valid_i && (s3_op_i.kind inside {OP_REQ, OP_CMO, OP_IO_WRITE}) && !s3_op_i.credited &&
        !gate_o) begin
      adm_s3_o.alloc = 1'b1;
      adm_s3_o.wait_entry = !(s3_op_i.fresh && wait_hold_i);
      adm_s3_o.fill = !s3_hit_i && (s3_op_i.kind == OP_REQ ||
          (s3_op_i.kind == OP_IO_WRITE && !s3_op_i.io_full));
      adm_s3_o.part = s3_op_i.req.part;
    end
  end

`ifndef SYNTHESIS
  alloc_has_free_mshr_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_i && s4_alloc_i |-> free_mshr_count_i != '0);
  wait_has_free_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_i && s4_wait_i |-> free_wait_count_i != '0);
`endif

endmodule
