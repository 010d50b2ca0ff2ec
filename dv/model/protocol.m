-- Message-level model of the Sfax-SCB coherence protocol, socket 0 is home of every line.

-- SIZES
const
  REMOTES: 1;        -- requesting sockets, 1 for duo and 2 for quad
  LINES: 1;          -- every line falls into the one filter set
  CACHES: 2;         -- caching agents in each requesting socket
  HOME_CACHE: true;  -- one caching agent in the home socket
  OUT_ENTRIES: 2;    -- outbound entries per requesting bridge
  IN_ENTRIES: 1;     -- inbound entries at the home bridge
  REQ_CREDITS: 1;    -- REQ credits per link
  ACK_ENTRIES: 1;
  XSNP_ENTRIES: 1;
  EVICT_ENTRIES: 1;
  RSNP_ENTRIES: 1;   -- remote snoop entries per requesting bridge
  SHARED_READS: true;      -- agents may issue RdShared
  OWN_READS: true;         -- requesting sockets' agents may issue RdOwn
  REMOTE_STORES: true;     -- requesting sockets' agents may store
  STORE_LIMIT: 0;          -- stores by requesting sockets' agents, 0 for no limit
  READ_LIMIT: 0;           -- reads by requesting sockets' agents, 0 for no limit
  UPGRADES: true;          -- agents in S may issue Upgrade
  WRITEBACKS: true;        -- requesting sockets' agents may write back
  SILENT_EVICTS: true;     -- requesting sockets' agents may drop clean lines
  HOME_WRITEBACKS: true;   -- the home socket's agent may write back
  ONE_LINE: false;         -- requesting sockets' agents cache one line at a time
  COVER_EVICT_SNOOP: false;  -- must reach a foreign snoop that meets an eviction
  COVER_DR7: false;          -- must reach the design review's DR-7 case
  COVER_CANCEL_PROXY: false; -- must reach an owed eviction WbCancel behind a proxy read
  COVER_CANCEL_LOCAL: false; -- must reach an owed eviction WbCancel behind a local request
  COVER_CANCEL_HELD: false;  -- must reach an eviction that waits for its entry's owed WbCancel
  COVER_ALL_HELD: false;     -- must reach every eviction entry waiting for its owed WbCancel
  COVER_WB_EVICT: false;     -- must reach an O writeback while another socket's copy was dropped
  CHAN_DEPTH: 4;
  TO_HOME: 0;
  TO_REMOTE: 1;
  VC_REQ: 0;
  VC_SNP: 1;
  VC_RSP: 2;
  VC_DAT: 3;

type
  Remote: scalarset(REMOTES);
  Line: scalarset(LINES);
  Cid: scalarset(CACHES);
  Val: boolean;      -- true while the copy holds the last written value
  OutIdx: 0..OUT_ENTRIES-1;
  InIdx: scalarset(IN_ENTRIES);
  AckIdx: 0..ACK_ENTRIES-1;
  XsIdx: 0..XSNP_ENTRIES-1;
  EvIdx: 0..EVICT_ENTRIES-1;
  CtxIdx: 0..3;
  Rank: 0..3;

  Moesi: enum {C_I, C_S, C_E, C_O, C_M};
  ReqKind: enum {P_NONE, P_RDS, P_RDO, P_UPG, P_WB};
  SnpOp: enum {SNP_SHARED, SNP_INV};

  Space: enum {T_OUT, T_IN, T_SNP, T_EVICT};
  Ctx: record
    space: Space;
    idx: CtxIdx;       -- T_OUT, T_SNP and T_EVICT
    inidx: InIdx;      -- T_IN
  end;

  LinkOp: enum {
    L_RD_SHARED, L_RD_OWN, L_WB,
    L_SNP_SHARED, L_SNP_INV,
    L_COMP_ACK, L_SNP_I, L_SNP_S, L_WB_PULL, L_WB_CANCEL, L_WB_COMP,
    L_DATA_GRANT, L_DATA_SNP, L_DATA_WB
  };
  Msg: record
    op: LinkOp;
    line: Line;
    srcsp: Space;
    srcidx: CtxIdx;
    srcin: InIdx;
    dstsp: Space;
    dstidx: CtxIdx;
    dstin: InIdx;
    state: Moesi;    -- grant state, or the state left in the snooped socket
    val: Val;
  end;

  Dir: 0..1;
  Vc: 0..3;
  Queue: record
    count: 0..CHAN_DEPTH;
    slot: array[0..CHAN_DEPTH-1] of Msg;
  end;

  -- caching agent, one line
  CacheLine: record
    st: Moesi;
    val: Val;
    pend: ReqKind;
    acc: boolean;      -- request taken by its home
    taken: boolean;    -- a snoop took the data of the pending writeback
    wbgo: boolean;
    gnt: boolean;      -- grant delivered, not yet installed
    gst: Moesi;
    gval: Val;
  end;

  -- snoops of remote sockets issued by one home-bridge context
  Fanout: record
    op: SnpOp;
    tosend: array[Remote] of boolean;
    waiting: array[Remote] of boolean;
    left: array[Remote] of boolean;   -- holders left after the snoops
    dirty: boolean;
    val: Val;
  end;

  OutState: enum {O_FREE, O_PARKED, O_ISSUE, O_RD_SENT, O_ACK,
                  O_WB_GO, O_WB_HELD, O_WB_SENT, O_WB_PULLED};
  OutEntry: record
    st: OutState;
    line: Line;
    cache: Cid;
    op: ReqKind;
    val: Val;
    stale: boolean;
    rank: Rank;
  end;

  RsnpState: enum {R_FREE, R_BCAST, R_RESEARCH};
  RsnpEntry: record
    st: RsnpState;
    line: Line;
    op: SnpOp;
    src: Ctx;
    dirty: boolean;
    val: Val;
    shared: boolean;
  end;

  InState: enum {I_FREE, I_PARKED, I_PROXY, I_SNOOP, I_GRANTED,
                 I_WB_CHECK, I_WB_REQ, I_WB_GO, I_WB_PULL, I_WB_WRITE};
  SelfState: enum {SS_LOOKUP, SS_FANOUT};
  InEntry: record
    st: InState;
    line: Line;
    src: Remote;
    otag: OutIdx;
    op: ReqKind;
    rank: Rank;
    ss: SelfState;
    fan: Fanout;
    gst: Moesi;
    gval: Val;
    wbdata: boolean;   -- the pulled writeback brought data, not a cancel
    pin: boolean;      -- holds the way of its line
  end;

  AckState: enum {A_FREE, A_WAIT, A_GOT};
  AckEntry: record
    st: AckState;
    line: Line;
    src: Remote;
    owner: boolean;    -- granted E or M
    left: array[Remote] of boolean;
  end;

  XsState: enum {X_FREE, X_CHECK, X_EVWAIT, X_FANOUT};
  XsEntry: record
    st: XsState;
    line: Line;
    fan: Fanout;
    pin: boolean;
  end;

  -- E_HELD holds dirty data but sends no WbReq while the entry still owes a cancel
  EvState: enum {E_FREE, E_FANOUT, E_HELD, E_WB};
  EvEntry: record
    st: EvState;
    line: Line;
    fan: Fanout;
  end;

  -- WbReq of a freed eviction entry, answered with WbCancel on its WbGo
  OwedCancel: record
    owed: boolean;
    line: Line;
    local_ahead: boolean;              -- home agent's own request arrived before it
    in_ahead: array[InIdx] of boolean; -- proxy requests that arrived before it
  end;

  BridgeRsp: enum {BR_NONE, BR_I, BR_S, BR_DATA};
  HaWho: enum {W_CACHE, W_IN};
  HaPhase: enum {H_SNP_ISSUE, H_SNP_WAIT, H_GRANTED, H_WBGO};
  HaTxn: record
    busy: boolean;
    who: HaWho;
    idx: InIdx;
    op: ReqKind;
    ph: HaPhase;
    ldirty: boolean;
    lshare: boolean;
    lval: Val;
    brsp: BridgeRsp;
    bval: Val;
  end;

