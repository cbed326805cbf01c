-- Saverne-L2 L1/L2 message protocol: two cores (or one core and the io
-- bridge), one bank with one set of one way, and two lines. With one way a
-- second MSHR could never be used, so there is one.
--
-- Each tag pipe pass is one atomic rule; the pipe model checks pass timing.
-- Credits are replaced by bounded queues. A read-class request enters the
-- pipe when its core sends it, once the core has a free grant entry and
-- response slot, and the bank takes a snoop response when the core sends it.
-- CREDIT is abstracted: a retried request is resent once the bank has a free
-- MSHR and a free wait entry. Data is tracked as fresh or stale, and a store
-- or an io write makes its own copy the only fresh one. A maintenance step is
-- a request of the sequencer, which runs one operation at a time.
--
-- Deadlock freedom is an invariant. In every state the bank is quiescent or
-- a rule other than a new core or io request is enabled, so cores that stop
-- issuing can always drain. This is the check a draining flag would make,
-- without a second copy of the state space.

const
  CoreCount: 2;
  LineCount: 2;
  WayCount: 1;
  MshrCount: 1;
  WaitCount: 1;
  WbufCount: 1;
  WriteCount: 1;
  GrantCount: 1;
  RspSlots: 1;
  SnpSlots: 1;
  IoEnable: false;
  ReadUniqueEnable: true;
  CleanUniqueEnable: true;
  EvictEnable: true;
  DropEnable: true;
  CmoEnable: false;
  CmoByWayEnable: true;

type
  core_t: scalarset(CoreCount);
  line_t: scalarset(LineCount);
  way_t: 0..WayCount-1;
  mshr_t: 0..MshrCount-1;
  wait_pos_t: 0..WaitCount-1;
  wait_cnt_t: 0..WaitCount;
  wbuf_t: 0..WbufCount-1;
  write_pos_t: 0..WriteCount-1;
  write_cnt_t: 0..WriteCount;
  gid_t: 0..GrantCount-1;
  rsp_pos_t: 0..RspSlots-1;
  rsp_cnt_t: 0..RspSlots;
  snp_pos_t: 0..SnpSlots-1;
  snp_cnt_t: 0..SnpSlots;
  data_t: enum { STALE, FRESH };

  mesi_t: enum { I, S, E, M };
  op_t: enum { READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE, WRITE_BACK, EVICT,
               IO_READ, IO_WRITE_FULL, IO_WRITE_PART, CMO_CLEAN, CMO_INV, CMO_CLEAN_INV };
  rsp_op_t: enum { GRANT_S, GRANT_E, GRANT_E_DATALESS, COMP, RETRY };
  snp_op_t: enum { SNP_SHARED, SNP_INV };
  -- per target: decided, sent, then answered with final S (kept) or I (dropped)
  snp_state_t: enum { SNP_IDLE, SNP_DECIDED, SNP_SENT, SNP_KEPT, SNP_DROPPED };
  phase_t: enum { PH_SNOOP, PH_FILL, PH_GRANT, PH_DONE };
  fill_t: enum { FILL_WAIT, FILL_DATA };
  wait_kind_t: enum { WAIT_LINE, WAIT_VICTIM, WAIT_PINNED };
  wbuf_state_t: enum { WBUF_FREE, WBUF_HELD, WBUF_WRITE };
  io_state_t: enum { IO_IDLE, IO_ACTIVE, IO_RETRIED };
  -- a maintenance operation: its step is answered, then its MSHR works, then it waits for writes
  cmo_state_t: enum { CMO_IDLE, CMO_RETRIED, CMO_WAITING, CMO_WORKING, CMO_ENDING };

  request_t: record
    io: boolean;
    core: core_t;
    op: op_t;
    line: line_t;
  end;

  l1_line_t: record
    state: mesi_t;
    data: data_t;
    busy: boolean;
    op: op_t;
    retried: boolean;
    wb_data: data_t;
  end;

  wr_slot_t: record
    valid: boolean;
    op: op_t;
    line: line_t;
    parked: boolean;
  end;

  rsp_t: record
    op: rsp_op_t;
    line: line_t;
    data: data_t;
    gid: gid_t;
  end;

  snp_t: record
    op: snp_op_t;
    line: line_t;
    victim: boolean;
    mshr: mshr_t;
  end;

  snprsp_t: record
    victim: boolean;
    mshr: mshr_t;
    keep: boolean;
    dirty: boolean;
    data: data_t;
  end;

  grant_entry_t: record
    valid: boolean;
    line: line_t;
  end;

  tag_t: record
    valid: boolean;
    line: line_t;
    dirty: boolean;
    excl: boolean;
    pres: array[core_t] of boolean;
  end;

  mshr_rec_t: record
    busy: boolean;
    req: request_t;
    way: way_t;
    phase: phase_t;
    fill: fill_t;
    buf: data_t;
    buf_dirty: boolean;
    snp_op: snp_op_t;
    snp: array[core_t] of snp_state_t;
    victim: boolean;
    vline: line_t;
    vsnp: array[core_t] of snp_state_t;
    vdirty: boolean;
    vneed_wbuf: boolean;
    vwbuf_held: boolean;
    vwbuf: wbuf_t;
    vread: boolean;
    vl1_dirty: boolean;
    cmo: boolean;
    vend: boolean;
  end;

  wait_entry_t: record
    req: request_t;
    holder: mshr_t;
    kind: wait_kind_t;
    ready: boolean;
  end;

  wbuf_rec_t: record
    state: wbuf_state_t;
    line: line_t;
    data: data_t;
    ending: boolean;
  end;

  write_rec_t: record
    line: line_t;
    data: data_t;
    ending: boolean;
  end;

  io_rec_t: record
    state: io_state_t;
    req: request_t;
  end;

  -- written: the line got a new value after the step took it
  cmo_rec_t: record
    state: cmo_state_t;
    op: op_t;
    line: line_t;
    written: boolean;
  end;

var
  l1: array[core_t] of array[line_t] of l1_line_t;
  wrq: array[core_t] of wr_slot_t;
  rspq: array[core_t] of array[rsp_pos_t] of rsp_t;
  rspn: array[core_t] of rsp_cnt_t;
  snpq: array[core_t] of array[snp_pos_t] of snp_t;
  snpn: array[core_t] of snp_cnt_t;
  ack: array[core_t] of array[gid_t] of boolean;
  grants: array[core_t] of array[gid_t] of grant_entry_t;
  tags: array[way_t] of tag_t;
  dram: array[way_t] of data_t;
  mshrs: array[mshr_t] of mshr_rec_t;
  waits: array[wait_pos_t] of wait_entry_t;
  waitn: wait_cnt_t;
  wbufs: array[wbuf_t] of wbuf_rec_t;
  writes: array[write_pos_t] of write_rec_t;
  writen: write_cnt_t;
  mem: array[line_t] of data_t;
  io: io_rec_t;
  cmo: cmo_rec_t;

-- lookups

function is_cmo(op: op_t): boolean;
begin
  return op = CMO_CLEAN | op = CMO_INV | op = CMO_CLEAN_INV;
end;

function grant_holds(c: core_t; l: line_t): boolean;
begin
  return exists g: gid_t do grants[c][g].valid & grants[c][g].line = l end;
end;

function grant_free(c: core_t): boolean;
begin
  return exists g: gid_t do !grants[c][g].valid end;
end;

function rsv_ok(r: request_t): boolean;
begin
  if r.io | is_cmo(r.op) then
    return true;
  end;
  return grant_free(r.core) & rspn[r.core] < RspSlots;
end;

function pending_write(l: line_t): boolean;
begin
  return (exists b: wbuf_t do wbufs[b].state != WBUF_FREE & wbufs[b].line = l end)
       | (exists i: write_pos_t do i < writen & writes[i].line = l end);
end;

function victim_safe(m: mshr_t): boolean;
begin
  return !mshrs[m].victim | !mshrs[m].vdirty | mshrs[m].vread;
end;

