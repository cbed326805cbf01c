typedef logic [AxiIdBits-1:0] axi_id_t;

class svl2_tb_axi_read;
  axi_id_t id;
  line_addr_t line;
  longint accepted;
  longint ready;
  logic [1:0] resp;
  logic [1:0] beat_resp[2];
  line_data_t data;
endclass

class svl2_tb_axi_write;
  axi_id_t id;
  line_addr_t line;
  longint accepted;
  longint ready;
  logic [1:0] resp;
endclass

class svl2_tb_axi_mem;
  svl2_tb_ref model;
  svl2_tb_memory memory;
  int banks;
  longint now;

  // knobs
  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int r_valid_pct = 100;
  int b_valid_pct = 100;
  int rd_lat_min = 20;
  int rd_lat_max = 40;
  int wr_lat_min = 4;
  int wr_lat_max = 20;
  int rd_err_pml = 0;
  int rd_err_one_pml = 0;
  int rd_err_beat = -1;
  int wr_err_pml = 0;
  bit hold_ar;
  bit hold_aw;
  bit hold_w;
  bit hold_r;
  bit hold_b;
  logic [1:0] force_rd_resp[line_addr_t];
  logic [1:0] force_wr_resp[line_addr_t];
  bit hold_rd_line[line_addr_t];

  // inputs, sampled at the clock edge
  logic in_arvalid;
  axi_id_t in_arid;
  logic [39:0] in_araddr;
  logic [7:0] in_arlen;
  logic [2:0] in_arsize;
  logic [1:0] in_arburst;
  logic in_rready;
  logic in_awvalid;
  axi_id_t in_awid;
  logic [39:0] in_awaddr;
  logic [7:0] in_awlen;
  logic [2:0] in_awsize;
  logic [1:0] in_awburst;
  logic in_wvalid;
  logic [255:0] in_wdata;
  logic [31:0] in_wstrb;
  logic in_wlast;
  logic in_bready;

  // outputs
  logic out_arready;
  logic out_rvalid;
  axi_id_t out_rid;
  logic [255:0] out_rdata;
  logic [1:0] out_rresp;
  logic out_rlast;
  logic out_awready;
  logic out_wready;
  logic out_bvalid;
  axi_id_t out_bid;
  logic [1:0] out_bresp;

  // stability of payloads held by the master
  bit ar_waiting;
  logic [63:0] ar_held;
  bit aw_waiting;
  logic [63:0] aw_held;
  bit w_waiting;
  logic [288:0] w_held;

  svl2_tb_axi_read reads[$];
  svl2_tb_axi_read r_burst;
  int r_beat;
  svl2_tb_axi_write aws[$];
  logic [288:0] w_beats[$];
  svl2_tb_axi_write bq[$];
  int writes_in_flight[line_addr_t];
  bit read_ids[int];

  // observation for directed tests
  int max_reads;
  line_addr_t aw_seen[$];
  line_addr_t ar_seen[$];

  function new(int num_banks, svl2_tb_ref ref_model, svl2_tb_memory mem);
    banks = num_banks;
    model = ref_model;
    memory = mem;
    reset();
  endfunction

  function void fail(string msg);
    model.fail($sformatf("axi: %s", msg));
  endfunction

  function void reset();
    reads.delete();
    r_burst = null;
    r_beat = 0;
    aws.delete();
    w_beats.delete();
    bq.delete();
    writes_in_flight.delete();
    read_ids.delete();
    ar_waiting = 0;
    aw_waiting = 0;
    w_waiting = 0;
    out_arready = 0;
    out_rvalid = 0;
    out_rid = '0;
    out_rdata = '0;
    out_rresp = '0;
    out_rlast = 0;
    out_awready = 0;
    out_wready = 0;
    out_bvalid = 0;
    out_bid = '0;
    out_bresp = '0;
  endfunction

  function bit idle();
    return reads.size() == 0 && r_burst == null && aws.size() == 0 && w_beats.size() == 0 &&
        bq.size() == 0 && !out_rvalid && !out_bvalid;
  endfunction

  function string describe();
    return $sformatf("axi: %0d reads, %0d writes awaiting data, %0d W beats, %0d B pending",
                     reads.size() + (r_burst != null), aws.size(), w_beats.size(), bq.size());
  endfunction

  function int latency(int low, int high);
    return (high > low) ? $urandom_range(high, low) : low;
  endfunction

  function logic [1:0] pick_resp(line_addr_t line, bit is_read);
    if (is_read && force_rd_resp.exists(line)) begin
      logic [1:0] resp = force_rd_resp[line];
      force_rd_resp.delete(line);
      return resp;
    end
    if (!is_read && force_wr_resp.exists(line)) begin
      logic [1:0] resp = force_wr_resp[line];
      force_wr_resp.delete(line);
      return resp;
    end
    if (chance_pml(is_read ? rd_err_pml : wr_err_pml)) return chance(50) ? 2'b10 : 2'b11;
    return 2'b00;
  endfunction

  function void check_shape(string channel, logic [39:0] addr, logic [7:0] len, logic [2:0] size,
                            logic [1:0] burst);
    if (len != 8'd1 || size != 3'd5 || burst != 2'b01) begin
      fail($sformatf("%s burst LEN %0d SIZE %0d BURST %0d, expected LEN 1 SIZE 5 INCR", channel,
                     len, size, burst));
    end
    if (addr[5:0] != 6'd0) fail($sformatf("%s address 0x%010h is not line aligned", channel, addr));
  endfunction

  function void stability();
    logic [63:0] ar_now;
    logic [63:0] aw_now;
    logic [288:0] w_now;
    ar_now = {in_arid, in_araddr, in_arlen, in_arsize, in_arburst};
    aw_now = {in_awid, in_awaddr, in_awlen, in_awsize, in_awburst};
    w_now = {in_wlast, in_wstrb, in_wdata};
    if (ar_waiting && (!in_arvalid || ar_now !== ar_held)) fail("AR changed while waiting for ARREADY");
    if (aw_waiting && (!in_awvalid || aw_now !== aw_held)) fail("AW changed while waiting for AWREADY");
    if (w_waiting && (!in_wvalid || w_now !== w_held)) fail("W changed while waiting for WREADY");
    ar_waiting = in_arvalid && !out_arready;
    aw_waiting = in_awvalid && !out_awready;
    w_waiting = in_wvalid && !out_wready;
    ar_held = ar_now;
    aw_held = aw_now;
    w_held = w_now;
  endfunction

  function void accept_ar();
    svl2_tb_axi_read r;
    line_addr_t line;
    if (!(in_arvalid && out_arready)) return;
    check_shape("AR", in_araddr, in_arlen, in_arsize, in_arburst);
    line = line_addr_t'(in_araddr >> LineOffsetBits);
    if (banks > 1 && in_arid[AxiIdBits-1] != line[0]) begin
      fail($sformatf("ARID %0h does not name bank %0d of line 0x%09h", in_arid, line[0], line));
    end
    if (read_ids.exists(int'(in_arid))) fail($sformatf("ARID %0h reused while outstanding", in_arid));
    if (writes_in_flight.exists(line)) begin
      fail($sformatf("read of line 0x%09h while its write-back is outstanding", line));
    end
    read_ids[int'(in_arid)] = 1;
    r = new();
    r.id = in_arid;
    r.line = line;
    r.accepted = now;
    r.ready = now + latency(rd_lat_min, rd_lat_max);
    r.resp = pick_resp(line, 1);
    r.data = memory.read(line);
    r.beat_resp[0] = r.resp;
    r.beat_resp[1] = r.resp;

    // an error on one beat only, the other beat OKAY
    if (r.resp != 2'b00 && rd_err_one_pml != 0 && chance_pml(rd_err_one_pml)) begin
      int beat = (rd_err_beat >= 0) ? rd_err_beat : int'(chance(50));
      r.beat_resp[1-beat] = 2'b00;
    end
    for (int b = 0; b < 2; b++) begin
      if (r.beat_resp[b] != 2'b00) r.data[b*256+:256] = r.data[b*256+:256] ^ {8{32'hdead_beef}};
    end
    model.on_mem_read(line);
    ar_seen.push_back(line);
    reads.push_back(r);
    if (reads.size() > max_reads) max_reads = reads.size();
  endfunction

  function void accept_aw();
    svl2_tb_axi_write w;
    line_addr_t line;
    if (!(in_awvalid && out_awready)) return;
    check_shape("AW", in_awaddr, in_awlen, in_awsize, in_awburst);
    line = line_addr_t'(in_awaddr >> LineOffsetBits);
    if (banks > 1 && in_awid[AxiIdBits-1] != line[0]) begin
      fail($sformatf("AWID %0h does not name bank %0d of line 0x%09h", in_awid, line[0], line));
    end
    if (writes_in_flight.exists(line)) fail($sformatf("second write of line 0x%09h in flight", line));
    writes_in_flight[line] = 1;
    w = new();
    w.id = in_awid;
    w.line = line;
    w.accepted = now;
    aws.push_back(w);
    aw_seen.push_back(line);
  endfunction

  function void accept_w();
    if (!(in_wvalid && out_wready)) return;
    w_beats.push_back({in_wlast, in_wstrb, in_wdata});
  endfunction

  // W beats follow AW order, two per burst
  function void match_writes();
    svl2_tb_axi_write w;
    logic [288:0] beat0;
    logic [288:0] beat1;
    line_data_t data;
    while (aws.size() != 0 && w_beats.size() >= 2) begin
      w = aws.pop_front();
      beat0 = w_beats.pop_front();
      beat1 = w_beats.pop_front();
      if (beat0[288] || !beat1[288]) fail($sformatf("WLAST on beats %0b%0b of line 0x%09h", beat0[288],
                                                    beat1[288], w.line));
      if (beat0[287:256] != '1 || beat1[287:256] != '1) fail("WSTRB is not all ones");
      data = {beat1[255:0], beat0[255:0]};
      w.resp = pick_resp(w.line, 0);
      if (w.resp == 2'b00) memory.write(w.line, data);
      model.on_mem_write(w.line, data, w.resp);
      w.ready = now + latency(wr_lat_min, wr_lat_max);
      bq.push_back(w);
    end
  endfunction

  function void drive_r();
    if (out_rvalid && in_rready) begin
      if (r_beat == 1) begin
        read_ids.delete(int'(r_burst.id));
        model.on_fill_done(r_burst.line, (r_burst.beat_resp[0] != 2'b00) ? r_burst.beat_resp[0] :
                                                                            r_burst.beat_resp[1]);
        r_burst = null;
        r_beat = 0;
      end else begin
        r_beat = 1;
      end
      out_rvalid = 0;
    end
    if (out_rvalid) return;
    if (r_burst == null) begin
      // any ready burst whose ID has no older read waiting
      for (int i = 0; i < reads.size(); i++) begin
        bit older = 0;
        if (reads[i].ready > now || hold_rd_line.exists(reads[i].line)) continue;
        for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older = 1;
        if (older) continue;
        r_burst = reads[i];
        reads.delete(i);
        r_beat = 0;
        break;
      end
    end
    if (r_burst == null || hold_r || !chance(r_valid_pct)) return;
    out_rvalid = 1;
    out_rid = r_burst.id;
    out_rresp = r_burst.beat_resp[r_beat];
    out_rlast = (r_beat == 1);
    out_rdata = r_burst.data[r_beat*256+:256];
  endfunction

  function void drive_b();
    if (out_bvalid && in_bready) begin
      svl2_tb_axi_write w = bq[0];
      void'(bq.pop_front());
      writes_in_flight.delete(w.line);
      out_bvalid = 0;
    end
    if (out_bvalid || hold_b || bq.size() == 0) return;
    if (bq[0].ready > now || !chance(b_valid_pct)) return;
    out_bvalid = 1;
    out_bid = bq[0].id;
    out_bresp = bq[0].resp;
  endfunction

  function void tick(longint cycle);
    now = cycle;
    stability();
    accept_ar();
    accept_aw();
    accept_w();
    match_writes();
    drive_r();
    drive_b();
    out_arready = !hold_ar && chance(ar_ready_pct);
    out_awready = !hold_aw && chance(aw_ready_pct);
    out_wready = !hold_w && chance(w_ready_pct);
  endfunction
endclass
