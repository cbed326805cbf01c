module svl2_tb_data;

  import svl2_pkg::*;

  `include "svl2_tb_secded_model.svh"

  localparam svl2_cfg_t Cfg = `SVL2_TB_CFG;
  localparam int Lines = Cfg.sets * Cfg.ways;
  localparam int SetBits = idx_bits(Cfg.sets);
  localparam int WayBits = idx_bits(Cfg.ways);
  localparam int WayShift = $clog2(Cfg.ways);
  localparam int WordBits = 64;
  localparam int CheckBits = 8;
  localparam int CodeBits = LineBits + WordsPerLine * CheckBits;
  // ram command in s3 at cycle k - 1, the rest of the command in s4 at cycle k: events at
  // k + 2, the response slot at k + 3
  localparam int EventLatency = 2;
  localparam int RspLatency = 3;
  // cycles from the choice of a scrub to its s3, two today and three with early arbitration
  localparam int MinCheckDelay = 2;
  localparam int MaxCheckDelay = 3;

  typedef logic [CodeBits-1:0] codeword_t;

  // dut
  logic                               clk;
  logic                               rst_n = 1'b0;
  logic                               ram_valid = 1'b0;
  logic                               ram_write = 1'b0;
  logic           [      SetBits-1:0] ram_set = '0;
  logic           [      WayBits-1:0] ram_way = '0;
  svl2_line_t                         ram_wdata = '0;
  logic                               cmd_valid = 1'b0;
  svl2_data_cmd_t                     cmd = '0;
  logic           [    Cfg.cores-1:0] rsp_valid;
  svl2_rsp_msg_t  [    Cfg.cores-1:0] rsp;
  logic           [    Cfg.cores-1:0] rsp_pop = '0;
  logic                               wbuf_valid;
  logic           [MaxWbufIdBits-1:0] wbuf_idx;
  svl2_line_t                         wbuf_line;
  logic                               scrub_valid;
  logic                               scrub_ready = 1'b0;
  logic           [      SetBits-1:0] scrub_set;
  logic           [      WayBits-1:0] scrub_way;
  svl2_line_t                         scrub_line;
  logic                               scrub_check = 1'b0;
  logic                               scrub_cancel;
  logic                               corr_err;
  logic                               scrub_drop;
  logic                               err_valid;
  line_addr_t                         err_line;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  svl2_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ram_valid_i  (ram_valid),
      .ram_write_i  (ram_write),
      .ram_set_i    (ram_set),
      .ram_way_i    (ram_way),
      .ram_wdata_i  (ram_wdata),
      .cmd_valid_i  (cmd_valid),
      .cmd_i        (cmd),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .rsp_pop_i    (rsp_pop),
      .wbuf_valid_o (wbuf_valid),
      .wbuf_idx_o   (wbuf_idx),
      .wbuf_line_o  (wbuf_line),
      .scrub_valid_o(scrub_valid),
      .scrub_ready_i(scrub_ready),
      .scrub_set_o  (scrub_set),
      .scrub_way_o  (scrub_way),
      .scrub_line_o (scrub_line),
      .scrub_check_i(scrub_check),
      .scrub_cancel_o(scrub_cancel),
      .corr_err_o   (corr_err),
      .scrub_drop_o (scrub_drop),
      .err_valid_o  (err_valid),
      .err_line_o   (err_line),
      .ecc_inject_i ('0),
      .ecc_inject_done_o(),
      .io_valid_o   (),
      .io_rsp_o     (),
      .io_pop_i     (1'b0),
      .base_valid_o (),
      .base_mshr_o  (),
      .base_line_o  ()
  );

  // reference state of the array
  svl2_line_t golden[Lines];
  codeword_t  stored[Lines];

  function automatic int line_index(int set, int way);
    return (set << WayShift) | way;
  endfunction

  function automatic line_addr_t line_address(int set, int way);
    // any distinct address per location will do; the unit only passes it through
    return line_addr_t'({way[7:0], set[15:0], 8'h5a});
  endfunction

  function automatic codeword_t encode_line(svl2_line_t line);
    codeword_t codeword;
    for (int word = 0; word < WordsPerLine; word++) begin
      codeword[word*WordBits+:WordBits] = line.data[word*WordBits+:WordBits];
      codeword[LineBits+word*CheckBits+:CheckBits] =
          model_encode(line.data[word*WordBits+:WordBits], line.poison[word]);
    end
    return codeword;
  endfunction

  typedef struct {
    svl2_line_t line;
    int corrected;
    int uncorrectable;
    int poisoned;
  } line_result_t;

  function automatic line_result_t decode_line(codeword_t codeword);
    line_result_t result;
    result.corrected = 0;
    result.uncorrectable = 0;
    result.poisoned = 0;
    for (int word = 0; word < WordsPerLine; word++) begin
      code_result_t word_result;
      word_result = model_decode({codeword[LineBits+word*CheckBits+:CheckBits],
                                  codeword[word*WordBits+:WordBits]});
      result.line.data[word*WordBits+:WordBits] = word_result.data;
      result.line.poison[word] = (word_result.status == CODE_UNCORRECTABLE) ||
          (word_result.status == CODE_POISONED);
      result.corrected += int'(word_result.status == CODE_CORRECTED);
      result.uncorrectable += int'(word_result.status == CODE_UNCORRECTABLE);
      result.poisoned += int'(word_result.status == CODE_POISONED);
    end
    return result;
  endfunction

  function automatic svl2_line_t random_line(int poison_percent);
    svl2_line_t line;
    for (int i = 0; i < LineBits / 32; i++) line.data[i*32+:32] = $urandom();
    for (int word = 0; word < WordsPerLine; word++) begin
      line.poison[word] = ($urandom_range(99) < poison_percent);
    end
    return line;
  endfunction

  // flip one stored bit in the dut's array and in the reference copy, after the rising edge so
  // that a write driven in this cycle has landed
  task automatic inject(int index, int position);
    @(posedge clk);
    #1;
    u_data.u_ram.gen_model.mem_q[index][position] = ~u_data.u_ram.gen_model.mem_q[index][position];
    stored[index][position] = ~stored[index][position];
  endtask

  // commands as the tests describe them
  typedef struct {
    data_kind_e kind;
    int set;
    int way;
    svl2_line_t wdata;
    logic rsp_valid;
    int core;
    rsp_op_e op;
    logic has_data;
    logic wbuf_valid;
    int wbuf;
  } tb_cmd_t;

  // expected outputs
  typedef struct {
    int due;
    logic read;
    logic corrected;
    logic uncorrectable;
    logic wbuf_valid;
    int wbuf;
    svl2_line_t line;
    int set;
    int way;
    logic scrub_ok;
    logic faithful;
  } event_t;

  typedef struct {
    int visible;
    svl2_rsp_msg_t msg;
  } rsp_exp_t;

  // an issued entry was chosen by the tag pipe and is checked in s3 at check_due
  typedef struct {
    int set;
    int way;
    svl2_line_t line;
    logic faithful;
    logic issued;
    logic cancelled;
    int check_due;
  } scrub_exp_t;

  event_t events[$];
  rsp_exp_t rsp_expected[Cfg.cores][$];
  scrub_exp_t scrub_model[$];
  tb_cmd_t s4_cmd;
  int outstanding[Cfg.cores];

  int cycle = 0;
  int errors = 0;
  int pop_percent = 100;
  int ready_percent = 100;

  // statistics, also used to prove that each case was reached
  int count_corrected_reads = 0;
  int count_uncorrectable_reads = 0;
  int count_poisoned_words = 0;
  int count_scrub_issued = 0;
  int count_scrub_dropped = 0;
  int count_scrub_cancel_flight = 0;
  int count_scrub_cancel_queue = 0;
  int count_scrub_cancel_issued = 0;
  int count_scrub_cancel_choice = 0;
  int count_scrub_cancel_check = 0;
  int count_rsp_checked = 0;
  int count_header_only = 0;
  int count_wbuf = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic tb_cmd_t idle_cmd();
    tb_cmd_t c;
    c.kind = DATA_NONE;
    c.set = 0;
    c.way = 0;
    c.wdata = '0;
    c.rsp_valid = 1'b0;
    c.core = 0;
    c.op = RSP_COMP;
    c.has_data = 1'b0;
    c.wbuf_valid = 1'b0;
    c.wbuf = 0;
    return c;
  endfunction

  function automatic logic is_write(data_kind_e kind);
    return (kind == DATA_WRITE) || (kind == DATA_WRITE_FWD);
  endfunction

  function automatic logic is_active(tb_cmd_t c);
    return (c.kind != DATA_NONE) || c.rsp_valid;
  endfunction

  function automatic logic hits_head(tb_cmd_t c);
    return is_write(c.kind) && (scrub_model.size() != 0) && scrub_model[0].issued &&
        (c.set == scrub_model[0].set) && (c.way == scrub_model[0].way);
  endfunction

  // one cycle, called at the falling edge where the inputs change: ram_cmd goes to the ram
  // pins, the command of the last call is the s4 command, and check is the s3 check of the
  // issued scrub
  task automatic tick(tb_cmd_t ram_cmd, logic check);
    logic handshake;
    logic cancel_seen;
    svl2_data_cmd_t next;
    tb_cmd_t c;
    cycle++;
    c = s4_cmd;
    s4_cmd = ram_cmd;
    cancel_seen = scrub_cancel;

    ram_valid = (ram_cmd.kind != DATA_NONE);
    ram_write = is_write(ram_cmd.kind);
    ram_set = SetBits'(ram_cmd.set);
    ram_way = WayBits'(ram_cmd.way);
    ram_wdata = ram_cmd.wdata;
    scrub_check = check;

    // response slots: presence and order
    for (int core = 0; core < Cfg.cores; core++) begin
      logic expect_valid;
      expect_valid = (rsp_expected[core].size() != 0) && (rsp_expected[core][0].visible <= cycle);
      if (rsp_valid[core] !== expect_valid) begin
        fail($sformatf(
             "core %0d response valid %0d, expected %0d", core, rsp_valid[core], expect_valid));
      end
      rsp_pop[core] = 1'b0;
      if (rsp_valid[core] && expect_valid && ($urandom_range(99) < pop_percent)) begin
        svl2_rsp_msg_t want;
        want = rsp_expected[core][0].msg;
        if (rsp[core].op != want.op || rsp[core].txn != want.txn ||
            rsp[core].grant != want.grant || rsp[core].part != want.part ||
            rsp[core].has_data != want.has_data ||
            (want.has_data && rsp[core].line_data != want.line_data)) begin
          fail($sformatf(
               "core %0d response op %0d txn %0d data %0d, expected op %0d txn %0d",
               core,
               rsp[core].op,
               rsp[core].txn,
               rsp[core].has_data,
               want.op,
               want.txn
               ));
          if (want.has_data && rsp[core].line_data.poison != want.line_data.poison) begin
            fail($sformatf(
                 "  poison %b, expected %b", rsp[core].line_data.poison, want.line_data.poison));
          end
        end
        rsp_expected[core].pop_front();
        outstanding[core]--;
        rsp_pop[core] = 1'b1;
        count_rsp_checked++;
      end
    end

    // scrub head against the reference queue
    if (scrub_valid !== (scrub_model.size() != 0 && !scrub_model[0].issued)) begin
      fail($sformatf("scrub valid %0d, reference queue holds %0d", scrub_valid, scrub_model.size()
           ));
    end else if (scrub_valid) begin
      if (int'(scrub_set) != scrub_model[0].set || int'(scrub_way) != scrub_model[0].way ||
          scrub_line != scrub_model[0].line) begin
        fail($sformatf(
             "scrub op set %0d way %0d, expected set %0d way %0d or line differs",
             scrub_set,
             scrub_way,
             scrub_model[0].set,
             scrub_model[0].way
             ));
      end
    end

    // the tag pipe may choose a scrub while a write to its line is in s4
    scrub_ready = ($urandom_range(99) < ready_percent);
    handshake = scrub_valid && scrub_ready;
    if (handshake) begin
      scrub_model[0].issued = 1'b1;
      scrub_model[0].cancelled = 1'b0;
      scrub_model[0].check_due = cycle + $urandom_range(MaxCheckDelay, MinCheckDelay);
      count_scrub_issued++;
      if (hits_head(c)) count_scrub_cancel_choice++;
    end

    // drive the command and update the reference
    next = '0;
    next.kind = c.kind;
    next.set = 16'(c.set);
    next.way = 16'(c.way);
    next.line = line_address(c.set, c.way);
    next.wdata = c.wdata;
    next.rsp_valid = c.rsp_valid;
    next.rsp_dest = requester_t'(c.core);
    next.rsp.op = c.op;
    next.rsp.txn = txn_id_t'($urandom());
    next.rsp.grant = grant_id_t'($urandom());
    next.rsp.part = part_id_t'($urandom());
    next.rsp.has_data = c.has_data;
    next.rsp.line_data = random_line(50);
    next.wbuf_valid = c.wbuf_valid;
    next.wbuf = MaxWbufIdBits'(c.wbuf);
    cmd = next;
    cmd_valid = is_active(c) || ($urandom_range(3) == 0);

    if (is_write(c.kind)) begin
      int index;
      index = line_index(c.set, c.way);
      golden[index] = c.wdata;
      stored[index] = encode_line(c.wdata);
      // cancel scrubs queued or in flight for this location; the issued head stays until its
      // check
      for (int i = scrub_model.size() - 1; i >= 0; i--) begin
        if (scrub_model[i].set == c.set && scrub_model[i].way == c.way) begin
          if (scrub_model[i].issued) begin
            if (!scrub_model[i].cancelled) count_scrub_cancel_issued++;
            scrub_model[i].cancelled = 1'b1;
          end else begin
            scrub_model.delete(i);
            count_scrub_cancel_queue++;
          end
        end
      end
      foreach (events[i]) begin
        if (events[i].scrub_ok && events[i].set == c.set && events[i].way == c.way) begin
          events[i].scrub_ok = 1'b0;
          count_scrub_cancel_flight++;
        end
      end
    end

    if (c.kind == DATA_READ || c.rsp_valid) begin
      event_t expected;
      line_result_t result;
      expected.due = cycle + EventLatency;
      expected.read = (c.kind == DATA_READ);
      expected.set = c.set;
      expected.way = c.way;
      expected.wbuf_valid = c.wbuf_valid;
      expected.wbuf = c.wbuf;
      expected.corrected = 1'b0;
      expected.uncorrectable = 1'b0;
      expected.scrub_ok = 1'b0;
      expected.line = '0;
      expected.faithful = 1'b1;
      if (expected.read) begin
        result = decode_line(stored[line_index(c.set, c.way)]);
        expected.line = result.line;
        // three flips, or one on a poisoned word, can be miscorrected
        expected.faithful = (result.line == golden[line_index(c.set, c.way)]);
        expected.corrected = (result.corrected != 0);
        expected.uncorrectable = (result.uncorrectable != 0);
        expected.scrub_ok = expected.corrected && !expected.uncorrectable && !c.wbuf_valid;
        count_corrected_reads += int'(expected.corrected);
        count_uncorrectable_reads += int'(expected.uncorrectable);
        count_poisoned_words += result.poisoned;
      end
      events.push_back(expected);

      if (c.rsp_valid) begin
        rsp_exp_t response;
        response.visible = cycle + RspLatency;
        response.msg = next.rsp;
        if (c.kind == DATA_READ) begin
          response.msg.line_data = result.line;
        end else if (c.kind == DATA_WRITE_FWD) begin
          response.msg.line_data = c.wdata;
        end
        count_header_only += int'(!c.has_data);
        rsp_expected[c.core].push_back(response);
      end
    end

    // s3 check of the issued scrub, which leaves the queue here; the engine has already sent
    // the rewrite to the ram pins unless the unit cancelled it
    if (check) begin
      if (scrub_model.size() == 0 || !scrub_model[0].issued) begin
        fail("scrub check without an issued scrub");
      end else begin
        if (cancel_seen !== scrub_model[0].cancelled) begin
          fail($sformatf("scrub cancel %0d, expected %0d", cancel_seen, scrub_model[0].cancelled));
        end
        if (!scrub_model[0].cancelled && scrub_model[0].faithful &&
            scrub_model[0].line != golden[line_index(scrub_model[0].set, scrub_model[0].way)])
        begin
          fail("scrub line differs from the line last written");
        end
        count_scrub_cancel_check += int'(scrub_model[0].cancelled);
        void'(scrub_model.pop_front());
      end
    end else if (cancel_seen && (scrub_model.size() == 0 || !scrub_model[0].issued)) begin
      fail("scrub cancel without an issued scrub");
    end

    // outputs of the command two cycles back
    #1;
    if (events.size() != 0 && events[0].due == cycle) begin
      event_t due;
      due = events.pop_front();
      if (corr_err !== due.corrected)
        fail($sformatf("corr_err %0d expected %0d", corr_err, due.corrected));
      if (err_valid !== due.uncorrectable) begin
        fail($sformatf("err_valid %0d expected %0d", err_valid, due.uncorrectable));
      end
      if (err_valid && err_line != line_address(due.set, due.way)) begin
        fail("error event line wrong");
      end
      if (wbuf_valid !== (due.read && due.wbuf_valid)) fail("wbuf valid wrong");
      if (wbuf_valid && (int'(wbuf_idx) != due.wbuf || wbuf_line != due.line)) begin
        fail("wbuf index or line wrong");
      end
      count_wbuf += int'(wbuf_valid);
      if (due.scrub_ok) begin
        if (scrub_model.size() < Cfg.scrub_entries) begin
          scrub_exp_t entry;
          entry.set = due.set;
          entry.way = due.way;
          entry.line = due.line;
          entry.faithful = due.faithful;
          entry.issued = 1'b0;
          entry.cancelled = 1'b0;
          entry.check_due = 0;
          scrub_model.push_back(entry);
          if (scrub_drop) fail("scrub dropped with room in the queue");
        end else begin
          if (!scrub_drop) fail("full scrub queue did not report the drop");
          count_scrub_dropped++;
        end
      end else if (scrub_drop) begin
        fail("scrub drop without a corrected read");
      end
    end else begin
      if (corr_err || err_valid || wbuf_valid || scrub_drop) begin
        fail("event pulse without a command");
      end
    end
  endtask

  function automatic logic slot_free(tb_cmd_t c);
    return !c.rsp_valid || (outstanding[c.core] < Cfg.rsp_slots);
  endfunction

  // the engine drives one command per cycle: the s3 slot of an issued scrub first, which
  // rewrites the line unless the unit cancels it, as the tag pipe does, then the test's
  // commands once their core has a response slot
  tb_cmd_t requested[$];
  logic reset_request;
  event ticked;

  always begin : engine
    @(negedge clk);
    if (reset_request) begin
      reset_unit();
      reset_request = 1'b0;
    end
    if (rst_n) begin
      tb_cmd_t c;
      logic check;
      check = (scrub_model.size() != 0) && scrub_model[0].issued &&
          (scrub_model[0].check_due == cycle + 1);
      if (check) begin
        c = idle_cmd();
        if (!scrub_cancel) begin
          c.kind = DATA_WRITE;
          c.set = scrub_model[0].set;
          c.way = scrub_model[0].way;
          c.wdata = scrub_model[0].line;
        end
      end else if (requested.size() != 0 && slot_free(requested[0])) begin
        c = requested.pop_front();
        if (c.rsp_valid) outstanding[c.core]++;
      end else begin
        c = idle_cmd();
      end
      tick(c, check);
    end
    ->ticked;
  end

  task automatic issue(tb_cmd_t c);
    requested.push_back(c);
    while (requested.size() != 0) @(ticked);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(ticked);
  endtask

  task automatic drain();
    pop_percent   = 100;
    ready_percent = 100;
    idle(24);
    for (int core = 0; core < Cfg.cores; core++) begin
      if (rsp_expected[core].size() != 0) fail($sformatf("core %0d responses missing", core));
    end
    if (events.size() != 0 || scrub_model.size() != 0) fail("events or scrubs left over");
  endtask

  function automatic tb_cmd_t write_cmd(int set, int way, svl2_line_t line);
    tb_cmd_t c;
    c = idle_cmd();
    c.kind = DATA_WRITE;
    c.set = set;
    c.way = way;
    c.wdata = line;
    return c;
  endfunction

  function automatic tb_cmd_t read_cmd(int set, int way, int core);
    tb_cmd_t c;
    c = idle_cmd();
    c.kind = DATA_READ;
    c.set = set;
    c.way = way;
    c.rsp_valid = 1'b1;
    c.core = core;
    c.op = ($urandom_range(1) != 0) ? RSP_GRANT_E : RSP_GRANT_S;
    c.has_data = 1'b1;
    return c;
  endfunction

  function automatic tb_cmd_t victim_cmd(int set, int way, int wbuf);
    tb_cmd_t c;
    c = idle_cmd();
    c.kind = DATA_READ;
    c.set = set;
    c.way = way;
    c.wbuf_valid = 1'b1;
    c.wbuf = wbuf;
    return c;
  endfunction

  function automatic tb_cmd_t header_cmd(int core, rsp_op_e op);
    tb_cmd_t c;
    c = idle_cmd();
    c.rsp_valid = 1'b1;
    c.core = core;
    c.op = op;
    return c;
  endfunction

  function automatic tb_cmd_t forward_cmd(int set, int way, int core, svl2_line_t line);
    tb_cmd_t c;
    c = write_cmd(set, way, line);
    c.kind = DATA_WRITE_FWD;
    c.rsp_valid = 1'b1;
    c.core = core;
    c.op = RSP_GRANT_E;
    c.has_data = 1'b1;
    return c;
  endfunction

  function automatic tb_cmd_t random_cmd(int set_pool);
    int set;
    int way;
    int core;
    int choice;
    set = $urandom_range(set_pool - 1);
    way = $urandom_range(Cfg.ways - 1);
    core = $urandom_range(Cfg.cores - 1);
    choice = $urandom_range(99);
    if (choice < 35) return read_cmd(set, way, core);
    if (choice < 45) return victim_cmd(set, way, $urandom_range(Cfg.wbufs - 1));
    if (choice < 60) return write_cmd(set, way, random_line(5));
    if (choice < 70) begin
      tb_cmd_t c;
      c = write_cmd(set, way, random_line(5));
      c.rsp_valid = 1'b1;
      c.core = core;
      c.op = RSP_COMP;
      return c;
    end
    if (choice < 80) return forward_cmd(set, way, core, random_line(5));
    if (choice < 92) begin
      rsp_op_e op;
      case ($urandom_range(
          3
      ))
        0: op = RSP_COMP;
        1: op = RSP_RETRY;
        2: op = RSP_GRANT_E_DATALESS;
        default: op = RSP_CREDIT;
      endcase
      return header_cmd(core, op);
    end
    return idle_cmd();
  endfunction

  // bit position of codeword bit p (0-71, as model_column orders it) of a word in the array
  function automatic int array_position(int word, int p);
    return (p < 64) ? word * WordBits + p : LineBits + word * CheckBits + p - 64;
  endfunction

  // flip bits ahead of a read: mostly one bit, sometimes two in one word
  task automatic random_errors(int set, int way);
    int index;
    int word;
    int choice;
    index  = line_index(set, way);
    choice = $urandom_range(99);
    word   = $urandom_range(WordsPerLine - 1);
    if (choice < 15) begin
      inject(index, $urandom_range(CodeBits - 1));
    end else if (choice < 20) begin
      int first;
      int second;
      first  = $urandom_range(CodeBitsPerWord - 1);
      second = (first + 1 + $urandom_range(CodeBitsPerWord - 2)) % CodeBitsPerWord;
      inject(index, array_position(word, first));
      inject(index, array_position(word, second));
    end
  endtask

  task automatic check_count(string what, int got, int want);
    if (got != want) fail($sformatf("%s: %0d, expected %0d", what, got, want));
  endtask

  // reset in mid-traffic; the array keeps its contents
  task automatic reset_unit();
    rst_n = 1'b0;
    ram_valid = 1'b0;
    ram_write = 1'b0;
    scrub_check = 1'b0;
    cmd_valid = 1'b0;
    rsp_pop = '0;
    scrub_ready = 1'b0;
    s4_cmd = idle_cmd();
    repeat (3) @(negedge clk);
    if (rsp_valid != '0 || scrub_valid || scrub_cancel || wbuf_valid || corr_err || err_valid)
    begin
      fail("outputs active in reset");
    end
    for (int core = 0; core < Cfg.cores; core++) begin
      rsp_expected[core].delete();
      outstanding[core] = 0;
    end
    events.delete();
    scrub_model.delete();
    rst_n = 1'b1;
  endtask

  task automatic request_reset();
    reset_request = 1'b1;
    while (reset_request) @(ticked);
  endtask

  int seed;
  int set_pool;

  initial begin
    int base_corrected;
    int base_uncorrectable;
    int base_dropped;
    int base_issued;
    int base_cancel;
    int miscorrected;
    int detected;

    reset_request = 1'b0;
    s4_cmd = idle_cmd();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    set_pool = (Cfg.sets < 4) ? Cfg.sets : 4;
    for (int core = 0; core < Cfg.cores; core++) outstanding[core] = 0;

    // a command in the first cycle after reset, then fill the array
    requested.push_back(header_cmd(0, RSP_COMP));
    request_reset();
    for (int set = 0; set < Cfg.sets; set++) begin
      for (int way = 0; way < Cfg.ways; way++) begin
        issue(write_cmd(set, way, random_line(0)));
      end
    end
    issue(read_cmd(0, 0, 0));
    drain();

    // every single-bit error position of the line is corrected and scrubbed
    base_corrected = count_corrected_reads;
    base_issued = count_scrub_issued;
    for (int position = 0; position < CodeBits; position++) begin
      int set;
      int way;
      set = position % Cfg.sets;
      way = (position / Cfg.sets) % Cfg.ways;
      issue(write_cmd(set, way, random_line(0)));
      idle(1);
      inject(line_index(set, way), position);
      issue(read_cmd(set, way, position % Cfg.cores));
      idle(4);
    end
    drain();
    check_count("single-bit reads corrected", count_corrected_reads - base_corrected, CodeBits);
    check_count("single-bit scrubs issued", count_scrub_issued - base_issued, CodeBits);

    // double-bit errors in every word, data and check bits: poisoned response and an event
    base_uncorrectable = count_uncorrectable_reads;
    detected = 0;
    for (int word = 0; word < WordsPerLine; word++) begin
      for (int trial = 0; trial < 40; trial++) begin
        int first;
        int second;
        line_result_t result;
        first  = $urandom_range(CodeBitsPerWord - 1);
        second = (first + 1 + $urandom_range(CodeBitsPerWord - 2)) % CodeBitsPerWord;
        issue(write_cmd(1 % Cfg.sets, 1 % Cfg.ways, random_line(0)));
        idle(1);
        inject(line_index(1 % Cfg.sets, 1 % Cfg.ways), array_position(word, first));
        inject(line_index(1 % Cfg.sets, 1 % Cfg.ways), array_position(word, second));
        result = decode_line(stored[line_index(1%Cfg.sets, 1%Cfg.ways)]);
        if (result.corrected != 0) fail("reference corrected a double-bit error");
        detected += int'(result.uncorrectable != 0);
        if (trial % 2 == 0) begin
          issue(read_cmd(1 % Cfg.sets, 1 % Cfg.ways, trial % Cfg.cores));
        end else begin
          issue(victim_cmd(1 % Cfg.sets, 1 % Cfg.ways, trial % Cfg.wbufs));
        end
      end
    end
    drain();
    check_count("double-bit reads reported", count_uncorrectable_reads - base_uncorrectable,
                detected);
    if (detected < WordsPerLine * 35) fail("too few double-bit cases detected");

    // poison round trip through the array, a forwarded write and a victim read
    base_corrected = count_corrected_reads;
    base_uncorrectable = count_uncorrectable_reads;
    for (int mask = 0; mask < 256; mask++) begin
      svl2_line_t line;
      line = random_line(0);
      line.poison = mask[7:0];
      issue(forward_cmd(2 % Cfg.sets, 0, mask % Cfg.cores, line));
      issue(read_cmd(2 % Cfg.sets, 0, (mask + 1) % Cfg.cores));
      issue(victim_cmd(2 % Cfg.sets, 0, mask % Cfg.wbufs));
    end
    drain();
    check_count("poison round trip corrected", count_corrected_reads - base_corrected, 0);
    check_count("poison round trip uncorrectable", count_uncorrectable_reads - base_uncorrectable,
                0);

    // a single-bit error on a poisoned word, every position: detected and still poisoned
    miscorrected = 0;
    detected = 0;
    for (int p = 0; p < CodeBitsPerWord; p++) begin
      svl2_line_t   line;
      line_result_t result;
      line = random_line(0);
      line.poison = 8'b0000_1000;
      issue(write_cmd(0, 1 % Cfg.ways, line));
      idle(1);
      inject(line_index(0, 1 % Cfg.ways), array_position(3, p));
      result = decode_line(stored[line_index(0, 1%Cfg.ways)]);
      if (result.corrected != 0) miscorrected++;
      if (result.uncorrectable != 0) detected++;
      issue(read_cmd(0, 1 % Cfg.ways, p % Cfg.cores));
    end
    drain();
    $display("single-bit error on a poisoned word: %0d positions detected, %0d miscorrected",
             detected, miscorrected);
    check_count("poisoned word positions detected", detected, CodeBitsPerWord);
    check_count("poisoned word positions miscorrected", miscorrected, 0);

    // header-only and data responses to one core keep their order
    pop_percent = 30;
    for (int i = 0; i < 400; i++) begin
      int core;
      core = $urandom_range(1);
      case (i % 5)
        0: issue(read_cmd(i % Cfg.sets, 0, core));
        1: issue(header_cmd(core, RSP_RETRY));
        2: issue(forward_cmd(i % Cfg.sets, 0, core, random_line(10)));
        3: begin
          tb_cmd_t c;
          c = write_cmd(i % Cfg.sets, 1 % Cfg.ways, random_line(0));
          c.rsp_valid = 1'b1;
          c.core = core;
          c.op = RSP_COMP;
          issue(c);
        end
        default: issue(header_cmd(core, RSP_GRANT_E_DATALESS));
      endcase
    end
    drain();

    // scrub cancelled in the queue by a write to its set and way
    ready_percent = 0;
    base_cancel   = count_scrub_cancel_queue;
    issue(write_cmd(0, 0, random_line(0)));
    idle(1);
    inject(line_index(0, 0), 7);
    issue(read_cmd(0, 0, 0));
    idle(5);
    if (scrub_model.size() != 1) fail("corrected read did not queue a scrub");
    issue(write_cmd(0, 0, random_line(0)));
    idle(3);
    check_count("scrubs cancelled in the queue", count_scrub_cancel_queue - base_cancel, 1);

    // cancelled in flight: the write reaches s4 one and two cycles after the read
    base_cancel = count_scrub_cancel_flight;
    for (int gap = 0; gap < 2; gap++) begin
      inject(line_index(0, 0), 100 + gap);
      issue(read_cmd(0, 0, 1));
      idle(gap);
      issue(write_cmd(0, 0, random_line(0)));
      idle(5);
    end
    check_count("scrubs cancelled in flight", count_scrub_cancel_flight - base_cancel, 2);

    // a scrub chosen while a write to its line is in s4, or written in s4 after its choice and
    // up to its s3 check, is dropped at the check and does not write the line
    drain();
    base_cancel = count_scrub_cancel_check;
    for (int gap = 0; gap < 3; gap++) begin
      ready_percent = 0;
      issue(write_cmd(0, 0, random_line(0)));
      idle(1);
      inject(line_index(0, 0), 200 + gap);
      issue(read_cmd(0, 0, 1));
      idle(5);
      if (scrub_model.size() != 1) fail("corrected read did not queue a scrub");
      if (gap == 0) begin
        issue(write_cmd(0, 0, random_line(0)));
        ready_percent = 100;
      end else begin
        ready_percent = 100;
        if (gap == 2) issue(idle_cmd());
        issue(write_cmd(0, 0, random_line(0)));
      end
      idle(6);
      ready_percent = 0;
      issue(read_cmd(0, 0, 2 % Cfg.cores));
      idle(5);
    end
    check_count("scrubs cancelled after their choice", count_scrub_cancel_check - base_cancel, 3);
    drain();
    ready_percent = 0;

    // a write to another way of the set leaves the scrub queued
    inject(line_index(0, 0), 300);
    issue(read_cmd(0, 0, 2 % Cfg.cores));
    issue(write_cmd(0, 1 % Cfg.ways, random_line(0)));
    idle(5);
    if (Cfg.ways > 1 && scrub_model.size() != 1) fail("write to another way cancelled a scrub");

    // a full queue drops and counts
    base_dropped = count_scrub_dropped;
    for (int i = 0; i < Cfg.scrub_entries + 1; i++) begin
      inject(line_index(1 % Cfg.sets, i % Cfg.ways), 40 + i);
      issue(read_cmd(1 % Cfg.sets, i % Cfg.ways, 3 % Cfg.cores));
    end
    idle(5);
    if (count_scrub_dropped == base_dropped) fail("full scrub queue never dropped");

    // a line with one corrected and one uncorrectable word is logged, not scrubbed
    drain();
    base_issued   = count_scrub_issued;
    ready_percent = 100;
    issue(write_cmd(2 % Cfg.sets, 0, random_line(0)));
    issue(write_cmd(3 % Cfg.sets, 0, random_line(0)));
    idle(1);
    inject(line_index(2 % Cfg.sets, 0), array_position(0, 5));
    inject(line_index(2 % Cfg.sets, 0), array_position(4, 9));
    inject(line_index(2 % Cfg.sets, 0), array_position(4, 66));
    issue(read_cmd(2 % Cfg.sets, 0, 0));
    // a corrected victim read is counted and sent on, not scrubbed
    inject(line_index(3 % Cfg.sets, 0), array_position(6, 70));
    issue(victim_cmd(3 % Cfg.sets, 0, 0));
    drain();
    check_count("scrubs of logged or victim lines", count_scrub_issued - base_issued, 0);

    // random traffic with errors, backpressure and one reset in the middle
    pop_percent   = 60;
    ready_percent = 50;
    for (int i = 0; i < 30000; i++) begin
      tb_cmd_t c;
      c = random_cmd(set_pool);
      if (c.kind == DATA_READ) random_errors(c.set, c.way);
      issue(c);
      if ((i % 1000) == 999) begin
        pop_percent   = $urandom_range(10, 100);
        ready_percent = $urandom_range(0, 100);
      end
      if (i == 15000) begin
        requested.push_back(read_cmd(0, 0, 0));
        request_reset();
      end
    end
    drain();

    $display("reads corrected %0d, uncorrectable %0d, poisoned words %0d", count_corrected_reads,
             count_uncorrectable_reads, count_poisoned_words);
    $display("responses %0d (header only %0d), victim lines %0d", count_rsp_checked,
             count_header_only, count_wbuf);
    $display("scrubs issued %0d, dropped %0d, cancelled in flight %0d, in queue %0d",
             count_scrub_issued, count_scrub_dropped, count_scrub_cancel_flight,
             count_scrub_cancel_queue);
    $display("scrubs cancelled after their choice %0d (written in the choice cycle %0d)",
             count_scrub_cancel_check, count_scrub_cancel_choice);
    if (count_scrub_dropped == 0 || count_scrub_cancel_flight == 0 ||
        count_scrub_cancel_queue == 0 || count_scrub_cancel_check == 0 ||
        count_scrub_cancel_choice == 0 || count_wbuf == 0 || count_header_only == 0) begin
      fail("a case was never reached");
    end

    if (errors == 0) begin
      $display("PASS svl2_tb_data");
    end else begin
      $fatal(1, "FAIL svl2_tb_data: %0d errors", errors);
    end
    $finish;
  end

endmodule
