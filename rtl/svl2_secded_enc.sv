module svl2_secded_enc
  import svl2_pkg::*;
(
    input  logic [ SecdedDataBits-1:0] data_i,
    input  logic                       poison_i,
    output logic [SecdedCheckBits-1:0] check_o
);

  logic [SecdedCheckBits-1:0] parity;

  always_comb begin
    parity = '0;
    for (int unsigned i = 0; i < SecdedDataBits; i++) begin
      parity ^= SecdedColumns[i] & {SecdedCheckBits{data_i[i]}};
    end
  end

  // poisoned word keeps its data
  assign check_o = parity ^ (PoisonSyndrome & {SecdedCheckBits{poison_i}});

endmodule
