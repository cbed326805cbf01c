module svl2_fv_quota (
    input logic clk_i,

    // register file
    input logic [1:0][7:0] part_mshr_min_i,
    input logic [1:0][7:0] part_mshr_max_i,

    // tag pipe events
    input logic       s4_credited_i,
    input logic       s4_alloc_i,
    input logic       s4_takeover_i,
    input logic       s4_wait_i,
    input logic       s4_done_i,
    input logic       s4_mshr_i,
    input logic       s4_part_i,
    input logic       s3_alloc_i,
    input logic       s3_part_i,
    input logic [1:0] entry_free_i,

    // credit arbiter reservation
    input logic rsv_valid_i,
    input logic rsv_part_i
);

  import svl2_pkg::*;

  localparam svl2_cfg_t Cfg = CfgFormal;
  localparam int unsigned Parts = Cfg.partitions;
  localparam int unsigned Mshrs = Cfg.mshrs;

  // reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // ghost: an entry's charge ends in the cycle that its free flag rises
  logic [Mshrs-1:0] free_prev_q = '1;
  logic [Mshrs-1:0] release_now;

  always_ff @(posedge clk_i) free_prev_q <= rst_ni ? entry_free_i : '1;
  assign release_now = entry_free_i & ~free_prev_q;

  svl2_adm_event_t adm_s4;
  svl2_adm_hint_t adm_s3;
  logic [NumParts-1:0][7:0] part_mshr_min;
  logic [NumParts-1:0][7:0] part_mshr_max;
  logic [Parts-1:0] admit;
  logic [Parts-1:0] arb_admit;

  always_comb begin
    adm_s4 = '0;
    adm_s4.credited = s4_credited_i;
    adm_s4.alloc = s4_alloc_i;
    adm_s4.takeover = s4_takeover_i;
    adm_s4.wait_entry = s4_wait_i;
    adm_s4.done = s4_done_i;
    adm_s4.mshr = MaxMshrIdBits'(s4_mshr_i);
    adm_s4.part = part_id_t'(s4_part_i);
    adm_s3 = '0;
    adm_s3.alloc = s3_alloc_i;
    adm_s3.part = part_id_t'(s3_part_i);
    part_mshr_min = '0;
    part_mshr_max = '0;
    part_mshr_min[1:0] = part_mshr_min_i;
    part_mshr_max[1:0] = part_mshr_max_i;
  end

  svl2_quota #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .part_mshr_min_i(part_mshr_min),
      .part_mshr_max_i(part_mshr_max),
      .part_mshr_wr_i (1'b0),
      .adm_s4_i       (adm_s4),
      .adm_s3_i       (adm_s3),
      .entry_free_i   (entry_free_i),
      .rsv_valid_i    (rsv_valid_i),
      .rsv_part_i     (part_id_t'(rsv_part_i)),
      .admit_o        (admit),
      .arb_admit_o    (arb_admit)
  );

  // ghost: s3 of the previous cycle, reservations held and mshrs charged, per partition
  logic s3_alloc_q;
  logic s3_part_q;
  logic [Parts-1:0] admit_q;
  logic [Parts-1:0][1:0] rsv_held_q;
  logic [Mshrs-1:0] charged_q;
  logic [Mshrs-1:0] charged_part_q;
  logic charge;
  logic unused;

  assign charge = (s4_alloc_i || s4_takeover_i) && !s4_credited_i;
  assign unused = s4_credited_i && !s4_alloc_i && !s4_takeover_i && !s4_wait_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s3_alloc_q <= 1'b0;
      s3_part_q <= 1'b0;
      admit_q <= '0;
      rsv_held_q <= '0;
      charged_q <= '0;
      charged_part_q <= '0;
    end else begin
      s3_alloc_q <= s3_alloc_i;
      s3_part_q <= s3_part_i;
      admit_q <= admit;
      for (int unsigned p = 0; p < Parts; p++) begin
        rsv_held_q[p] <= rsv_held_q[p] + 2'(rsv_valid_i && rsv_part_i == 1'(p))
            - 2'(s4_credited_i && s4_part_i == 1'(p) && !s4_wait_i);
      end
      charged_q <= charged_q & ~release_now;
      if (s4_alloc_i || s4_takeover_i) begin
        charged_q[s4_mshr_i] <= 1'b1;
        charged_part_q[s4_mshr_i] <= s4_part_i;
      end
    end
  end

  // environment: the registers hold a legal setting, the sum of minimums below the mshr count
  // (partition quotas)
  assume_registers :
  assume property (@(posedge clk_i) 9'(part_mshr_min_i[0]) + 9'(part_mshr_min_i[1]) <= 9'(Mshrs - 1));
  logic [1:0][7:0] min_hold_q;
  logic [1:0][7:0] max_hold_q;
  always_ff @(posedge clk_i) begin
    min_hold_q <= part_mshr_min_i;
    max_hold_q <= part_mshr_max_i;
  end
  assume_registers_steady :
  assume property (@(posedge clk_i) init_q || (part_mshr_min_i == min_hold_q
      && part_mshr_max_i == max_hold_q));

  // nothing happens during reset
  assume_idle_in_reset :
  assume property (@(posedge clk_i) rst_ni || (!s4_alloc_i && !s4_takeover_i && !s4_credited_i
      && !s4_wait_i && !s4_done_i && !s3_alloc_i && release_now == '0 && !rsv_valid_i));

  // s4 events: one kind at a time, a takeover of a busy mshr, an allocation of a free one
  assume_s4_shape :
  assume property (@(posedge clk_i) !(s4_alloc_i && s4_takeover_i) && !(s4_wait_i
      && (s4_alloc_i || s4_takeover_i)) && (!s4_alloc_i || !charged_q[s4_mshr_i]
      || release_now[s4_mshr_i]) && (!s4_takeover_i || (charged_q[s4_mshr_i]
      && !release_now[s4_mshr_i])));

  // a charge is the op that s3 admitted in the previous cycle (s3 counts this cycle's s4)
  assume_charge_admitted :
  assume property (@(posedge clk_i) !charge
      || (s3_alloc_q && s3_part_q == s4_part_i && admit_q[s4_part_i]));

  // a credited op uses a reservation of its partition
  assume_credited_reserved :
  assume property (@(posedge clk_i) !s4_credited_i || rsv_held_q[s4_part_i] != '0);

  // the credit arbiter reserves only for a partition that passes admission
  assume_reservation_admitted :
  assume property (@(posedge clk_i) !rsv_valid_i || arb_admit[rsv_part_i]);

  // the charge of an mshr ends once
  assume_release_charged :
  assume property (@(posedge clk_i) (release_now & ~charged_q) == '0);

  // a partition never holds more mshrs and reservations than its ceiling
  logic [Parts-1:0][2:0] held;
  logic [Parts-1:0] over;
  always_comb begin
    for (int unsigned p = 0; p < Parts; p++) begin
      held[p] = 3'(rsv_held_q[p]);
      for (int unsigned m = 0; m < Mshrs; m++) begin
        held[p] = held[p] + 3'(charged_q[m] && charged_part_q[m] == 1'(p));
      end
      over[p] = 8'(held[p]) > part_mshr_max_i[p];
    end
  end
  ceiling_a :
  assert property (@(posedge clk_i) !rst_ni || over == '0);

  // the quota's own count is that use
  use_matches_a :
  assert property (@(posedge clk_i) !rst_ni
      || (u_dut.use_q[0] == 2'(held[0]) && u_dut.use_q[1] == 2'(held[1])));

endmodule
