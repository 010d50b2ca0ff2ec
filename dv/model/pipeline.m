-- Cycle model of the tracker allocation pipeline: CAM search, allocation, wake lists, CompAck table.

-- SIZES
const
  ENTRIES: 3;
  ACK_ENTRIES: 1;
  LINES: 2;
  REQUESTERS: 3;
  INBOUND: true;     -- owners move to the CompAck table before they retire
  NIL: ENTRIES + ACK_ENTRIES;

type
  Entry: 0..ENTRIES-1;
  AckIdx: ENTRIES..ENTRIES+ACK_ENTRIES-1;
  Slot: 0..ENTRIES+ACK_ENTRIES;            -- request entries, then CompAck entries, then NIL
  Line: 0..LINES-1;
  Req: 0..REQUESTERS-1;
  Rank: 0..ENTRIES-1;

  EntryState: enum {FREE, ACTIVE, PARKED};
  SlotRec: record
    st: EntryState;
    line: Line;
    req: Req;
    head: Slot;        -- first waiter, owners only
    tail: Slot;        -- last waiter, owners only
    next: Slot;        -- next waiter, parked entries only
    rank: Rank;        -- arrival rank among the line's waiters
  end;

  Stage: record
    valid: boolean;
    line: Line;
    req: Req;
    owner: Slot;       -- CAM result, kept up to date by the bypass
  end;

  ReqState: enum {R_IDLE, R_PIPE, R_WAIT, R_OWNER};

var
  slot: array[Slot] of SlotRec;
  search: Stage;     -- CAM search stage
  alloc: Stage;      -- allocation stage
  rq: array[Req] of ReqState;
  owned: array[Req] of boolean;

-- HELPERS
function is_ack(x: Slot): boolean;
begin
  return x >= ENTRIES & x != NIL;
end;

function cam(a: Line): Slot;
begin
  for x: Slot do
    if x != NIL & slot[x].st = ACTIVE & slot[x].line = a then return x; end;
  end;
  return NIL;
end;

procedure clear_slot(x: Slot);
begin
  undefine slot[x];
  slot[x].st := FREE;
end;

procedure clear_stage(var g: Stage);
begin
  undefine g;
  g.valid := false;
end;

procedure become_owner(x: Slot);
begin
  assert !owned[slot[x].req] "request became owner twice";
  owned[slot[x].req] := true;
  rq[slot[x].req] := R_OWNER;
end;

-- retire slot x and hand its wake list to the head waiter, returns the new owner or NIL
function retire(x: Slot): Slot;
var h: Slot;
begin
  h := slot[x].head;
  if h != NIL then
    assert slot[h].st = PARKED & slot[h].line = slot[x].line "wake list head is not a waiter of the line";
    assert slot[h].rank = 0 "waiter woken out of arrival order";
    for y: Slot do
      if y != NIL & y != h & slot[y].st = PARKED & slot[y].line = slot[x].line then
        slot[y].rank := slot[y].rank - 1;
      end;
    end;
    slot[h].st := ACTIVE;
    slot[h].head := slot[h].next;
    slot[h].tail := (slot[h].next = NIL ? NIL : slot[x].tail);
    undefine slot[h].next;
    undefine slot[h].rank;
    become_owner(h);
  end;
  assert owned[slot[x].req] "retired before it owned the line";
  owned[slot[x].req] := false;
  rq[slot[x].req] := R_IDLE;
  clear_slot(x);
  return h;
end;

function parked_on(a: Line): Rank;
var n: Rank;
begin
  n := 0;
  for y: Slot do
    if y != NIL & slot[y].st = PARKED & slot[y].line = a then n := n + 1; end;
  end;
  return n;
end;

-- BYPASS
-- Applies one cycle's retirement, hand-over and move to a CAM result.
function follow(own: Slot; rt: Slot; ho: Slot; mvf: Slot; mvt: Slot): Slot;
var o: Slot;
begin
  o := own;
  if o != NIL & o = rt then o := ho; end;
  if o != NIL & o = mvf then o := mvt; end;
  return o;
end;

-- START
startstate "reset"
begin
  for x: Slot do clear_slot(x); end;
  clear_stage(search);
  clear_stage(alloc);
  for r: Req do
    rq[r] := R_IDLE;
    owned[r] := false;
  end;
end;

