-- Exact-match moves of double-width halves, double-width inserts and repairs under two lanes
--
-- The machinery of model/cuckoo.m (one step per operation, lane 0 reads,
-- in-order lane queues with one pending register per table, waves that land
-- at a time of each lane's own) with entries that may be halves of a
-- double-width key. A walk may move one half, a double-width insert may walk
-- twice, a repair clears a slot and a partner that names it back, and either
-- lane may start with an uncorrectable word. Lookups are the invariants.

const
  TABLES: 4;
  ROWS: 2;
  STASH: 1;
  KEYS: 7;
  KEY_A: 0;
  KEY_B: 1;
  KEY_C: 2;
  KEY_E: 3;
  KEY_X: 4;
  KEY_D: 5;         -- double width, present at the start
  KEY_W: 6;         -- double width, absent at the start
  BATCHES: 2;
  MSGS: 2;          -- messages in one batch
  RUN_MSGS: 3;      -- messages in one run, over both batches
  BOUND: 5;
  QUEUE_DEPTH: 2;
  PLACE_MAX: 8;
  -- Uncorrectable words, when the start state sets one: lane 0 at table 1
  -- row 1 (key B), lane 1 at table 1 row 0 (a half of D), or lane 0 at
  -- table 1 row 0
  ERR0_TABLE: 1;
  ERR0_ROW: 1;
  ERR1_TABLE: 1;
  ERR1_ROW: 0;

  -- The partner of a moved half is rewritten by an ordinary write right
  -- after the half's new copy. Set to true, the commit rewrites it instead,
  -- and the three switches below apply (doc/cuckoo_model.rst).
  LINK_IN_COMMIT: false;

  -- Each switch set to false restores a first reading of the protocol, so
  -- that its counterexample can be seen again
  FIX_PARTNER_PATH: true; -- a walk never takes the partner slot of a half on its path
  FIX_HALF_HEAD: true;    -- commit links: a half moves only out of one of the new key's own slots
  FIX_HALF_ABORT: true;   -- commit links: an abort clears the copy a half move wrote
  FIX_HALF_VIEW: true;    -- commit links: rewrites and repairs take a half's link from the batch view
  FIX_REPAIR_CHECK: true; -- a repair clears the slot its link names only when that half names it back

type
  TableId: 0..TABLES - 1;
  TableOrNone: 0..TABLES;
  Row: 0..ROWS - 1;
  KeyId: 0..KEYS - 1;
  Result: 0..1;
  Half: 0..1;
  StashId: 0..STASH - 1;
  LaneId: 0..1;
  ErrChoice: 0..2;        -- lane 0 at B, lane 1 at D's half, lane 0 at D's half
  Epoch: 0..BATCHES;
  BatchId: 1..BATCHES;
  MsgCount: 0..MSGS;
  RunCount: 0..RUN_MSGS;
  ChainIndex: 0..BOUND - 1;
  ChainCount: 0..BOUND;
  QueueIndex: 0..QUEUE_DEPTH - 1;
  QueueCount: 0..QUEUE_DEPTH;
  PendIndex: 0..TABLES - 1;
  PendCount: 0..TABLES;
  PlaceIndex: 0..PLACE_MAX - 1;
  PlaceCount: 0..PLACE_MAX;
  CopyCount: 0..TABLES + STASH;
  SlotCount: 0..2;

  Slot: record
    t: TableId;
    r: Row;
  end;

  -- An empty slot has its key undefined. Half and link are undefined in a
  -- single-width entry.
  Entry: record
    key: KeyId;
    result: Result;
    half: Half;
    link: Slot;
  end;

  OpKind: enum { OpWrite, OpRead, OpCommit };
  Op: record
    kind: OpKind;
    slot: Slot;
    entry: Entry;
    epoch: Epoch;
  end;

  Lane: record
    table: array [TableId] of array [Row] of Entry;
    valid: array [StashId] of boolean;
    epoch: Epoch;
    queue: array [QueueIndex] of Op;
    queued: QueueCount;
    pend: array [PendIndex] of Op;
    pended: PendCount;
    wave_loaded: boolean;
  end;

  PlaceKind: enum { Publish, Rewrite, ClearSlot, StashSet, StashClear, Void };
  Place: record
    kind: PlaceKind;
    slot: Slot;
    entry: Entry;
    stash: StashId;
    has_stale: boolean;  -- on abort, an ordinary write must clear stale
    stale: Slot;
    repair: boolean;     -- a repair may write a word that reads uncorrectable
  end;
  Wave: record
    count: PlaceCount;
    place: array [PlaceIndex] of Place;
  end;

  Ref: record
    present: boolean;
    result: Result;
  end;
  KeySet: array [KeyId] of Ref;

  Msg: enum { InsX, InsW, InsD, DelD, RepD, RepB, RepD0 };
  MsgOp: enum { Insert, Delete, Repair };
  Phase: enum { Idle, Find, Walk, Move, Next, Stale, Done };

  -- A path entry, with the partner's word when the entry is a half
  Link: record
    slot: Slot;
    entry: Entry;
    partner: Entry;
  end;

  Engine: record
    phase: Phase;
    committed: Epoch;
    msgs: MsgCount;
    run_msgs: RunCount;
    op: MsgOp;
    key: KeyId;
    result: Result;
    repair_slot: Slot;
    ptr: TableId;
    -- frontier: the slots of fkey other than tables fskip and fpartner
    fkey: KeyId;
    fskip: TableOrNone;
    fpartner: TableOrNone;
    chain: array [ChainIndex] of Link;
    chained: ChainCount;
    target: Slot;
    moving: ChainCount;
    link_pending: boolean;
    -- the first of two paths of a double-width key, moved after the second
    have_first: boolean;
    first_chain: array [ChainIndex] of Link;
    first_chained: ChainCount;
    first_target: Slot;
    -- slots won for a double-width key, with what an abort must clear
    need: SlotCount;
    won: array [Half] of Slot;
    won_count: SlotCount;
    won_stale: array [Half] of Slot;
    won_has_stale: array [Half] of boolean;
    stale: array [PlaceIndex] of Slot;
    staled: PlaceCount;
    waves: array [BatchId] of Wave;
    stash: array [StashId] of Entry;
    stash_used: array [StashId] of boolean;
    -- stash valid bits as the applied commits leave them
    published: array [StashId] of boolean;
    cur: KeySet;
    ref: array [Epoch] of KeySet;
  end;

var
  lanes: array [LaneId] of Lane;
  engine: Engine;
  bad: array [LaneId] of boolean;
  bad_at_d: boolean;      -- lane 0's uncorrectable word is D's half in table 1
  -- Halves that a repair may have left without a partner
  loose: array [TableId] of array [Row] of boolean;

-- Fixed hashes: key k sits in table t only at row hash(k, t)
function hash(k: KeyId; t: TableId): Row;
begin
  switch k
  case KEY_A: if t = 2 then return 0; else return 1; endif;
  case KEY_B: if t = 3 then return 0; else return 1; endif;
  case KEY_C: if t = 0 then return 1; else return 0; endif;
  case KEY_D: if t >= 2 then return 1; else return 0; endif;
  case KEY_W: if t = 1 then return 1; else return 0; endif;
  else return 0;
  endswitch;
end;

function wide(k: KeyId): boolean;
begin
  return k >= KEY_D;
end;

function msg_key(m: Msg): KeyId;
begin
  switch m
  case InsX: return KEY_X;
  case InsW: return KEY_W;
  else return KEY_D;
  endswitch;
end;

function msg_op(m: Msg): MsgOp;
begin
  switch m
  case DelD: return Delete;
  case RepD, RepB, RepD0: return Repair;
  else return Insert;
  endswitch;
end;

function same_slot(a: Slot; b: Slot): boolean;
begin
  return a.t = b.t & a.r = b.r;
end;

function cand(k: KeyId; t: TableId): Slot;
var
  s: Slot;
begin
  s.t := t;
  s.r := hash(k, t);
  return s;
end;

function error_slot(l: LaneId): Slot;
var
  s: Slot;
begin
  if l = 0 & bad_at_d then
    s.t := ERR1_TABLE;
    s.r := ERR1_ROW;
  elsif l = 0 then
    s.t := ERR0_TABLE;
    s.r := ERR0_ROW;
  else
    s.t := ERR1_TABLE;
    s.r := ERR1_ROW;
  endif;
  return s;
end;

function is_dbe(l: LaneId; s: Slot): boolean;
begin
  return bad[l] & same_slot(error_slot(l), s);
end;

function occupied(l: LaneId; s: Slot): boolean;
begin
  return !isundefined(lanes[l].table[s.t][s.r].key);
end;

function holds_key(l: LaneId; s: Slot; k: KeyId): boolean;
begin
  return occupied(l, s) & lanes[l].table[s.t][s.r].key = k;
end;

-- Two halves of one key that name each other
function pair_of(e: Entry; p: Entry; s: Slot): boolean;
begin
  if isundefined(e.key) | isundefined(p.key) then
    return false;
  endif;
  if !wide(e.key) | p.key != e.key then
    return false;
  endif;
  return p.half != e.half & same_slot(p.link, s);
end;

function pair_ok(l: LaneId; s: Slot): boolean;
var
  e: Entry;
begin
  e := lanes[l].table[s.t][s.r];
  if isundefined(e.key) then
    return false;
  endif;
  if !wide(e.key) then
    return false;
  endif;
  return pair_of(e, lanes[l].table[e.link.t][e.link.r], s);
end;

function slot_place(kind: PlaceKind): boolean;
begin
  return kind = Publish | kind = Rewrite | kind = ClearSlot;
end;

function locked(s: Slot): boolean;
begin
  return exists b: BatchId do exists i: PlaceIndex do
           i < engine.waves[b].count & slot_place(engine.waves[b].place[i].kind)
           & same_slot(engine.waves[b].place[i].slot, s)
         endexists endexists;
end;

function open_batch(): BatchId;
begin
  return engine.committed + 1;
end;

-- The batch view: lane 0 as read, after the in-place writes of the open batch
function view(s: Slot): Entry;
var
  e: Entry;
begin
  e := lanes[0].table[s.t][s.r];
  alias w: engine.waves[open_batch()] do
    for i: PlaceIndex do
      if i < w.count & slot_place(w.place[i].kind) then
        if same_slot(w.place[i].slot, s) then
          if w.place[i].kind = ClearSlot then
            undefine e;
          else
            e := w.place[i].entry;
          endif;
        endif;
      endif;
    endfor;
  endalias;
  return e;
end;

-- What a rewrite or repair starts from
function base(s: Slot): Entry;
begin
  if FIX_HALF_VIEW then
    return view(s);
  else
    return lanes[0].table[s.t][s.r];
  endif;
end;

function view_holds(s: Slot; k: KeyId): boolean;
var
  e: Entry;
begin
  e := view(s);
  if isundefined(e.key) then
    return false;
  endif;
  return e.key = k;
end;

function view_pair(s: Slot): boolean;
var
  e: Entry;
begin
  e := view(s);
  if isundefined(e.key) then
    return false;
  endif;
  if !wide(e.key) then
    return false;
  endif;
  return pair_of(e, view(e.link), s);
end;

-- The engine's own published valid bits, not lane 0's: a quad read may pass
-- a loaded wave that writes only stash valid bits
function view_valid(e: StashId): boolean;
var
  v: boolean;
begin
  v := engine.published[e];
  alias w: engine.waves[open_batch()] do
    for i: PlaceIndex do
      if i < w.count then
        if w.place[i].kind = StashSet | w.place[i].kind = StashClear then
          if w.place[i].stash = e then
            v := w.place[i].kind = StashSet;
          endif;
        endif;
      endif;
    endfor;
  endalias;
  return v;
end;

function set_in_open_batch(e: StashId): boolean;
begin
  return exists i: PlaceIndex do
           i < engine.waves[open_batch()].count
           & engine.waves[open_batch()].place[i].kind = StashSet
           & engine.waves[open_batch()].place[i].stash = e
         endexists;
end;

-- Placements of a key in a lane: slots for a single, pairs (counted at half 0) for a double
function copies(l: LaneId; k: KeyId): CopyCount;
var
  n: CopyCount;
  s: Slot;
begin
  n := 0;
  for t: TableId do
    s := cand(k, t);
    if holds_key(l, s, k) then
      if !wide(k) then
        n := n + 1;
      elsif lanes[l].table[s.t][s.r].half = 0 & pair_ok(l, s) then
        n := n + 1;
      endif;
    endif;
  endfor;
  for e: StashId do
    if lanes[l].valid[e] & engine.stash[e].key = k then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- An entry whose loss changes no lookup: a spare copy of a single, or a half
-- that no longer forms a pair
function spare(l: LaneId; s: Slot): boolean;
var
  k: KeyId;
begin
  k := lanes[l].table[s.t][s.r].key;
  if wide(k) then
    return !pair_ok(l, s);
  else
    return copies(l, k) >= 2;
  endif;
end;

function punted(l: LaneId; k: KeyId): boolean;
begin
  return exists t: TableId do is_dbe(l, cand(k, t)) endexists;
end;

-- A lookup reads the key's four slots and the stash of the lane at one moment
function lookup_ok(l: LaneId; k: KeyId): boolean;
var
  hit: boolean;
  present: boolean;
  s: Slot;
begin
  if punted(l, k) then
    return true;
  endif;
  present := engine.ref[lanes[l].epoch][k].present;
  hit := false;
  for t: TableId do
    s := cand(k, t);
    if holds_key(l, s, k) then
      alias e: lanes[l].table[s.t][s.r] do
        if !wide(k) | e.half = 0 & pair_ok(l, s) then
          if !present then
            return false;
          endif;
          if e.result != engine.ref[lanes[l].epoch][k].result then
            return false;
          endif;
          hit := true;
        endif;
      endalias;
    endif;
  endfor;
  for e: StashId do
    if lanes[l].valid[e] then
      if engine.stash[e].key = k then
        if !present then
          return false;
        endif;
        if engine.stash[e].result != engine.ref[lanes[l].epoch][k].result then
          return false;
        endif;
        hit := true;
      endif;
    endif;
  endfor;
  return hit = present;
end;

function orphan(l: LaneId; t: TableId; r: Row): boolean;
var
  s: Slot;
begin
  s.t := t;
  s.r := r;
  if !occupied(l, s) then
    return false;
  endif;
  return wide(lanes[l].table[t][r].key) & !pair_ok(l, s);
end;

procedure push(var lane: Lane; op: Op);
begin
  assert lane.queued < QUEUE_DEPTH "operation queue overflow";
  lane.queue[lane.queued] := op;
  lane.queued := lane.queued + 1;
end;

procedure pop(var lane: Lane);
begin
  for i: QueueIndex do
    if i < QUEUE_DEPTH - 1 then
      lane.queue[i] := lane.queue[i + 1];
    endif;
  endfor;
  undefine lane.queue[QUEUE_DEPTH - 1];
  lane.queued := lane.queued - 1;
end;

function room(): boolean;
begin
  return lanes[0].queued < QUEUE_DEPTH & lanes[1].queued < QUEUE_DEPTH;
end;

procedure push_both(op: Op);
begin
  push(lanes[0], op);
  push(lanes[1], op);
end;

procedure push_read();
var
  op: Op;
begin
  undefine op;
  op.kind := OpRead;
  push(lanes[0], op);
end;

procedure add_place(p: Place);
begin
  alias w: engine.waves[open_batch()] do
    assert w.count < PLACE_MAX "too many in-place writes in a batch";
    w.place[w.count] := p;
    w.count := w.count + 1;
  endalias;
end;

procedure add_slot_place(kind: PlaceKind; s: Slot; e: Entry; has_stale: boolean; stale: Slot;
                         repair: boolean);
var
  p: Place;
begin
  undefine p;
  p.kind := kind;
  p.slot := s;
  if kind != ClearSlot then
    p.entry := e;
  endif;
  p.has_stale := has_stale;
  if has_stale then
    p.stale := stale;
  endif;
  p.repair := repair;
  add_place(p);
end;

procedure add_clear(s: Slot; repair: boolean);
var
  none: Entry;
begin
  undefine none;
  add_slot_place(ClearSlot, s, none, false, s, repair);
end;

procedure add_stash_place(kind: PlaceKind; e: StashId);
var
  p: Place;
begin
  undefine p;
  p.kind := kind;
  p.stash := e;
  p.has_stale := false;
  p.repair := false;
  add_place(p);
end;

function single_entry(k: KeyId; r: Result): Entry;
var
  e: Entry;
begin
  undefine e;
  e.key := k;
  e.result := r;
  return e;
end;

procedure finish_message();
begin
  engine.phase := Idle;
  engine.msgs := engine.msgs + 1;
  undefine engine.op;
  undefine engine.key;
  undefine engine.result;
  undefine engine.repair_slot;
  undefine engine.fkey;
  undefine engine.fskip;
  undefine engine.fpartner;
  undefine engine.chain;
  engine.chained := 0;
  undefine engine.target;
  undefine engine.moving;
  engine.link_pending := false;
  engine.have_first := false;
  undefine engine.first_chain;
  engine.first_chained := 0;
  undefine engine.first_target;
  engine.need := 0;
  undefine engine.won;
  engine.won_count := 0;
  undefine engine.won_stale;
  undefine engine.won_has_stale;
end;

procedure set_cur(k: KeyId; present: boolean; r: Result);
begin
  engine.cur[k].present := present;
  if present then
    engine.cur[k].result := r;
  else
    undefine engine.cur[k].result;
  endif;
end;

procedure to_stash();
var
  done: boolean;
begin
  done := false;
  for e: StashId do
    if !done & !engine.stash_used[e] then
      assert !lanes[0].valid[e] & !lanes[1].valid[e] "stash entry reused while valid in a lane";
      engine.stash[e] := single_entry(engine.key, engine.result);
      engine.stash_used[e] := true;
      add_stash_place(StashSet, e);
      set_cur(engine.key, true, engine.result);
      done := true;
    endif;
  endfor;
  finish_message();
end;

-- Walk

function on_path(s: Slot): boolean;
begin
  return exists i: ChainIndex do
           i < engine.chained & same_slot(engine.chain[i].slot, s)
         endexists;
end;

function own(s: Slot): boolean;
begin
  return same_slot(cand(engine.key, s.t), s);
end;

function won(s: Slot): boolean;
begin
  return (exists h: Half do
            h < engine.won_count & same_slot(engine.won[h], s)
          endexists)
         | engine.have_first & same_slot(engine.first_chain[0].slot, s);
end;

-- Slots a path may not take beyond its own: the partners of its halves, and
-- everything the first path of a double-width key writes
function near_path(s: Slot): boolean;
begin
  if FIX_PARTNER_PATH then
    if exists i: ChainIndex do
         i < engine.chained & wide(engine.chain[i].entry.key)
         & same_slot(engine.chain[i].entry.link, s)
       endexists then
      return true;
    endif;
  endif;
  if engine.have_first then
    if same_slot(engine.first_target, s) then
      return true;
    endif;
    return exists i: ChainIndex do
             i < engine.first_chained
             & (same_slot(engine.first_chain[i].slot, s)
                | wide(engine.first_chain[i].entry.key)
                  & same_slot(engine.first_chain[i].entry.link, s))
           endexists;
  endif;
  return false;
end;

-- Moves a walk may still plan: a double-width key with no free slot leaves
-- one for its second path
function budget(): ChainCount;
begin
  if engine.have_first then
    return BOUND - engine.first_chained;
  elsif engine.need = 2 then
    return BOUND - 1;
  else
    return BOUND;
  endif;
end;

function movable(s: Slot): boolean;
var
  e: Entry;
begin
  if !occupied(0, s) | is_dbe(0, s) | locked(s) | on_path(s) | won(s) | near_path(s) then
    return false;
  endif;
  if engine.chained > 0 & own(s) then
    return false;
  endif;
  e := lanes[0].table[s.t][s.r];
  if wide(e.key) then
    -- a half moves only with a clean, unlocked partner that names it back
    if LINK_IN_COMMIT & FIX_HALF_HEAD & engine.chained > 0 then
      return false;
    endif;
    return pair_ok(0, s) & !is_dbe(0, e.link) & !locked(e.link) & !on_path(e.link)
           & !won(e.link) & !near_path(e.link);
  endif;
  return true;
end;

function usable_empty(s: Slot): boolean;
begin
  return !occupied(0, s) & !is_dbe(0, s) & !locked(s) & !own(s) & !won(s) & !near_path(s);
end;

function in_frontier(t: TableId): boolean;
begin
  return (engine.fskip = TABLES | t != engine.fskip)
         & (engine.fpartner = TABLES | t != engine.fpartner);
end;

-- The tables an occupant may go to: not its own, nor its partner's
function alternative(s: Slot; t: TableId): boolean;
var
  e: Entry;
begin
  e := lanes[0].table[s.t][s.r];
  if t = s.t then
    return false;
  endif;
  if wide(e.key) then
    return t != e.link.t;
  endif;
  return true;
end;

procedure start_walk();
begin
  engine.phase := Walk;
  engine.fkey := engine.key;
  engine.fskip := TABLES;
  engine.fpartner := TABLES;
  engine.chained := 0;
  undefine engine.chain;
  undefine engine.target;
  push_read();
end;

procedure add_won(h: Half; e: Entry);
begin
  if engine.won_has_stale[h] then
    add_slot_place(Publish, engine.won[h], e, true, engine.won_stale[h], false);
  else
    add_slot_place(Publish, engine.won[h], e, false, engine.won[h], false);
  endif;
end;

procedure publish_wide();
var
  a: Slot;
  b: Slot;
  ea: Entry;
  eb: Entry;
  lo: Half;
begin
  -- half 0 goes to the lower table
  if engine.won[0].t < engine.won[1].t then
    lo := 0;
  else
    lo := 1;
  endif;
  a := engine.won[lo];
  b := engine.won[1 - lo];
  ea := single_entry(engine.key, engine.result);
  ea.half := 0;
  ea.link := b;
  eb := single_entry(engine.key, engine.result);
  eb.half := 1;
  eb.link := a;
  for h: Half do
    if h = lo then
      add_won(h, ea);
    else
      add_won(h, eb);
    endif;
  endfor;
  set_cur(engine.key, true, engine.result);
  finish_message();
end;

-- A walk found no path within the bound. Nothing has been written, because
-- both paths of a double-width key are found before either is moved.
procedure walk_failed();
begin
  if engine.have_first then
    cover "the second walk of a double-width insert fails" true;
  endif;
  to_stash();
end;

-- The moves of a path are all pushed: publish, move the first path, or
-- publish both halves
procedure walk_done();
var
  first: Slot;
  dest: Slot;
  e: Entry;
  p: Entry;
  stale: Slot;
begin
  first := engine.chain[0].slot;
  stale := first;
  for j: ChainIndex do
    if j < engine.chained then
      if j = engine.chained - 1 then
        dest := engine.target;
      else
        dest := engine.chain[j + 1].slot;
      endif;
      e := engine.chain[j].entry;
      if wide(e.key) then
        if j = 0 then
          cover "a half is moved out of the new key's slot" true;
        endif;
        cover "a half is moved deeper in the path, or the commit rewrites links"
          LINK_IN_COMMIT | j > 0;
        if LINK_IN_COMMIT then
          -- the partner names the new slot from the commit on
          p := view(e.link);
          p.link := dest;
          add_slot_place(Rewrite, e.link, p, false, stale, false);
          if j = 0 & FIX_HALF_ABORT then
            stale := dest;
          endif;
        endif;
      endif;
    endif;
  endfor;

  if !wide(engine.key) then
    add_slot_place(Publish, first, single_entry(engine.key, engine.result), true, stale, false);
    set_cur(engine.key, true, engine.result);
    finish_message();
    return;
  endif;

  engine.won[engine.won_count] := first;
  engine.won_stale[engine.won_count] := stale;
  engine.won_has_stale[engine.won_count] := true;
  engine.won_count := engine.won_count + 1;
  if engine.have_first then
    -- the second path is moved, now the first
    engine.chain := engine.first_chain;
    engine.chained := engine.first_chained;
    engine.target := engine.first_target;
    engine.moving := engine.chained;
    engine.have_first := false;
    undefine engine.first_chain;
    engine.first_chained := 0;
    undefine engine.first_target;
    engine.phase := Move;
  else
    cover "a double-width insert frees a slot" true;
    if engine.won_count = 2 & engine.need = 2 then
      cover "a double-width insert frees two slots" true;
    endif;
    publish_wide();
  endif;
end;

-- One walk step on the data of a read that lane 0 has just performed
procedure walk_step();
var
  found: boolean;
  s: Slot;
  a: Slot;
  pick: TableOrNone;
  t: TableId;
  e: Entry;
begin
  found := false;
  for ft: TableId do
    if !found & in_frontier(ft) then
      s := cand(engine.fkey, ft);
      if movable(s) then
        e := lanes[0].table[s.t][s.r];
        for at: TableId do
          if !found & alternative(s, at) then
            a := cand(e.key, at);
            if usable_empty(a) then
              found := true;
              engine.chain[engine.chained].slot := s;
              engine.chain[engine.chained].entry := e;
              if wide(e.key) then
                engine.chain[engine.chained].partner := lanes[0].table[e.link.t][e.link.r];
              endif;
              engine.chained := engine.chained + 1;
              engine.target := a;
            endif;
          endif;
        endfor;
      endif;
    endif;
  endfor;

  if found then
    -- one owner per slot
    for i: ChainIndex do
      for j: ChainIndex do
        if i < j & j < engine.chained then
          assert !same_slot(engine.chain[i].slot, engine.chain[j].slot)
            "walk plans two entries into one slot";
        endif;
      endfor;
      if i < engine.chained then
        assert !same_slot(engine.chain[i].slot, engine.target) "walk ends on its own path";
        assert !won(engine.chain[i].slot) "walk moves a slot the key has won";
      endif;
    endfor;
    assert !won(engine.target) & !near_path(engine.target) "walk ends on a slot it may not take";
    undefine engine.fkey;
    undefine engine.fskip;
    undefine engine.fpartner;
    if engine.need = 2 & !engine.have_first then
      -- both paths are found before either is moved
      engine.have_first := true;
      engine.first_chain := engine.chain;
      engine.first_chained := engine.chained;
      engine.first_target := engine.target;
      undefine engine.chain;
      engine.chained := 0;
      undefine engine.target;
      engine.phase := Next;
    else
      engine.phase := Move;
      engine.moving := engine.chained;
    endif;
    return;
  endif;

  if engine.chained + 2 > budget() then
    walk_failed();
    return;
  endif;
  pick := TABLES;
  for d: TableId do
    t := (engine.ptr + d) % TABLES;
    if pick = TABLES & in_frontier(t) & movable(cand(engine.fkey, t)) then
      pick := t;
    endif;
  endfor;
  if pick = TABLES then
    walk_failed();
    return;
  endif;
  engine.ptr := (engine.ptr + 1) % TABLES;
  s := cand(engine.fkey, pick);
  e := lanes[0].table[s.t][s.r];
  engine.chain[engine.chained].slot := s;
  engine.chain[engine.chained].entry := e;
  if wide(e.key) then
    engine.chain[engine.chained].partner := lanes[0].table[e.link.t][e.link.r];
  endif;
  engine.chained := engine.chained + 1;
  engine.fkey := e.key;
  engine.fskip := pick;
  if wide(e.key) then
    engine.fpartner := e.link.t;
  else
    engine.fpartner := TABLES;
  endif;
  push_read();
end;

-- Messages

function free_slot(s: Slot): boolean;
begin
  return !occupied(0, s) & !is_dbe(0, s) & !locked(s);
end;

procedure insert_found();
var
  k: KeyId;
  present: boolean;
  fresh: StashId;
  have_fresh: boolean;
  s: Slot;
  e: Entry;
begin
  k := engine.key;
  present := false;
  -- a present key has its result rewritten: each half, or the single slot
  for t: TableId do
    s := cand(k, t);
    if view_holds(s, k) & !is_dbe(0, s) & (!wide(k) | view_pair(s)) then
      present := true;
      if wide(k) then
        e := base(s);
        e.result := engine.result;
      else
        e := single_entry(k, engine.result);
      endif;
      add_slot_place(Rewrite, s, e, false, s, false);
    endif;
  endfor;
  for x: StashId do
    if view_valid(x) & engine.stash[x].key = k then
      present := true;
      if set_in_open_batch(x) then
        engine.stash[x].result := engine.result;
      else
        have_fresh := false;
        for f: StashId do
          if !have_fresh & !engine.stash_used[f] then
            fresh := f;
            have_fresh := true;
          endif;
        endfor;
        if have_fresh then
          engine.stash[fresh] := single_entry(k, engine.result);
          engine.stash_used[fresh] := true;
          add_stash_place(StashSet, fresh);
          add_stash_place(StashClear, x);
        else
          finish_message();
          return;
        endif;
      endif;
    endif;
  endfor;
  if present then
    set_cur(k, true, engine.result);
    finish_message();
    return;
  endif;

  -- new key: free slots in table order
  engine.need := 1;
  if wide(k) then
    engine.need := 2;
  endif;
  for t: TableId do
    s := cand(k, t);
    if engine.need > 0 & free_slot(s) then
      engine.won[engine.won_count] := s;
      engine.won_has_stale[engine.won_count] := false;
      engine.won_count := engine.won_count + 1;
      engine.need := engine.need - 1;
    endif;
  endfor;
  if engine.need = 0 then
    if wide(k) then
      publish_wide();
    else
      add_slot_place(Publish, engine.won[0], single_entry(k, engine.result), false, s, false);
      set_cur(k, true, engine.result);
      finish_message();
    endif;
    return;
  endif;
  start_walk();
end;

procedure delete_found();
var
  k: KeyId;
  s: Slot;
begin
  k := engine.key;
  for t: TableId do
    s := cand(k, t);
    if view_holds(s, k) & !is_dbe(0, s) then
      add_clear(s, false);
    endif;
  endfor;
  for e: StashId do
    if view_valid(e) & engine.stash[e].key = k then
      add_stash_place(StashClear, e);
    endif;
  endfor;
  set_cur(k, false, 0);
  finish_message();
end;

function listed(s: Slot): boolean;
begin
  return exists i: PlaceIndex do
           i < engine.waves[open_batch()].count
           & slot_place(engine.waves[open_batch()].place[i].kind)
           & same_slot(engine.waves[open_batch()].place[i].slot, s)
         endexists;
end;

-- The half in slot p names the repaired half in slot s back, belongs to the
-- same key, and both sit at that key's rows, so that a lookup pairs them
function named_back(s: Slot; e: Entry): boolean;
var
  p: Entry;
begin
  if e.link.t = s.t | is_dbe(0, e.link) & !listed(e.link) then
    return false;
  endif;
  p := view(e.link);
  if isundefined(p.key) then
    return false;
  endif;
  return p.key = e.key & p.half != e.half & same_slot(p.link, s)
         & same_slot(s, cand(e.key, s.t)) & same_slot(e.link, cand(e.key, e.link.t));
end;

-- A repair clears its slot, and the partner its link names only when the
-- read is clean and the partner names the repaired half back
procedure repair_found();
var
  s: Slot;
  e: Entry;
begin
  s := engine.repair_slot;
  e := view(s);
  if !isundefined(e.key) then
    set_cur(e.key, false, 0);
  endif;
  if is_dbe(0, s) & !listed(s) then
    cover "a repair clears a word that reads uncorrectable" true;
    add_clear(s, true);
    if !isundefined(e.key) then
      if wide(e.key) then
        loose[e.link.t][e.link.r] := true;
      endif;
    endif;
  else
    e := base(s);
    add_clear(s, true);
    if !isundefined(e.key) then
      if wide(e.key) then
        if named_back(s, e) | !FIX_REPAIR_CHECK then
          add_clear(e.link, true);
        else
          cover "a repair leaves a slot that does not name its half back" true;
          loose[e.link.t][e.link.r] := true;
        endif;
      endif;
    endif;
  endif;
  finish_message();
end;

procedure read_done();
begin
  switch engine.phase
  case Find:
    switch engine.op
    case Insert: insert_found();
    case Delete: delete_found();
    case Repair: repair_found();
    endswitch;
  case Walk:
    walk_step();
  else
    error "read result that the engine does not expect";
  endswitch;
end;

-- Lane side

function wave_writes(e: BatchId): boolean;
begin
  return exists i: PlaceIndex do
           i < engine.waves[e].count & slot_place(engine.waves[e].place[i].kind)
         endexists;
end;

-- A wave write to any exact-match table holds ordinary operations on all four
function held(l: LaneId): boolean;
begin
  return lanes[l].wave_loaded & wave_writes(lanes[l].epoch + 1);
end;

-- The engine never writes a word that reads uncorrectable in lane 0 but by
-- a repair. It cannot see lane 1's words, and a write there replaces the
-- bad word with a good one.
procedure write_word(l: LaneId; s: Slot; e: Entry; repair: boolean);
begin
  if is_dbe(l, s) then
    assert l = 1 | repair "a slot with an uncorrectable word is written";
    cover "a write replaces an uncorrectable word" true;
    bad[l] := false;
  endif;
  if isundefined(e.key) then
    undefine lanes[l].table[s.t][s.r];
  else
    lanes[l].table[s.t][s.r] := e;
  endif;
end;

-- An ordinary write may replace only an empty slot, the same entry or a spare one
procedure ordinary_write(l: LaneId; op: Op);
var
  old: Entry;
begin
  old := lanes[l].table[op.slot.t][op.slot.r];
  if !isundefined(old.key) & !is_dbe(l, op.slot) then
    if isundefined(op.entry.key) | op.entry.key != old.key then
      assert spare(l, op.slot) "a write overwrites the last copy of a live entry";
    endif;
  endif;
  write_word(l, op.slot, op.entry, false);
end;

function written_later(b: BatchId; i: PlaceIndex; k: KeyId): boolean;
begin
  return exists j: PlaceIndex do
           j > i & j < engine.waves[b].count
           & ((engine.waves[b].place[j].kind = Rewrite | engine.waves[b].place[j].kind = Publish)
              & engine.waves[b].place[j].entry.key = k
              | engine.waves[b].place[j].kind = StashSet
              & engine.stash[engine.waves[b].place[j].stash].key = k)
         endexists;
end;

procedure land_wave(l: LaneId);
var
  b: BatchId;
  old: Entry;
  none: Entry;
begin
  undefine none;
  b := lanes[l].epoch + 1;
  for i: PlaceIndex do
    if i < engine.waves[b].count then
      alias p: engine.waves[b].place[i] do
        switch p.kind
        case Publish, Rewrite:
          old := lanes[l].table[p.slot.t][p.slot.r];
          if !isundefined(old.key) & !is_dbe(l, p.slot) then
            if old.key != p.entry.key then
              assert spare(l, p.slot) "a publish overwrites the last copy of a live entry";
            endif;
          endif;
          write_word(l, p.slot, p.entry, false);
        case ClearSlot:
          old := lanes[l].table[p.slot.t][p.slot.r];
          if !isundefined(old.key) & !is_dbe(l, p.slot) then
            assert !engine.ref[b][old.key].present | spare(l, p.slot)
                   | written_later(b, i, old.key)
              "a clear removes a live entry of the new epoch";
          endif;
          write_word(l, p.slot, none, p.repair);
        case StashSet:
          lanes[l].valid[p.stash] := true;
        case StashClear:
          lanes[l].valid[p.stash] := false;
        case Void:
        endswitch;
      endalias;
    endif;
  endfor;
  lanes[l].epoch := b;
  lanes[l].wave_loaded := false;

  if lanes[1 - l].epoch >= b then
    for i: PlaceIndex do
      if i < engine.waves[b].count then
        if engine.waves[b].place[i].kind = StashClear then
          engine.stash_used[engine.waves[b].place[i].stash] := false;
          undefine engine.stash[engine.waves[b].place[i].stash];
        endif;
      endif;
    endfor;
    undefine engine.waves[b];
    engine.waves[b].count := 0;
  endif;
end;

function drained(l: LaneId): boolean;
begin
  return lanes[l].queued = 0 & lanes[l].pended = 0 & !lanes[l].wave_loaded;
end;

function finished(): boolean;
begin
  return engine.phase = Done
         & forall l: LaneId do drained(l) & lanes[l].epoch = BATCHES endforall;
end;

procedure place_key(l: LaneId; t: TableId; r: Row; k: KeyId);
begin
  lanes[l].table[t][r] := single_entry(k, 0);
end;

procedure reset_all(err: ErrChoice; err_on: boolean; ptr: TableId);
begin
  undefine lanes;
  undefine engine;
  bad[0] := err_on & err != 1;
  bad[1] := err_on & err = 1;
  bad_at_d := err_on & err = 2;
  for t: TableId do
    for r: Row do
      loose[t][r] := false;
    endfor;
  endfor;
  for l: LaneId do
    -- D in tables 0 and 1 at row 0; table 2 row 1 and table 3 row 1 empty
    place_key(l, 0, 0, KEY_D);
    lanes[l].table[0][0].half := 0;
    lanes[l].table[0][0].link := cand(KEY_D, 1);
    place_key(l, 1, 0, KEY_D);
    lanes[l].table[1][0].half := 1;
    lanes[l].table[1][0].link := cand(KEY_D, 0);
    place_key(l, 0, 1, KEY_A);
    place_key(l, 1, 1, KEY_B);
    place_key(l, 2, 0, KEY_C);
    place_key(l, 3, 0, KEY_E);
    for s: StashId do
      lanes[l].valid[s] := false;
    endfor;
    lanes[l].epoch := 0;
    lanes[l].queued := 0;
    lanes[l].pended := 0;
    lanes[l].wave_loaded := false;
  endfor;
  engine.phase := Idle;
  engine.committed := 0;
  engine.msgs := 0;
  engine.run_msgs := 0;
  engine.ptr := ptr;
  engine.chained := 0;
  engine.link_pending := false;
  engine.have_first := false;
  engine.first_chained := 0;
  engine.need := 0;
  engine.won_count := 0;
  engine.staled := 0;
  for b: BatchId do
    engine.waves[b].count := 0;
  endfor;
  for s: StashId do
    engine.stash_used[s] := false;
    engine.published[s] := false;
  endfor;
  for k: KeyId do
    set_cur(k, k != KEY_X & k != KEY_W, 0);
  endfor;
  engine.ref[0] := engine.cur;
end;

-- The start chooses the walk's pointer, 0 or 3, and at most one uncorrectable
-- word. Pointers 1 and 2 are left out to keep the run within five minutes.
ruleset err: ErrChoice; err_on: boolean; ptr: TableId do
  startstate "reset"
  begin
    if ptr = 0 | ptr = 3 then
      reset_all(err, err_on, ptr);
    else
      reset_all(err, err_on, 0);
    endif;
  end;
end;

-- Engine: messages of a batch, in order, one at a time

-- A delete or rewrite of D while lane 0 reads one of its halves as
-- uncorrectable is left out
ruleset m: Msg do
  rule "message"
    engine.phase = Idle & engine.committed < BATCHES & engine.msgs < MSGS
    & engine.run_msgs < RUN_MSGS & lanes[0].queued < QUEUE_DEPTH
    & !(bad_at_d & (m = DelD | m = InsD))
  ==>
  begin
    engine.run_msgs := engine.run_msgs + 1;
    engine.op := msg_op(m);
    if m = RepD then
      engine.repair_slot := cand(KEY_D, 1);
    elsif m = RepB then
      engine.repair_slot := cand(KEY_B, 1);
    elsif m = RepD0 then
      engine.repair_slot := cand(KEY_D, 0);
    else
      engine.key := msg_key(m);
      if engine.cur[engine.key].present then
        engine.result := 1 - engine.cur[engine.key].result;
      else
        engine.result := 1;
      endif;
    endif;
    engine.phase := Find;
    push_read();
  end;
end;

ruleset abort: boolean do
  rule "commit"
    engine.phase = Idle & engine.committed < BATCHES & engine.msgs > 0 & room()
  ==>
  var
    op: Op;
    b: BatchId;
  begin
    b := open_batch();
    undefine op;
    op.kind := OpCommit;
    op.epoch := b;
    push_both(op);
    if !abort then
      for i: PlaceIndex do
        if i < engine.waves[b].count then
          if engine.waves[b].place[i].kind = StashSet then
            engine.published[engine.waves[b].place[i].stash] := true;
          elsif engine.waves[b].place[i].kind = StashClear then
            engine.published[engine.waves[b].place[i].stash] := false;
          endif;
        endif;
      endfor;
    else
      for i: PlaceIndex do
        if i < engine.waves[b].count then
          alias p: engine.waves[b].place[i] do
            if p.has_stale then
              if occupied(0, p.stale) then
                cover "an abort clears a half left by a move"
                  wide(lanes[0].table[p.stale.t][p.stale.r].key);
              endif;
              engine.stale[engine.staled] := p.stale;
              engine.staled := engine.staled + 1;
            endif;
            if p.kind = StashSet then
              engine.stash_used[p.stash] := false;
              undefine engine.stash[p.stash];
            endif;
          endalias;
        endif;
      endfor;
      undefine engine.waves[b];
      engine.waves[b].count := 0;
      engine.cur := engine.ref[b - 1];
    endif;
    engine.ref[b] := engine.cur;
    engine.committed := b;
    engine.msgs := 0;
    if engine.staled > 0 then
      engine.phase := Stale;
    elsif b = BATCHES then
      engine.phase := Done;
    endif;
  end;
end;

rule "push a move"
  engine.phase = Move & room()
==>
var
  op: Op;
  j: ChainIndex;
begin
  undefine op;
  op.kind := OpWrite;
  if engine.link_pending then
    -- the partner of the half just written names its new slot
    j := engine.moving;
    op.slot := engine.chain[j].entry.link;
    op.entry := engine.chain[j].partner;
    if j = engine.chained - 1 then
      op.entry.link := engine.target;
    else
      op.entry.link := engine.chain[j + 1].slot;
    endif;
    push_both(op);
    engine.link_pending := false;
  else
    -- from the empty end back to the new key's slot, make before break
    j := engine.moving - 1;
    if j = engine.chained - 1 then
      op.slot := engine.target;
    else
      op.slot := engine.chain[j + 1].slot;
    endif;
    op.entry := engine.chain[j].entry;
    push_both(op);
    engine.moving := j;
    engine.link_pending := !LINK_IN_COMMIT & wide(op.entry.key);
  endif;
  if engine.moving = 0 & !engine.link_pending then
    walk_done();
  endif;
end;

rule "start the second walk"
  engine.phase = Next & lanes[0].queued < QUEUE_DEPTH
==>
begin
  start_walk();
end;

rule "push a stale clear"
  engine.phase = Stale & room()
==>
var
  op: Op;
begin
  undefine op;
  op.kind := OpWrite;
  op.slot := engine.stale[engine.staled - 1];
  push_both(op);
  undefine engine.stale[engine.staled - 1];
  engine.staled := engine.staled - 1;
  if engine.staled = 0 then
    if engine.committed = BATCHES then
      engine.phase := Done;
    else
      engine.phase := Idle;
    endif;
  endif;
end;

-- Lanes: in-order queue, pending registers per table, the wave

ruleset l: LaneId do
  rule "perform a write at the head"
    lanes[l].queued > 0 & lanes[l].queue[0].kind = OpWrite
    & !lanes[l].wave_loaded & lanes[l].pended = 0
  ==>
  begin
    ordinary_write(l, lanes[l].queue[0]);
    pop(lanes[l]);
  end;

  rule "dispatch a write"
    lanes[l].queued > 0 & lanes[l].queue[0].kind = OpWrite
    & (lanes[l].wave_loaded | lanes[l].pended > 0)
    & !exists i: PendIndex do
         i < lanes[l].pended & lanes[l].pend[i].slot.t = lanes[l].queue[0].slot.t
       endexists
  ==>
  begin
    lanes[l].pend[lanes[l].pended] := lanes[l].queue[0];
    lanes[l].pended := lanes[l].pended + 1;
    pop(lanes[l]);
  end;

  rule "perform a read"
    lanes[l].queued > 0 & lanes[l].queue[0].kind = OpRead
    & lanes[l].pended = 0 & !held(l)
  ==>
  begin
    assert l = 0 "a read in lane 1";
    pop(lanes[l]);
    read_done();
  end;

  rule "load a wave"
    lanes[l].queued > 0 & lanes[l].queue[0].kind = OpCommit
    & lanes[l].pended = 0 & !lanes[l].wave_loaded
  ==>
  begin
    assert lanes[l].queue[0].epoch = lanes[l].epoch + 1 "waves out of order";
    lanes[l].wave_loaded := true;
    pop(lanes[l]);
  end;

  -- every register is held alike, so the oldest one goes first
  rule "perform a pending write"
    lanes[l].pended > 0 & !held(l)
  ==>
  begin
    ordinary_write(l, lanes[l].pend[0]);
    for j: PendIndex do
      if j < TABLES - 1 then
        lanes[l].pend[j] := lanes[l].pend[j + 1];
      endif;
    endfor;
    undefine lanes[l].pend[TABLES - 1];
    lanes[l].pended := lanes[l].pended - 1;
  end;

  rule "wave lands"
    lanes[l].wave_loaded
  ==>
  begin
    land_wave(l);
  end;
end;

ruleset err: ErrChoice; err_on: boolean; ptr: TableId do
  rule "start over"
    finished() & (ptr = 0 | ptr = 3)
  ==>
  begin
    reset_all(err, err_on, ptr);
  end;
end;

invariant "lookup in lane 0 matches its epoch"
  forall k: KeyId do lookup_ok(0, k) endforall;

invariant "lookup in lane 1 matches its epoch"
  forall k: KeyId do lookup_ok(1, k) endforall;

-- Once a lane has performed everything of the closed batches, each key has
-- one placement and every half is in a pair
invariant "no stale copy once a lane is drained"
  forall l: LaneId do
    (engine.phase = Idle | engine.phase = Done) & engine.msgs = 0 & drained(l)
    & lanes[l].epoch = engine.committed
    -> forall k: KeyId do copies(l, k) <= 1 endforall
       & forall t: TableId do forall r: Row do !orphan(l, t, r) | loose[t][r] endforall endforall
  endforall;