var
  hcache: array[Line] of CacheLine;
  cache: array[Remote] of array[Cid] of array[Line] of CacheLine;
  chan: array[Remote] of array[Dir] of array[Vc] of Queue;

  outb: array[Remote] of array[OutIdx] of OutEntry;
  rsnp: array[Remote] of RsnpEntry;

  inb: array[InIdx] of InEntry;
  ackt: array[AckIdx] of AckEntry;
  xsnp: array[XsIdx] of XsEntry;
  evict: array[EvIdx] of EvEntry;
  cancel: array[EvIdx] of OwedCancel;

  fvalid: boolean;
  ftag: Line;
  fpres: array[Remote] of boolean;
  fown_valid: boolean;
  fown: Remote;

  mem: array[Line] of Val;
  ha: array[Line] of HaTxn;

  draining: boolean;   -- agents issue nothing new, open work must finish
  stores: 0..STORE_LIMIT;
  reads: 0..READ_LIMIT;

-- HELPERS
function ctx(sp: Space; i: CtxIdx): Ctx;
var x: Ctx;
begin
  undefine x;
  x.space := sp;
  x.idx := i;
  return x;
end;

function in_ctx(i: InIdx): Ctx;
var x: Ctx;
begin
  undefine x;
  x.space := T_IN;
  x.inidx := i;
  return x;
end;

-- CompAck is matched by line at the home, so it names no inbound entry
function no_ctx(sp: Space): Ctx;
var x: Ctx;
begin
  undefine x;
  x.space := sp;
  return x;
end;

function src_of(m: Msg): Ctx;
var x: Ctx;
begin
  undefine x;
  x.space := m.srcsp;
  if m.srcsp = T_IN then x.inidx := m.srcin; else x.idx := m.srcidx; end;
  return x;
end;

function msg(op: LinkOp; a: Line; src: Ctx; dst: Ctx): Msg;
var m: Msg;
begin
  undefine m;
  m.op := op;
  m.line := a;
  m.srcsp := src.space;
  if !isundefined(src.idx) then m.srcidx := src.idx; end;
  if !isundefined(src.inidx) then m.srcin := src.inidx; end;
  m.dstsp := dst.space;
  if !isundefined(dst.idx) then m.dstidx := dst.idx; end;
  if !isundefined(dst.inidx) then m.dstin := dst.inidx; end;
  return m;
end;

procedure send(s: Remote; d: Dir; v: Vc; m: Msg);
begin
  alias q: chan[s][d][v] do
    assert q.count < CHAN_DEPTH "link queue overflow";
    q.slot[q.count] := m;
    q.count := q.count + 1;
  endalias;
end;

function head(s: Remote; d: Dir; v: Vc): Msg;
begin
  return chan[s][d][v].slot[0];
end;

procedure pop(s: Remote; d: Dir; v: Vc);
begin
  alias q: chan[s][d][v] do
    for i: 0..CHAN_DEPTH-2 do
      q.slot[i] := q.slot[i + 1];
    end;
    undefine q.slot[CHAN_DEPTH-1];
    q.count := q.count - 1;
  endalias;
end;

function pending(s: Remote; d: Dir; v: Vc): boolean;
begin
  return chan[s][d][v].count > 0;
end;

function valid_st(x: Moesi): boolean;
begin
  return x != C_I;
end;

procedure clear_cache(var x: CacheLine);
begin
  undefine x;
  x.st := C_I;
  x.pend := P_NONE;
  x.acc := false;
  x.taken := false;
  x.wbgo := false;
  x.gnt := false;
end;

-- snoop one caching agent, returns true when it supplied dirty data
function snoop_agent(var x: CacheLine; op: SnpOp; var v: Val): boolean;
var dirty: boolean;
begin
  dirty := false;
  if x.pend = P_WB & !x.taken & (x.st = C_M | x.st = C_O) then
    -- writeback not yet sent: the snoop takes the data
    dirty := true;
    v := x.val;
    x.taken := true;
    x.st := C_I;
    undefine x.val;
  elsif x.st = C_M | x.st = C_O then
    dirty := true;
    v := x.val;
    if op = SNP_SHARED then
      x.st := C_O;
    else
      x.st := C_I;
      undefine x.val;
    end;
  elsif x.st = C_E | x.st = C_S then
    if op = SNP_SHARED then
      x.st := C_S;
    else
      x.st := C_I;
      undefine x.val;
    end;
  end;
  return dirty;
end;

procedure clear_fanout(var f: Fanout);
begin
  undefine f;
  f.dirty := false;
  for s: Remote do
    f.tosend[s] := false;
    f.waiting[s] := false;
    f.left[s] := false;
  end;
end;

function fanout_done(f: Fanout): boolean;
begin
  return forall s: Remote do !f.tosend[s] & !f.waiting[s] end;
end;

function any_left(f: Fanout): boolean;
begin
  return exists s: Remote do f.left[s] end;
end;

-- FILTER
function way_pinned(): boolean;
begin
  return (exists i: InIdx do inb[i].st != I_FREE & inb[i].pin end)
       | (exists k: AckIdx do ackt[k].st != A_FREE end)
       | (exists f: XsIdx do xsnp[f].st != X_FREE & xsnp[f].pin end);
end;

-- a pin or reservation on the way held for a line other than a
function pinned_other(a: Line): boolean;
begin
  return (exists i: InIdx do inb[i].st != I_FREE & inb[i].pin & inb[i].line != a end)
       | (exists k: AckIdx do ackt[k].st != A_FREE & ackt[k].line != a end)
       | (exists f: XsIdx do xsnp[f].st != X_FREE & xsnp[f].pin & xsnp[f].line != a end);
end;

function filter_hit(a: Line): boolean;
begin
  return fvalid & ftag = a & !pinned_other(a);
end;

function evicting(a: Line): boolean;
begin
  return fvalid & ftag = a & pinned_other(a);
end;

-- leaves the owner clear, the caller records one
procedure filter_write(a: Line; left: array[Remote] of boolean);
begin
  fown_valid := false;
  undefine fown;
  if exists s: Remote do left[s] end then
    fvalid := true;
    ftag := a;
    fpres := left;
  else
    fvalid := false;
    undefine ftag;
    for s: Remote do fpres[s] := false; end;
  end;
end;

-- fan-out targets from a filter hit
procedure plan_fanout(var f: Fanout; op: SnpOp; shared_read: boolean);
begin
  clear_fanout(f);
  f.op := op;
  f.left := fpres;
  if shared_read then
    if fown_valid then
      f.tosend[fown] := true;
    end;
  else
    for s: Remote do
      if fpres[s] then f.tosend[s] := true; end;
    end;
  end;
end;

-- COUNTS AND CREDITS
function req_credit(s: Remote): boolean;
var n: 0..IN_ENTRIES + CHAN_DEPTH;
begin
  n := chan[s][TO_HOME][VC_REQ].count;
  for i: InIdx do
    if inb[i].st != I_FREE & inb[i].src = s then n := n + 1; end;
  end;
  return n < REQ_CREDITS;
end;

function snp_credit(s: Remote): boolean;
var n: 0..RSNP_ENTRIES + CHAN_DEPTH;
begin
  n := chan[s][TO_REMOTE][VC_SNP].count;
  if rsnp[s].st != R_FREE then n := n + 1; end;
  return n < RSNP_ENTRIES;
end;

-- CLEARING
procedure clear_out(s: Remote; e: OutIdx);
begin
  undefine outb[s][e];
  outb[s][e].st := O_FREE;
end;

procedure clear_in(i: InIdx);
begin
  undefine inb[i];
  inb[i].st := I_FREE;
end;

procedure clear_ack(k: AckIdx);
begin
  undefine ackt[k];
  ackt[k].st := A_FREE;
end;

procedure clear_xs(f: XsIdx);
begin
  undefine xsnp[f];
  xsnp[f].st := X_FREE;
end;

procedure clear_ev(v: EvIdx);
begin
  undefine evict[v];
  evict[v].st := E_FREE;
end;

procedure clear_cancel(v: EvIdx);
begin
  undefine cancel[v];
  cancel[v].owed := false;
end;

procedure clear_ha(a: Line);
begin
  undefine ha[a];
  ha[a].busy := false;
end;

-- OUTBOUND WAKE LIST
procedure out_retire(s: Remote; e: OutIdx);
var a: Line;
begin
  a := outb[s][e].line;
  clear_out(s, e);
  for j: OutIdx do
    if outb[s][j].st = O_PARKED & outb[s][j].line = a then
      if outb[s][j].rank = 0 then
        outb[s][j].st := O_ISSUE;
        undefine outb[s][j].rank;
      else
        outb[s][j].rank := outb[s][j].rank - 1;
      end;
    end;
  end;
