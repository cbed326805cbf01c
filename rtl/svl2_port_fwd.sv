module svl2_port_fwd
  import svl2_pkg::*;
#(
    parameter svl2_cfg_t Cfg = CfgDefault,
    parameter type ack_t = svl2_ack_t
) (
    input logic clk_i,
    input logic rst_ni,

    // link heads, index = core
    input  logic             [Cfg.cores-1:0] snprsp_head_valid_i,
    input  svl2_snprsp_msg_t [Cfg.cores-1:0] snprsp_head_i,
    output logic             [Cfg.cores-1:0] snprsp_pop_o,
    input  logic             [Cfg.cores-1:0] ack_head_valid_i,
    input  ack_t             [Cfg.cores-1:0] ack_head_i,
    output logic             [Cfg.cores-1:0] ack_pop_o,

    // write outcomes, to the link of the core they name
    input  logic [Cfg.banks-1:0]                bank_wr_outcome_valid_i,
    input  logic [Cfg.banks-1:0][          1:0] bank_wr_outcome_core_i,
    output logic [Cfg.cores-1:0][Cfg.banks-1:0] link_wr_outcome_valid_o,

    // bank side, index = bank
    input  logic             [Cfg.banks-1:0]                     bank_victim_next_i,
    output logic             [Cfg.banks-1:0]                     bank_snprsp_valid_o,
    output svl2_snprsp_msg_t [Cfg.banks-1:0]                     bank_snprsp_o,
    output logic             [Cfg.banks-1:0]                     bank_ack_valid_o,
    output logic             [Cfg.banks-1:0][               1:0] bank_ack_core_o,
    output logic             [Cfg.banks-1:0][MaxGrantIdBits-1:0] bank_ack_entry_o
);

  localparam int unsigned Cores = Cfg.cores;
  localparam int unsigned Banks = Cfg.banks;
  localparam int unsigned BankIdxBits = idx_bits(Banks);

  for (genvar c = 0; c < Cores; c++) begin : gen_outcome
    for (genvar b = 0; b < Banks; b++) begin : gen_bank
      assign link_wr_outcome_valid_o[c][b] = bank_wr_outcome_valid_i[b] &&
          (bank_wr_outcome_core_i[b] == 2'(c));
    end
  end

  // snoop responses and acks to the bank they name, one per bank per cycle. A dirty snoop
  // response waits while its bank writes victim data into the write-back buffer RAM next cycle,
  // because that RAM has one write port. Maintenance snoops carry the victim bit low but also
  // write a buffer, so the hold covers every dirty response.
  logic [Banks-1:0][Cores-1:0] snprsp_req;
  logic [Banks-1:0][Cores-1:0] snprsp_grant;
  logic [Banks-1:0] snprsp_grant_valid;
  logic [Banks-1:0][Cores-1:0] ack_req;
  logic [Banks-1:0][Cores-1:0] ack_grant;
  logic [Banks-1:0] ack_grant_valid;

  function automatic logic [BankIdxBits-1:0] bank_index(logic bank);
    return (Banks > 1) ? BankIdxBits'(bank) : '0;
  endfunction

  always_comb begin
    snprsp_pop_o = '0;
    ack_pop_o = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned c = 0; c < Cores; c++) begin
        snprsp_req[b][c] = snprsp_head_valid_i[c] &&
            (bank_index(snprsp_head_i[c].id.bank) == BankIdxBits'(b)) &&
            !(snprsp_head_i[c].dirty && bank_victim_next_i[b]);
        ack_req[b][c] = ack_head_valid_i[c] &&
            (bank_index(ack_head_i[c].grant.bank) == BankIdxBits'(b));
        snprsp_pop_o[c] |= snprsp_grant[b][c];
        ack_pop_o[c] |= ack_grant[b][c];
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    svl2_rr_arb #(
        .Width(Cores)
    ) u_snprsp_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(snprsp_req[b]),
        .advance_i(1'b1),
        .grant_o(snprsp_grant[b]),
        .valid_o(snprsp_grant_valid[b])
    );

    svl2_rr_arb #(
        .Width(Cores)
    ) u_ack_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(ack_req[b]),
        .advance_i(1'b1),
        .grant_o(ack_grant[b]),
        .valid_o(ack_grant_valid[b])
    );

    svl2_snprsp_msg_t snprsp_sel;
    logic [1:0] ack_core;
    ack_t ack_sel;

    always_comb begin
      snprsp_sel = snprsp_head_i[0];
      ack_sel = ack_head_i[0];
      ack_core = '0;
      for (int unsigned c = 1; c < Cores; c++) begin
        if (snprsp_grant[b][c]) begin
          snprsp_sel = snprsp_head_i[c];
        end
        if (ack_grant[b][c]) begin
          ack_sel  = ack_head_i[c];
          ack_core = 2'(c);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_snprsp_valid_o[b] <= 1'b0;
        bank_ack_valid_o[b] <= 1'b0;
      end else begin
        bank_snprsp_valid_o[b] <= snprsp_grant_valid[b];
        bank_ack_valid_o[b] <= ack_grant_valid[b];
      end
    end

    always_ff @(posedge clk_i) begin
      if (snprsp_grant_valid[b]) begin
        bank_snprsp_o[b] <= snprsp_sel;
      end
      if (ack_grant_valid[b]) begin
        bank_ack_core_o[b]  <= ack_core;
        bank_ack_entry_o[b] <= ack_sel.grant.entry;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar b = 0; b < Banks; b++) begin : gen_bank_asserts
    snprsp_one_per_bank_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(snprsp_grant[b]));
    ack_one_per_bank_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ack_grant[b]));
    snprsp_to_named_bank_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bank_snprsp_valid_o[b] |-> bank_index(
        bank_snprsp_o[b].id.bank
    ) == BankIdxBits'(b));
    outcome_core_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_wr_outcome_valid_i[b] |-> int'(bank_wr_outcome_core_i[b]) < Cores);
  end
`endif

endmodule
