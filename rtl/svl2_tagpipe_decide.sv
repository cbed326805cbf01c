module svl2_tagpipe_decide #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgFull,
    localparam int unsigned MshrBits = svl2_pkg::idx_bits(Cfg.mshrs)
) (
    // op in s3
    input svl2_pkg::pipe_kind_e                 kind_i,
    input svl2_pkg::req_op_e                    req_op_i,
    input logic                                 cmo_i,
    input svl2_pkg::cmo_op_e                    cmo_op_i,
    input logic                                 io_full_i,
    input logic                 [Cfg.cores-1:0] self_i,
    input logic                                 replay_i,
    input logic                                 rsv_i,
    input logic                 [ MshrBits-1:0] mshr_i,
    input logic                 [Cfg.cores-1:0] snp_keep_i,
    input logic                                 snp_dirty_i,

    // row decoded in s2 (the way is the hit way, the victim or the op's own way)
    input logic                 hit_i,
    input logic                 way_valid_i,
    input logic                 way_dirty_i,
    input logic                 way_excl_i,
    input logic [Cfg.cores-1:0] way_pres_i,
    input logic                 victim_ok_i,
    input logic                 pin_any_i,
    input logic [ MshrBits-1:0] pin_holder_i,

    // lock lookup and pending snoops
    input logic                                lock_hit_i,
    input logic [ MshrBits-1:0]                lock_idx_i,
    input logic                                lock_victim_i,
    input logic                                lock_closed_i,
    input logic                                own_closed_i,
    input logic [Cfg.mshrs-1:0][Cfg.cores-1:0] snp_pending_i,

    // admission, with this cycle's s4 taken into account
    input logic mshr_free_i,
    input logic wait_free_i,
    input logic part_ok_i,
    input logic token_ok_i,

    // response and data
    output logic                  rsp_valid_o,
    output svl2_pkg::rsp_op_e     rsp_op_o,
    output logic                  rsp_has_data_o,
    output logic                  grant_o,
    output svl2_pkg::data_kind_e  data_kind_o,
    output logic                  wr_valid_o,
    output svl2_pkg::wr_outcome_e wr_outcome_o,

    // mshr and snoop commands
    output logic                                 wait_valid_o,
    output svl2_pkg::wait_kind_e                 wait_kind_o,
    output logic                 [ MshrBits-1:0] wait_holder_o,
    output logic                                 alloc_o,
    output logic                                 takeover_o,
    output logic                                 needs_fill_o,
    output logic                                 needs_snoop_o,
    output svl2_pkg::snp_op_e                    snoop_op_o,
    output logic                 [Cfg.cores-1:0] snoop_targets_o,
    output logic                                 victim_valid_o,
    output logic                                 done_o,
    output logic                                 deferred_o,
    output logic                                 replay_done_o,

    // way update
    output logic                 upd_en_o,
    output logic                 upd_install_o,
    output logic                 upd_valid_o,
    output logic                 upd_dirty_o,
    output logic                 upd_excl_o,
    output logic [Cfg.cores-1:0] upd_pres_o,
    output logic                 touch_o,
    output logic                 occ_inc_o,
    output logic                 occ_dec_o,

    // io
    output logic io_install_o,
    output logic io_base_o
);

  import svl2_pkg::*;

  // what a read-class request or an io write does with the lock, the set and the admission
  typedef enum logic [2:0] {
    AdmitServe,
    AdmitStart,
    AdmitWaitLock,
    AdmitWaitHeld,
    AdmitWaitSet,
    AdmitRetry
  } admit_e;

  logic [Cfg.cores-1:0] others;
  logic [Cfg.cores-1:0] kept_others;
  logic self_present;
  logic locked;
  logic closed;
  logic held;
  logic parked;
  logic read_shared;
  logic clean_present;
  logic hit_needs_snoop;
  logic wb_from_owner;
  logic cmo_inval;
  logic cmo_work;
  logic io_read;
  logic io_write;
  logic shared_snoop;
  logic serve;
  logic start_ok;
  admit_e admit;

  // A replay that needs a transaction while its holder is closed queues behind the pinned
  // waiter, as a request that meets the closed lock does. Maintenance steps follow the same
  // rule in their own arm.
  function automatic admit_e admit_of(logic served, logic can_start);
    admit_e outcome;
    if (locked) begin
      outcome = wait_free_i ? AdmitWaitLock : AdmitRetry;
    end else if ((hit_i || victim_ok_i) && !served && held) begin
      outcome = wait_free_i ? AdmitWaitHeld : AdmitRetry;
    end else if (served) begin
      outcome = AdmitServe;
    end else if (hit_i || victim_ok_i) begin
      outcome = can_start ? AdmitStart : AdmitRetry;
    end else if (pin_any_i && wait_free_i) begin
      outcome = AdmitWaitSet;
    end else begin
      outcome = AdmitRetry;
    end
    return outcome;
  endfunction

  // direct grant kind from the others that remain present
  function automatic rsp_op_e grant_kind(logic [Cfg.cores-1:0] remaining);
    rsp_op_e kind;
    if (io_read) begin
      kind = RSP_IO_DATA;
    end else if (io_write) begin
      kind = RSP_COMP;
    end else if (clean_present) begin
      kind = RSP_GRANT_E_DATALESS;
    end else if (read_shared && remaining != '0) begin
      kind = RSP_GRANT_S;
    end else begin
      kind = RSP_GRANT_E;
    end
    return kind;
  endfunction

  // requester's own presence bit does not count as a holder
  assign others = way_pres_i & ~self_i;
  assign kept_others = others & snp_keep_i;
  assign self_present = (way_pres_i & self_i) != '0;
  assign locked = lock_hit_i && !(replay_i && lock_idx_i == mshr_i);
  assign closed = lock_hit_i && !lock_victim_i && lock_closed_i;
  assign held = replay_i && own_closed_i;
  assign parked = lock_hit_i && ((snp_pending_i[lock_idx_i] & self_i) != '0);
  assign read_shared = (req_op_i == REQ_READ_SHARED);
  assign io_read = (req_op_i == REQ_IO_READ);
  assign io_write = (req_op_i == REQ_IO_WRITE);
  assign shared_snoop = read_shared || io_read;
  assign clean_present = (req_op_i == REQ_CLEAN_UNIQUE) && self_present;
  assign hit_needs_snoop = shared_snoop ? (way_excl_i && others != '0) : (others != '0);
  assign wb_from_owner = way_excl_i && (way_pres_i == self_i) && (self_i != '0);

  // a request is served by a hit that needs no snoop, and an io write by a whole-line write of
  // a line that no core holds; a miss also needs a token, except an io write of a whole line
  assign serve = (kind_i == OP_IO_WRITE) ? (hit_i && way_pres_i == '0 && io_full_i) :
      (hit_i && !hit_needs_snoop);
  assign start_ok = part_ok_i && (replay_i || mshr_free_i) &&
      (hit_i || token_ok_i || (kind_i == OP_IO_WRITE && io_full_i));
  assign admit = admit_of(serve, start_ok);

  // maintenance: CLEAN works on an owned or dirty line, INV on a held one, CLEAN_INV on either
  assign cmo_inval = (cmo_op_i != CMO_CLEAN);
  always_comb begin
    unique case (cmo_op_i)
      CMO_CLEAN: cmo_work = way_excl_i || way_dirty_i;
      CMO_INV:   cmo_work = (way_pres_i != '0);
      default:   cmo_work = (way_pres_i != '0) || way_dirty_i;
    endcase
  end

  always_comb begin
    rsp_op_e kind_of_grant;

    rsp_valid_o = 1'b0;
    rsp_op_o = RSP_COMP;
    rsp_has_data_o = 1'b0;
    grant_o = 1'b0;
    data_kind_o = DATA_NONE;
    wr_valid_o = 1'b0;
    wr_outcome_o = WR_DONE;
    wait_valid_o = 1'b0;
    wait_kind_o = WAIT_LINE;
    wait_holder_o = lock_idx_i;
    alloc_o = 1'b0;
    takeover_o = 1'b0;
    needs_fill_o = 1'b0;
    needs_snoop_o = 1'b0;
    snoop_op_o = shared_snoop ? SNP_SHARED : SNP_INV;
    snoop_targets_o = '0;
    victim_valid_o = 1'b0;
    done_o = 1'b0;
    deferred_o = 1'b0;
    replay_done_o = 1'b0;
    upd_en_o = 1'b0;
    upd_install_o = 1'b0;
    upd_valid_o = way_valid_i;
    upd_dirty_o = way_dirty_i;
    upd_excl_o = way_excl_i;
    upd_pres_o = way_pres_i;
    touch_o = 1'b0;
    occ_inc_o = 1'b0;
    occ_dec_o = 1'b0;
    io_install_o = 1'b0;
    io_base_o = 1'b0;
    kind_of_grant = RSP_GRANT_E;

    unique case (kind_i)
      OP_REQ: begin
        replay_done_o = replay_i;
        if (admit == AdmitServe) begin
          kind_of_grant = grant_kind(others);
          grant_o = 1'b1;
        end else if (admit == AdmitStart) begin
          needs_snoop_o = hit_i;
          snoop_targets_o = hit_i ? others : '0;
          needs_fill_o = !hit_i;
        end
      end

      OP_WRITE: begin
        wr_valid_o = 1'b1;
        if (parked) begin
          wr_outcome_o = WR_PARK;
        end else begin
          rsp_valid_o = 1'b1;
          rsp_op_o = RSP_COMP;
          if (hit_i && req_op_i == REQ_WRITE_BACK && wb_from_owner) begin
            data_kind_o = DATA_WRITE;
            upd_en_o = 1'b1;
            upd_dirty_o = 1'b1;
            upd_excl_o = 1'b0;
            upd_pres_o = '0;
          end else if (hit_i && req_op_i == REQ_EVICT) begin
            upd_en_o   = 1'b1;
            upd_excl_o = way_excl_i && !self_present;
            upd_pres_o = others;
          end
        end
      end

      OP_FILL: begin
        upd_en_o = 1'b1;
        upd_install_o = 1'b1;
        upd_valid_o = 1'b1;
        upd_dirty_o = 1'b0;
        upd_excl_o = 1'b0;
        upd_pres_o = '0;
        occ_inc_o = 1'b1;
        if (rsv_i) begin
          grant_o = 1'b1;
          kind_of_grant = grant_kind('0);
        end else begin
          data_kind_o = DATA_WRITE;
          deferred_o  = 1'b1;
        end
      end

      OP_SNPDONE: begin
        upd_en_o = 1'b1;
        upd_dirty_o = way_dirty_i || snp_dirty_i;
        upd_excl_o = 1'b0;
        upd_pres_o = kept_others | (way_pres_i & self_i);
        if (rsv_i && !cmo_i) begin
          grant_o = 1'b1;
          kind_of_grant = grant_kind(kept_others);
        end else begin
          data_kind_o = snp_dirty_i ? DATA_WRITE : DATA_NONE;
          deferred_o  = !cmo_i;
          done_o      = cmo_i;
        end
      end

      OP_GRANT: begin
        grant_o = 1'b1;
        kind_of_grant = grant_kind(others);
      end

      OP_VREAD: begin
        data_kind_o = DATA_READ;
        // a CLEAN reads its line into the write-back buffer and marks it clean in one pass
        if (cmo_i && !cmo_inval && way_valid_i) begin
          upd_en_o = 1'b1;
          upd_dirty_o = 1'b0;
        end
      end

      OP_CMO: begin
        replay_done_o = replay_i;
        if (!hit_i) begin
          rsp_valid_o = 1'b1;
          rsp_op_o = RSP_COMP;
        end else if (locked || (cmo_work && held)) begin
          if (wait_free_i) begin
            wait_valid_o = 1'b1;
            wait_kind_o  = (locked && lock_victim_i) ? WAIT_VICTIM :
                (locked && !closed) ? WAIT_LINE : WAIT_PINNED;
            wait_holder_o = locked ? lock_idx_i : mshr_i;
          end else begin
            rsp_valid_o = 1'b1;
            rsp_op_o = RSP_RETRY;
          end
        end else if (!cmo_work) begin
          rsp_valid_o = 1'b1;
          rsp_op_o = RSP_COMP;
          if (cmo_inval) begin
            upd_en_o = 1'b1;
            upd_valid_o = 1'b0;
            upd_dirty_o = 1'b0;
            upd_excl_o = 1'b0;
            upd_pres_o = '0;
            occ_dec_o = 1'b1;
          end
        end else if (part_ok_i && (replay_i || mshr_free_i)) begin
          // the step ends here for the sequencer, which then watches the bank's maintenance
          // entries until they finish
          rsp_valid_o = 1'b1;
          rsp_op_o = RSP_COMP;
          alloc_o = !replay_i;
          takeover_o = replay_i;
          replay_done_o = 1'b0;
          victim_valid_o = 1'b1;
          needs_snoop_o = !cmo_inval && way_excl_i;
          snoop_op_o = SNP_SHARED;
          snoop_targets_o = (!cmo_inval && way_excl_i) ? way_pres_i : '0;
          if (cmo_inval) begin
            upd_en_o = 1'b1;
            upd_valid_o = 1'b0;
            upd_dirty_o = 1'b0;
            upd_excl_o = 1'b0;
            upd_pres_o = '0;
            occ_dec_o = 1'b1;
          end
        end else begin
          rsp_valid_o = 1'b1;
          rsp_op_o = RSP_RETRY;
        end
      end

      OP_SCRUB: begin
        data_kind_o = way_valid_i ? DATA_WRITE : DATA_NONE;
      end

      OP_CREDIT: begin
        rsp_valid_o = 1'b1;
        rsp_op_o = RSP_CREDIT;
      end

      // a waiting io write keeps its data in the io bridge, and its replay reads it again
      OP_IO_WRITE: begin
        replay_done_o = replay_i;
        if (admit == AdmitServe) begin
          rsp_valid_o = 1'b1;
          rsp_op_o = RSP_COMP;
          data_kind_o = DATA_WRITE;
          upd_en_o = 1'b1;
          upd_dirty_o = 1'b1;
          touch_o = 1'b1;
        end else if (admit == AdmitStart) begin
          needs_snoop_o = hit_i && way_pres_i != '0;
          snoop_targets_o = hit_i ? way_pres_i : '0;
          needs_fill_o = !hit_i && !io_full_i;
          io_install_o = !hit_i;
          io_base_o = hit_i && !io_full_i;
          data_kind_o = io_base_o ? DATA_READ : DATA_NONE;
        end
      end

      default: begin
      end
    endcase

    // lock, set and admission outcome of a request or an io write
    if (kind_i == OP_REQ || kind_i == OP_IO_WRITE) begin
      unique case (admit)
        AdmitWaitLock: begin
          wait_valid_o = 1'b1;
          wait_kind_o  = lock_victim_i ? WAIT_VICTIM : (closed ? WAIT_PINNED : WAIT_LINE);
        end
        AdmitWaitHeld: begin
          wait_valid_o  = 1'b1;
          wait_kind_o   = WAIT_PINNED;
          wait_holder_o = mshr_i;
        end
        AdmitWaitSet: begin
          wait_valid_o  = 1'b1;
          wait_kind_o   = WAIT_PINNED;
          wait_holder_o = pin_holder_i;
        end
        AdmitRetry: begin
          rsp_valid_o = 1'b1;
          rsp_op_o = RSP_RETRY;
        end
        AdmitStart: begin
          alloc_o = !replay_i;
          takeover_o = replay_i;
          replay_done_o = 1'b0;
          victim_valid_o = !hit_i && way_valid_i;
          occ_dec_o = !hit_i && way_valid_i;
          if (!hit_i) begin
            upd_en_o = 1'b1;
            upd_valid_o = 1'b0;
            upd_dirty_o = 1'b0;
            upd_excl_o = 1'b0;
            upd_pres_o = '0;
          end
        end
        default: begin
        end
      endcase
    end

    // io write completions leave the line dirty and always write the merged line
    if (io_write && (kind_i == OP_FILL || kind_i == OP_SNPDONE)) begin
      upd_dirty_o = 1'b1;
      if (!rsv_i) begin
        data_kind_o = DATA_WRITE;
      end
    end

    // every grant: response, presence, plru touch and the data source
    if (grant_o) begin
      rsp_valid_o = 1'b1;
      rsp_op_o = kind_of_grant;
      rsp_has_data_o = (kind_of_grant inside {RSP_GRANT_S, RSP_GRANT_E, RSP_IO_DATA});
      touch_o = 1'b1;
      upd_en_o = 1'b1;
      replay_done_o = replay_i && kind_i == OP_REQ;
      done_o = (kind_i != OP_REQ);
      if (io_read || io_write) begin
        // the io bridge holds no presence bit
      end else if (kind_of_grant == RSP_GRANT_S) begin
        upd_excl_o = 1'b0;
        upd_pres_o = upd_pres_o | self_i;
      end else begin
        upd_excl_o = 1'b1;
        upd_pres_o = self_i;
      end
      if (kind_i == OP_FILL || (kind_i == OP_SNPDONE && (snp_dirty_i || io_write))) begin
        data_kind_o = rsp_has_data_o ? DATA_WRITE_FWD : DATA_WRITE;
      end else begin
        data_kind_o = rsp_has_data_o ? DATA_READ : DATA_NONE;
      end
    end
  end

endmodule