end;

-- INBOUND BLOCKERS
function in_blocked(a: Line; self: InIdx; wb: boolean): boolean;
begin
  return (exists j: InIdx do j != self & inb[j].st != I_FREE & inb[j].st != I_PARKED & inb[j].line = a end)
       | (exists k: AckIdx do ackt[k].st != A_FREE & ackt[k].line = a end)
       | (exists f: XsIdx do xsnp[f].st != X_FREE & xsnp[f].line = a end)
       | (exists v: EvIdx do evict[v].st != E_FREE & evict[v].line = a end)
       | (wb & evicting(a));
end;

function parked_count(a: Line): Rank;
var n: Rank;
begin
  n := 0;
  for j: InIdx do
    if inb[j].st = I_PARKED & inb[j].line = a then n := n + 1; end;
  end;
  return n;
end;

procedure in_park(i: InIdx);
begin
  inb[i].rank := parked_count(inb[i].line);
  inb[i].st := I_PARKED;
end;

-- QUIET LINE: nothing in flight at the home bridge
function quiet(a: Line): boolean;
begin
  return !(exists i: InIdx do inb[i].st != I_FREE & inb[i].st != I_PARKED & inb[i].line = a end)
       & !(exists k: AckIdx do ackt[k].st != A_FREE & ackt[k].line = a end)
       & !(exists f: XsIdx do xsnp[f].st != X_FREE & xsnp[f].line = a end)
       & !(exists v: EvIdx do evict[v].st != E_FREE & evict[v].line = a end)
       & !ha[a].busy;
end;

function grant_to(s: Remote; a: Line): boolean;
begin
  return (exists q: 0..CHAN_DEPTH-1 do q < chan[s][TO_REMOTE][VC_DAT].count
            & chan[s][TO_REMOTE][VC_DAT].slot[q].op = L_DATA_GRANT
            & chan[s][TO_REMOTE][VC_DAT].slot[q].line = a end);
end;

-- START
startstate "reset"
begin
  for a: Line do
    clear_cache(hcache[a]);
    mem[a] := true;
    clear_ha(a);
  end;
  for s: Remote do
    for c: Cid do for a: Line do
      clear_cache(cache[s][c][a]);
    end; end;
    for d: Dir do for v: Vc do
      undefine chan[s][d][v];
      chan[s][d][v].count := 0;
    end; end;
    for e: OutIdx do clear_out(s, e); end;
    undefine rsnp[s];
    rsnp[s].st := R_FREE;
  end;
  for i: InIdx do clear_in(i); end;
  for k: AckIdx do clear_ack(k); end;
  for f: XsIdx do clear_xs(f); end;
  for v: EvIdx do clear_ev(v); clear_cancel(v); end;
  fvalid := false;
  undefine ftag;
  for s: Remote do fpres[s] := false; end;
  fown_valid := false;
  undefine fown;
  draining := false;
  stores := 0;
  reads := 0;
end;

-- CACHING AGENTS
-- Data is kept as fresh or stale rather than as a value. A store makes every other
-- copy of the line stale, wherever it is held, and a stale copy never turns fresh again.
procedure stale_msgs(var q: Queue; a: Line);
begin
  for j: 0..CHAN_DEPTH-1 do
    if j < q.count & q.slot[j].line = a & !isundefined(q.slot[j].val) then
      q.slot[j].val := false;
    end;
  end;
end;

procedure stale_line(var x: CacheLine);
begin
  if !isundefined(x.val) then x.val := false; end;
  if !isundefined(x.gval) then x.gval := false; end;
end;

procedure stale_fanout(var f: Fanout);
begin
  if !isundefined(f.val) then f.val := false; end;
end;

procedure stale_all(a: Line);
begin
  mem[a] := false;
  stale_line(hcache[a]);
  if !isundefined(ha[a].lval) then ha[a].lval := false; end;
  if !isundefined(ha[a].bval) then ha[a].bval := false; end;
  for s: Remote do
    for c: Cid do stale_line(cache[s][c][a]); end;
    for d: Dir do for v: Vc do stale_msgs(chan[s][d][v], a); end; end;
    for e: OutIdx do
      if outb[s][e].st != O_FREE & outb[s][e].line = a & !isundefined(outb[s][e].val) then
        outb[s][e].val := false;
      end;
    end;
    if rsnp[s].st != R_FREE & rsnp[s].line = a & !isundefined(rsnp[s].val) then
      rsnp[s].val := false;
    end;
  end;
  for i: InIdx do
    if inb[i].st != I_FREE & inb[i].line = a then
      if !isundefined(inb[i].gval) then inb[i].gval := false; end;
      stale_fanout(inb[i].fan);
    end;
  end;
  for f: XsIdx do
    if xsnp[f].st != X_FREE & xsnp[f].line = a then stale_fanout(xsnp[f].fan); end;
  end;
  for v: EvIdx do
    if evict[v].st != E_FREE & evict[v].line = a then stale_fanout(evict[v].fan); end;
  end;
end;

procedure store(var x: CacheLine; a: Line);
begin
  stale_all(a);
  x.st := C_M;
  x.val := true;
end;

procedure silent_evict(var x: CacheLine);
begin
  x.st := C_I;
  undefine x.val;
end;

procedure install(var x: CacheLine; a: Line);
begin
  assert x.gval "read returned a stale value";
  x.st := x.gst;
  x.val := x.gval;
  x.pend := P_NONE;
  x.acc := false;
  x.gnt := false;
  undefine x.gst;
  undefine x.gval;
end;

procedure wb_done(var x: CacheLine);
begin
  if !x.taken then
    x.st := C_I;
    undefine x.val;
  end;
  x.pend := P_NONE;
  x.acc := false;
  x.taken := false;
  x.wbgo := false;
end;

-- With ONE_LINE, a read waits until every other line of the agent is invalid or
-- being written back, so the agent changes lines only after an eviction or a snoop
-- took its copy. An agent left in S then needs a silent eviction, or rumur reports
-- it as stuck.
function room(s: Remote; c: Cid; a: Line): boolean;
begin
  return !ONE_LINE
       | forall b: Line do
           b = a | (cache[s][c][b].st = C_I & cache[s][c][b].pend = P_NONE) | cache[s][c][b].pend = P_WB
         end;
end;

function read_allowed(): boolean;
begin
  return READ_LIMIT = 0 | reads < READ_LIMIT;
end;

procedure count_read();
begin
  if READ_LIMIT > 0 then reads := reads + 1; end;
end;

ruleset s: Remote; c: Cid; a: Line do
  alias x: cache[s][c][a] do

  rule "store"
    REMOTE_STORES & !draining & x.pend = P_NONE & (x.st = C_M | x.st = C_E)
    & (STORE_LIMIT = 0 | stores < STORE_LIMIT)
  ==>
  begin
    store(x, a);
    if STORE_LIMIT > 0 then stores := stores + 1; end;
  end;

  rule "silent evict"
    SILENT_EVICTS & !draining & x.pend = P_NONE & (x.st = C_S | x.st = C_E)
  ==>
  begin
    silent_evict(x);
  end;

  rule "RdShared"
    SHARED_READS & !draining & x.pend = P_NONE & x.st = C_I & room(s, c, a) & read_allowed()
  ==>
  begin
    x.pend := P_RDS;
    count_read();
  end;

  rule "RdOwn"
    OWN_READS & !draining & x.pend = P_NONE & x.st = C_I & room(s, c, a) & read_allowed()
  ==>
  begin
    x.pend := P_RDO;
    count_read();
  end;

  rule "Upgrade"
    UPGRADES & !draining & x.pend = P_NONE & x.st = C_S
  ==>
  begin
    x.pend := P_UPG;
  end;

  rule "WbReq"
    WRITEBACKS & !draining & x.pend = P_NONE & (x.st = C_M | x.st = C_O)
  ==>
  begin
    x.pend := P_WB;
  end;

  rule "answer WbGo"
    x.wbgo
  ==>
  var found: boolean;
  begin
    found := false;
    for e: OutIdx do
      if outb[s][e].st = O_WB_GO & outb[s][e].line = a & outb[s][e].cache = c then
        found := true;
        if x.taken then
          out_retire(s, e);
        else
          outb[s][e].st := O_WB_HELD;
          outb[s][e].val := x.val;
        end;
      end;
    end;
    assert found "writeback data matches no outbound entry";
    wb_done(x);
  end;

  endalias;