function pinned(w: way_t): boolean;
begin
  return exists m: mshr_t do mshrs[m].busy & mshrs[m].way = w end;
end;

function free_mshr_exists(): boolean;
begin
  return exists m: mshr_t do !mshrs[m].busy end;
end;

function others_present(w: way_t; c: core_t): boolean;
begin
  return exists o: core_t do o != c & tags[w].pres[o] end;
end;

function any_present(w: way_t): boolean;
begin
  return exists o: core_t do tags[w].pres[o] end;
end;

function l1_valid_somewhere(l: line_t): boolean;
begin
  return exists c: core_t do l1[c][l].state != I end;
end;

function snoops_open(m: mshr_t): boolean;
begin
  return exists c: core_t do
    mshrs[m].snp[c] = SNP_DECIDED | mshrs[m].snp[c] = SNP_SENT end;
end;

function vsnoops_open(m: mshr_t): boolean;
begin
  return exists c: core_t do
    mshrs[m].vsnp[c] = SNP_DECIDED | mshrs[m].vsnp[c] = SNP_SENT end;
end;

function has_line_waiter(m: mshr_t): boolean;
begin
  return exists p: wait_pos_t do
    p < waitn & waits[p].holder = m & waits[p].kind = WAIT_LINE end;
end;

function first_line_waiter(m: mshr_t): wait_pos_t;
begin
  for p: wait_pos_t do
    if p < waitn & waits[p].holder = m & waits[p].kind = WAIT_LINE then
      return p;
    end;
  end;
  error "no waiter";
end;

-- every other copy of a line goes stale when a new value is made

procedure make_stale(l: line_t);
begin
  if (cmo.state = CMO_WORKING | cmo.state = CMO_ENDING) & !isundefined(cmo.line) then
    if cmo.line = l then
      cmo.written := true;
    end;
  end;
  mem[l] := STALE;
  for c: core_t do
    if l1[c][l].state != I then
      l1[c][l].data := STALE;
    end;
    if l1[c][l].busy & l1[c][l].op = WRITE_BACK then
      l1[c][l].wb_data := STALE;
    end;
    for i: rsp_pos_t do
      if i < rspn[c] & rspq[c][i].line = l & !isundefined(rspq[c][i].data) then
        rspq[c][i].data := STALE;
      end;
    end;
  end;
  for w: way_t do
    if !isundefined(dram[w]) then
      if (tags[w].valid & tags[w].line = l)
         | (!tags[w].valid & exists n: mshr_t do
              mshrs[n].busy & mshrs[n].way = w & mshrs[n].victim & mshrs[n].vline = l end) then
        dram[w] := STALE;
      end;
    end;
  end;
  for n: mshr_t do
    if mshrs[n].busy & mshrs[n].req.line = l & !isundefined(mshrs[n].buf) then
      mshrs[n].buf := STALE;
    end;
  end;
  for b: wbuf_t do
    if wbufs[b].state != WBUF_FREE & wbufs[b].line = l & !isundefined(wbufs[b].data) then
      wbufs[b].data := STALE;
    end;
  end;
  for i: write_pos_t do
    if i < writen & writes[i].line = l then
      writes[i].data := STALE;
    end;
  end;
end;

-- the newest copy on the memory side: a write-back buffer, then a write in flight, then memory

function memory_fresh(l: line_t): boolean;
begin
  for b: wbuf_t do
    if wbufs[b].state != WBUF_FREE & wbufs[b].line = l then
      return !isundefined(wbufs[b].data) & wbufs[b].data = FRESH;
    end;
  end;
  for i: write_pos_t do
    if i < writen & writes[i].line = l then
      return writes[i].data = FRESH;
    end;
  end;
  return mem[l] = FRESH;
end;

-- INV drops every newer copy, so the memory side's copy becomes the line's value

procedure discard_to_memory(l: line_t);
var
  found: boolean;
begin
  make_stale(l);
  found := false;
  for b: wbuf_t do
    if wbufs[b].state != WBUF_FREE & wbufs[b].line = l & !isundefined(wbufs[b].data) then
      wbufs[b].data := FRESH;
      found := true;
    end;
  end;
  for i: write_pos_t do
    if !found & i < writen & writes[i].line = l then
      writes[i].data := FRESH;
      found := true;
    end;
  end;
  if !found then
    mem[l] := FRESH;
  end;
end;

-- queues

procedure send_rsp(c: core_t; op: rsp_op_t; l: line_t);
begin
  assert rspn[c] < RspSlots "response slot reserved";
  rspq[c][rspn[c]].op := op;
  rspq[c][rspn[c]].line := l;
  rspn[c] := rspn[c] + 1;
end;

procedure pop_rsp(c: core_t);
begin
  for i: rsp_pos_t do
    if i + 1 < rspn[c] then
      rspq[c][i] := rspq[c][i + 1];
    end;
  end;
  rspn[c] := rspn[c] - 1;
  undefine rspq[c][rspn[c]];
end;

procedure pop_snp(c: core_t);
begin
  for i: snp_pos_t do
    if i + 1 < snpn[c] then
      snpq[c][i] := snpq[c][i + 1];
    end;
  end;
  snpn[c] := snpn[c] - 1;
  undefine snpq[c][snpn[c]];
end;

procedure remove_wait(p: wait_pos_t);
begin
  for i: wait_pos_t do
    if i >= p & i + 1 < waitn then
      waits[i] := waits[i + 1];
    end;
  end;
  waitn := waitn - 1;
  undefine waits[waitn];
end;

procedure add_wait(r: request_t; kind: wait_kind_t; holder: mshr_t);
begin
  assert waitn < WaitCount "wait pool overflow";
  waits[waitn].req := r;
  waits[waitn].kind := kind;
  waits[waitn].holder := holder;
  waits[waitn].ready := false;
  waitn := waitn + 1;
end;

procedure retry(r: request_t);
begin
  if r.io then
    io.state := IO_RETRIED;
  elsif is_cmo(r.op) then
    cmo.state := CMO_RETRIED;
    cmo.line := r.line;
    undefine cmo.written;
  else
    cover "retry" true;
    send_rsp(r.core, RETRY, r.line);
  end;
end;

procedure release_mshr(m: mshr_t);
begin
  undefine mshrs[m];
  mshrs[m].busy := false;
end;

-- grant or complete a request against the row of way w (D8)

procedure finish(r: request_t; w: way_t);
var
  c: core_t;
  op: rsp_op_t;
  g: gid_t;
  found: boolean;
begin
  assert tags[w].valid & tags[w].line = r.line "finish on the line's own way";
  if r.io then
    switch r.op
    case IO_READ:
      assert dram[w] = FRESH "io read returns the latest value";
    case IO_WRITE_FULL:
      assert !l1_valid_somewhere(r.line) "io full write leaves no L1 copy";
      make_stale(r.line);
      dram[w] := FRESH;
      tags[w].dirty := true;
    case IO_WRITE_PART:
      assert !l1_valid_somewhere(r.line) "io partial write leaves no L1 copy";
      assert dram[w] = FRESH "io merge base is the latest value";
      make_stale(r.line);
      dram[w] := FRESH;
      tags[w].dirty := true;
    else
      error "io op";
    end;
    undefine io.req;
    io.state := IO_IDLE;
    return;
  end;

  c := r.core;
  assert !(tags[w].excl & others_present(w, c)) "no other owner at grant";
  cover "clean unique lost the race"
    !CleanUniqueEnable | (r.op = CLEAN_UNIQUE & !tags[w].pres[c]);
  switch r.op
  case READ_SHARED:
    if others_present(w, c) then
      op := GRANT_S;
    else
      op := GRANT_E;
    end;
  case READ_UNIQUE:
    assert !others_present(w, c) "unique grant with other holders";
    op := GRANT_E;
  case CLEAN_UNIQUE:
    assert !others_present(w, c) "unique grant with other holders";
    if tags[w].pres[c] then
      op := GRANT_E_DATALESS;
    else
      op := GRANT_E;
    end;
  else
    error "core op";
  end;
  tags[w].pres[c] := true;
  tags[w].excl := (op != GRANT_S);

  found := false;
  for i: gid_t do
    if !found & !grants[c][i].valid then
      g := i;
      found := true;
    end;
  end;
  assert found "grant entry reserved";
  grants[c][g].valid := true;
  grants[c][g].line := r.line;
  send_rsp(c, op, r.line);
  rspq[c][rspn[c] - 1].gid := g;
  if op != GRANT_E_DATALESS then
    rspq[c][rspn[c] - 1].data := dram[w];
  end;
