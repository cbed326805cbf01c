-- Saverne-L2 tag pipe of one bank, cycle by cycle: two cores, two sets of
-- one way with one line each, two MSHRs and one wait entry. The variants run
-- with one MSHR, with two wait entries, and with one core and a second line
-- in set 0, which brings victims and pinned ways.
--
-- Rule "clock" is one edge. The S3 decision and the MSHR unit's victim
-- release and free are computed from the state before the edge, then S4 is
-- applied, the stages shift and the arbiter's pick enters S1 with its
-- reservations. A core's request enters S1 on the edge it is offered. Snoop
-- responses and response pops arrive between edges, the ACK is taken with its
-- grant, and fill data is ready once the victim's L2 data is safe. Cores send
-- ReadUnique and WriteBack only; data, write-back buffers, the memory side
-- and the other requests are left to the protocol model, which also explains
-- the CREDIT abstraction and the draining check used here.

const
  CoreCount: 2;
  LineCount: 2;
  SetCount: 2;
  MshrCount: 2;
  WaitCount: 1;
  GrantCount: 1;
  RspSlots: 1;

type
  core_t: scalarset(CoreCount);
  line_t: 0..LineCount-1;
  set_t: 0..SetCount-1;
  mshr_t: scalarset(MshrCount);
  wait_pos_t: 0..WaitCount-1;
  wait_cnt_t: 0..WaitCount;
  gid_t: 0..GrantCount-1;
  grant_cnt_t: 0..GrantCount;
  rsp_pos_t: 0..RspSlots-1;
  rsp_cnt_t: 0..RspSlots;
  stage_t: 0..3;

  l1_state_t: enum { I, S, E };
  op_t: enum { READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE, WRITE_BACK, EVICT };
  rsp_op_t: enum { GRANT_S, GRANT_E, GRANT_E_DATALESS, COMP, RETRY };
  snp_op_t: enum { SNP_SHARED, SNP_INV };
  snp_state_t: enum { SNP_IDLE, SNP_DECIDED, SNP_SENT, SNP_KEPT, SNP_DROPPED };
  phase_t: enum { PH_SNOOP, PH_FILL, PH_GRANT, PH_DONE };
  wait_kind_t: enum { WAIT_LINE, WAIT_VICTIM, WAIT_PINNED };
  kind_t: enum { K_REQ, K_WRITE, K_FILL, K_SNPDONE, K_GRANT, K_VREAD };
  -- how a request reached the pipe: from the port, as a request-line waiter
  -- replayed by its holder, or as a released victim or pinned waiter
  origin_t: enum { FROM_PORT, FROM_LINE_WAIT, FROM_READY_WAIT };
  decision_t: enum { D_NONE, D_GRANT, D_ALLOC, D_TAKEOVER, D_WAIT, D_RETRY,
                     D_WR_DONE, D_WR_PARK };

  l1_line_t: record
    state: l1_state_t;
    busy: boolean;
    op: op_t;
    retried: boolean;
  end;

  wr_slot_t: record
    valid: boolean;
    op: op_t;
    line: line_t;
    parked: boolean;
    inflight: boolean;
    seen: boolean;
  end;

  rsp_t: record
    op: rsp_op_t;
    line: line_t;
    gid: gid_t;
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

  pipe_op_t: record
    valid: boolean;
    kind: kind_t;
    core: core_t;
    op: op_t;
    line: line_t;
    mshr: mshr_t;
    origin: origin_t;
    rsv_grant: boolean;
    rsv_rsp: boolean;
    decision: decision_t;
    holder: mshr_t;
    wait_kind: wait_kind_t;
  end;

  mshr_rec_t: record
    busy: boolean;
    core: core_t;
    op: op_t;
    line: line_t;
    phase: phase_t;
    snp_op: snp_op_t;
    snp: array[core_t] of snp_state_t;
    victim: boolean;
    vline: line_t;
    vsnp: array[core_t] of snp_state_t;
    vneed_read: boolean;
    vread_done: boolean;
    inpipe: boolean;
  end;

  wait_entry_t: record
    core: core_t;
    op: op_t;
    line: line_t;
    holder: mshr_t;
    kind: wait_kind_t;
    ready: boolean;
    inflight: boolean;
  end;

var
  l1: array[core_t] of array[line_t] of l1_line_t;
  wrq: array[core_t] of wr_slot_t;
  rspq: array[core_t] of array[rsp_pos_t] of rsp_t;
  rspn: array[core_t] of rsp_cnt_t;
  grants: array[core_t] of array[gid_t] of grant_entry_t;
  grant_cnt: array[core_t] of grant_cnt_t;
  rsp_cnt: array[core_t] of rsp_cnt_t;
  tags: array[set_t] of tag_t;
  stages: array[stage_t] of pipe_op_t;
  mshrs: array[mshr_t] of mshr_rec_t;
  waits: array[wait_pos_t] of wait_entry_t;
  waitn: wait_cnt_t;
  draining: boolean;

-- lookups

-- the last line has set 1 to itself, the others share set 0
function set_of(l: line_t): set_t;
begin
  if l = LineCount - 1 then
    return 1;
  end;
  return 0;