end;

ruleset a: Line do
  alias x: hcache[a] do

  rule "home store"
    HOME_CACHE & !draining & x.pend = P_NONE & (x.st = C_M | x.st = C_E)
  ==>
  begin
    store(x, a);
  end;

  rule "home silent evict"
    HOME_CACHE & !draining & x.pend = P_NONE & (x.st = C_S | x.st = C_E)
  ==>
  begin
    silent_evict(x);
  end;

  rule "home RdShared"
    HOME_CACHE & SHARED_READS & !draining & x.pend = P_NONE & x.st = C_I
  ==>
  begin
    x.pend := P_RDS;
  end;

  rule "home RdOwn"
    HOME_CACHE & !draining & x.pend = P_NONE & x.st = C_I
  ==>
  begin
    x.pend := P_RDO;
  end;

  rule "home Upgrade"
    HOME_CACHE & UPGRADES & !draining & x.pend = P_NONE & x.st = C_S
  ==>
  begin
    x.pend := P_UPG;
  end;

  rule "home WbReq"
    HOME_CACHE & HOME_WRITEBACKS & !draining & x.pend = P_NONE & (x.st = C_M | x.st = C_O)
  ==>
  begin
    x.pend := P_WB;
  end;

  rule "home install grant"
    x.gnt
  ==>
  begin
    install(x, a);
    assert ha[a].busy & ha[a].ph = H_GRANTED & ha[a].who = W_CACHE "CompAck without grant";
    clear_ha(a);
  end;

  rule "home answers WbGo"
    x.wbgo
  ==>
  begin
    assert ha[a].busy & ha[a].ph = H_WBGO "writeback data without WbGo";
    if !x.taken then mem[a] := x.val; end;
    clear_ha(a);
    wb_done(x);
  end;

  endalias;
end;

-- OUTBOUND TRACKER
ruleset s: Remote; c: Cid; a: Line do
  rule "outbound allocate"
    cache[s][c][a].pend != P_NONE & !cache[s][c][a].acc
    & exists e: OutIdx do outb[s][e].st = O_FREE end
  ==>
  var e: OutIdx; n: Rank; active: boolean;
  begin
    e := 0;
    while outb[s][e].st != O_FREE do e := e + 1; end;
    active := false;
    n := 0;
    for j: OutIdx do
      if outb[s][j].st != O_FREE & outb[s][j].line = a then
        if outb[s][j].st = O_PARKED then n := n + 1; else active := true; end;
      end;
    end;
    outb[s][e].line := a;
    outb[s][e].cache := c;
    outb[s][e].op := cache[s][c][a].pend;
    if cache[s][c][a].pend = P_WB then outb[s][e].stale := false; end;
    if active then
      outb[s][e].st := O_PARKED;
      outb[s][e].rank := n;
    else
      assert n = 0 "parked entry without an active owner";
      outb[s][e].st := O_ISSUE;
    end;
    cache[s][c][a].acc := true;
  end;
end;

ruleset s: Remote; e: OutIdx do
  alias o: outb[s][e] do

  rule "outbound send read"
    o.st = O_ISSUE & o.op != P_WB & req_credit(s)
  ==>
  begin
    send(s, TO_HOME, VC_REQ,
         msg((o.op = P_RDS ? L_RD_SHARED : L_RD_OWN), o.line, ctx(T_OUT, e), ctx(T_OUT, e)));
    o.st := O_RD_SENT;
  end;

  rule "outbound WbGo"
    o.st = O_ISSUE & o.op = P_WB
  ==>
  begin
    cache[s][o.cache][o.line].wbgo := true;
    o.st := O_WB_GO;
  end;

  rule "outbound send writeback"
    o.st = O_WB_HELD & req_credit(s)
  ==>
  begin
    send(s, TO_HOME, VC_REQ, msg(L_WB, o.line, ctx(T_OUT, e), ctx(T_OUT, e)));
    o.st := O_WB_SENT;
  end;

  rule "outbound CompAck"
    o.st = O_ACK
  ==>
  begin
    send(s, TO_HOME, VC_RSP, msg(L_COMP_ACK, o.line, ctx(T_OUT, e), no_ctx(T_IN)));
    out_retire(s, e);
  end;

  endalias;
end;

-- REQUESTING BRIDGE RECEIVE
-- Takes the data of a writeback entry holding it. An entry still awaiting its agent's
-- data is left to the broadcast and the second search.
procedure search_writebacks(s: Remote);
begin
  alias r: rsnp[s] do
  for e: OutIdx do
    if outb[s][e].st != O_FREE & outb[s][e].op = P_WB & outb[s][e].line = r.line
       & (outb[s][e].st = O_WB_HELD | outb[s][e].st = O_WB_SENT) & !outb[s][e].stale
       & !r.dirty then
      r.dirty := true;
      r.val := outb[s][e].val;
      outb[s][e].stale := true;
    end;
  end;
  endalias;
end;

ruleset s: Remote do

  rule "remote receives data"
    pending(s, TO_REMOTE, VC_DAT)
  ==>
  var m: Msg; e: OutIdx;
  begin
    m := head(s, TO_REMOTE, VC_DAT);
    pop(s, TO_REMOTE, VC_DAT);
    if m.op != L_DATA_GRANT | m.dstsp != T_OUT | m.dstidx > OUT_ENTRIES-1 then
      error "unexpected data at the requesting bridge";
    end;
    e := m.dstidx;
    if outb[s][e].st != O_RD_SENT | outb[s][e].line != m.line then
      error "grant for an outbound entry in the wrong state";
    end;
    -- The agent installs the grant in the step that the data arrives. Its line sees no
    -- snoop and no other request before the CompAck, so no order is lost.
    alias x: cache[s][outb[s][e].cache][m.line] do
      x.gst := m.state;
      x.gval := m.val;
      install(x, m.line);
    endalias;
    outb[s][e].st := O_ACK;
  end;

  rule "remote receives response"
    pending(s, TO_REMOTE, VC_RSP)
  ==>
  var m: Msg; e: OutIdx; r: Msg;
  begin
    m := head(s, TO_REMOTE, VC_RSP);
    pop(s, TO_REMOTE, VC_RSP);
    if m.dstsp != T_OUT | m.dstidx > OUT_ENTRIES-1 then
      error "response to a context that does not exist";
    end;
    e := m.dstidx;
    alias o: outb[s][e] do
    if m.op = L_WB_PULL then
      if o.st != O_WB_SENT | o.line != m.line then
        error "WB_PULL for an entry in the wrong state";
      end;
      if o.stale then
        send(s, TO_HOME, VC_RSP, msg(L_WB_CANCEL, o.line, ctx(T_OUT, e), src_of(m)));
      else
        r := msg(L_DATA_WB, o.line, ctx(T_OUT, e), src_of(m));
        r.val := o.val;
        send(s, TO_HOME, VC_DAT, r);
      end;
      o.st := O_WB_PULLED;
    elsif m.op = L_WB_COMP then
      if (o.st != O_WB_SENT & o.st != O_WB_PULLED) | o.line != m.line then
        error "WB_COMP for an entry in the wrong state";
      end;
      out_retire(s, e);
    else
      error "unexpected response at the requesting bridge";
    end;
    endalias;
  end;

  -- The first search is taken with the receive. The pop leaves the SNP credit count
  -- unchanged and nothing else reads the entry, so no order is lost.
  rule "remote receives snoop"
    pending(s, TO_REMOTE, VC_SNP)
  ==>
  var m: Msg;
  begin
    m := head(s, TO_REMOTE, VC_SNP);
    pop(s, TO_REMOTE, VC_SNP);
    if rsnp[s].st != R_FREE then
      error "snoop without a remote snoop entry";
    end;
    if m.op != L_SNP_SHARED & m.op != L_SNP_INV then
      error "unexpected message on the snoop channel";
    end;
    -- the home never snoops a line while its grant to this socket is in flight
    assert !grant_to(s, m.line) "snoop crossed a grant";
    rsnp[s].line := m.line;
    rsnp[s].op := (m.op = L_SNP_SHARED ? SNP_SHARED : SNP_INV);
    rsnp[s].src := src_of(m);
    rsnp[s].dirty := false;
    rsnp[s].shared := false;
    search_writebacks(s);
    rsnp[s].st := R_BCAST;
  end;