end;

-- write-back buffers: taken at allocation when one is free, else later;
-- sent to AXI W at victim release when a write slot is free and no older
-- write of the line awaits its B, else later

function write_ok(b: wbuf_t): boolean;
begin
  return writen < WriteCount
       & !exists i: write_pos_t do i < writen & writes[i].line = wbufs[b].line end;
end;

procedure take_wbuf(m: mshr_t);
var
  found: boolean;
begin
  found := false;
  for b: wbuf_t do
    if !found & wbufs[b].state = WBUF_FREE then
      found := true;
      mshrs[m].vwbuf := b;
      mshrs[m].vwbuf_held := true;
      wbufs[b].state := WBUF_HELD;
      wbufs[b].line := mshrs[m].vline;
      wbufs[b].ending := mshrs[m].vend;
      mshrs[m].vend := false;
    end;
  end;
end;

procedure send_write(b: wbuf_t);
begin
  for i: write_pos_t do
    if i < writen then
      assert writes[i].line != wbufs[b].line "two writes of a line in flight";
    end;
  end;
  writes[writen].line := wbufs[b].line;
  writes[writen].data := wbufs[b].data;
  writes[writen].ending := wbufs[b].ending;
  writen := writen + 1;
  undefine wbufs[b];
  wbufs[b].state := WBUF_FREE;
end;

-- request pass: lock check, hit or miss decision, MSHR allocate or takeover

procedure arm_snoops(m: mshr_t; r: request_t; w: way_t);
begin
  mshrs[m].phase := PH_SNOOP;
  mshrs[m].buf_dirty := false;
  for o: core_t do
    mshrs[m].snp[o] := SNP_IDLE;
  end;
  if r.op = READ_SHARED | r.op = IO_READ then
    mshrs[m].snp_op := SNP_SHARED;
    for o: core_t do
      if tags[w].excl & tags[w].pres[o] then
        mshrs[m].snp[o] := SNP_DECIDED;
      end;
    end;
  else
    mshrs[m].snp_op := SNP_INV;
    for o: core_t do
      if tags[w].pres[o] & (r.io | o != r.core) then
        mshrs[m].snp[o] := SNP_DECIDED;
      end;
    end;
  end;
end;

function needs_snoop(r: request_t; w: way_t): boolean;
begin
  switch r.op
  case READ_SHARED:
    return tags[w].excl & others_present(w, r.core);
  case READ_UNIQUE, CLEAN_UNIQUE:
    return others_present(w, r.core);
  case IO_READ:
    return tags[w].excl;
  case IO_WRITE_FULL, IO_WRITE_PART:
    return any_present(w);
  else
    error "request op";
  end;
end;

-- maintenance step pass: a miss does nothing, a locked line waits, and work takes an MSHR
-- whose victim record is the step's own line

procedure cmo_step_done(l: line_t);
begin
  cmo.state := CMO_WORKING;
  cmo.line := l;
  cmo.written := false;
end;

procedure cmo_pass(r: request_t; replay: boolean; own: mshr_t;
                   wait_ok: boolean; var waited: boolean;
                   var kind: wait_kind_t; var holder: mshr_t);
var
  hit: boolean;
  w: way_t;
  m: mshr_t;
  found: boolean;
  work: boolean;
  dirty: boolean;
begin
  waited := false;

  hit := false;
  for i: way_t do
    if tags[i].valid & tags[i].line = r.line then
      hit := true;
      w := i;
    end;
  end;
  if !hit then
    cmo_step_done(r.line);
    return;
  end;

  -- lock check
  found := false;
  for i: mshr_t do
    if mshrs[i].busy & !(replay & i = own) then
      if !mshrs[i].cmo & mshrs[i].req.line = r.line then
        found := true;
        holder := i;
        kind := WAIT_LINE;
      elsif mshrs[i].victim & mshrs[i].vline = r.line then
        found := true;
        holder := i;
        kind := WAIT_VICTIM;
      end;
    end;
  end;
  if found then
    assert !replay "maintenance replay meets another lock";
    if wait_ok then
      waited := true;
    else
      retry(r);
    end;
    return;
  end;

  -- work decision
  dirty := tags[w].dirty;
  switch r.op
  case CMO_CLEAN:
    work := tags[w].excl | dirty;
  case CMO_INV:
    work := any_present(w);
  case CMO_CLEAN_INV:
    work := any_present(w) | dirty;
  else
    error "maintenance op";
  end;
  if !work then
    if r.op != CMO_CLEAN then
      undefine tags[w];
      tags[w].valid := false;
      undefine dram[w];
      if dirty then
        discard_to_memory(r.line);
      end;
    end;
    cmo_step_done(r.line);
    return;
  end;

  if replay then
    m := own;
  elsif free_mshr_exists() then
    found := false;
    for i: mshr_t do
      if !found & !mshrs[i].busy then
        m := i;
        found := true;
      end;
    end;
  else
    retry(r);
    return;
  end;

  undefine mshrs[m];
  mshrs[m].busy := true;
  mshrs[m].cmo := true;
  mshrs[m].req := r;
  mshrs[m].way := w;
  mshrs[m].victim := true;
  mshrs[m].vline := r.line;
  mshrs[m].vwbuf_held := false;
  mshrs[m].vread := false;
  mshrs[m].vl1_dirty := false;
  mshrs[m].vend := false;
  mshrs[m].phase := PH_DONE;
  for o: core_t do
    mshrs[m].vsnp[o] := SNP_IDLE;
  end;
  if r.op = CMO_CLEAN then
    -- the line stays valid, and an owner is snooped with a request snoop
    mshrs[m].vneed_wbuf := dirty | tags[w].excl;
    mshrs[m].vdirty := dirty;
    if tags[w].excl then
      mshrs[m].phase := PH_SNOOP;
      mshrs[m].snp_op := SNP_SHARED;
      mshrs[m].buf_dirty := false;
      for o: core_t do
        mshrs[m].snp[o] := tags[w].pres[o] ? SNP_DECIDED : SNP_IDLE;
      end;
    end;
  else
    -- INV holds no buffer, so the dirty data of the L2 and of the cores is dropped
    mshrs[m].vneed_wbuf := r.op = CMO_CLEAN_INV & (dirty | tags[w].excl);
    mshrs[m].vdirty := r.op = CMO_CLEAN_INV & dirty;
    for o: core_t do
      if tags[w].pres[o] then
        mshrs[m].vsnp[o] := SNP_DECIDED;
      end;
    end;
    if !mshrs[m].vdirty then
      undefine dram[w];
    end;
    undefine tags[w];
    tags[w].valid := false;
  end;
  if mshrs[m].vneed_wbuf then
    take_wbuf(m);
  end;
  cmo_step_done(r.line);
end;

procedure request_pass(r: request_t; replay: boolean; own: mshr_t;
                       wait_ok: boolean; var waited: boolean;
                       var kind: wait_kind_t; var holder: mshr_t);
var
  hit: boolean;
  w: way_t;
  m: mshr_t;
  found: boolean;
  v: way_t;