end;

function set_busy(s: set_t): boolean;
begin
  return exists i: stage_t do stages[i].valid & set_of(stages[i].line) = s end;
end;

function grant_holds(c: core_t; l: line_t): boolean;
begin
  return exists g: gid_t do grants[c][g].valid & grants[c][g].line = l end;
end;

function can_reserve(c: core_t): boolean;
begin
  return grant_cnt[c] > 0 & rsp_cnt[c] > 0;
end;

function others_present(s: set_t; c: core_t): boolean;
begin
  return exists o: core_t do o != c & tags[s].pres[o] end;
end;

function any_present(s: set_t): boolean;
begin
  return exists o: core_t do tags[s].pres[o] end;
end;

function snoop_open(st: snp_state_t): boolean;
begin
  return st = SNP_DECIDED | st = SNP_SENT;
end;

-- a ready waiter replays as an ordinary request, whatever list it was on

function line_waiters(m: mshr_t): boolean;
begin
  return exists p: wait_pos_t do
    p < waitn & waits[p].holder = m & waits[p].kind = WAIT_LINE & !waits[p].ready end;
end;

function line_waiter_count(m: mshr_t): 0..WaitCount;
var
  n: 0..WaitCount;
begin
  n := 0;
  for p: wait_pos_t do
    if p < waitn & waits[p].holder = m & waits[p].kind = WAIT_LINE & !waits[p].ready then
      n := n + 1;
    end;
  end;
  return n;
end;

function first_line_waiter(m: mshr_t): wait_pos_t;
begin
  for p: wait_pos_t do
    if p < waitn & waits[p].holder = m & waits[p].kind = WAIT_LINE & !waits[p].ready then
      return p;
    end;
  end;
  error "no line waiter";
end;

-- the lock a waiter sits on is still held
function lock_held(m: mshr_t; kind: wait_kind_t; l: line_t): boolean;
begin
  if !mshrs[m].busy then
    return false;
  end;
  switch kind
  case WAIT_LINE:
    return mshrs[m].line = l;
  case WAIT_VICTIM:
    return mshrs[m].victim & mshrs[m].vline = l;
  case WAIT_PINNED:
    return set_of(mshrs[m].line) = set_of(l);
  end;
end;

function victim_safe(m: mshr_t): boolean;
begin
  return !mshrs[m].victim | !mshrs[m].vneed_read | mshrs[m].vread_done;
end;

-- S1 candidates of the MSHR unit

function credit_ok(): boolean;
begin
  return waitn < WaitCount & exists m: mshr_t do !mshrs[m].busy end;
end;

function mshr_candidate(m: mshr_t): boolean;
begin
  if !mshrs[m].busy | mshrs[m].inpipe | set_busy(set_of(mshrs[m].line)) then
    return false;
  end;
  if mshrs[m].victim & mshrs[m].vneed_read & !mshrs[m].vread_done then
    return true;
  end;
  switch mshrs[m].phase
  case PH_SNOOP:
    return !exists c: core_t do snoop_open(mshrs[m].snp[c]) end;
  case PH_FILL:
    return victim_safe(m);
  case PH_GRANT:
    return can_reserve(mshrs[m].core);
  case PH_DONE:
    return !mshrs[m].victim & line_waiters(m)
         & can_reserve(waits[first_line_waiter(m)].core);
  end;
end;

function waiter_candidate(p: wait_pos_t): boolean;
begin
  return p < waitn & waits[p].ready & !waits[p].inflight
       & !set_busy(set_of(waits[p].line)) & can_reserve(waits[p].core);
end;

-- a core's new or resent read, and its new WriteBack, reach S1 in the
-- edge the core offers them, so the model needs no port queue for them

function read_candidate(c: core_t; l: line_t; op: op_t): boolean;
begin
  if l1[c][l].busy then
    return l1[c][l].retried & l1[c][l].op = op & credit_ok()
         & !set_busy(set_of(l)) & can_reserve(c);
  end;
  return !draining & !set_busy(set_of(l)) & can_reserve(c)
       & op = READ_UNIQUE & l1[c][l].state = I;
end;

function new_write_candidate(c: core_t; l: line_t; op: op_t): boolean;
begin
  return !draining & !l1[c][l].busy & !wrq[c].valid
       & !set_busy(set_of(l)) & rsp_cnt[c] > 0
       & op = WRITE_BACK & l1[c][l].state = E;
end;

function write_candidate(c: core_t): boolean;
begin
  return wrq[c].valid & !wrq[c].parked & !wrq[c].inflight
       & !set_busy(set_of(wrq[c].line)) & rsp_cnt[c] > 0;
end;

function internal_candidate(): boolean;
begin
  return (exists m: mshr_t do mshr_candidate(m) end)
       | (exists p: wait_pos_t do waiter_candidate(p) end);
end;

function port_candidate(): boolean;
begin
  return exists c: core_t do
    write_candidate(c)
    | exists l: line_t do exists op: op_t do
        read_candidate(c, l, op) | new_write_candidate(c, l, op) end end
  end;
end;