end;

-- REMOTE SNOOP ENTRIES
ruleset s: Remote do
  alias r: rsnp[s] do

  rule "remote snoop broadcast"
    r.st = R_BCAST
  ==>
  var v: Val;
  begin
    for c: Cid do
      if snoop_agent(cache[s][c][r.line], r.op, v) then
        assert !r.dirty "two dirty copies in one socket";
        r.dirty := true;
        r.val := v;
      end;
      if valid_st(cache[s][c][r.line].st) then r.shared := true; end;
    end;
    r.st := R_RESEARCH;
  end;

  -- Search again whatever the first search found, because a writeback that was still in
  -- the request queue can take the agent's data before the broadcast reaches it. The
  -- agent's WbData lands in the outbound buffer in the step that answers WbGo, so this
  -- search never has to wait for data on the fabric. The response leaves in the same
  -- step, because a later one would only reorder it against messages it commutes with.
  rule "remote snoop searches again and responds"
    r.st = R_RESEARCH
  ==>
  var m: Msg;
  begin
    if !r.dirty then search_writebacks(s); end;
    if r.dirty then
      m := msg(L_DATA_SNP, r.line, ctx(T_SNP, 0), r.src);
      m.state := (r.shared ? C_S : C_I);
      m.val := r.val;
      send(s, TO_HOME, VC_DAT, m);
    else
      send(s, TO_HOME, VC_RSP, msg((r.shared ? L_SNP_S : L_SNP_I), r.line, ctx(T_SNP, 0), r.src));
    end;
    undefine r;
    r.st := R_FREE;
  end;

  endalias;
end;

-- OWED CANCELS
-- A snoop that takes an eviction's data frees the entry. A WbReq already sent
-- leaves a cancel owed under the entry's txn, and a WbReq not yet sent is dropped.
function holds_eviction_data(v: EvIdx; a: Line): boolean;
begin
  return (evict[v].st = E_HELD | evict[v].st = E_WB) & evict[v].line = a;
end;

-- Requests already waiting at the home agent may go before the cancel. Later ones
-- arrived after its WbReq, and the home agent serves a line in arrival order.
procedure take_eviction_data(v: EvIdx);
var a: Line;
begin
  if evict[v].st = E_WB then
    assert !cancel[v].owed "two WbReq with one eviction txn";
    a := evict[v].line;
    cancel[v].owed := true;
    cancel[v].line := a;
    cancel[v].local_ahead := HOME_CACHE & hcache[a].pend != P_NONE & !hcache[a].acc;
    for i: InIdx do
      cancel[v].in_ahead[i] := inb[i].st = I_PROXY & inb[i].line = a;
    end;
  end;
  clear_ev(v);
end;

function cancel_before_local(a: Line): boolean;
begin
  return exists v: EvIdx do cancel[v].owed & cancel[v].line = a & !cancel[v].local_ahead end;
end;

function cancel_before_in(a: Line; i: InIdx): boolean;
begin
  return exists v: EvIdx do cancel[v].owed & cancel[v].line = a & !cancel[v].in_ahead[i] end;
end;

procedure served_local(a: Line);
begin
  for v: EvIdx do
    if cancel[v].owed & cancel[v].line = a then cancel[v].local_ahead := false; end;
  end;
end;

procedure served_in(a: Line; i: InIdx);
begin
  for v: EvIdx do
    if cancel[v].owed & cancel[v].line = a then cancel[v].in_ahead[i] := false; end;
  end;
end;

-- HOME AGENT
procedure ha_snoop_local(a: Line; snoop_cache: boolean; op: SnpOp);
var v: Val;
begin
  ha[a].ldirty := false;
  ha[a].lshare := false;
  if HOME_CACHE & snoop_cache then
    if snoop_agent(hcache[a], op, v) then
      ha[a].ldirty := true;
      ha[a].lval := v;
    end;
    if valid_st(hcache[a].st) then ha[a].lshare := true; end;
  end;
end;

procedure ha_grant(a: Line);
var v: Val; g: Moesi;
begin
  alias h: ha[a] do
    assert h.busy & h.ph = H_SNP_WAIT & h.brsp != BR_NONE "bridge answer without a home transaction";
    assert !(h.ldirty & h.brsp = BR_DATA) "dirty data from two sockets";
    if h.ldirty then
      v := h.lval;
      mem[a] := v;
    elsif h.brsp = BR_DATA then
      v := h.bval;
      mem[a] := v;
    else
      v := mem[a];
    end;
    if h.op = P_RDS then
      g := ((!h.lshare & h.brsp = BR_I) ? C_E : C_S);
    else
      g := C_M;
    end;
    if h.who = W_CACHE then
      hcache[a].gnt := true;
      hcache[a].gst := g;
      hcache[a].gval := v;
    else
      assert inb[h.idx].st = I_SNOOP "grant to an inbound entry in the wrong state";
      inb[h.idx].st := I_GRANTED;
      inb[h.idx].gst := g;
      inb[h.idx].gval := v;
    end;
    h.ph := H_GRANTED;
    undefine h.ldirty;
    undefine h.lshare;
    undefine h.lval;
    undefine h.brsp;
    undefine h.bval;
  endalias;
end;


ruleset a: Line do
  alias h: ha[a] do

  rule "home accepts local read"
    !h.busy & HOME_CACHE & !hcache[a].acc & !cancel_before_local(a)
    & (hcache[a].pend = P_RDS | hcache[a].pend = P_RDO | hcache[a].pend = P_UPG)
  ==>
  begin
    served_local(a);
    h.busy := true;
    h.who := W_CACHE;
    h.op := hcache[a].pend;
    h.ph := H_SNP_ISSUE;
    h.brsp := BR_NONE;
    hcache[a].acc := true;
  end;

  rule "home accepts local writeback"
    !h.busy & HOME_CACHE & !hcache[a].acc & hcache[a].pend = P_WB & !cancel_before_local(a)
  ==>
  begin
    served_local(a);
    h.busy := true;
    h.who := W_CACHE;
    h.op := P_WB;
    h.ph := H_WBGO;
    hcache[a].acc := true;
    hcache[a].wbgo := true;
  end;

  ruleset i: InIdx do
    -- Acceptance and the self-snoop are one step because nothing between them can read
    -- or change what either touches. Likewise the grant follows the bridge's answer at once.
    rule "home accepts proxy read and snoops"
      !h.busy & inb[i].st = I_PROXY & inb[i].line = a & !cancel_before_in(a, i)
    ==>
    begin
      served_in(a, i);
      h.busy := true;
      h.who := W_IN;
      h.idx := i;
      h.op := inb[i].op;
      h.brsp := BR_NONE;
      ha_snoop_local(a, true, (h.op = P_RDS ? SNP_SHARED : SNP_INV));
      inb[i].st := I_SNOOP;
      inb[i].ss := SS_LOOKUP;
      clear_fanout(inb[i].fan);
      h.ph := H_SNP_WAIT;
    end;

    rule "home accepts bridge writeback"
      !h.busy & inb[i].st = I_WB_REQ & inb[i].line = a & !cancel_before_in(a, i)
    ==>
    begin
      served_in(a, i);
      h.busy := true;
      h.who := W_IN;
      h.idx := i;
      h.op := P_WB;
      h.ph := H_WBGO;
      inb[i].st := I_WB_GO;
    end;
  end;

  -- The bridge answers an eviction's WbGo at once, from the entry's buffer or from the
  -- cancel it owes, so WbGo and WbData or WbCancel are taken as one step.
  ruleset v: EvIdx do
    rule "home takes eviction writeback"
      !h.busy & evict[v].st = E_WB & evict[v].line = a
    ==>
    begin
      mem[a] := evict[v].fan.val;
      clear_ev(v);
    end;

    rule "home takes owed eviction cancel"
      !h.busy & cancel[v].owed & cancel[v].line = a
    ==>
    begin
      clear_cancel(v);
    end;
  end;

  rule "home snoops for local requester"
    h.busy & h.ph = H_SNP_ISSUE & h.who = W_CACHE
    & exists f: XsIdx do xsnp[f].st = X_FREE end
  ==>
  var f: XsIdx;
  begin
    f := 0;
    while xsnp[f].st != X_FREE do f := f + 1; end;
    ha_snoop_local(a, false, (h.op = P_RDS ? SNP_SHARED : SNP_INV));
    clear_fanout(xsnp[f].fan);
    xsnp[f].fan.op := (h.op = P_RDS ? SNP_SHARED : SNP_INV);
    xsnp[f].st := X_CHECK;
    xsnp[f].line := a;
    xsnp[f].pin := false;
    h.ph := H_SNP_WAIT;
  end;

  endalias;