begin
  if is_cmo(r.op) then
    cmo_pass(r, replay, own, wait_ok, waited, kind, holder);
    return;
  end;
  waited := false;

  -- lock check
  found := false;
  for i: mshr_t do
    if mshrs[i].busy & !(replay & i = own) then
      if !mshrs[i].cmo & mshrs[i].req.line = r.line then
        found := true;
        holder := i;
        kind := WAIT_LINE;
      elsif mshrs[i].victim & mshrs[i].vline = r.line then
        found := true;
        holder := i;
        kind := WAIT_VICTIM;
      end;
    end;
  end;
  if found then
    assert !replay "request-line replay meets another lock";
    if wait_ok then
      waited := true;
    else
      retry(r);
    end;
    return;
  end;

  -- tag compare
  hit := false;
  for i: way_t do
    if tags[i].valid & tags[i].line = r.line then
      hit := true;
      w := i;
    end;
  end;

  if hit then
    -- one core without io has no waiter that needs a snoop
    cover "waiter takes over the MSHR" (CoreCount = 1 & !IoEnable) | (replay & needs_snoop(r, w));
    if !needs_snoop(r, w) then
      finish(r, w);
      return;
    end;
    if replay then
      m := own;
    elsif free_mshr_exists() then
      found := false;
      for i: mshr_t do
        if !found & !mshrs[i].busy then
          m := i;
          found := true;
        end;
      end;
    else
      retry(r);
      return;
    end;
    undefine mshrs[m];
    mshrs[m].busy := true;
    mshrs[m].cmo := false;
    mshrs[m].req := r;
    mshrs[m].way := w;
    mshrs[m].victim := false;
    arm_snoops(m, r, w);
    return;
  end;

  -- miss
  assert !replay "request-line replay misses";
  found := false;
  for i: way_t do
    if !found & !pinned(i) & !tags[i].valid then
      v := i;
      found := true;
    end;
  end;
  for i: way_t do
    if !found & !pinned(i) then
      v := i;
      found := true;
    end;
  end;
  if !found then
    -- every way pinned: wait on the lowest pinning MSHR
    found := false;
    for i: mshr_t do
      if !found & mshrs[i].busy then
        holder := i;
        found := true;
      end;
    end;
    assert found "pinned way without an MSHR";
    kind := WAIT_PINNED;
    if wait_ok then
      waited := true;
    else
      retry(r);
    end;
    return;
  end;
  if !free_mshr_exists() then
    retry(r);
    return;
  end;
  found := false;
  for i: mshr_t do
    if !found & !mshrs[i].busy then
      m := i;
      found := true;
    end;
  end;

  undefine mshrs[m];
  mshrs[m].busy := true;
  mshrs[m].cmo := false;
  mshrs[m].req := r;
  mshrs[m].way := v;
  mshrs[m].phase := PH_FILL;
  mshrs[m].buf_dirty := false;
  if r.op = IO_WRITE_FULL then
    -- no fill: the install waits only for the victim's L2 data to be safe
    mshrs[m].fill := FILL_DATA;
    mshrs[m].buf := STALE;
  else
    mshrs[m].fill := FILL_WAIT;
  end;

  -- victim moves to the MSHR record and its way is invalidated in the same pass
  mshrs[m].victim := tags[v].valid;
  if tags[v].valid then
    mshrs[m].vline := tags[v].line;
    mshrs[m].vdirty := tags[v].dirty;
    mshrs[m].vneed_wbuf := tags[v].dirty | tags[v].excl;
    mshrs[m].vwbuf_held := false;
    mshrs[m].vread := false;
    mshrs[m].vl1_dirty := false;
    mshrs[m].vend := false;
    for o: core_t do
      if tags[v].pres[o] then
        mshrs[m].vsnp[o] := SNP_DECIDED;
      else
        mshrs[m].vsnp[o] := SNP_IDLE;
      end;
    end;
    if !tags[v].dirty then
      undefine dram[v];
    end;
    if mshrs[m].vneed_wbuf then
      take_wbuf(m);
    end;
  end;
  undefine tags[v];
  tags[v].valid := false;
end;

-- MSHR steps that need no pipe pass, taken as soon as they can

procedure issue_snoop(m: mshr_t; c: core_t; victim: boolean);
begin
  assert snpn[c] < SnpSlots "snoop queue overflow";
  if victim then
    snpq[c][snpn[c]].op := SNP_INV;
    snpq[c][snpn[c]].line := mshrs[m].vline;
    mshrs[m].vsnp[c] := SNP_SENT;
  else
    snpq[c][snpn[c]].op := mshrs[m].snp_op;
    snpq[c][snpn[c]].line := mshrs[m].req.line;
    mshrs[m].snp[c] := SNP_SENT;
  end;
  snpq[c][snpn[c]].victim := victim;
  snpq[c][snpn[c]].mshr := m;
  snpn[c] := snpn[c] + 1;
end;

-- a maintenance entry's line as the operation leaves it

procedure check_cmo_release(m: mshr_t);
var
  l: line_t;
  w: way_t;
begin
  l := mshrs[m].vline;
  w := mshrs[m].way;
  switch mshrs[m].req.op
  case CMO_CLEAN:
    assert tags[w].valid & tags[w].line = l & !tags[w].dirty & !tags[w].excl
      "clean leaves the line valid, clean and not exclusive";
    for c: core_t do
      assert l1[c][l].state != E & l1[c][l].state != M "clean leaves no owner";
    end;
    assert memory_fresh(l) "clean sends the last written value to memory";
  case CMO_CLEAN_INV:
    assert !tags[w].valid & !l1_valid_somewhere(l) "clean and invalidate leaves no copy";
    assert memory_fresh(l) "clean and invalidate sends the last written value to memory";
  case CMO_INV:
    assert !tags[w].valid & !l1_valid_somewhere(l) "invalidate leaves no copy";
    discard_to_memory(l);
  else
    error "maintenance op";
  end;
end;

procedure release_victim(m: mshr_t);
var
  b: wbuf_t;
begin
  if mshrs[m].vneed_wbuf then
    b := mshrs[m].vwbuf;
    if mshrs[m].vdirty | mshrs[m].vl1_dirty then
      wbufs[b].state := WBUF_WRITE;
      if write_ok(b) then
        send_write(b);
      end;
    else
      undefine wbufs[b];
      wbufs[b].state := WBUF_FREE;
    end;
  else
    assert !mshrs[m].vl1_dirty "victim dirty data without a buffer";
  end;
  if mshrs[m].cmo then
    check_cmo_release(m);
  end;
  mshrs[m].victim := false;
  undefine mshrs[m].vline;
  undefine mshrs[m].vsnp;
  undefine mshrs[m].vdirty;
  undefine mshrs[m].vneed_wbuf;
  undefine mshrs[m].vwbuf_held;
  undefine mshrs[m].vwbuf;
  undefine mshrs[m].vread;
  undefine mshrs[m].vl1_dirty;
  undefine mshrs[m].vend;
  for p: wait_pos_t do
    if p < waitn & waits[p].holder = m & waits[p].kind = WAIT_VICTIM then
      waits[p].ready := true;
    end;
  end;
end;

procedure free_mshr(m: mshr_t);
begin
  release_mshr(m);
  for p: wait_pos_t do
    if p < waitn & waits[p].holder = m then
      assert waits[p].kind = WAIT_PINNED | waits[p].ready "waiter left on a free MSHR";
      waits[p].ready := true;
    end;
  end;
end;

procedure settle();
begin
  for m: mshr_t do
    if mshrs[m].busy & mshrs[m].victim & mshrs[m].vneed_wbuf & !mshrs[m].vwbuf_held then
      take_wbuf(m);
    end;
    for c: core_t do
      if mshrs[m].busy & mshrs[m].phase = PH_SNOOP & mshrs[m].snp[c] = SNP_DECIDED
         & !grant_holds(c, mshrs[m].req.line) then
        issue_snoop(m, c, false);
      end;
      if mshrs[m].busy & mshrs[m].victim & mshrs[m].vsnp[c] = SNP_DECIDED
         & mshrs[m].vwbuf_held = mshrs[m].vneed_wbuf
         & !grant_holds(c, mshrs[m].vline) then
        issue_snoop(m, c, true);
      end;
    end;
    if mshrs[m].busy & mshrs[m].victim & !vsnoops_open(m) & victim_safe(m)
       & mshrs[m].vwbuf_held = mshrs[m].vneed_wbuf
       & (!mshrs[m].cmo | mshrs[m].phase = PH_DONE) then
      release_victim(m);
    end;
    if mshrs[m].busy & mshrs[m].phase = PH_DONE & !mshrs[m].victim & !has_line_waiter(m) then
      free_mshr(m);
    end;
  end;