-- queues and tables

procedure send_rsp(c: core_t; op: rsp_op_t; l: line_t);
begin
  assert rspn[c] < RspSlots "response slot overflow";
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

function inflight_waiter(c: core_t; l: line_t): wait_pos_t;
begin
  for p: wait_pos_t do
    if p < waitn & waits[p].inflight & waits[p].core = c & waits[p].line = l then
      return p;
    end;
  end;
  error "replayed waiter not in the pool";
end;

procedure release_mshr(m: mshr_t);
begin
  undefine mshrs[m];
  mshrs[m].busy := false;
end;

-- snoop issue, held while the target's grant table holds the line

procedure issue_snoops();
begin
  for m: mshr_t do
    for c: core_t do
      if mshrs[m].busy & mshrs[m].phase = PH_SNOOP & mshrs[m].snp[c] = SNP_DECIDED
         & !grant_holds(c, mshrs[m].line) then
        mshrs[m].snp[c] := SNP_SENT;
      end;
      if mshrs[m].busy & mshrs[m].victim & mshrs[m].vsnp[c] = SNP_DECIDED
         & !grant_holds(c, mshrs[m].vline) then
        mshrs[m].vsnp[c] := SNP_SENT;
      end;
    end;
  end;
end;

-- S3: lock, hit and admission decision from the state before the edge

function needs_snoop(op: op_t; c: core_t; s: set_t): boolean;
begin
  if op = READ_SHARED then
    return tags[s].excl & others_present(s, c);
  end;
  return others_present(s, c);
end;

procedure decide(var x: pipe_op_t; s4: pipe_op_t);
var
  s: set_t;
  found: boolean;
  free_mshrs: 0..MshrCount;
  free_waits: 0..WaitCount + 1;
  wait_ok: boolean;
begin
  s := set_of(x.line);

  -- pooled resources net of what S4 takes or frees on this edge
  free_mshrs := 0;
  for m: mshr_t do
    if !mshrs[m].busy then
      free_mshrs := free_mshrs + 1;
    end;
  end;
  if s4.valid & s4.decision = D_ALLOC then
    free_mshrs := free_mshrs - 1;
  end;
  free_waits := WaitCount - waitn;
  if s4.valid & s4.kind = K_REQ & s4.origin = FROM_PORT & s4.decision = D_WAIT then
    free_waits := free_waits - 1;
  end;
  if s4.valid & s4.kind = K_REQ & s4.origin != FROM_PORT & s4.decision != D_WAIT then
    free_waits := free_waits + 1;
  end;

  -- each cover is required only at the sizes that can reach it
  cover "S3 counts the MSHR S4 takes"
    MshrCount > 1 | (x.kind = K_REQ & s4.valid & s4.decision = D_ALLOC & free_mshrs = 0);
  cover "S3 counts the wait entry S4 takes"
    CoreCount = 1 | MshrCount = 1
    | (x.kind = K_REQ & x.origin = FROM_PORT & s4.valid & s4.kind = K_REQ
       & s4.origin = FROM_PORT & s4.decision = D_WAIT & free_waits = 0);
  cover "S3 counts the wait entry S4 frees"
    CoreCount = 1 | MshrCount = 1
    | (x.kind = K_REQ & x.origin = FROM_PORT & waitn = WaitCount & free_waits > 0);

  if x.kind = K_WRITE then
    -- D2: park only on an open snoop of the lock holder to the writer
    x.decision := D_WR_DONE;
    for m: mshr_t do
      if mshrs[m].busy then
        if mshrs[m].line = x.line & mshrs[m].phase = PH_SNOOP
           & snoop_open(mshrs[m].snp[x.core]) then
          x.decision := D_WR_PARK;
        end;
        if mshrs[m].victim & mshrs[m].vline = x.line & snoop_open(mshrs[m].vsnp[x.core]) then
          x.decision := D_WR_PARK;
        end;
      end;
    end;
    return;
  end;

  if x.kind != K_REQ then
    return;
  end;

  -- a waiter replayed after its lock released keeps its own entry
  wait_ok := x.origin = FROM_READY_WAIT | free_waits > 0;

  found := false;
  for m: mshr_t do
    if mshrs[m].busy & !(x.origin = FROM_LINE_WAIT & m = x.mshr) then
      if mshrs[m].line = x.line then
        found := true;
        x.holder := m;
        x.wait_kind := WAIT_LINE;
      elsif mshrs[m].victim & mshrs[m].vline = x.line then
        found := true;
        x.holder := m;
        x.wait_kind := WAIT_VICTIM;
      end;
    end;
  end;
  if found then
    assert x.origin != FROM_LINE_WAIT "request-line replay meets another lock";
    x.decision := wait_ok ? D_WAIT : D_RETRY;
    if !wait_ok then
      undefine x.holder;
      undefine x.wait_kind;
    end;
    return;
  end;

  if tags[s].valid & tags[s].line = x.line then
    if !needs_snoop(x.op, x.core, s) then
      x.decision := D_GRANT;
    elsif x.origin = FROM_LINE_WAIT then
      x.decision := D_TAKEOVER;
    else
      x.decision := free_mshrs > 0 ? D_ALLOC : D_RETRY;
    end;
    return;
  end;

  assert x.origin != FROM_LINE_WAIT "request-line replay misses";
  found := false;
  for m: mshr_t do
    if !found & mshrs[m].busy & set_of(mshrs[m].line) = s then
      found := true;
      x.holder := m;
      x.wait_kind := WAIT_PINNED;
    end;
  end;
  if found then
    x.decision := wait_ok ? D_WAIT : D_RETRY;
  else
    x.decision := free_mshrs > 0 ? D_ALLOC : D_RETRY;
  end;
  if x.decision != D_WAIT then
    undefine x.holder;
    undefine x.wait_kind;
  end;