end;

-- HOME BRIDGE RECEIVE
procedure fanout_response(var f: Fanout; s: Remote; m: Msg);
begin
  if !f.waiting[s] then
    error "snoop response without a snoop";
  end;
  f.waiting[s] := false;
  if m.op = L_DATA_SNP then
    assert !f.dirty "dirty data from two sockets";
    f.dirty := true;
    f.val := m.val;
    f.left[s] := (m.state = C_S);
  else
    f.left[s] := (m.op = L_SNP_S);
  end;
end;

procedure home_snoop_response(s: Remote; m: Msg);
begin
  if m.dstsp = T_IN then
    if inb[m.dstin].st != I_SNOOP | inb[m.dstin].ss != SS_FANOUT
       | inb[m.dstin].line != m.line then
      error "snoop response for an inbound entry in the wrong state";
    end;
    fanout_response(inb[m.dstin].fan, s, m);
  elsif m.dstsp = T_SNP & m.dstidx <= XSNP_ENTRIES-1 then
    if xsnp[m.dstidx].st != X_FANOUT | xsnp[m.dstidx].line != m.line then
      error "snoop response for a foreign snoop in the wrong state";
    end;
    fanout_response(xsnp[m.dstidx].fan, s, m);
  elsif m.dstsp = T_EVICT & m.dstidx <= EVICT_ENTRIES-1 then
    if evict[m.dstidx].st != E_FANOUT | evict[m.dstidx].line != m.line then
      error "snoop response for an eviction in the wrong state";
    end;
    fanout_response(evict[m.dstidx].fan, s, m);
  else
    error "snoop response to a context that does not exist";
  end;
end;

ruleset s: Remote do

  rule "request without an inbound entry"
    pending(s, TO_HOME, VC_REQ) & forall i: InIdx do inb[i].st != I_FREE end
  ==>
  begin
    error "request without an inbound entry";
  end;

  -- Any free entry may take the request, so that the entries stay interchangeable.
  ruleset i: InIdx do
  rule "home receives request"
    pending(s, TO_HOME, VC_REQ) & inb[i].st = I_FREE
  ==>
  var m: Msg;
  begin
    m := head(s, TO_HOME, VC_REQ);
    pop(s, TO_HOME, VC_REQ);
    inb[i].line := m.line;
    inb[i].src := s;
    inb[i].otag := m.srcidx;
    inb[i].pin := false;
    if m.op = L_RD_SHARED then
      inb[i].op := P_RDS;
    elsif m.op = L_RD_OWN then
      inb[i].op := P_RDO;
    elsif m.op = L_WB then
      inb[i].op := P_WB;
    else
      error "unexpected message on the request channel";
    end;
    if in_blocked(m.line, i, false) | parked_count(m.line) > 0 then
      in_park(i);
    elsif inb[i].op = P_WB then
      inb[i].st := I_WB_CHECK;
    else
      inb[i].st := I_PROXY;
    end;
  end;
  end;

  rule "home receives response"
    pending(s, TO_HOME, VC_RSP)
  ==>
  var m: Msg; found: boolean;
  begin
    m := head(s, TO_HOME, VC_RSP);
    pop(s, TO_HOME, VC_RSP);
    if m.op = L_COMP_ACK then
      found := false;
      for k: AckIdx do
        if ackt[k].st = A_WAIT & ackt[k].line = m.line & ackt[k].src = s then
          ackt[k].st := A_GOT;
          found := true;
        end;
      end;
      if !found then
        error "CompAck matches no CompAck table entry";
      end;
    elsif m.op = L_SNP_I | m.op = L_SNP_S then
      home_snoop_response(s, m);
    elsif m.op = L_WB_CANCEL then
      if m.dstsp != T_IN then
        error "WB_CANCEL to a context that does not exist";
      end;
      if inb[m.dstin].st != I_WB_PULL | inb[m.dstin].src != s then
        error "WB_CANCEL for an inbound entry in the wrong state";
      end;
      inb[m.dstin].wbdata := false;
      inb[m.dstin].st := I_WB_WRITE;
    else
      error "unexpected response at the home bridge";
    end;
  end;

  rule "home receives data"
    pending(s, TO_HOME, VC_DAT)
  ==>
  var m: Msg;
  begin
    m := head(s, TO_HOME, VC_DAT);
    pop(s, TO_HOME, VC_DAT);
    if m.op = L_DATA_SNP then
      home_snoop_response(s, m);
    elsif m.op = L_DATA_WB then
      if m.dstsp != T_IN then
        error "writeback data to a context that does not exist";
      end;
      if inb[m.dstin].st != I_WB_PULL | inb[m.dstin].src != s then
        error "writeback data for an inbound entry in the wrong state";
      end;
      inb[m.dstin].wbdata := true;
      inb[m.dstin].gval := m.val;
      inb[m.dstin].st := I_WB_WRITE;
    else
      error "unexpected data at the home bridge";
    end;
  end;

end;

-- SNOOP FAN-OUT
procedure send_snoop(s: Remote; var f: Fanout; a: Line; src: Ctx);
begin
  send(s, TO_REMOTE, VC_SNP, msg((f.op = SNP_SHARED ? L_SNP_SHARED : L_SNP_INV), a, src, src));
  f.tosend[s] := false;
  f.waiting[s] := true;
end;

ruleset s: Remote do
  ruleset i: InIdx do
    rule "self-snoop to remote"
      inb[i].st = I_SNOOP & inb[i].ss = SS_FANOUT & inb[i].fan.tosend[s] & snp_credit(s)
    ==>
    begin
      send_snoop(s, inb[i].fan, inb[i].line, in_ctx(i));
    end;
  end;

  ruleset f: XsIdx do
    rule "foreign snoop to remote"
      xsnp[f].st = X_FANOUT & xsnp[f].fan.tosend[s] & snp_credit(s)
    ==>
    begin
      send_snoop(s, xsnp[f].fan, xsnp[f].line, ctx(T_SNP, f));
    end;
  end;

  ruleset v: EvIdx do
    rule "back-invalidate remote"
      evict[v].st = E_FANOUT & evict[v].fan.tosend[s] & snp_credit(s)
    ==>
    begin
      send_snoop(s, evict[v].fan, evict[v].line, ctx(T_EVICT, v));
    end;
  end;
end;

-- An entry that owes a cancel for another line is not free for this lookup. Its
-- next eviction would hold data until that cancel, which can wait at the home agent
-- behind a proxy read whose own lookup needs an eviction entry.
function evict_free_for(v: EvIdx; a: Line): boolean;
begin
  return evict[v].st = E_FREE & (!cancel[v].owed | cancel[v].line = a);
end;

function evict_room(a: Line): boolean;
begin
  return !fvalid | exists v: EvIdx do evict_free_for(v, a) end;
end;

-- A miss takes the filter's one way, and a valid victim goes to a free eviction entry.
procedure reserve_way(a: Line);
var v: EvIdx;
begin
  if fvalid then
    v := 0;
    while !evict_free_for(v, a) do v := v + 1; end;
    -- An inbound entry whose lookup or owner check has not yet run can match the
    -- victim, and waits or parks on the reservation. Only pinned contexts are checked.
    assert !(exists j: InIdx do inb[j].st != I_FREE & inb[j].pin & inb[j].line = ftag end)
         & !(exists k: AckIdx do ackt[k].st != A_FREE & ackt[k].line = ftag end)
         & !(exists f: XsIdx do xsnp[f].st != X_FREE & xsnp[f].pin & xsnp[f].line = ftag end)
         "eviction victim matches a pinned line";
    evict[v].st := E_FANOUT;
    evict[v].line := ftag;
    clear_fanout(evict[v].fan);
    evict[v].fan.op := SNP_INV;
    for s: Remote do
      if fpres[s] then evict[v].fan.tosend[s] := true; end;
    end;
  end;
