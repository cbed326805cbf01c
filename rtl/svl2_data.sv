module svl2_data #(
    parameter svl2_pkg::svl2_cfg_t Cfg = svl2_pkg::CfgDefault,
    parameter type data_cmd_t = svl2_pkg::svl2_data_cmd_t,
    parameter type rsp_msg_t = svl2_pkg::svl2_rsp_msg_t,
    localparam int unsigned SetBits = svl2_pkg::idx_bits(Cfg.sets),
    localparam int unsigned WayBits = svl2_pkg::idx_bits(Cfg.ways)
) (
    input logic clk_i,
    input logic rst_ni,

    // ram command from tag pipe s3, registered into the ram pins
    input logic                               ram_valid_i,
    input logic                               ram_write_i,
    input logic                 [SetBits-1:0] ram_set_i,
    input logic                 [WayBits-1:0] ram_way_i,
    input svl2_pkg::svl2_line_t               ram_wdata_i,

    // command from tag pipe s4
    input logic      cmd_valid_i,
    input data_cmd_t cmd_i,

    // response slots, index = core
    output logic     [Cfg.cores-1:0] rsp_valid_o,
    output rsp_msg_t [Cfg.cores-1:0] rsp_o,
    input  logic     [Cfg.cores-1:0] rsp_pop_i,

    // victim data to the write-back buffer
    output logic                                               wbuf_next_o,
    output logic                                               wbuf_valid_o,
    output logic                 [svl2_pkg::MaxWbufIdBits-1:0] wbuf_idx_o,
    output svl2_pkg::svl2_line_t                               wbuf_line_o,

    // scrub op to tag pipe
    output logic                               scrub_valid_o,
    input  logic                               scrub_ready_i,
    output logic                 [SetBits-1:0] scrub_set_o,
    output logic                 [WayBits-1:0] scrub_way_o,
    output svl2_pkg::svl2_line_t               scrub_line_o,
    input  logic                               scrub_check_i,
    output logic                               scrub_cancel_o,

    // error events and counter pulses
    output logic                 corr_err_o,
    output logic                 scrub_drop_o,
    output logic                 err_valid_o,
    output svl2_pkg::line_addr_t err_line_o,

    // error injection into the next data write
    input  svl2_pkg::svl2_ecc_inject_t ecc_inject_i,
    output logic                       ecc_inject_done_o,

    // io: response slots of the bridge, and the old line of a partial write to its mshr
    output logic                                               io_valid_o,
    output rsp_msg_t                                           io_rsp_o,
    input  logic                                               io_pop_i,
    output logic                                               base_valid_o,
    output logic                 [svl2_pkg::MaxMshrIdBits-1:0] base_mshr_o,
    output svl2_pkg::svl2_line_t                               base_line_o
);

  import svl2_pkg::*;

  localparam int unsigned Lines = Cfg.sets * Cfg.ways;
  localparam int unsigned LineIdxBits = idx_bits(Lines);
  localparam int unsigned WayShift = $clog2(Cfg.ways);
  localparam int unsigned CheckBits = WordsPerLine * SecdedCheckBits;
  localparam int unsigned CodeBits = LineBits + CheckBits;
  localparam int unsigned CoreBits = idx_bits(Cfg.cores);
  localparam int unsigned ScrubDepth = Cfg.scrub_entries;

  typedef logic [WordsPerLine-1:0] word_flags_t;

  typedef struct packed {
    logic [SetBits-1:0] set;
    logic [WayBits-1:0] way;
    line_addr_t line;
  } location_t;

  typedef struct packed {
    logic [SetBits-1:0] set;
    logic [WayBits-1:0] way;
    svl2_line_t line;
  } scrub_entry_t;

  // s4 copy of the ram command, for the logic beside the pins
  logic                    ram_read_q;
  logic                    ram_write_q;
  logic      [SetBits-1:0] ram_set_q;
  logic      [WayBits-1:0] ram_way_q;
  logic                    cmd_read;
  logic                    cmd_write;
  location_t               cmd_location;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_read_q  <= 1'b0;
      ram_write_q <= 1'b0;
    end else begin
      ram_read_q  <= ram_valid_i && !ram_write_i;
      ram_write_q <= ram_valid_i && ram_write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_valid_i) begin
      ram_set_q <= ram_set_i;
      ram_way_q <= ram_way_i;
    end
  end

  assign cmd_read = ram_read_q;
  assign cmd_write = ram_write_q;
  assign cmd_location.set = ram_set_q;
  assign cmd_location.way = ram_way_q;
  assign cmd_location.line = cmd_i.line;

  // every data write cancels the scrub of its set and way, queued or in flight
  function automatic logic write_hits(logic [SetBits-1:0] set, logic [WayBits-1:0] way);
    return cmd_write && (set == cmd_location.set) && (way == cmd_location.way);
  endfunction

  // encode and ram
  logic [  CheckBits-1:0] wr_check;
  logic [   LineBits-1:0] flip_data;
  logic [  CheckBits-1:0] flip_check;
  logic [LineIdxBits-1:0] ram_addr;
  logic [   CodeBits-1:0] ram_rdata;

  for (genvar word = 0; word < WordsPerLine; word++) begin : gen_encode
    svl2_secded_enc u_enc (
        .data_i  (ram_wdata_i.data[word*SecdedDataBits+:SecdedDataBits]),
        .poison_i(ram_wdata_i.poison[word]),
        .check_o (wr_check[word*SecdedCheckBits+:SecdedCheckBits])
    );
  end

  // injected flips; the second bit of a two-bit flip is the next one up, wrapping in its field
  logic [SecdedDataBits-1:0] flip_word_data;
  logic [SecdedCheckBits-1:0] flip_word_check;
  logic [5:0] flip_next_data;
  logic [2:0] flip_next_check;

  assign flip_next_data  = ecc_inject_i.bit_index + 6'd1;
  assign flip_next_check = ecc_inject_i.bit_index[2:0] + 3'd1;

  always_comb begin
    flip_word_data  = '0;
    flip_word_check = '0;
    if (ecc_inject_i.check) begin
      flip_word_check[ecc_inject_i.bit_index[2:0]] = 1'b1;
      if (ecc_inject_i.two_bits) begin
        flip_word_check[flip_next_check] = 1'b1;
      end
    end else begin
      flip_word_data[ecc_inject_i.bit_index] = 1'b1;
      if (ecc_inject_i.two_bits) begin
        flip_word_data[flip_next_data] = 1'b1;
      end
    end
  end

  always_comb begin
    flip_data  = '0;
    flip_check = '0;
    if (ecc_inject_i.arm) begin
      flip_data[ecc_inject_i.word*SecdedDataBits+:SecdedDataBits] = flip_word_data;
      flip_check[ecc_inject_i.word*SecdedCheckBits+:SecdedCheckBits] = flip_word_check;
    end
  end

  assign ecc_inject_done_o = ram_valid_i && ram_write_i && ecc_inject_i.arm;

  assign ram_addr = (LineIdxBits'(ram_set_i) << WayShift) | LineIdxBits'(ram_way_i);

  svl2_sram_sp #(
      .Depth     (Lines),
      .Width     (CodeBits),
      .InputFlops(1'b1)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_valid_i),
      .we_i   (ram_write_i),
      .addr_i (ram_addr),
      .wdata_i({wr_check ^ flip_check, ram_wdata_i.data ^ flip_data}),
      .rdata_o(ram_rdata)
  );

  // d1: ram data out, command carried alongside
  logic                          d1_read_q;
  logic                          d1_rsp_valid_q;
  logic                          d1_wbuf_valid_q;
  logic                          d1_scrub_ok_q;
  logic      [     CoreBits-1:0] d1_core_q;
  logic                          d1_io_q;
  logic                          d1_io_base_q;
  logic      [MaxMshrIdBits-1:0] d1_io_mshr_q;
  logic      [MaxWbufIdBits-1:0] d1_wbuf_q;
  location_t                     d1_location_q;
  rsp_msg_t                      d1_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_read_q <= 1'b0;
      d1_rsp_valid_q <= 1'b0;
      d1_wbuf_valid_q <= 1'b0;
      d1_scrub_ok_q <= 1'b0;
      d1_io_base_q <= 1'b0;
    end else begin
      d1_read_q <= cmd_read;
      d1_rsp_valid_q <= cmd_valid_i && cmd_i.rsp_valid;
      d1_wbuf_valid_q <= cmd_read && cmd_i.wbuf_valid;
      // the victim way is about to be refilled, so its line is not scrubbed
      d1_scrub_ok_q <= cmd_read && !cmd_i.wbuf_valid;
      d1_io_base_q <= cmd_read && cmd_i.io_base_valid;
    end
  end

  // header and forwarded data; a read replaces the data in d2
  always_ff @(posedge clk_i) begin
    if (cmd_valid_i) begin
      d1_core_q <= CoreBits'(cmd_i.rsp_dest);
      d1_io_q <= (Cfg.io_enable != 0) && (cmd_i.rsp_dest == requester_t'(RequesterIo));
      d1_io_mshr_q <= cmd_i.io_base_mshr;
      d1_wbuf_q <= cmd_i.wbuf;
      d1_location_q <= cmd_location;
      d1_rsp_q <= cmd_i.rsp;
      if (cmd_i.kind == DATA_WRITE_FWD) begin
        d1_rsp_q.line_data <= cmd_i.wdata;
      end
    end
  end

  // d1: decode and correct
  svl2_line_t  d1_line;
  word_flags_t d1_corrected;
  word_flags_t d1_uncorrectable;
  word_flags_t d1_poisoned;

  for (genvar word = 0; word < WordsPerLine; word++) begin : gen_decode
    svl2_secded_dec u_dec (
        .data_i         (ram_rdata[word*SecdedDataBits+:SecdedDataBits]),
        .check_i        (ram_rdata[LineBits+word*SecdedCheckBits+:SecdedCheckBits]),
        .data_o         (d1_line.data[word*SecdedDataBits+:SecdedDataBits]),
        .corrected_o    (d1_corrected[word]),
        .uncorrectable_o(d1_uncorrectable[word]),
        .poisoned_o     (d1_poisoned[word])
    );
  end

  assign d1_line.poison = d1_uncorrectable | d1_poisoned;

  // d2: corrected line, events
  logic                          d2_rsp_valid_q;
  logic                          d2_wbuf_valid_q;
  logic                          d2_corrected_q;
  logic                          d2_uncorrectable_q;
  logic                          d2_scrub_q;
  logic      [     CoreBits-1:0] d2_core_q;
  logic                          d2_io_q;
  logic                          d2_io_base_q;
  logic      [MaxMshrIdBits-1:0] d2_io_mshr_q;
  logic      [MaxWbufIdBits-1:0] d2_wbuf_q;
  location_t                     d2_location_q;
  rsp_msg_t                      d2_rsp_q;
  logic                          d1_written;
  logic                          d1_any_corrected;
  logic                          d1_any_uncorrectable;

  assign d1_written = write_hits(d1_location_q.set, d1_location_q.way);
  assign d1_any_corrected = d1_read_q && (d1_corrected != '0);
  assign d1_any_uncorrectable = d1_read_q && (d1_uncorrectable != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2_rsp_valid_q <= 1'b0;
      d2_wbuf_valid_q <= 1'b0;
      d2_corrected_q <= 1'b0;
      d2_uncorrectable_q <= 1'b0;
      d2_scrub_q <= 1'b0;
      d2_io_base_q <= 1'b0;
    end else begin
      d2_rsp_valid_q <= d1_rsp_valid_q;
      d2_wbuf_valid_q <= d1_wbuf_valid_q;
      d2_corrected_q <= d1_any_corrected;
      d2_uncorrectable_q <= d1_any_uncorrectable;
      // a line with an uncorrectable word is logged, not scrubbed
      d2_scrub_q <= d1_scrub_ok_q && d1_any_corrected && !d1_any_uncorrectable && !d1_written;
      d2_io_base_q <= d1_io_base_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d1_rsp_valid_q || d1_read_q) begin
      d2_core_q <= d1_core_q;
      d2_io_q <= d1_io_q;
      d2_io_mshr_q <= d1_io_mshr_q;
      d2_wbuf_q <= d1_wbuf_q;
      d2_location_q <= d1_location_q;
      d2_rsp_q <= d1_rsp_q;
      if (d1_read_q) begin
        d2_rsp_q.line_data <= d1_line;
      end
    end
  end

  // response slots
  logic [Cfg.cores-1:0] rsp_push;
  logic [Cfg.cores-1:0] rsp_empty;
  logic [Cfg.cores-1:0] rsp_full;

  for (genvar core = 0; core < Cfg.cores; core++) begin : gen_rsp
    assign rsp_push[core] = d2_rsp_valid_q && !d2_io_q && (d2_core_q == CoreBits'(core));

    // the slot count is kept by the tag pipe, so the occupancy output is left open
    /* verilator lint_off PINCONNECTEMPTY */
    svl2_fifo #(
        .data_t(rsp_msg_t),
        .Depth (Cfg.rsp_slots)
    ) u_slots (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (rsp_push[core]),
        .data_i (d2_rsp_q),
        .pop_i  (rsp_pop_i[core]),
        .data_o (rsp_o[core]),
        .empty_o(rsp_empty[core]),
        .full_o (rsp_full[core]),
        .count_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign rsp_valid_o[core] = !rsp_empty[core];
  end

  // io response slots
  logic io_rsp_push;
  logic io_rsp_empty;
  logic io_rsp_full;

  if (Cfg.io_enable != 0) begin : gen_io_rsp
    assign io_rsp_push = d2_rsp_valid_q && d2_io_q;

    /* verilator lint_off PINCONNECTEMPTY */
    svl2_fifo #(
        .data_t(rsp_msg_t),
        .Depth (Cfg.rsp_slots)
    ) u_io_slots (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (io_rsp_push),
        .data_i (d2_rsp_q),
        .pop_i  (io_pop_i),
        .data_o (io_rsp_o),
        .empty_o(io_rsp_empty),
        .full_o (io_rsp_full),
        .count_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end else begin : gen_no_io_rsp
    assign io_rsp_push = 1'b0;
    assign io_rsp_empty = 1'b1;
    assign io_rsp_full = 1'b0;
    assign io_rsp_o = '0;
  end

  assign io_valid_o   = !io_rsp_empty;

  assign base_valid_o = d2_io_base_q;
  assign base_mshr_o  = d2_io_mshr_q;
  assign base_line_o  = d2_rsp_q.line_data;

  // victim data and events
  assign wbuf_next_o  = d1_wbuf_valid_q;
  assign wbuf_valid_o = d2_wbuf_valid_q;
  assign wbuf_idx_o   = d2_wbuf_q;
  assign wbuf_line_o  = d2_rsp_q.line_data;

  assign corr_err_o   = d2_corrected_q;
  assign err_valid_o  = d2_uncorrectable_q;
  assign err_line_o   = d2_location_q.line;

  // scrub queue, oldest at entry 0; a cancelled entry frees its place at once. The head stays
  // from its choice until its s3 check, and a write to its line in that time cancels it there,
  // because the tag pipe may choose it while that write is still in s4.
  scrub_entry_t [ScrubDepth-1:0] scrub_entry_q;
  scrub_entry_t [ScrubDepth-1:0] scrub_entry_d;
  logic         [ScrubDepth-1:0] scrub_live_q;
  logic         [ScrubDepth-1:0] scrub_live_d;
  logic         [ScrubDepth-1:0] scrub_keep;
  logic                          scrub_issued_q;
  logic                          scrub_cancelled_q;
  logic                          scrub_head_taken;
  logic                          scrub_head_written;
  logic                          d2_written;
  logic                          scrub_candidate;
  logic                          scrub_push;

  assign d2_written = write_hits(d2_location_q.set, d2_location_q.way);
  assign scrub_candidate = d2_scrub_q && !d2_written;
  assign scrub_head_written = write_hits(scrub_entry_q[0].set, scrub_entry_q[0].way);
  assign scrub_head_taken = scrub_issued_q || (scrub_valid_o && scrub_ready_i);

  always_comb begin
    int unsigned kept;
    for (int unsigned entry = 0; entry < ScrubDepth; entry++) begin
      scrub_keep[entry] = scrub_live_q[entry] &&
          !write_hits(scrub_entry_q[entry].set, scrub_entry_q[entry].way);
    end
    if (scrub_head_taken) begin
      scrub_keep[0] = scrub_live_q[0];
    end
    if (scrub_check_i) begin
      scrub_keep[0] = 1'b0;
    end

    // close the gaps, then append
    scrub_entry_d = scrub_entry_q;
    scrub_live_d = '0;
    kept = 0;
    for (int unsigned entry = 0; entry < ScrubDepth; entry++) begin
      if (scrub_keep[entry]) begin
        scrub_entry_d[kept] = scrub_entry_q[entry];
        scrub_live_d[kept]  = 1'b1;
        kept++;
      end
    end
    scrub_push = scrub_candidate && (kept < ScrubDepth);
    if (scrub_push) begin
      scrub_entry_d[kept].set = d2_location_q.set;
      scrub_entry_d[kept].way = d2_location_q.way;
      scrub_entry_d[kept].line = d2_rsp_q.line_data;
      scrub_live_d[kept] = 1'b1;
    end
  end

  assign scrub_drop_o = scrub_candidate && !scrub_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_live_q <= '0;
      scrub_issued_q <= 1'b0;
      scrub_cancelled_q <= 1'b0;
    end else begin
      scrub_live_q <= scrub_live_d;
      if (scrub_check_i) begin
        scrub_issued_q <= 1'b0;
        scrub_cancelled_q <= 1'b0;
      end else if (scrub_head_taken) begin
        scrub_issued_q <= 1'b1;
        scrub_cancelled_q <= scrub_cancelled_q || scrub_head_written;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    scrub_entry_q <= scrub_entry_d;
  end

  assign scrub_valid_o  = scrub_live_q[0] && !scrub_issued_q;
  assign scrub_set_o    = scrub_entry_q[0].set;
  assign scrub_way_o    = scrub_entry_q[0].way;
  assign scrub_line_o   = scrub_entry_q[0].line;
  assign scrub_cancel_o = scrub_issued_q && (scrub_cancelled_q || scrub_head_written);

`ifndef SYNTHESIS
  rsp_dest_is_core_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && cmd_i.rsp_valid |-> (int'(cmd_i.rsp_dest) < Cfg.cores) ||
      ((Cfg.io_enable != 0) && cmd_i.rsp_dest == requester_t'(RequesterIo)));
  rsp_data_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && cmd_i.rsp_valid && cmd_i.rsp.has_data |->
      (cmd_i.kind == DATA_READ) || (cmd_i.kind == DATA_WRITE_FWD));
  wbuf_needs_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && cmd_i.wbuf_valid |-> (cmd_i.kind == DATA_READ));
  location_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && (cmd_i.kind != DATA_NONE) |->
      (int'(cmd_i.set) < Cfg.sets) && (int'(cmd_i.way) < Cfg.ways));
  // a response slot was reserved when the op entered the pipe
  rsp_slot_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rsp_push & rsp_full & ~rsp_pop_i) == '0);
  io_rsp_slot_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(io_rsp_push && io_rsp_full && !io_pop_i));
  io_base_needs_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && cmd_i.io_base_valid |-> (cmd_i.kind == DATA_READ) && !cmd_i.rsp_valid);
  scrub_live_packed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((scrub_live_q + 1'b1) & scrub_live_q) == '0);
  scrub_check_issued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_check_i |-> scrub_issued_q && scrub_live_q[0]);
  scrub_issued_head_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_issued_q && !scrub_check_i |=> scrub_issued_q && scrub_live_q[0] &&
      $stable(
      scrub_entry_q[0].set
  ) && $stable(
      scrub_entry_q[0].way
  ));

  // ram pins against the s4 command: one data slot per cycle, in the order of s4
  ram_matches_s4_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cmd_read == (cmd_valid_i && cmd_i.kind == DATA_READ)) &&
      (cmd_write == (cmd_valid_i && (cmd_i.kind == DATA_WRITE || cmd_i.kind == DATA_WRITE_FWD))));
  ram_location_matches_s4_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_read || cmd_write |-> (cmd_location.set == cmd_i.set[SetBits-1:0]) &&
      (cmd_location.way == cmd_i.way[WayBits-1:0]));
  ram_wdata_matches_s4_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_write |-> $past(
      ram_wdata_i
  ) == cmd_i.wdata);

  // no scrub writes a line that was written after the read that gave the scrub its data;
  // the cycle of that read travels with the queue entries
  longint unsigned cycle_count;
  longint unsigned line_written_at  [     Lines];
  longint unsigned d1_read_at;
  longint unsigned d2_read_at;
  longint unsigned entry_read_at    [ScrubDepth];
  longint unsigned scrub_read_at;
  logic            scrub_writes_q;
  int unsigned     scrub_line_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_count <= 1;
      scrub_writes_q <= 1'b0;
      for (int unsigned index = 0; index < Lines; index++) begin
        line_written_at[index] <= 0;
      end
    end else begin
      int unsigned kept;
      cycle_count <= cycle_count + 1;
      if (cmd_write) begin
        line_written_at[int'(cmd_location.set)*Cfg.ways+int'(cmd_location.way)] <= cycle_count;
      end
      d1_read_at <= cycle_count;
      d2_read_at <= d1_read_at;
      kept = 0;
      for (int unsigned entry = 0; entry < ScrubDepth; entry++) begin
        if (scrub_keep[entry]) begin
          entry_read_at[kept] <= entry_read_at[entry];
          kept++;
        end
      end
      if (scrub_push) begin
        entry_read_at[kept] <= d2_read_at;
      end
      scrub_writes_q <= scrub_check_i && !scrub_cancel_o;
      scrub_read_at <= entry_read_at[0];
      scrub_line_index <= int'(scrub_entry_q[0].set) * Cfg.ways + int'(scrub_entry_q[0].way);
    end
  end

  scrub_not_overwritten_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_writes_q && cmd_write |->
      (int'(cmd_location.set) * Cfg.ways + int'(cmd_location.way) == scrub_line_index) &&
      (line_written_at[scrub_line_index] < scrub_read_at));
`endif

endmodule