end;

-- S4

procedure release_rsv(x: pipe_op_t; keep_grant: boolean; keep_rsp: boolean);
begin
  if x.rsv_grant & !keep_grant then
    grant_cnt[x.core] := grant_cnt[x.core] + 1;
  end;
  if x.rsv_rsp & !keep_rsp then
    rsp_cnt[x.core] := rsp_cnt[x.core] + 1;
  end;
end;

procedure grant(c: core_t; op: op_t; l: line_t; x: pipe_op_t);
var
  s: set_t;
  rop: rsp_op_t;
  g: gid_t;
  found: boolean;
begin
  s := set_of(l);
  assert x.rsv_grant & x.rsv_rsp "grant without its reservation";
  assert tags[s].valid & tags[s].line = l "grant of a line not installed";
  assert !(tags[s].excl & others_present(s, c)) "grant beside another owner";
  switch op
  case READ_SHARED:
    rop := others_present(s, c) ? GRANT_S : GRANT_E;
  case READ_UNIQUE:
    assert !others_present(s, c) "unique grant beside other holders";
    rop := GRANT_E;
  case CLEAN_UNIQUE:
    assert !others_present(s, c) "unique grant beside other holders";
    rop := tags[s].pres[c] ? GRANT_E_DATALESS : GRANT_E;
  else
    error "grant of a write";
  end;
  tags[s].pres[c] := true;
  tags[s].excl := rop != GRANT_S;

  found := false;
  for i: gid_t do
    if !found & !grants[c][i].valid then
      g := i;
      found := true;
    end;
  end;
  assert found "grant table overflow";
  grants[c][g].valid := true;
  grants[c][g].line := l;
  send_rsp(c, rop, l);
  rspq[c][rspn[c] - 1].gid := g;
end;

procedure arm_snoops(m: mshr_t; s: set_t);
begin
  mshrs[m].phase := PH_SNOOP;
  for o: core_t do
    mshrs[m].snp[o] := SNP_IDLE;
  end;
  if mshrs[m].op = READ_SHARED then
    mshrs[m].snp_op := SNP_SHARED;
    for o: core_t do
      if tags[s].excl & tags[s].pres[o] then
        mshrs[m].snp[o] := SNP_DECIDED;
      end;
    end;
  else
    mshrs[m].snp_op := SNP_INV;
    for o: core_t do
      if tags[s].pres[o] & o != mshrs[m].core then
        mshrs[m].snp[o] := SNP_DECIDED;
      end;
    end;
  end;
end;

procedure allocate(x: pipe_op_t; m: mshr_t);
var
  s: set_t;
begin
  s := set_of(x.line);
  undefine mshrs[m];
  mshrs[m].busy := true;
  mshrs[m].core := x.core;
  mshrs[m].op := x.op;
  mshrs[m].line := x.line;
  mshrs[m].inpipe := false;
  mshrs[m].victim := false;
  if tags[s].valid & tags[s].line = x.line then
    arm_snoops(m, s);
    return;
  end;

  -- miss: the victim's directory state moves to the MSHR and its way is invalidated
  mshrs[m].phase := PH_FILL;
  if tags[s].valid then
    mshrs[m].victim := true;
    mshrs[m].vline := tags[s].line;
    mshrs[m].vneed_read := tags[s].dirty;
    mshrs[m].vread_done := false;
    for o: core_t do
      mshrs[m].vsnp[o] := tags[s].pres[o] ? SNP_DECIDED : SNP_IDLE;
    end;
  end;
  undefine tags[s];
  tags[s].valid := false;
end;

procedure execute(x: pipe_op_t; release_now: array[mshr_t] of boolean;
                  free_now: array[mshr_t] of boolean);
var
  s: set_t;
  m: mshr_t;
  p: wait_pos_t;
  found: boolean;
  ready: boolean;