end;

-- INBOUND TRACKER
function bridge_answer(f: Fanout): BridgeRsp;
begin
  if f.dirty then return BR_DATA; end;
  if any_left(f) then return BR_S; end;
  return BR_I;
end;

ruleset i: InIdx do
  alias n: inb[i] do

  rule "inbound wakes"
    n.st = I_PARKED & n.rank = 0 & !in_blocked(n.line, i, n.op = P_WB)
  ==>
  begin
    for j: InIdx do
      if j != i & inb[j].st = I_PARKED & inb[j].line = n.line then
        inb[j].rank := inb[j].rank - 1;
      end;
    end;
    undefine n.rank;
    n.st := (n.op = P_WB ? I_WB_CHECK : I_PROXY);
  end;

  -- A self-snoop whose own line is being evicted takes the eviction's data once the
  -- back-invalidation is done and answers the home agent with it, and the eviction
  -- entry frees without a writeback. The eviction would otherwise wait for the home
  -- agent's lock that this request holds. The lookup for a way follows the answer,
  -- because it can need an eviction entry.
  rule "self-snoop takes eviction data"
    n.st = I_SNOOP & n.ss = SS_LOOKUP
    & exists v: EvIdx do holds_eviction_data(v, n.line) end
  ==>
  begin
    for v: EvIdx do
      if holds_eviction_data(v, n.line) then
        n.fan.dirty := true;
        n.fan.val := evict[v].fan.val;
        take_eviction_data(v);
      end;
    end;
    assert ha[n.line].busy & ha[n.line].ph = H_SNP_WAIT & ha[n.line].who = W_IN "self-snoop answer without a home transaction";
    ha[n.line].brsp := bridge_answer(n.fan);
    if n.fan.dirty then ha[n.line].bval := n.fan.val; end;
    n.fan.dirty := false;
    undefine n.fan.val;
    undefine n.fan.op;
    undefine n.ss;
    ha_grant(n.line);
  end;

  rule "self-snoop looks up after its answer"
    n.st = I_GRANTED & !n.pin
    & !(exists v: EvIdx do evict[v].st != E_FREE & evict[v].line = n.line end)
    & !way_pinned() & evict_room(n.line)
  ==>
  begin
    assert !filter_hit(n.line) "line found in the filter after its eviction";
    reserve_way(n.line);
    n.pin := true;
  end;

  -- A miss needs an unpinned way, and a valid victim also needs an eviction entry.
  -- Without a free entry the RTL checks the filter instead, which finds a hit or an
  -- eviction of the line and otherwise retries, as this guard does.
  rule "self-snoop lookup"
    n.st = I_SNOOP & n.ss = SS_LOOKUP
    & !(exists v: EvIdx do evict[v].st != E_FREE & evict[v].line = n.line end)
    & (filter_hit(n.line)
       | (!way_pinned() & evict_room(n.line)))
  ==>
  begin
    if filter_hit(n.line) then
      plan_fanout(n.fan, (n.op = P_RDS ? SNP_SHARED : SNP_INV), n.op = P_RDS);
    else
      reserve_way(n.line);
      clear_fanout(n.fan);
    end;
    n.pin := true;
    n.ss := SS_FANOUT;
  end;

  rule "self-snoop answers home"
    n.st = I_SNOOP & n.ss = SS_FANOUT & fanout_done(n.fan)
  ==>
  begin
    assert ha[n.line].busy & ha[n.line].ph = H_SNP_WAIT & ha[n.line].who = W_IN "self-snoop answer without a home transaction";
    ha[n.line].brsp := bridge_answer(n.fan);
    if n.fan.dirty then ha[n.line].bval := n.fan.val; end;
    n.fan.dirty := false;
    undefine n.fan.val;
    undefine n.fan.op;
    undefine n.ss;
    ha_grant(n.line);
  end;

  -- The CompAck table entry is taken in the cycle that the grant leaves, because the
  -- requester's CompAck can return before a later move.
  rule "inbound sends grant"
    n.st = I_GRANTED & n.pin & exists k: AckIdx do ackt[k].st = A_FREE end
  ==>
  var m: Msg; k: AckIdx;
  begin
    m := msg(L_DATA_GRANT, n.line, in_ctx(i), ctx(T_OUT, n.otag));
    m.state := n.gst;
    m.val := n.gval;
    send(n.src, TO_REMOTE, VC_DAT, m);
    k := 0;
    while ackt[k].st != A_FREE do k := k + 1; end;
    ackt[k].st := A_WAIT;
    ackt[k].line := n.line;
    ackt[k].src := n.src;
    ackt[k].owner := (n.gst = C_E | n.gst = C_M);
    ackt[k].left := n.fan.left;
    assert n.pin "grant without a pinned way";
    clear_in(i);
  end;

  rule "writeback owner check"
    n.st = I_WB_CHECK
  ==>
  begin
    if evicting(n.line)
       | (exists f: XsIdx do xsnp[f].st != X_FREE & xsnp[f].line = n.line end)
       | (exists v: EvIdx do evict[v].st != E_FREE & evict[v].line = n.line end) then
      in_park(i);
    elsif filter_hit(n.line) & fown_valid & fown = n.src then
      n.pin := true;
      n.st := I_WB_REQ;
    else
      send(n.src, TO_REMOTE, VC_RSP, msg(L_WB_COMP, n.line, in_ctx(i), ctx(T_OUT, n.otag)));
      clear_in(i);
    end;
  end;

  rule "inbound sends WB_PULL"
    n.st = I_WB_GO
  ==>
  begin
    send(n.src, TO_REMOTE, VC_RSP, msg(L_WB_PULL, n.line, in_ctx(i), ctx(T_OUT, n.otag)));
    n.st := I_WB_PULL;
  end;

  rule "inbound writeback to home"
    n.st = I_WB_WRITE & !isundefined(n.wbdata)
  ==>
  begin
    assert ha[n.line].busy & ha[n.line].ph = H_WBGO & ha[n.line].who = W_IN & ha[n.line].idx = i
           "writeback data without WbGo";
    if n.wbdata then mem[n.line] := n.gval; end;
    clear_ha(n.line);
    undefine n.gval;
    if !n.wbdata then
      send(n.src, TO_REMOTE, VC_RSP, msg(L_WB_COMP, n.line, in_ctx(i), ctx(T_OUT, n.otag)));
      clear_in(i);
    else
      undefine n.wbdata;
    end;
  end;

  rule "inbound writeback filter write"
    n.st = I_WB_WRITE & isundefined(n.wbdata)
  ==>
  var left: array[Remote] of boolean;
  begin
    if fvalid & ftag = n.line then
      left := fpres;
      left[n.src] := false;
      filter_write(n.line, left);
    end;
    send(n.src, TO_REMOTE, VC_RSP, msg(L_WB_COMP, n.line, in_ctx(i), ctx(T_OUT, n.otag)));
    clear_in(i);
  end;

  endalias;
end;

-- COMPACK TABLE
ruleset k: AckIdx do
  rule "CompAck table retires"
    ackt[k].st = A_GOT
  ==>
  var left: array[Remote] of boolean;
  begin
    left := ackt[k].left;
    left[ackt[k].src] := true;
    filter_write(ackt[k].line, left);
    if ackt[k].owner then
      fown_valid := true;
      fown := ackt[k].src;
    end;
    assert ha[ackt[k].line].busy & ha[ackt[k].line].ph = H_GRANTED & ha[ackt[k].line].who = W_IN
           "CompAck without a home transaction";
    clear_ha(ackt[k].line);
    clear_ack(k);
  end;
end;

