module svl2_credit #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgDefault,
    localparam int unsigned MshrCountBits = $clog2(Cfg.mshrs + 1),
    localparam int unsigned WaitCountBits = $clog2(Cfg.wait_entries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // retries answered by the tag pipe in s4
    input logic                 retry_valid_i,
    input svl2_pkg::part_id_t   retry_part_i,
    input svl2_pkg::requester_t retry_src_i,

    // what s4 and s3 take, and the free counts of the mshr unit; the token and partition
    // fields of the events are for the other units
    /* verilator lint_off UNUSEDSIGNAL */
    input svl2_pkg::svl2_adm_event_t                     adm_s4_i,
    input svl2_pkg::svl2_adm_hint_t                      adm_s3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      [MshrCountBits-1:0] free_mshr_count_i,
    input logic                      [WaitCountBits-1:0] free_wait_count_i,
    input logic                                          requeue_i,

    // admission and tokens per partition, and response slots per core
    input logic [Cfg.partitions-1:0] arb_admit_i,
    input logic [Cfg.partitions-1:0] arb_token_ok_i,
    input logic [     Cfg.cores-1:0] rsp_ok_i,

    // credit pass offered to the tag pipe
    output logic                 credit_valid_o,
    output svl2_pkg::part_id_t   credit_part_o,
    output svl2_pkg::requester_t credit_src_o,
    input  logic                 credit_ready_i,

    // reservation made this cycle, and the reservations held
    output logic                                    rsv_valid_o,
    output logic                                    rsv_token_o,
    output svl2_pkg::part_id_t                      rsv_part_o,
    output logic               [ MshrCountBits-1:0] rsv_mshr_count_o,
    output logic               [ WaitCountBits-1:0] rsv_wait_count_o,
    // pending retries per partition, partitions whose new requests wait behind their
    // retries, and wait entries held back for the arbiter
    output logic               [Cfg.partitions-1:0] pending_o,
    output logic               [Cfg.partitions-1:0] gate_o,
    output logic                                    wait_hold_o,

    // io
    input logic io_rsp_ok_i
);

  import svl2_pkg::*;

  localparam int unsigned Parts = Cfg.partitions;
  localparam int unsigned PartBits = idx_bits(Parts);
  localparam int unsigned Requesters = RequesterCmo + 1;
  localparam int unsigned PendBits = TxnIdBits + 1;
  localparam int unsigned OfferDepth = 2;
  localparam int unsigned AgeBits = 6;
  localparam logic [AgeBits-1:0] AgeLimit = 6'd32;

  // a build with fewer than eight partitions folds the upper partition bits away, as the tag
  // pipe does
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PartBits-1:0] pidx(part_id_t part);
    return part[PartBits-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    part_id_t   part;
    requester_t src;
  } offer_t;

  logic [Parts-1:0][Requesters-1:0][PendBits-1:0] pend_q;
  logic [MshrCountBits-1:0] rsv_mshr_q;
  logic [WaitCountBits-1:0] rsv_wait_q;
  logic wait_hold_q;
  logic [Parts-1:0][AgeBits-1:0] age_q;

  // requesters that can take a credit now; a maintenance step needs no token, so its credit
  // does not wait for one
  logic [Parts-1:0][Requesters-1:0] req_elig;

  always_comb begin
    for (int unsigned p = 0; p < Parts; p++) begin
      for (int unsigned r = 0; r < Requesters; r++) begin
        req_elig[p][r] = (pend_q[p][r] != '0);
        if (credit_needs_token(requester_t'(r))) begin
          req_elig[p][r] = req_elig[p][r] && arb_token_ok_i[p];
        end
        if (r < Cfg.cores) begin
          req_elig[p][r] = req_elig[p][r] && rsp_ok_i[r];
        end
        if ((Cfg.io_enable != 0) && r == RequesterIo) begin
          req_elig[p][r] = req_elig[p][r] && io_rsp_ok_i;
        end
      end
    end
  end

  // room for one more reservation, after what s4 takes and s3 may take this cycle
  logic s4_plain;
  logic [MshrCountBits+1:0] mshr_need;
  logic [WaitCountBits+1:0] wait_need;
  logic mshr_room;
  logic wait_room;

  assign s4_plain = !adm_s4_i.credited;
  assign mshr_need = (MshrCountBits + 2)'(rsv_mshr_q) +
      (MshrCountBits + 2)'(s4_plain && adm_s4_i.alloc) + (MshrCountBits + 2)'(adm_s3_i.alloc);
  assign wait_need = (WaitCountBits + 2)'(rsv_wait_q) +
      (WaitCountBits + 2)'(s4_plain && adm_s4_i.wait_entry) +
      (WaitCountBits + 2)'(adm_s3_i.wait_entry);
  assign mshr_room = (MshrCountBits + 2)'(free_mshr_count_i) > mshr_need;
  assign wait_room = (WaitCountBits + 2)'(free_wait_count_i) > wait_need;

  // partition, then requester, round-robin
  logic offer_full;
  logic [Parts-1:0] part_ready;
  logic [Parts-1:0] part_elig;
  logic [Parts-1:0] part_grant;
  logic part_any;
  logic pick;
  logic [Parts-1:0][Requesters-1:0] req_grant;
  logic [PartBits-1:0] pick_part;
  logic [Requesters-1:0] pick_grant;
  requester_t pick_src;

  always_comb begin
    for (int unsigned p = 0; p < Parts; p++) begin
      part_ready[p] = (req_elig[p] != '0) && arb_admit_i[p] && mshr_room;
      part_elig[p]  = part_ready[p] && wait_room && !offer_full;
    end
  end

  svl2_rr_arb #(
      .Width(Parts)
  ) u_part_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (part_elig),
      .advance_i(pick),
      .grant_o  (part_grant),
      .valid_o  (part_any)
  );

  // the partition arbiter already knows that a requester is eligible
  for (genvar p = 0; p < Parts; p++) begin : g_req_arb
    /* verilator lint_off PINCONNECTEMPTY */
    svl2_rr_arb #(
        .Width(Requesters)
    ) u_req_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (req_elig[p]),
        .advance_i(pick && part_grant[p]),
        .grant_o  (req_grant[p]),
        .valid_o  ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  assign pick = part_any;

  always_comb begin
    pick_part  = '0;
    pick_grant = '0;
    for (int unsigned p = 0; p < Parts; p++) begin
      if (part_grant[p]) begin
        pick_part  = PartBits'(p);
        pick_grant = req_grant[p];
      end
    end
    pick_src = '0;
    for (int unsigned r = 0; r < Requesters; r++) begin
      if (pick_grant[r]) begin
        pick_src = requester_t'(r);
      end
    end
  end

  assign rsv_valid_o = pick;
  assign rsv_token_o = pick && credit_needs_token(pick_src);
  assign rsv_part_o  = part_id_t'(pick_part);

  // credit passes wait here for the tag pipe
  offer_t offer_in;
  offer_t offer_out;
  logic   offer_empty;

  assign offer_in.part = part_id_t'(pick_part);
  assign offer_in.src  = pick_src;

  // full and empty are enough here, so the occupancy output is left open
  /* verilator lint_off PINCONNECTEMPTY */
  svl2_fifo #(
      .data_t(offer_t),
      .Depth (OfferDepth)
  ) u_offer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (pick),
      .data_i (offer_in),
      .pop_i  (credit_ready_i),
      .data_o (offer_out),
      .empty_o(offer_empty),
      .full_o (offer_full),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign credit_valid_o = !offer_empty;
  assign credit_part_o  = offer_out.part;
  assign credit_src_o   = offer_out.src;

  // pending retries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      for (int unsigned p = 0; p < Parts; p++) begin
        for (int unsigned r = 0; r < Requesters; r++) begin
          logic add;
          logic take;
          add = retry_valid_i && pidx(retry_part_i) == PartBits'(p) &&
              retry_src_i == requester_t'(r);
          take = pick && part_grant[p] && pick_grant[r];
          pend_q[p][r] <= pend_q[p][r] + PendBits'(add) - PendBits'(take);
        end
      end
    end
  end

  // reservations end when the credited request leaves s4 without waiting; a wait takes the
  // reserved wait entry, and the replay out of the wait pool reserves one again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_mshr_q  <= '0;
      rsv_wait_q  <= '0;
      wait_hold_q <= 1'b0;
    end else begin
      rsv_mshr_q <= rsv_mshr_q + MshrCountBits'(pick) -
          MshrCountBits'(adm_s4_i.credited && !adm_s4_i.wait_entry);
      rsv_wait_q <= rsv_wait_q + WaitCountBits'(pick) + WaitCountBits'(requeue_i) -
          WaitCountBits'(adm_s4_i.credited);
      wait_hold_q <= (part_ready != '0) && !wait_room;
    end
  end

  // A partition whose retries have waited AgeLimit cycles without a credit stops its new
  // requests from taking what the arbiter needs, so that every retry gets its credit within a
  // bound. The gate opens with the next credit to the partition.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int unsigned p = 0; p < Parts; p++) begin
        if (!pending_o[p] || (pick && part_grant[p])) begin
          age_q[p] <= '0;
        end else if (age_q[p] != AgeLimit) begin
          age_q[p] <= age_q[p] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < Parts; p++) begin
      gate_o[p] = (age_q[p] == AgeLimit);
    end
  end

  assign rsv_mshr_count_o = rsv_mshr_q;
  assign rsv_wait_count_o = rsv_wait_q;
  assign wait_hold_o = wait_hold_q;

  always_comb begin
    for (int unsigned p = 0; p < Parts; p++) begin
      pending_o[p] = (pend_q[p] != '0);
    end
  end

`ifndef SYNTHESIS
  credited_has_reservation_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adm_s4_i.credited |-> rsv_mshr_q != '0 && rsv_wait_q != '0);
  reservations_exist_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsv_mshr_q <= free_mshr_count_i && rsv_wait_q <= free_wait_count_i);
  credit_to_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick |-> pend_q[pick_part][pick_src] != '0);
  credit_admitted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick |-> arb_admit_i[pick_part] && mshr_room && wait_room);
  credit_token_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsv_token_o |-> arb_token_ok_i[pick_part]);
  no_token_only_maintenance_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adm_s4_i.no_token |-> adm_s4_i.credited && !adm_s4_i.fill);
  for (genvar p = 0; p < Parts; p++) begin : gen_pend_a
    for (genvar r = 0; r < Requesters; r++) begin : gen_req_a
      pending_no_overflow_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) retry_valid_i && pidx(
          retry_part_i
      ) == PartBits'(p) && retry_src_i == requester_t'(r) |-> pend_q[p][r] != '1);
    end
  end
`endif

endmodule