begin
  s := set_of(x.line);

  -- each cover is required only at the sizes that can reach it
  cover "retry" x.decision = D_RETRY;
  cover "write parked"
    x.kind = K_WRITE & x.decision = D_WR_PARK & !wrq[x.core].seen;
  cover "park cancelled by a response seen in flight"
    x.kind = K_WRITE & x.decision = D_WR_PARK & wrq[x.core].seen;
  cover "waiter takes over the MSHR" CoreCount = 1 | x.decision = D_TAKEOVER;
  cover "second waiter moves to the new transaction"
    WaitCount = 1 | (x.decision = D_TAKEOVER & line_waiter_count(x.mshr) = 2);
  cover "victim waiter enqueued"
    LineCount < 3 | (x.decision = D_WAIT & x.wait_kind = WAIT_VICTIM);
  cover "pinned waiter enqueued"
    LineCount < 3 | (x.decision = D_WAIT & x.wait_kind = WAIT_PINNED);
  cover "lock released since S3"
    LineCount < 3 | (x.decision = D_WAIT & !lock_held(x.holder, x.wait_kind, x.line));
  cover "lock released on the enqueue edge"
    LineCount < 3
    | (x.decision = D_WAIT & lock_held(x.holder, x.wait_kind, x.line)
       & (free_now[x.holder] | (x.wait_kind = WAIT_VICTIM & release_now[x.holder])));
  cover "ready waiter replayed" LineCount < 3 | x.origin = FROM_READY_WAIT;

  -- the row is written whole, so no other op of the set may hold an older read
  for i: stage_t do
    if i < 3 & stages[i].valid then
      assert set_of(stages[i].line) != s "tag row written under an older read";
    end;
  end;

  switch x.kind
  case K_REQ:
    if x.origin != FROM_PORT & x.decision != D_WAIT then
      remove_wait(inflight_waiter(x.core, x.line));
    end;
    switch x.decision
    case D_GRANT:
      grant(x.core, x.op, x.line, x);
    case D_ALLOC:
      found := false;
      for i: mshr_t do
        if !found & !mshrs[i].busy then
          m := i;
          found := true;
        end;
      end;
      assert found "MSHR overflow";
      allocate(x, m);
      release_rsv(x, false, false);
    case D_TAKEOVER:
      allocate(x, x.mshr);
      release_rsv(x, false, false);
    case D_WAIT:
      -- a lock released since S3, or releasing on this edge, makes the
      -- waiter ready at once
      ready := !lock_held(x.holder, x.wait_kind, x.line) | free_now[x.holder]
             | (x.wait_kind = WAIT_VICTIM & release_now[x.holder]);
      if x.origin = FROM_READY_WAIT then
        p := inflight_waiter(x.core, x.line);
        waits[p].holder := x.holder;
        waits[p].kind := x.wait_kind;
        waits[p].ready := ready;
        waits[p].inflight := false;
      else
        assert waitn < WaitCount "wait pool overflow";
        waits[waitn].core := x.core;
        waits[waitn].op := x.op;
        waits[waitn].line := x.line;
        waits[waitn].holder := x.holder;
        waits[waitn].kind := x.wait_kind;
        waits[waitn].ready := ready;
        waits[waitn].inflight := false;
        waitn := waitn + 1;
      end;
      release_rsv(x, false, false);
    case D_RETRY:
      send_rsp(x.core, RETRY, x.line);
      release_rsv(x, false, true);
    else
      error "request without a decision";
    end;
    if x.origin = FROM_LINE_WAIT & mshrs[x.mshr].busy then
      mshrs[x.mshr].inpipe := false;
    end;

  case K_WRITE:
    if x.decision = D_WR_PARK then
      -- a snoop response seen while the write was in the pipe cancels the park
      wrq[x.core].parked := !wrq[x.core].seen;
      wrq[x.core].inflight := false;
      wrq[x.core].seen := false;
      release_rsv(x, false, false);
    else
      if tags[s].valid & tags[s].line = x.line then
        if x.op = WRITE_BACK then
          if tags[s].excl & tags[s].pres[x.core] then
            tags[s].dirty := true;
            tags[s].pres[x.core] := false;
            tags[s].excl := false;
          end;
        else
          tags[s].pres[x.core] := false;
          if !any_present(s) then
            tags[s].excl := false;
          end;
        end;
      end;
      send_rsp(x.core, COMP, x.line);
      undefine wrq[x.core];
      wrq[x.core].valid := false;
    end;

  case K_VREAD:
    mshrs[x.mshr].vread_done := true;
    mshrs[x.mshr].inpipe := false;

  case K_FILL:
    m := x.mshr;
    assert !tags[s].valid "fill into a valid way";
    tags[s].valid := true;
    tags[s].line := x.line;
    tags[s].dirty := false;
    tags[s].excl := false;
    for o: core_t do
      tags[s].pres[o] := false;
    end;
    mshrs[m].inpipe := false;
    if x.rsv_grant then
      grant(x.core, x.op, x.line, x);
      mshrs[m].phase := PH_DONE;
    else
      mshrs[m].phase := PH_GRANT;
    end;

  case K_SNPDONE:
    m := x.mshr;
    assert tags[s].valid & tags[s].line = x.line "snooped line left its way";
    for o: core_t do
      if mshrs[m].snp[o] = SNP_DROPPED then
        tags[s].pres[o] := false;
      end;
    end;
    tags[s].excl := false;
    undefine mshrs[m].snp;
    undefine mshrs[m].snp_op;
    mshrs[m].inpipe := false;
    if x.rsv_grant then
      grant(x.core, x.op, x.line, x);
      mshrs[m].phase := PH_DONE;
    else
      mshrs[m].phase := PH_GRANT;
    end;

  case K_GRANT:
    m := x.mshr;
    grant(x.core, x.op, x.line, x);
    mshrs[m].phase := PH_DONE;
    mshrs[m].inpipe := false;
  end;