end;

procedure enter_request(r: request_t; wait_ok: boolean);
var
  waited: boolean;
  kind: wait_kind_t;
  holder: mshr_t;
begin
  request_pass(r, false, 0, wait_ok, waited, kind, holder);
  if waited then
    add_wait(r, kind, holder);
    if is_cmo(r.op) then
      cmo.state := CMO_WAITING;
      cmo.line := r.line;
      undefine cmo.written;
    end;
  end;
  settle();
end;

function read_ok(c: core_t): boolean;
begin
  return grant_free(c) & rspn[c] < RspSlots;
end;

function credit_ok(): boolean;
begin
  return free_mshr_exists() & waitn < WaitCount;
end;

procedure core_request(c: core_t; op: op_t; l: line_t);
var
  r: request_t;
begin
  r.io := false;
  r.core := c;
  r.op := op;
  r.line := l;
  enter_request(r, waitn < WaitCount);
end;

procedure take_snoop_response(c: core_t; rsp: snprsp_t);
var
  m: mshr_t;
  b: wbuf_t;
begin
  m := rsp.mshr;
  if rsp.victim then
    assert mshrs[m].busy & mshrs[m].victim & mshrs[m].vsnp[c] = SNP_SENT
      "unexpected victim snoop response";
    mshrs[m].vsnp[c] := SNP_IDLE;
    if rsp.dirty & !mshrs[m].vneed_wbuf then
      assert mshrs[m].cmo & mshrs[m].req.op = CMO_INV "victim dirty data has a buffer";
    elsif rsp.dirty then
      assert mshrs[m].vwbuf_held "victim dirty data has a buffer";
      b := mshrs[m].vwbuf;
      wbufs[b].data := rsp.data;
      cover "dirty victim data from an L1" true;
      mshrs[m].vl1_dirty := true;
    end;
  else
    assert mshrs[m].busy & mshrs[m].phase = PH_SNOOP & mshrs[m].snp[c] = SNP_SENT
      "unexpected snoop response";
    mshrs[m].snp[c] := rsp.keep ? SNP_KEPT : SNP_DROPPED;
    if rsp.dirty then
      assert !mshrs[m].buf_dirty "two dirty snoop responses";
      mshrs[m].buf := rsp.data;
      mshrs[m].buf_dirty := true;
    end;
  end;
  -- snprsp_seen wakes a parked write of this core
  if wrq[c].valid then
    wrq[c].parked := false;
  end;
end;

-- rule guards that make progress without new work

function can_resend(c: core_t; l: line_t): boolean;
begin
  return l1[c][l].busy & l1[c][l].retried & read_ok(c) & credit_ok();
end;

function can_write(c: core_t): boolean;
begin
  return wrq[c].valid & !wrq[c].parked & rspn[c] < RspSlots;
end;

function can_finish_snoops(m: mshr_t): boolean;
begin
  return mshrs[m].busy & mshrs[m].phase = PH_SNOOP & !snoops_open(m);
end;

function can_read_memory(m: mshr_t): boolean;
begin
  return mshrs[m].busy & mshrs[m].phase = PH_FILL & mshrs[m].fill = FILL_WAIT
       & victim_safe(m) & !pending_write(mshrs[m].req.line);
end;

function can_fill(m: mshr_t): boolean;
begin
  return mshrs[m].busy & mshrs[m].phase = PH_FILL & mshrs[m].fill = FILL_DATA
       & victim_safe(m);
end;

function can_grant(m: mshr_t): boolean;
begin
  return mshrs[m].busy & mshrs[m].phase = PH_GRANT & rsv_ok(mshrs[m].req);
end;

function can_read_victim(m: mshr_t): boolean;
begin
  return mshrs[m].busy & mshrs[m].victim & mshrs[m].vdirty & mshrs[m].vwbuf_held
       & !mshrs[m].vread & (!mshrs[m].cmo | mshrs[m].phase = PH_DONE);
end;

function can_replay_line_waiter(m: mshr_t): boolean;
begin
  return mshrs[m].busy & mshrs[m].phase = PH_DONE & !mshrs[m].victim
       & has_line_waiter(m) & rsv_ok(waits[first_line_waiter(m)].req);
end;

function can_replay_ready_waiter(p: wait_pos_t): boolean;
begin
  return p < waitn & waits[p].ready & rsv_ok(waits[p].req);
end;

function can_send_write(b: wbuf_t): boolean;
begin
  return wbufs[b].state = WBUF_WRITE & write_ok(b);
end;

function can_resend_io(): boolean;
begin
  return io.state = IO_RETRIED & credit_ok();
end;

function can_resend_cmo(): boolean;
begin
  return cmo.state = CMO_RETRIED & credit_ok();
end;

function can_end_cmo(): boolean;
begin
  return cmo.state = CMO_WORKING & !exists m: mshr_t do mshrs[m].busy & mshrs[m].cmo end;
end;

function can_finish_cmo(): boolean;
begin
  return cmo.state = CMO_ENDING
       & !(exists b: wbuf_t do wbufs[b].state != WBUF_FREE & wbufs[b].ending end)
       & !(exists i: write_pos_t do i < writen & writes[i].ending end)
       & !(exists m: mshr_t do mshrs[m].busy & mshrs[m].victim & mshrs[m].vend end);
end;

function progress(): boolean;
begin
  return (exists c: core_t do
            rspn[c] > 0 | snpn[c] > 0 | can_write(c)
            | (exists l: line_t do can_resend(c, l) end)
            | (exists g: gid_t do ack[c][g] end)
          end)
       | (exists m: mshr_t do
            can_finish_snoops(m) | can_read_memory(m) | can_fill(m) | can_grant(m)
            | can_read_victim(m) | can_replay_line_waiter(m)
          end)
       | (exists p: wait_pos_t do can_replay_ready_waiter(p) end)
       | (exists b: wbuf_t do can_send_write(b) end)
       | writen > 0 | can_resend_io()
       | can_resend_cmo() | can_end_cmo() | can_finish_cmo();
end;

-- start

startstate
begin
  for c: core_t do
    for l: line_t do
      undefine l1[c][l];
      l1[c][l].state := I;
      l1[c][l].busy := false;
      l1[c][l].retried := false;
    end;
    undefine wrq[c];
    wrq[c].valid := false;
    undefine rspq[c];
    rspn[c] := 0;
    undefine snpq[c];
    snpn[c] := 0;
    for g: gid_t do
      ack[c][g] := false;
      undefine grants[c][g];
      grants[c][g].valid := false;
    end;
  end;
  for w: way_t do
    undefine tags[w];
    tags[w].valid := false;
    undefine dram[w];
  end;
  for m: mshr_t do
    release_mshr(m);
  end;
  undefine waits;
  waitn := 0;
  for b: wbuf_t do
    undefine wbufs[b];
    wbufs[b].state := WBUF_FREE;
  end;
  undefine writes;
  writen := 0;
  for l: line_t do
    mem[l] := FRESH;
  end;
  undefine io;
  io.state := IO_IDLE;
  undefine cmo;
  cmo.state := CMO_IDLE;
end;

-- L1 behaviour

