module svl2_rr_arb #(
    parameter int unsigned Width = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] req_i,
    input  logic             advance_i,
    output logic [Width-1:0] grant_o,
    output logic             valid_o
);

  logic [Width-1:0] last_q;
  logic [Width-1:0] masked_req;
  logic [Width-1:0] masked_grant;
  logic [Width-1:0] plain_grant;

  // requests above the last winner first, then from the bottom
  always_comb begin
    logic [Width-1:0] above_last;
    above_last = '0;
    for (int unsigned i = 1; i < Width; i++) begin
      above_last[i] = above_last[i-1] | last_q[i-1];
    end
    masked_req = req_i & above_last;
  end

  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant = req_i & (~req_i + 1'b1);
  assign grant_o = (masked_req != '0) ? masked_grant : plain_grant;
  assign valid_o = (req_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= Width'(1) << (Width - 1);
    end else if (advance_i && valid_o) begin
      last_q <= grant_o;
    end
  end

`ifndef SYNTHESIS
  grant_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  grant_in_req_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
`endif

endmodule