-- FOREIGN SNOOPS
ruleset f: XsIdx do
  alias x: xsnp[f] do

  rule "foreign snoop check"
    x.st = X_CHECK
  ==>
  var op: SnpOp;
  begin
    if exists v: EvIdx do evict[v].st != E_FREE & evict[v].line = x.line end then
      x.st := X_EVWAIT;
    elsif filter_hit(x.line) then
      if x.fan.op = SNP_SHARED & !fown_valid then
        ha[x.line].brsp := BR_S;
        ha_grant(x.line);
        clear_xs(f);
      else
        x.pin := true;
        op := x.fan.op;
        plan_fanout(x.fan, op, op = SNP_SHARED);
        x.st := X_FANOUT;
      end;
    else
      ha[x.line].brsp := BR_I;
      ha_grant(x.line);
      clear_xs(f);
    end;
  end;

  -- The filter is written before the home is answered. Answering first lets the home
  -- finish a new transaction on the line whose CompAck write this write would undo.
  rule "foreign snoop writes filter and answers home"
    x.st = X_FANOUT & fanout_done(x.fan)
  ==>
  begin
    filter_write(x.line, x.fan.left);
    ha[x.line].brsp := bridge_answer(x.fan);
    if x.fan.dirty then ha[x.line].bval := x.fan.val; end;
    ha_grant(x.line);
    clear_xs(f);
  end;

  rule "foreign snoop takes eviction data"
    x.st = X_EVWAIT
    & !(exists v: EvIdx do evict[v].st = E_FANOUT & evict[v].line = x.line end)
  ==>
  begin
    ha[x.line].brsp := BR_I;
    for v: EvIdx do
      if holds_eviction_data(v, x.line) then
        ha[x.line].brsp := BR_DATA;
        ha[x.line].bval := evict[v].fan.val;
        take_eviction_data(v);
      end;
    end;
    ha_grant(x.line);
    clear_xs(f);
  end;

  endalias;
end;

-- EVICTIONS
ruleset v: EvIdx do
  rule "back-invalidation done"
    evict[v].st = E_FANOUT & fanout_done(evict[v].fan)
  ==>
  begin
    if !evict[v].fan.dirty then
      clear_ev(v);
    elsif cancel[v].owed then
      evict[v].st := E_HELD;
    else
      evict[v].st := E_WB;
    end;
  end;

  -- the WbReq and the owed cancel would carry the same txn
  rule "eviction sends WbReq after the owed cancel"
    evict[v].st = E_HELD & !cancel[v].owed
  ==>
  begin
    evict[v].st := E_WB;
  end;
end;

-- DRAIN
-- Once draining, a state with open work and no enabled rule is reported by the
-- deadlock check. The drained state keeps one enabled rule so that it is not.
function idle_line(x: CacheLine): boolean;
begin
  return x.pend = P_NONE & !x.gnt;
end;

function idle(): boolean;
begin
  return (forall a: Line do idle_line(hcache[a]) end)
       & (forall s: Remote do forall c: Cid do forall a: Line do idle_line(cache[s][c][a]) end end end)
       & (forall s: Remote do forall e: OutIdx do outb[s][e].st = O_FREE end end)
       & (forall s: Remote do rsnp[s].st = R_FREE end)
       & (forall s: Remote do forall d: Dir do forall v: Vc do chan[s][d][v].count = 0 end end end)
       & (forall i: InIdx do inb[i].st = I_FREE end)
       & (forall k: AckIdx do ackt[k].st = A_FREE end)
       & (forall f: XsIdx do xsnp[f].st = X_FREE end)
       & (forall v: EvIdx do evict[v].st = E_FREE & !cancel[v].owed end)
       & (forall a: Line do !ha[a].busy end);
end;

-- Draining from an idle state checks nothing, so it starts only with work open.
rule "start draining"
  !draining & !idle()
==>
begin
  draining := true;
end;

-- An idle state also stays live once the read limit is spent.
rule "drained"
  (draining | (READ_LIMIT > 0 & reads = READ_LIMIT)) & idle()
==>
begin
end;

-- INVARIANTS
function valid_copies(a: Line): 0..REMOTES * CACHES + 1;
var n: 0..REMOTES * CACHES + 1;
begin
  n := (valid_st(hcache[a].st) ? 1 : 0);
  for s: Remote do for c: Cid do
    if valid_st(cache[s][c][a].st) then n := n + 1; end;
  end; end;
  return n;
end;

function copies_in(a: Line; st1: Moesi; st2: Moesi): 0..REMOTES * CACHES + 1;
var n: 0..REMOTES * CACHES + 1;
begin
  n := ((hcache[a].st = st1 | hcache[a].st = st2) ? 1 : 0);
  for s: Remote do for c: Cid do
    if cache[s][c][a].st = st1 | cache[s][c][a].st = st2 then n := n + 1; end;
  end; end;
  return n;
end;

invariant "one writer or many readers"
  forall a: Line do
    copies_in(a, C_M, C_E) = 0 | valid_copies(a) = 1
  end;

-- with the invariant above, no other copy of an O line is in M or E
invariant "one owned copy"
  forall a: Line do
    copies_in(a, C_O, C_O) <= 1
  end;

invariant "every copy holds the last written value"
  forall a: Line do
    (hcache[a].st != C_I -> hcache[a].val)
    & forall s: Remote do forall c: Cid do
        cache[s][c][a].st != C_I -> cache[s][c][a].val
      end end
  end;

invariant "owner socket holds the line in at most one cache"
  forall a: Line do
    (fvalid & ftag = a & fown_valid & quiet(a))
    -> forall c1: Cid do forall c2: Cid do
         c1 = c2 | cache[fown][c1][a].st = C_I | cache[fown][c2][a].st = C_I
       end end
  end;

invariant "filter records every remote copy"
  forall a: Line do
    quiet(a)
    -> forall s: Remote do forall c: Cid do
         cache[s][c][a].st != C_I -> (fvalid & ftag = a & fpres[s])
       end end
  end;

invariant "filter owner holds the only remote copies"
  forall a: Line do
    (fvalid & ftag = a & fown_valid & quiet(a))
    -> forall t: Remote do forall c: Cid do
         t = fown | cache[t][c][a].st = C_I
       end end
  end;

-- COVERS
-- A configuration that sets the constant fails unless it reaches the case.
cover "foreign snoop meets an eviction holding data"
  !COVER_EVICT_SNOOP
  | exists f: XsIdx do exists v: EvIdx do
      xsnp[f].st = X_EVWAIT & evict[v].st = E_WB & evict[v].line = xsnp[f].line
    end end;

-- Self-snoop waiting for the only eviction entry, whose writeback waits for the victim
-- line that the home agent holds for a local RdOwn and its foreign snoop.
cover "DR-7 case"
  !COVER_DR7
  | exists i: InIdx do exists v: EvIdx do exists f: XsIdx do
      inb[i].st = I_SNOOP & inb[i].ss = SS_LOOKUP & !filter_hit(inb[i].line) & fvalid
      & (forall w: EvIdx do evict[w].st != E_FREE end)
      & evict[v].st = E_WB & evict[v].line != inb[i].line
      & ha[evict[v].line].busy & ha[evict[v].line].who = W_CACHE & ha[evict[v].line].op = P_RDO
      & xsnp[f].st != X_FREE & xsnp[f].line = evict[v].line
    end end end;

-- Eviction entries freed by a snoop that took their data, with the WbReq still waiting
-- at the home agent behind the transaction of that snoop.
cover "owed WbCancel behind a proxy read"
  !COVER_CANCEL_PROXY
  | exists v: EvIdx do
      cancel[v].owed & ha[cancel[v].line].busy & ha[cancel[v].line].who = W_IN
    end;

cover "owed WbCancel behind a local request"
  !COVER_CANCEL_LOCAL
  | exists v: EvIdx do
      cancel[v].owed & ha[cancel[v].line].busy & ha[cancel[v].line].who = W_CACHE
    end;

cover "eviction waits for the WbCancel its entry owes"
  !COVER_CANCEL_HELD
  | exists v: EvIdx do evict[v].st = E_HELD end;

cover "every eviction entry waits for the WbCancel it owes"
  !COVER_ALL_HELD
  | forall v: EvIdx do evict[v].st = E_HELD end;

-- Writeback of an O copy while the filter still records another socket whose S copy
-- was dropped silently.
cover "O writeback meets a silent eviction"
  !COVER_WB_EVICT
  | exists a: Line do exists s: Remote do exists t: Remote do exists c: Cid do
      s != t & cache[s][c][a].pend = P_WB & cache[s][c][a].st = C_O
      & fvalid & ftag = a & fpres[t] & !fown_valid
      & (forall d: Cid do cache[t][d][a].st = C_I & cache[t][d][a].pend = P_NONE end)
    end end end end;