end;

-- MSHR unit, from the state before the edge

function can_release_victim(m: mshr_t): boolean;
begin
  return mshrs[m].busy & mshrs[m].victim & victim_safe(m)
       & !exists c: core_t do mshrs[m].vsnp[c] != SNP_IDLE end;
end;

function can_free(m: mshr_t): boolean;
begin
  return mshrs[m].busy & mshrs[m].phase = PH_DONE & !mshrs[m].victim
       & !mshrs[m].inpipe & !line_waiters(m);
end;

-- one edge

procedure clock(entry: pipe_op_t);
var
  s3: pipe_op_t;
  release_now: array[mshr_t] of boolean;
  free_now: array[mshr_t] of boolean;
  x: pipe_op_t;
begin
  s3 := stages[2];
  if s3.valid then
    decide(s3, stages[3]);
  end;
  for m: mshr_t do
    release_now[m] := can_release_victim(m);
    free_now[m] := can_free(m);
  end;

  -- waiters seen in the pool before the edge become ready
  for p: wait_pos_t do
    if p < waitn then
      if (release_now[waits[p].holder] & waits[p].kind = WAIT_VICTIM)
         | (free_now[waits[p].holder] & waits[p].kind = WAIT_PINNED) then
        waits[p].ready := true;
      end;
    end;
  end;

  if stages[3].valid then
    execute(stages[3], release_now, free_now);
  end;

  for m: mshr_t do
    if release_now[m] then
      mshrs[m].victim := false;
      undefine mshrs[m].vline;
      undefine mshrs[m].vsnp;
      undefine mshrs[m].vneed_read;
      undefine mshrs[m].vread_done;
    end;
    if free_now[m] then
      release_mshr(m);
    end;
  end;

  stages[3] := s3;
  stages[2] := stages[1];
  stages[1] := stages[0];
  stages[0] := entry;
  if entry.valid then
    if entry.rsv_grant then
      grant_cnt[entry.core] := grant_cnt[entry.core] - 1;
    end;
    if entry.rsv_rsp then
      rsp_cnt[entry.core] := rsp_cnt[entry.core] - 1;
    end;
  end;
  issue_snoops();
end;

procedure clear_op(var x: pipe_op_t);
begin
  undefine x;
  x.valid := false;
end;

procedure mshr_op(m: mshr_t; var x: pipe_op_t);
var
  p: wait_pos_t;
begin
  x.valid := true;
  x.mshr := m;
  x.core := mshrs[m].core;
  x.op := mshrs[m].op;
  x.line := mshrs[m].line;
  x.origin := FROM_PORT;
  x.decision := D_NONE;
  x.rsv_grant := false;
  x.rsv_rsp := false;
  mshrs[m].inpipe := true;
  if mshrs[m].victim & mshrs[m].vneed_read & !mshrs[m].vread_done then
    x.kind := K_VREAD;
    return;
  end;
  switch mshrs[m].phase
  case PH_SNOOP:
    x.kind := K_SNPDONE;
  case PH_FILL:
    x.kind := K_FILL;
  case PH_GRANT:
    x.kind := K_GRANT;
  case PH_DONE:
    p := first_line_waiter(m);
    waits[p].inflight := true;
    x.kind := K_REQ;
    x.core := waits[p].core;
    x.op := waits[p].op;
    x.origin := FROM_LINE_WAIT;
  end;
  -- a pass that may grant takes its reservation when the core has one free
  if x.kind != K_VREAD & can_reserve(x.core) then
    x.rsv_grant := true;
    x.rsv_rsp := true;
  end;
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
    for g: gid_t do
      undefine grants[c][g];
      grants[c][g].valid := false;
    end;
    grant_cnt[c] := GrantCount;
    rsp_cnt[c] := RspSlots;
  end;
  for s: set_t do
    undefine tags[s];
    tags[s].valid := false;
  end;
  for i: stage_t do
    undefine stages[i];
    stages[i].valid := false;
  end;
  for m: mshr_t do
    release_mshr(m);
  end;
  undefine waits;
  waitn := 0;
  draining := false;
end;

-- clock edges, one per arbiter pick; internal ops go before port ops

ruleset m: mshr_t do
  rule "clock, mshr op"
    mshr_candidate(m)
  ==>
  var
    x: pipe_op_t;
  begin
    mshr_op(m, x);
    clock(x);
  end;
end;

ruleset p: wait_pos_t do
  rule "clock, ready waiter"
    waiter_candidate(p)
  ==>
  var
    x: pipe_op_t;
  begin
    waits[p].inflight := true;
    x.valid := true;
    x.kind := K_REQ;
    x.core := waits[p].core;
    x.op := waits[p].op;
    x.line := waits[p].line;
    undefine x.mshr;
    x.origin := FROM_READY_WAIT;
    x.rsv_grant := true;
    x.rsv_rsp := true;
    x.decision := D_NONE;
    clock(x);
  end;