ruleset c: core_t; l: line_t do

  ruleset unique: boolean do
    rule "l1 read"
      !l1[c][l].busy & l1[c][l].state = I & read_ok(c) & (ReadUniqueEnable | !unique)
    ==>
    begin
      l1[c][l].busy := true;
      l1[c][l].op := unique ? READ_UNIQUE : READ_SHARED;
      core_request(c, l1[c][l].op, l);
    end;
  end;

  rule "l1 clean unique"
    CleanUniqueEnable & !l1[c][l].busy & l1[c][l].state = S & read_ok(c)
  ==>
  begin
    l1[c][l].busy := true;
    l1[c][l].op := CLEAN_UNIQUE;
    core_request(c, CLEAN_UNIQUE, l);
  end;

  rule "l1 resend"
    can_resend(c, l)
  ==>
  begin
    l1[c][l].retried := false;
    core_request(c, l1[c][l].op, l);
  end;

  rule "l1 store"
    !l1[c][l].busy & (l1[c][l].state = E | l1[c][l].state = M)
  ==>
  begin
    make_stale(l);
    l1[c][l].state := M;
    l1[c][l].data := FRESH;
  end;

  rule "l1 silent drop"
    DropEnable & !l1[c][l].busy & (l1[c][l].state = S | l1[c][l].state = E)
  ==>
  begin
    l1[c][l].state := I;
    undefine l1[c][l].data;
  end;

  rule "l1 evict"
    EvictEnable & !l1[c][l].busy & (l1[c][l].state = S | l1[c][l].state = E) & !wrq[c].valid
  ==>
  begin
    l1[c][l].state := I;
    undefine l1[c][l].data;
    l1[c][l].busy := true;
    l1[c][l].op := EVICT;
    wrq[c].valid := true;
    wrq[c].op := EVICT;
    wrq[c].line := l;
    wrq[c].parked := false;
  end;

  rule "l1 write back"
    !l1[c][l].busy & l1[c][l].state = M & !wrq[c].valid
  ==>
  begin
    l1[c][l].busy := true;
    l1[c][l].op := WRITE_BACK;
    l1[c][l].wb_data := l1[c][l].data;
    l1[c][l].state := I;
    undefine l1[c][l].data;
    wrq[c].valid := true;
    wrq[c].op := WRITE_BACK;
    wrq[c].line := l;
    wrq[c].parked := false;
  end;

end;

ruleset c: core_t do

  rule "l1 response"
    rspn[c] > 0
  ==>
  var
    rsp: rsp_t;
    l: line_t;
  begin
    rsp := rspq[c][0];
    l := rsp.line;
    pop_rsp(c);
    switch rsp.op
    case GRANT_S, GRANT_E:
      assert l1[c][l].busy & !l1[c][l].retried "data grant without a request";
      assert l1[c][l].op = READ_SHARED | l1[c][l].op = READ_UNIQUE
           | l1[c][l].op = CLEAN_UNIQUE "data grant to a write";
      assert l1[c][l].state = I "data grant to a valid line";
      assert l1[c][l].op = READ_SHARED | rsp.op = GRANT_E "shared grant to a unique request";
      l1[c][l].state := (rsp.op = GRANT_S) ? S : E;
      l1[c][l].data := rsp.data;
      l1[c][l].busy := false;
      undefine l1[c][l].op;
      assert !ack[c][rsp.gid] "grant id reused before its ACK";
      ack[c][rsp.gid] := true;
    case GRANT_E_DATALESS:
      assert l1[c][l].busy & !l1[c][l].retried & l1[c][l].op = CLEAN_UNIQUE
        "dataless grant without a clean unique";
      assert l1[c][l].state = S "dataless grant to a line not shared";
      l1[c][l].state := E;
      l1[c][l].busy := false;
      undefine l1[c][l].op;
      assert !ack[c][rsp.gid] "grant id reused before its ACK";
      ack[c][rsp.gid] := true;
    case COMP:
      assert l1[c][l].busy & (l1[c][l].op = WRITE_BACK | l1[c][l].op = EVICT)
        "completion without a write";
      l1[c][l].busy := false;
      undefine l1[c][l].op;
      undefine l1[c][l].wb_data;
    case RETRY:
      assert l1[c][l].busy & !l1[c][l].retried "retry without a request";
      assert l1[c][l].op = READ_SHARED | l1[c][l].op = READ_UNIQUE
           | l1[c][l].op = CLEAN_UNIQUE "retry of a write";
      l1[c][l].retried := true;
    end;
  end;

  ruleset keep: boolean do
    rule "l1 snoop"
      snpn[c] > 0
      & (!keep | (snpq[c][0].op = SNP_SHARED
                  & (l1[c][snpq[c][0].line].state = E | l1[c][snpq[c][0].line].state = M)))
    ==>
    var
      snp: snp_t;
      l: line_t;
      rsp: snprsp_t;
    begin
      snp := snpq[c][0];
      l := snp.line;
      pop_snp(c);

      -- ordering: no grant of this line may still be on its way to this core
      for i: rsp_pos_t do
        if i < rspn[c] then
          assert !(rspq[c][i].line = l & rspq[c][i].op != COMP & rspq[c][i].op != RETRY)
            "snoop overtakes a grant";
        end;
      end;

      rsp.victim := snp.victim;
      rsp.mshr := snp.mshr;
      rsp.keep := keep;
      rsp.dirty := false;
      undefine rsp.data;
      switch l1[c][l].state
      case I:
        cover "snoop finds a dropped line" !DropEnable | !l1[c][l].busy;
        if l1[c][l].busy & l1[c][l].op = WRITE_BACK then
          cover "snoop answered from a write-back buffer" true;
          rsp.dirty := true;
          rsp.data := l1[c][l].wb_data;
        end;
      case S:
        assert snp.op = SNP_INV "snoop shared to a shared copy";
        l1[c][l].state := I;
        undefine l1[c][l].data;
      case E:
        if !keep then
          l1[c][l].state := I;
          undefine l1[c][l].data;
        else
          l1[c][l].state := S;
        end;
      case M:
        rsp.dirty := true;
        rsp.data := l1[c][l].data;
        if !keep then
          l1[c][l].state := I;
          undefine l1[c][l].data;
        else
          l1[c][l].state := S;
        end;
      end;
      take_snoop_response(c, rsp);
      settle();
    end;
  end;

  ruleset g: gid_t do
    rule "l2 ack"
      ack[c][g]
    ==>
    begin
      assert grants[c][g].valid "ack of a free grant entry";
      ack[c][g] := false;
      undefine grants[c][g];
      grants[c][g].valid := false;
      settle();
    end;
  end;

  -- WriteBack and Evict: park on an open snoop to the writer, else process now
  rule "l2 write"
    can_write(c)
  ==>
  var
    l: line_t;
    park: boolean;
    hit: boolean;
    w: way_t;
  begin
    l := wrq[c].line;
    park := false;
    for m: mshr_t do
      if mshrs[m].busy then
        if mshrs[m].req.line = l & mshrs[m].phase = PH_SNOOP
           & (mshrs[m].snp[c] = SNP_DECIDED | mshrs[m].snp[c] = SNP_SENT) then
          park := true;
        end;
        if mshrs[m].victim & mshrs[m].vline = l
           & (mshrs[m].vsnp[c] = SNP_DECIDED | mshrs[m].vsnp[c] = SNP_SENT) then
          park := true;
        end;
      end;
    end;
    if park then
      cover "write parked" true;
      cover "evict parked" !EvictEnable | wrq[c].op = EVICT;
      wrq[c].parked := true;
    else
      hit := false;
      for i: way_t do
        if tags[i].valid & tags[i].line = l then
          hit := true;
          w := i;
        end;
      end;
      if hit then
        if wrq[c].op = WRITE_BACK then
          if tags[w].excl & tags[w].pres[c] & !others_present(w, c) then
            dram[w] := l1[c][l].wb_data;
            tags[w].dirty := true;
            tags[w].pres[c] := false;
            tags[w].excl := false;
          end;
        else
          tags[w].pres[c] := false;
          if !any_present(w) then
            tags[w].excl := false;
          end;
        end;
      end;
      send_rsp(c, COMP, l);
      undefine wrq[c];
      wrq[c].valid := false;
    end;
  end;

end;

-- MSHR passes and phases

