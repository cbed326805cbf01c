module svl2_secded_dec
  import svl2_pkg::*;
(
    input  logic [ SecdedDataBits-1:0] data_i,
    input  logic [SecdedCheckBits-1:0] check_i,
    output logic [ SecdedDataBits-1:0] data_o,
    output logic                       corrected_o,
    output logic                       uncorrectable_o,
    output logic                       poisoned_o
);

  logic [SecdedCheckBits-1:0] parity;
  logic [SecdedCheckBits-1:0] syndrome;
  logic [ SecdedDataBits-1:0] data_flip;
  logic                       check_hit;
  logic                       data_hit;

  svl2_secded_enc u_parity (
      .data_i  (data_i),
      .poison_i(1'b0),
      .check_o (parity)
  );

  assign syndrome = parity ^ check_i;

  // single-bit error location
  always_comb begin
    for (int unsigned i = 0; i < SecdedDataBits; i++) begin
      data_flip[i] = (syndrome == SecdedColumns[i]);
    end
  end

  assign data_hit = |data_flip;
  assign check_hit = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);

  // Any syndrome that is neither zero, the poison pattern, a column nor a check bit is
  // uncorrectable. That covers every double-bit error and every single-bit error on poison.
  assign poisoned_o = (syndrome == PoisonSyndrome);
  assign corrected_o = data_hit || check_hit;
  assign uncorrectable_o = (syndrome != '0) && !poisoned_o && !corrected_o;
  assign data_o = data_i ^ data_flip;

`ifndef SYNTHESIS
  always_comb begin
    outcome_onehot_a :
    assert final (32'(corrected_o) + 32'(uncorrectable_o) + 32'(poisoned_o) <= 1);
  end
`endif

endmodule