-- CYCLE
-- One firing is one clock cycle: an optional new request, an optional retirement
-- (an outbound owner, or an inbound CompAck entry) and an optional move of an inbound
-- owner into the CompAck table. NIL in a parameter means none.
ruleset nr: 0..REQUESTERS; na: Line; rt: Slot; mv: Slot do
  rule "cycle"
    (nr = REQUESTERS | rq[nr] = R_IDLE)
    & (nr != REQUESTERS | na = 0)
    & (rt = NIL | (slot[rt].st = ACTIVE & (INBOUND ? is_ack(rt) : !is_ack(rt))))
    & (mv = NIL | (INBOUND & mv < ENTRIES & slot[mv].st = ACTIVE
                   & exists k: AckIdx do slot[k].st = FREE end))
  ==>
  var ho: Slot; k: Slot; mvt: Slot; e: Slot; o: Slot; t: Slot; n: Rank; allocated: Slot;
  begin
    -- retirement and hand-over
    ho := NIL;
    if rt != NIL then ho := retire(rt); end;

    -- move into the CompAck table
    mvt := NIL;
    if mv != NIL then
      k := ENTRIES;
      while slot[k].st != FREE do k := k + 1; end;
      slot[k] := slot[mv];
      clear_slot(mv);
      mvt := k;
    end;

    -- allocation, lowest entry free at the start of the cycle
    allocated := NIL;
    if alloc.valid then
      e := 0;
      while e < ENTRIES & (slot[e].st != FREE | e = rt | e = mv) do e := e + 1; end;
      assert e < ENTRIES "allocation without a free entry";
      o := follow(alloc.owner, rt, ho, mv, mvt);
      slot[e].line := alloc.line;
      slot[e].req := alloc.req;
      if o = NIL then
        assert cam(alloc.line) = NIL "second owner for a line";
        slot[e].st := ACTIVE;
        slot[e].head := NIL;
        slot[e].tail := NIL;
        rq[alloc.req] := R_WAIT;
        become_owner(e);
        allocated := e;
      else
        assert slot[o].st = ACTIVE "joined the wake list of an entry that is not active";
        n := parked_on(alloc.line);
        slot[e].st := PARKED;
        slot[e].next := NIL;
        slot[e].rank := n;
        t := slot[o].tail;
        if t = NIL then
          slot[o].head := e;
        else
          slot[t].next := e;
        end;
        slot[o].tail := e;
        rq[alloc.req] := R_WAIT;
      end;
    end;

    -- CAM search stage moves on, its result sees this cycle's events
    clear_stage(alloc);
    if search.valid then
      alloc := search;
      alloc.owner := follow(search.owner, rt, ho, mv, mvt);
      if alloc.owner = NIL & allocated != NIL & slot[allocated].line = search.line then
        alloc.owner := allocated;
      end;
    end;

    -- new request is searched against the registered CAM
    clear_stage(search);
    if nr != REQUESTERS then
      search.valid := true;
      search.line := na;
      search.req := nr;
      search.owner := cam(na);
      rq[nr] := R_PIPE;
    end;
  end;
end;

-- INVARIANTS
invariant "at most one active transaction per line"
  forall a: Line do forall x: Slot do forall y: Slot do
    (x != NIL & y != NIL & x != y & slot[x].st = ACTIVE & slot[y].st = ACTIVE)
    -> !(slot[x].line = a & slot[y].line = a)
  end end end;

function on_list(o: Slot; p: Slot): boolean;
var y: Slot; n: 0..ENTRIES+1;
begin
  y := slot[o].head;
  n := 0;
  while y != NIL & n <= ENTRIES do
    if y = p then return true; end;
    y := slot[y].next;
    n := n + 1;
  end;
  return false;
end;

invariant "every parked entry waits on an active owner of its line"
  forall p: Slot do
    (p != NIL & slot[p].st = PARKED)
    -> exists o: Slot do
         o != NIL & slot[o].st = ACTIVE & slot[o].line = slot[p].line & on_list(o, p)
       end
  end;

invariant "wake list tail is its last waiter"
  forall o: Slot do
    (o != NIL & slot[o].st = ACTIVE)
    -> ((slot[o].head = NIL & slot[o].tail = NIL)
        | (slot[o].tail != NIL & slot[slot[o].tail].st = PARKED & slot[slot[o].tail].next = NIL
           & on_list(o, slot[o].tail)))
  end;

function holders(r: Req): 0..ENTRIES+ACK_ENTRIES+2;
var n: 0..ENTRIES+ACK_ENTRIES+2;
begin
  n := 0;
  if search.valid & search.req = r then n := n + 1; end;
  if alloc.valid & alloc.req = r then n := n + 1; end;
  for x: Slot do
    if x != NIL & slot[x].st != FREE & slot[x].req = r then n := n + 1; end;
  end;
  return n;
end;

invariant "every request is held exactly once"
  forall r: Req do
    (rq[r] = R_IDLE & holders(r) = 0) | (rq[r] != R_IDLE & holders(r) = 1)
  end;

invariant "owners are the active slots"
  forall x: Slot do
    (x != NIL & slot[x].st != FREE) -> (owned[slot[x].req] = (slot[x].st = ACTIVE))
  end;

-- PROGRESS
liveness "every request retires"
  forall r: Req do rq[r] = R_IDLE end;