ruleset m: mshr_t do

  rule "l2 snoop done"
    can_finish_snoops(m)
  ==>
  var
    w: way_t;
  begin
    w := mshrs[m].way;
    assert tags[w].valid & tags[w].line = mshrs[m].req.line "snooped line stays in its way";
    for c: core_t do
      if mshrs[m].snp[c] = SNP_DROPPED then
        tags[w].pres[c] := false;
      end;
    end;
    tags[w].excl := false;
    if mshrs[m].buf_dirty then
      dram[w] := mshrs[m].buf;
      tags[w].dirty := true;
      if mshrs[m].cmo then
        mshrs[m].vdirty := true;
      end;
    end;
    undefine mshrs[m].snp;
    undefine mshrs[m].snp_op;
    undefine mshrs[m].buf;
    undefine mshrs[m].buf_dirty;
    -- one core's snoops serve io requests and steps, which reserve nothing, and with one line
    -- a core holds no other grant
    cover "grant deferred after snoops"
      CoreCount = 1 | LineCount = 1 | !rsv_ok(mshrs[m].req);
    if mshrs[m].cmo then
      mshrs[m].phase := PH_DONE;
    elsif rsv_ok(mshrs[m].req) then
      finish(mshrs[m].req, w);
      mshrs[m].phase := PH_DONE;
    else
      mshrs[m].phase := PH_GRANT;
    end;
    settle();
  end;

  rule "l2 memory read"
    can_read_memory(m)
  ==>
  begin
    mshrs[m].buf := mem[mshrs[m].req.line];
    mshrs[m].fill := FILL_DATA;
  end;

  rule "l2 fill"
    can_fill(m)
  ==>
  var
    w: way_t;
  begin
    -- one line has no victim, and its core holds no other grant
    cover "fill before the victim's snoops are in"
      LineCount = 1 | (mshrs[m].victim & vsnoops_open(m));
    cover "grant deferred after the fill" LineCount = 1 | !rsv_ok(mshrs[m].req);
    w := mshrs[m].way;
    assert !tags[w].valid "fill into a valid way";
    tags[w].valid := true;
    tags[w].line := mshrs[m].req.line;
    tags[w].dirty := false;
    tags[w].excl := false;
    for c: core_t do
      tags[w].pres[c] := false;
    end;
    dram[w] := mshrs[m].buf;
    undefine mshrs[m].fill;
    undefine mshrs[m].buf;
    undefine mshrs[m].buf_dirty;
    if rsv_ok(mshrs[m].req) then
      finish(mshrs[m].req, w);
      mshrs[m].phase := PH_DONE;
    else
      mshrs[m].phase := PH_GRANT;
    end;
    settle();
  end;

  rule "l2 grant"
    can_grant(m)
  ==>
  begin
    finish(mshrs[m].req, mshrs[m].way);
    mshrs[m].phase := PH_DONE;
    settle();
  end;

  rule "l2 victim read"
    can_read_victim(m)
  ==>
  var
    w: way_t;
  begin
    w := mshrs[m].way;
    -- snoop data already in the buffer is newer, so the L2 copy is dropped
    if !mshrs[m].vl1_dirty then
      wbufs[mshrs[m].vwbuf].data := dram[w];
    end;
    mshrs[m].vread := true;
    if mshrs[m].cmo & mshrs[m].req.op = CMO_CLEAN then
      -- a CLEAN keeps the line and marks it clean in the same pass
      assert tags[w].valid & tags[w].line = mshrs[m].vline "cleaned line stays in its way";
      tags[w].dirty := false;
    else
      undefine dram[w];
    end;
    settle();
  end;

  -- request-line waiters replay in order under the held lock; one may take over
  rule "l2 replay line waiter"
    can_replay_line_waiter(m)
  ==>
  var
    p: wait_pos_t;
    r: request_t;
    waited: boolean;
    kind: wait_kind_t;
    holder: mshr_t;
  begin
    p := first_line_waiter(m);
    r := waits[p].req;
    remove_wait(p);
    request_pass(r, true, m, true, waited, kind, holder);
    assert !waited "request-line replay waits";
    settle();
  end;

end;

-- victim and pinned waiters replay as ordinary requests, reusing their entry

ruleset p: wait_pos_t do
  rule "l2 replay ready waiter"
    can_replay_ready_waiter(p)
  ==>
  var
    r: request_t;
  begin
    r := waits[p].req;
    remove_wait(p);
    enter_request(r, true);
  end;
end;

-- memory side: write-back buffer to AXI W, then B; a read waits for the B

ruleset b: wbuf_t do
  rule "mem write data"
    can_send_write(b)
  ==>
  begin
    send_write(b);
    settle();
  end;
end;

ruleset i: write_pos_t do
  rule "mem write response"
    i < writen
  ==>
  begin
    mem[writes[i].line] := writes[i].data;
    for j: write_pos_t do
      if j >= i & j + 1 < writen then
        writes[j] := writes[j + 1];
      end;
    end;
    writen := writen - 1;
    undefine writes[writen];
  end;
end;

-- maintenance sequencer, one operation at a time

procedure cmo_request(l: line_t);
var
  r: request_t;
begin
  r.io := false;
  undefine r.core;
  r.op := cmo.op;
  r.line := l;
  enter_request(r, waitn < WaitCount);
end;

ruleset op: op_t do

  ruleset l: line_t do
    rule "cmo by address"
      CmoEnable & cmo.state = CMO_IDLE & is_cmo(op)
    ==>
    begin
      cmo.op := op;
      cmo_request(l);
    end;
  end;

  -- a step by set and way takes the way's tag and goes on by address
  ruleset w: way_t do
    rule "cmo by set and way"
      CmoEnable & CmoByWayEnable & cmo.state = CMO_IDLE & is_cmo(op)
    ==>
    begin
      cmo.op := op;
      if tags[w].valid then
        cmo_request(tags[w].line);
      else
        cmo.state := CMO_WORKING;
      end;
    end;
  end;

end;

rule "cmo resend"
  can_resend_cmo()
==>
begin
  cmo_request(cmo.line);
end;

-- BUSY then waits for every write-back pending now and for victims still owed a buffer
rule "cmo end"
  can_end_cmo()
==>
begin
  for b: wbuf_t do
    if wbufs[b].state != WBUF_FREE then
      wbufs[b].ending := true;
    end;
  end;
  for i: write_pos_t do
    if i < writen then
      writes[i].ending := true;
    end;
  end;
  for m: mshr_t do
    if mshrs[m].busy & mshrs[m].victim & mshrs[m].vneed_wbuf & !mshrs[m].vwbuf_held then
      mshrs[m].vend := true;
    end;
  end;
  cmo.state := CMO_ENDING;
end;

rule "cmo done"
  can_finish_cmo()
==>
begin
  if (cmo.op = CMO_CLEAN | cmo.op = CMO_CLEAN_INV) & !isundefined(cmo.line) then
    assert mem[cmo.line] = FRESH | cmo.written "memory holds the cleaned value at DONE";
  end;
  undefine cmo;
  cmo.state := CMO_IDLE;
end;

-- io bridge, one request at a time

ruleset l: line_t; op: op_t do
  rule "io request"
    IoEnable & io.state = IO_IDLE
    & (op = IO_READ | op = IO_WRITE_FULL | op = IO_WRITE_PART)
  ==>
  begin
    io.state := IO_ACTIVE;
    io.req.io := true;
    undefine io.req.core;
    io.req.op := op;
    io.req.line := l;
    enter_request(io.req, waitn < WaitCount);
  end;
end;

rule "io resend"
  can_resend_io()
==>
begin
  io.state := IO_ACTIVE;
  enter_request(io.req, waitn < WaitCount);
end;

-- properties, checked line by line in one pass to keep the check cheap

function tracked(l: line_t; c: core_t; owner: boolean): boolean;
begin
  for w: way_t do
    if tags[w].valid & tags[w].line = l & tags[w].pres[c] & (!owner | tags[w].excl) then
      return true;
    end;
  end;
  for m: mshr_t do
    if mshrs[m].busy & mshrs[m].victim & mshrs[m].vline = l & mshrs[m].vsnp[c] != SNP_IDLE then
      return true;
    end;
  end;
  return false;