end;

procedure offer_write(c: core_t);
var
  x: pipe_op_t;
begin
  x.valid := true;
  x.kind := K_WRITE;
  x.core := c;
  x.op := wrq[c].op;
  x.line := wrq[c].line;
  undefine x.mshr;
  x.origin := FROM_PORT;
  x.rsv_grant := false;
  x.rsv_rsp := true;
  x.decision := D_NONE;
  wrq[c].inflight := true;
  clock(x);
end;

ruleset c: core_t; l: line_t; op: op_t do
  rule "clock, port read"
    !internal_candidate() & read_candidate(c, l, op)
  ==>
  var
    x: pipe_op_t;
  begin
    l1[c][l].busy := true;
    l1[c][l].op := op;
    l1[c][l].retried := false;
    x.valid := true;
    x.kind := K_REQ;
    x.core := c;
    x.op := l1[c][l].op;
    x.line := l;
    undefine x.mshr;
    x.origin := FROM_PORT;
    x.rsv_grant := true;
    x.rsv_rsp := true;
    x.decision := D_NONE;
    clock(x);
  end;

  rule "clock, new port write"
    !internal_candidate() & new_write_candidate(c, l, op)
  ==>
  begin
    l1[c][l].state := I;
    l1[c][l].busy := true;
    l1[c][l].op := op;
    wrq[c].valid := true;
    wrq[c].op := op;
    wrq[c].line := l;
    wrq[c].parked := false;
    wrq[c].inflight := false;
    wrq[c].seen := false;
    offer_write(c);
  end;
end;

ruleset c: core_t do
  rule "clock, port write"
    !internal_candidate() & write_candidate(c)
  ==>
  begin
    offer_write(c);
  end;
end;

rule "clock, idle"
  !internal_candidate() & !port_candidate()
  & exists i: stage_t do stages[i].valid end
==>
var
  x: pipe_op_t;
begin
  clear_op(x);
  clock(x);
end;

-- the MSHR unit's own edges when the pipe is empty and nothing is offered
rule "clock, pipe empty"
  !internal_candidate() & !port_candidate()
  & !exists i: stage_t do stages[i].valid end
  & exists m: mshr_t do can_release_victim(m) | can_free(m) end
==>
var
  x: pipe_op_t;
begin
  clear_op(x);
  clock(x);
end;

-- cores

ruleset c: core_t; l: line_t do

  rule "core silent drop"
    !draining & !l1[c][l].busy & l1[c][l].state != I
  ==>
  begin
    l1[c][l].state := I;
  end;

end;

ruleset c: core_t do

  rule "core response"
    rspn[c] > 0
  ==>
  var
    r: rsp_t;
    l: line_t;
  begin
    r := rspq[c][0];
    l := r.line;
    pop_rsp(c);
    rsp_cnt[c] := rsp_cnt[c] + 1;
    switch r.op
    case GRANT_S, GRANT_E:
      assert l1[c][l].busy & !l1[c][l].retried & l1[c][l].op != WRITE_BACK
           & l1[c][l].op != EVICT "data grant without a read";
      assert l1[c][l].state = I "data grant to a valid line";
      assert l1[c][l].op = READ_SHARED | r.op = GRANT_E "shared grant to a unique request";
      l1[c][l].state := (r.op = GRANT_S) ? S : E;
    case GRANT_E_DATALESS:
      assert l1[c][l].busy & !l1[c][l].retried & l1[c][l].op = CLEAN_UNIQUE
        "dataless grant without a clean unique";
      assert l1[c][l].state = S "dataless grant to a line not shared";
      l1[c][l].state := E;
    case COMP:
      assert l1[c][l].busy & (l1[c][l].op = WRITE_BACK | l1[c][l].op = EVICT)
        "completion without a write";
    case RETRY:
      assert l1[c][l].busy & !l1[c][l].retried & l1[c][l].op != WRITE_BACK
           & l1[c][l].op != EVICT "retry without a read";
      l1[c][l].retried := true;
    end;
    if r.op = RETRY then
      return;
    end;
    l1[c][l].busy := false;
    undefine l1[c][l].op;
    -- the ACK reaches the bank with the grant's arrival here; the protocol
    -- model keeps the ACK channel
    if r.op != COMP then
      assert grants[c][r.gid].valid "ack of a free grant entry";
      undefine grants[c][r.gid];
      grants[c][r.gid].valid := false;
      grant_cnt[c] := grant_cnt[c] + 1;
      issue_snoops();
    end;
  end;

  -- snoops in flight to a core are answered in any order
  ruleset m: mshr_t; victim: boolean; keep: boolean do
    rule "core snoop"
      (victim & mshrs[m].busy & mshrs[m].victim & mshrs[m].vsnp[c] = SNP_SENT & !keep)
      | (!victim & mshrs[m].busy & mshrs[m].phase = PH_SNOOP & mshrs[m].snp[c] = SNP_SENT
         & (!keep | (mshrs[m].snp_op = SNP_SHARED & l1[c][mshrs[m].line].state = E)))
    ==>
    var
      l: line_t;
    begin
      l := victim ? mshrs[m].vline : mshrs[m].line;
      for i: rsp_pos_t do
        if i < rspn[c] then
          assert !(rspq[c][i].line = l & rspq[c][i].op != COMP & rspq[c][i].op != RETRY)
            "snoop overtakes a grant";
        end;
      end;
      assert victim | !(l1[c][l].state = S & mshrs[m].snp_op = SNP_SHARED)
        "snoop shared to a shared copy";
      l1[c][l].state := keep ? S : I;

      -- the bank takes the response as it is sent; snprsp_seen wakes a parked write
      if victim then
        mshrs[m].vsnp[c] := SNP_IDLE;
      else
        mshrs[m].snp[c] := keep ? SNP_KEPT : SNP_DROPPED;
      end;
      if wrq[c].valid then
        wrq[c].parked := false;
        wrq[c].seen := wrq[c].inflight;
      end;
    end;
  end;

