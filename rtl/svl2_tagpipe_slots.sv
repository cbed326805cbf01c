module svl2_tagpipe_slots #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgDefault,
    parameter type pipe_op_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // reserved when the op is chosen for s1, given back in s4 when unused
    input logic     s1_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_op_t s1_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     s4_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_op_t s4_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     s4_grant_i,
    input logic     s4_rsp_i,

    // freed by the snoop unit and the port
    input logic [Cfg.cores-1:0] ack_free_i,
    input logic [Cfg.cores-1:0] rsp_pop_i,
    input logic                 io_rsp_pop_i,

    output logic [Cfg.cores-1:0] grant_ok_o,
    output logic [Cfg.cores-1:0] rsp_ok_o,
    output logic                 io_rsp_ok_o
);


  import svl2_pkg::*;

  localparam int unsigned CoreBits = 2;
  localparam int unsigned GrantCountBits = $clog2(Cfg.grant_entries + 1);
  localparam int unsigned RspCountBits = $clog2(Cfg.rsp_slots + 1);

  function automatic logic [Cfg.cores-1:0] core_mask(logic is_core, logic [CoreBits-1:0] core);
    logic [Cfg.cores-1:0] mask;
    mask = '0;
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      mask[c] = is_core && (core == CoreBits'(c));
    end
    return mask;
  endfunction

  logic [GrantCountBits-1:0] grant_cnt_q [Cfg.cores];
  logic [  RspCountBits-1:0] rsp_cnt_q   [Cfg.cores];
  logic [  RspCountBits-1:0] io_rsp_cnt_q;

  // core grant entries and response slots
  logic [Cfg.cores-1:0] s1_rsv_grant;
  logic [Cfg.cores-1:0] s1_rsv_rsp;
  logic [Cfg.cores-1:0] s4_rel_grant;
  logic [Cfg.cores-1:0] s4_rel_rsp;

  always_comb begin
    logic [Cfg.cores-1:0] s1_self;
    logic [Cfg.cores-1:0] s4_self;
    s1_self = core_mask(s1_op_i.is_core, s1_op_i.core);
    s4_self = core_mask(s4_op_i.is_core, s4_op_i.core);
    s1_rsv_grant = (s1_valid_i && s1_op_i.rsv_grant) ? s1_self : '0;
    s1_rsv_rsp = (s1_valid_i && s1_op_i.rsv_rsp) ? s1_self : '0;
    s4_rel_grant = (s4_valid_i && s4_op_i.rsv_grant && !s4_grant_i) ? s4_self : '0;
    s4_rel_rsp = (s4_valid_i && s4_op_i.rsv_rsp && !s4_rsp_i) ? s4_self : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < Cfg.cores; c++) begin
        grant_cnt_q[c] <= GrantCountBits'(Cfg.grant_entries);
        rsp_cnt_q[c]   <= RspCountBits'(Cfg.rsp_slots);
      end
    end else begin
      for (int unsigned c = 0; c < Cfg.cores; c++) begin
        grant_cnt_q[c] <= grant_cnt_q[c] - GrantCountBits'(s1_rsv_grant[c]) +
            GrantCountBits'(s4_rel_grant[c]) + GrantCountBits'(ack_free_i[c]);
        rsp_cnt_q[c] <= rsp_cnt_q[c] - RspCountBits'(s1_rsv_rsp[c]) +
            RspCountBits'(s4_rel_rsp[c]) + RspCountBits'(rsp_pop_i[c]);
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < Cfg.cores; c++) begin
      grant_ok_o[c] = (grant_cnt_q[c] != '0);
      rsp_ok_o[c]   = (rsp_cnt_q[c] != '0);
    end
  end

  // io response slots
  logic io_rsv_rsp;
  logic io_rel_rsp;

  assign io_rsv_rsp = s1_valid_i && s1_op_i.rsv_rsp && s1_op_i.is_io;
  assign io_rel_rsp = s4_valid_i && s4_op_i.rsv_rsp && s4_op_i.is_io && !s4_rsp_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_rsp_cnt_q <= RspCountBits'(Cfg.rsp_slots);
    end else begin
      io_rsp_cnt_q <= io_rsp_cnt_q - RspCountBits'(io_rsv_rsp) + RspCountBits'(io_rel_rsp) +
          RspCountBits'(io_rsp_pop_i);
    end
  end

  assign io_rsp_ok_o = (io_rsp_cnt_q != '0);

`ifndef SYNTHESIS
  for (genvar c = 0; c < Cfg.cores; c++) begin : gen_counter_a
    logic [GrantCountBits+1:0] grant_next_wide;
    logic [  RspCountBits+1:0] rsp_next_wide;
    assign grant_next_wide = (GrantCountBits + 2)'(grant_cnt_q[c]) +
        (GrantCountBits + 2)'(s4_rel_grant[c]) + (GrantCountBits + 2)'(ack_free_i[c]);
    assign rsp_next_wide = (RspCountBits + 2)'(rsp_cnt_q[c]) +
        (RspCountBits + 2)'(s4_rel_rsp[c]) + (RspCountBits + 2)'(rsp_pop_i[c]);
    grant_cnt_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_next_wide <= (GrantCountBits + 2)'(Cfg.grant_entries) +
        (GrantCountBits + 2)'(s1_rsv_grant[c]));
    rsp_cnt_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_next_wide <= (RspCountBits + 2)'(Cfg.rsp_slots) + (RspCountBits + 2)'(s1_rsv_rsp[c]));
    grant_reserve_ok_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s1_rsv_grant[c] |-> grant_cnt_q[c] != '0);
    rsp_reserve_ok_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) s1_rsv_rsp[c] |-> rsp_cnt_q[c] != '0);
  end

  // io
  logic [RspCountBits+1:0] io_rsp_next_wide;
  assign io_rsp_next_wide = (RspCountBits + 2)'(io_rsp_cnt_q) + (RspCountBits + 2)'(io_rel_rsp) +
      (RspCountBits + 2)'(io_rsp_pop_i);
  io_rsp_cnt_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      io_rsp_next_wide <= (RspCountBits + 2)'(Cfg.rsp_slots) + (RspCountBits + 2)'(io_rsv_rsp));
  io_rsp_reserve_ok_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) io_rsv_rsp |-> io_rsp_cnt_q != '0);
`endif

endmodule