end;

-- no lost write: the last written value is held somewhere, except while an INV drops it

function fresh_kept(l: line_t): boolean;
begin
  if mem[l] = FRESH then
    return true;
  end;
  for c: core_t do
    if l1[c][l].state != I & l1[c][l].data = FRESH then
      return true;
    end;
    if l1[c][l].busy & l1[c][l].op = WRITE_BACK & l1[c][l].wb_data = FRESH then
      return true;
    end;
    for i: rsp_pos_t do
      if i < rspn[c] & rspq[c][i].line = l & !isundefined(rspq[c][i].data) then
        if rspq[c][i].data = FRESH then
          return true;
        end;
      end;
    end;
  end;
  for w: way_t do
    if !isundefined(dram[w]) & dram[w] = FRESH then
      if (tags[w].valid & tags[w].line = l)
         | (!tags[w].valid & exists n: mshr_t do
              mshrs[n].busy & mshrs[n].way = w & mshrs[n].victim & mshrs[n].vline = l end) then
        return true;
      end;
    end;
  end;
  for n: mshr_t do
    if mshrs[n].busy & mshrs[n].req.line = l & !isundefined(mshrs[n].buf) then
      if mshrs[n].buf = FRESH then
        return true;
      end;
    end;
    if mshrs[n].busy & mshrs[n].cmo & mshrs[n].req.op = CMO_INV & mshrs[n].victim
       & mshrs[n].vline = l then
      return true;
    end;
  end;
  for b: wbuf_t do
    if wbufs[b].state != WBUF_FREE & wbufs[b].line = l & !isundefined(wbufs[b].data) then
      if wbufs[b].data = FRESH then
        return true;
      end;
    end;
  end;
  for i: write_pos_t do
    if i < writen & writes[i].line = l & writes[i].data = FRESH then
      return true;
    end;
  end;
  return false;
end;

function line_ok(l: line_t): boolean;
var
  owners: 0..CoreCount;
  holders: 0..CoreCount;
  st: mesi_t;
  locks: 0..MshrCount;
begin
  owners := 0;
  holders := 0;
  for c: core_t do
    st := l1[c][l].state;
    if st != I then
      holders := holders + 1;
      assert l1[c][l].data = FRESH "data value";
      assert tracked(l, c, false) "inclusion";
      if st = E | st = M then
        owners := owners + 1;
        assert tracked(l, c, true) "owner tracked";
      end;
    end;
  end;
  assert owners = 0 | holders = 1 "single writer";

  locks := 0;
  for m: mshr_t do
    if mshrs[m].busy & (mshrs[m].req.line = l | (mshrs[m].victim & mshrs[m].vline = l)) then
      locks := locks + 1;
    end;
  end;
  assert locks <= 1 "one transaction per line";
  assert fresh_kept(l) "no lost write";
  return true;
end;

function way_ok(w: way_t): boolean;
var
  n: 0..CoreCount;
begin
  if !tags[w].valid then
    return true;
  end;
  if tags[w].excl then
    n := 0;
    for c: core_t do
      if tags[w].pres[c] then
        n := n + 1;
      end;
    end;
    assert n = 1 "exclusive has one holder";
  end;
  for v: way_t do
    if v != w & tags[v].valid then
      assert tags[v].line != tags[w].line "line in at most one way";
    end;
  end;
  return true;
end;

cover "memory read held by a pending write"
  exists m: mshr_t do
    mshrs[m].busy & mshrs[m].phase = PH_FILL & mshrs[m].fill = FILL_WAIT & victim_safe(m)
    & pending_write(mshrs[m].req.line)
  end;

cover "snoop held by the grant table"
  exists m: mshr_t do exists c: core_t do
    mshrs[m].busy & mshrs[m].phase = PH_SNOOP & mshrs[m].snp[c] = SNP_DECIDED
    & grant_holds(c, mshrs[m].req.line)
  end end;

cover "victim snoop held by the grant table"
  exists m: mshr_t do exists c: core_t do
    mshrs[m].busy & mshrs[m].victim & mshrs[m].vsnp[c] = SNP_DECIDED
    & grant_holds(c, mshrs[m].vline)
  end end;

-- one line has one write-back at a time
cover "write-back held for a write slot"
  LineCount = 1 | exists b: wbuf_t do wbufs[b].state = WBUF_WRITE end;

cover "io request retried"
  !IoEnable | io.state = IO_RETRIED;

cover "victim waiter ready"
  exists p: wait_pos_t do p < waitn & waits[p].ready & waits[p].kind = WAIT_VICTIM end;

cover "pinned waiter ready"
  LineCount = 1 | exists p: wait_pos_t do p < waitn & waits[p].ready & waits[p].kind = WAIT_PINNED end;

cover "io partial write recalls a dirty line"
  !IoEnable
  | exists m: mshr_t do
      mshrs[m].busy & mshrs[m].req.op = IO_WRITE_PART & mshrs[m].phase = PH_SNOOP
      & mshrs[m].buf_dirty
    end;

cover "io read snoops an owner"
  !IoEnable
  | exists m: mshr_t do
      mshrs[m].busy & mshrs[m].req.op = IO_READ & mshrs[m].phase = PH_SNOOP
    end;

cover "maintenance step waits on a lock"
  !CmoEnable | cmo.state = CMO_WAITING;

cover "maintenance step retried"
  !CmoEnable | cmo.state = CMO_RETRIED;

cover "clean takes an owner's dirty data"
  !CmoEnable
  | exists m: mshr_t do
      mshrs[m].busy & mshrs[m].cmo & mshrs[m].req.op = CMO_CLEAN & mshrs[m].phase = PH_SNOOP
      & mshrs[m].buf_dirty
    end;

cover "clean holds a buffer for a dirty line"
  !CmoEnable
  | exists m: mshr_t do
      mshrs[m].busy & mshrs[m].cmo & mshrs[m].req.op = CMO_CLEAN & can_read_victim(m)
    end;

cover "clean and invalidate takes a core's dirty data"
  !CmoEnable
  | exists m: mshr_t do
      mshrs[m].busy & mshrs[m].cmo & mshrs[m].req.op = CMO_CLEAN_INV & mshrs[m].victim
      & mshrs[m].vl1_dirty
    end;

cover "invalidate waits for a core's answer"
  !CmoEnable
  | exists m: mshr_t do
      mshrs[m].busy & mshrs[m].cmo & mshrs[m].req.op = CMO_INV & vsnoops_open(m)
    end;

cover "write parked behind a maintenance snoop"
  !CmoEnable
  | exists c: core_t do exists m: mshr_t do
      wrq[c].valid & wrq[c].parked & mshrs[m].busy & mshrs[m].cmo
      & mshrs[m].req.line = wrq[c].line
    end end;

cover "maintenance end waits for a write-back"
  !CmoEnable
  | (cmo.state = CMO_ENDING
     & exists i: write_pos_t do i < writen & writes[i].ending end);

cover "maintenance end waits for a victim's buffer"
  !CmoEnable | LineCount = 1
  | exists m: mshr_t do mshrs[m].busy & mshrs[m].victim & mshrs[m].vend end;

invariant "coherence"
  (forall l: line_t do line_ok(l) end) & (forall w: way_t do way_ok(w) end);

function quiescent(): boolean;
begin
  return (forall m: mshr_t do !mshrs[m].busy end)
       & waitn = 0 & writen = 0 & io.state = IO_IDLE & cmo.state = CMO_IDLE
       & (forall b: wbuf_t do wbufs[b].state = WBUF_FREE end)
       & (forall c: core_t do
            !wrq[c].valid & rspn[c] = 0 & snpn[c] = 0
            & (forall g: gid_t do !grants[c][g].valid & !ack[c][g] end)
            & (forall l: line_t do !l1[c][l].busy end)
          end);
end;

invariant "deadlock freedom"
  quiescent() | progress();