end;

-- properties

function requests_of(c: core_t; l: line_t): 0..8;
var
  n: 0..8;
begin
  n := 0;
  if wrq[c].valid & wrq[c].line = l then
    n := n + 1;
  end;
  for i: stage_t do
    if stages[i].valid & stages[i].kind = K_REQ & stages[i].core = c
       & stages[i].line = l & stages[i].origin = FROM_PORT then
      n := n + 1;
    end;
  end;
  for p: wait_pos_t do
    if p < waitn & waits[p].core = c & waits[p].line = l then
      n := n + 1;
    end;
  end;
  for m: mshr_t do
    if mshrs[m].busy & mshrs[m].core = c & mshrs[m].line = l & mshrs[m].phase != PH_DONE then
      n := n + 1;
    end;
  end;
  for i: rsp_pos_t do
    if i < rspn[c] & rspq[c][i].line = l then
      n := n + 1;
    end;
  end;
  return n;
end;

function pipe_reserved(c: core_t; grant_side: boolean): 0..4;
var
  n: 0..4;
begin
  n := 0;
  for i: stage_t do
    if stages[i].valid & stages[i].core = c
       & ((grant_side & stages[i].rsv_grant) | (!grant_side & stages[i].rsv_rsp)) then
      n := n + 1;
    end;
  end;
  return n;
end;

function core_ok(c: core_t): boolean;
var
  n: 0..GrantCount;
begin
  for l: line_t do
    if l1[c][l].busy & !l1[c][l].retried then
      assert requests_of(c, l) = 1 "request lost or duplicated";
    else
      assert requests_of(c, l) = 0 "request lost or duplicated";
    end;
    if l1[c][l].state != I then
      assert exists m: mshr_t do
               mshrs[m].busy & mshrs[m].victim & mshrs[m].vline = l & mshrs[m].vsnp[c] != SNP_IDLE
             end
           | (tags[set_of(l)].valid & tags[set_of(l)].line = l & tags[set_of(l)].pres[c])
        "inclusion";
    end;
    if l1[c][l].state = E then
      assert forall o: core_t do o = c | l1[o][l].state = I end "single writer";
    end;
  end;
  n := 0;
  for g: gid_t do
    if grants[c][g].valid then
      n := n + 1;
    end;
  end;
  assert grant_cnt[c] + n + pipe_reserved(c, true) = GrantCount "grant entry count";
  assert rsp_cnt[c] + rspn[c] + pipe_reserved(c, false) = RspSlots "response slot count";
  return true;
end;

function bank_ok(): boolean;
begin
  for l: line_t do
    assert forall m: mshr_t do forall n: mshr_t do
             (mshrs[m].busy & mshrs[n].busy
              & (mshrs[m].line = l | (mshrs[m].victim & mshrs[m].vline = l))
              & (mshrs[n].line = l | (mshrs[n].victim & mshrs[n].vline = l))) -> m = n
           end end
      "one transaction per line";
  end;
  for p: wait_pos_t do
    if p < waitn & !waits[p].ready & !waits[p].inflight then
      assert lock_held(waits[p].holder, waits[p].kind, waits[p].line) "waiter on a released lock";
    end;
  end;
  for i: stage_t do
    for j: stage_t do
      if i < j & stages[i].valid & stages[j].valid then
        assert set_of(stages[i].line) != set_of(stages[j].line) "two ops of a set in the pipe";
      end;
    end;
  end;
  return true;
end;

-- every draining state repeats a state reached without draining
invariant "pipe and directory"
  draining | (bank_ok() & forall c: core_t do core_ok(c) end);

function quiescent(): boolean;
begin
  return waitn = 0
       & (forall m: mshr_t do !mshrs[m].busy end)
       & (forall i: stage_t do !stages[i].valid end)
       & (forall c: core_t do
            !wrq[c].valid & rspn[c] = 0
            & (forall g: gid_t do !grants[c][g].valid end)
            & (forall l: line_t do !l1[c][l].busy end)
          end);
end;

rule "start draining"
  !draining
==>
begin
  draining := true;
end;

-- the only state allowed to have nothing left to do
rule "drained"
  draining & quiescent()
==>
begin
end;
