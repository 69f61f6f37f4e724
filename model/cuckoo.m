-- Exact-match cuckoo moves, deletes and stash under the commit wave of two lanes
--
-- One step per operation. The insert engine takes the messages of a batch one
-- at a time, reads lane 0 through its queue, moves entries by ordinary writes
-- pushed into both queues and buffers in-place writes for the commit. Each
-- lane serves its queue in order through one pending register per table and
-- applies a commit atomically, at a time of its own. Lookups are the
-- invariants: every key, in every state, in each lane, against the key set of
-- that lane's epoch.

const
  TABLES: 4;
  ROWS: 2;
  STASH: 2;
  KEYS: 8;
  KEY_X: 6;
  KEY_Y: 7;
  BATCHES: 2;
  MSGS: 3;          -- messages in one batch
  RUN_MSGS: 4;      -- messages in one run, over both batches
  BOUND: 5;         -- kick-out bound, programmable (design default 10)
  QUEUE_DEPTH: 2;
  PLACE_MAX: 6;
  -- A double-bit error in lane 0's copy of one slot, when the start state sets it
  DBE_TABLE: 2;
  DBE_ROW: 0;

  -- Each switch set to false restores the protocol as first stated, so that
  -- its counterexample can be seen again (doc/cuckoo_model.rst)
  FIX_WALK_PATH: true;     -- a walk never follows or expands a slot on its own path
  FIX_BATCH_VIEW: true;    -- an insert or delete sees lane 0 after the in-place writes of its own batch
  FIX_S4_BATCH: true;      -- no skip for a publish of an earlier batch that is still in flight
  FIX_STASH_REWRITE: true; -- a stash result changes by a new entry and a swap of valid bits
  FIX_EM_HOLD: true;       -- a wave write to any exact-match table holds all four tables

type
  TableId: 0..TABLES - 1;
  TableOrNone: 0..TABLES;
  Row: 0..ROWS - 1;
  KeyId: 0..KEYS - 1;
  Result: 0..1;
  StashId: 0..STASH - 1;
  LaneId: 0..1;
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

  Slot: record
    t: TableId;
    r: Row;
  end;

  -- An empty slot has its key undefined
  Entry: record
    key: KeyId;
    result: Result;
  end;

  -- Ordinary operations of a lane queue, and the commit marker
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
    -- pending-operation registers, kept in dispatch order, at most one per table
    pend: array [PendIndex] of Op;
    pended: PendCount;
    wave_loaded: boolean;
  end;

  -- In-place writes of a batch, in message order
  PlaceKind: enum { Publish, Rewrite, ClearSlot, StashSet, StashClear, StashRewrite, Void };
  Place: record
    kind: PlaceKind;
    slot: Slot;
    entry: Entry;
    stash: StashId;
    vacated: boolean;   -- a move has left a stale copy in the slot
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

  Msg: enum { InsX, InsY, Ins0, Del0, DelX };
  MsgOp: enum { Insert, Delete };
  Phase: enum { Idle, Find, Walk, Move, Stale, Done };

  Link: record
    slot: Slot;
    entry: Entry;
  end;

  Engine: record
    phase: Phase;
    committed: Epoch;
    msgs: MsgCount;
    run_msgs: RunCount;
    op: MsgOp;
    key: KeyId;
    result: Result;
    ptr: TableId;
    -- frontier: the candidate slots of fkey other than table fskip
    fkey: KeyId;
    fskip: TableOrNone;
    chain: array [ChainIndex] of Link;
    chained: ChainCount;
    target: Slot;
    moving: ChainCount;
    stale: array [PlaceIndex] of Slot;
    staled: PlaceCount;
    waves: array [BatchId] of Wave;
    stash: array [StashId] of Entry;
    stash_used: array [StashId] of boolean;
    cur: KeySet;
    ref: array [Epoch] of KeySet;
  end;

var
  lanes: array [LaneId] of Lane;
  engine: Engine;
  dbe_on: boolean;

-- Fixed hashes: key k sits in table t only at row hash(k, t)
function hash(k: KeyId; t: TableId): Row;
begin
  switch k
  case 0: if t = 0 then return 0; else return 1; endif;
  case 1, 4, KEY_X: if t <= 1 then return 1; else return 0; endif;
  case 2: if t = 1 then return 0; else return 1; endif;
  case 3: if t = 0 | t = 3 then return 1; else return 0; endif;
  case 5, KEY_Y: if t = 0 then return 1; else return 0; endif;
  endswitch;
end;

function msg_key(m: Msg): KeyId;
begin
  switch m
  case InsX, DelX: return KEY_X;
  case InsY: return KEY_Y;
  else return 0;
  endswitch;
end;

function msg_op(m: Msg): MsgOp;
begin
  switch m
  case Del0, DelX: return Delete;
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

function is_dbe(l: LaneId; s: Slot): boolean;
begin
  return dbe_on & l = 0 & s.t = DBE_TABLE & s.r = DBE_ROW;
end;

function occupied(l: LaneId; s: Slot): boolean;
begin
  return !isundefined(lanes[l].table[s.t][s.r].key);
end;

function holds_key(l: LaneId; s: Slot; k: KeyId): boolean;
begin
  return occupied(l, s) & lanes[l].table[s.t][s.r].key = k;
end;

function slot_place(kind: PlaceKind): boolean;
begin
  return kind = Publish | kind = Rewrite | kind = ClearSlot;
end;

-- A slot with an in-place write of the open batch or of a commit not yet in both lanes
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

-- The publish that S4 protects. As first stated, any publish not yet in both
-- lanes. With the batch view, the open batch needs no skip (the view shows the
-- new key in the slot), and with the S4 fix, earlier batches need none either.
function skip_batch(b: BatchId): boolean;
begin
  if b = open_batch() then
    return !FIX_BATCH_VIEW;
  else
    return !FIX_S4_BATCH;
  endif;
end;

function pending_publish(s: Slot): boolean;
begin
  return exists b: BatchId do exists i: PlaceIndex do
           skip_batch(b)
           & i < engine.waves[b].count & engine.waves[b].place[i].kind = Publish
           & same_slot(engine.waves[b].place[i].slot, s)
         endexists endexists;
end;

function pending_stash_set(e: StashId): boolean;
begin
  return exists b: BatchId do exists i: PlaceIndex do
           skip_batch(b)
           & i < engine.waves[b].count & engine.waves[b].place[i].kind = StashSet
           & engine.waves[b].place[i].stash = e
         endexists endexists;
end;

-- The engine's view of a slot: lane 0 as read, after the in-place writes of the open batch
function view(s: Slot): Entry;
var
  e: Entry;
begin
  e := lanes[0].table[s.t][s.r];
  if FIX_BATCH_VIEW then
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
  endif;
  return e;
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

function view_valid(e: StashId): boolean;
var
  v: boolean;
begin
  v := lanes[0].valid[e];
  if FIX_BATCH_VIEW then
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
  endif;
  return v;
end;

-- A stash entry set in the open batch is still invalid in both lanes
function set_in_open_batch(e: StashId): boolean;
begin
  return exists i: PlaceIndex do
           i < engine.waves[open_batch()].count
           & engine.waves[open_batch()].place[i].kind = StashSet
           & engine.waves[open_batch()].place[i].stash = e
         endexists;
end;

function copies(l: LaneId; k: KeyId): CopyCount;
var
  n: CopyCount;
begin
  n := 0;
  for t: TableId do
    if holds_key(l, cand(k, t), k) then
      n := n + 1;
    endif;
  endfor;
  for e: StashId do
    if lanes[l].valid[e] & engine.stash[e].key = k then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- A lookup reads the key's four slots and the stash of the lane at one moment
function lookup_ok(l: LaneId; k: KeyId): boolean;
var
  hit: boolean;
  present: boolean;
begin
  present := engine.ref[lanes[l].epoch][k].present;
  hit := false;
  for t: TableId do
    if l = 0 & dbe_on & t = DBE_TABLE & hash(k, t) = DBE_ROW then
      -- an uncorrectable word punts the key
      return true;
    endif;
    alias e: lanes[l].table[t][hash(k, t)] do
      if !isundefined(e.key) then
        if e.key = k then
          if !present then
            return false;
          endif;
          if e.result != engine.ref[lanes[l].epoch][k].result then
            return false;
          endif;
          hit := true;
        endif;
      endif;
    endalias;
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

procedure add_slot_place(kind: PlaceKind; s: Slot; k: KeyId; r: Result; vacated: boolean);
var
  p: Place;
begin
  undefine p;
  p.kind := kind;
  p.slot := s;
  if kind != ClearSlot then
    p.entry.key := k;
    p.entry.result := r;
  endif;
  p.vacated := vacated;
  add_place(p);
end;

procedure add_stash_place(kind: PlaceKind; e: StashId; r: Result);
var
  p: Place;
begin
  undefine p;
  p.kind := kind;
  p.stash := e;
  if kind = StashRewrite then
    p.entry.result := r;
  endif;
  p.vacated := false;
  add_place(p);
end;

procedure finish_message();
begin
  engine.phase := Idle;
  engine.msgs := engine.msgs + 1;
  undefine engine.op;
  undefine engine.key;
  undefine engine.result;
  undefine engine.fkey;
  undefine engine.fskip;
  undefine engine.chain;
  engine.chained := 0;
  undefine engine.target;
  undefine engine.moving;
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

-- The stash takes the key when no path is found; a full stash fails the insert
procedure to_stash();
var
  done: boolean;
begin
  done := false;
  for e: StashId do
    if !done & !engine.stash_used[e] then
      assert !lanes[0].valid[e] & !lanes[1].valid[e] "stash entry reused while valid in a lane";
      engine.stash[e].key := engine.key;
      engine.stash[e].result := engine.result;
      engine.stash_used[e] := true;
      add_stash_place(StashSet, e, engine.result);
      set_cur(engine.key, true, engine.result);
      done := true;
    endif;
  endfor;
  finish_message();
end;

function movable(s: Slot): boolean;
begin
  return occupied(0, s) & !is_dbe(0, s) & !locked(s)
         & (!FIX_WALK_PATH | !exists i: ChainIndex do
                                i < engine.chained & same_slot(engine.chain[i].slot, s)
                              endexists);
end;

function usable_empty(s: Slot): boolean;
begin
  return !occupied(0, s) & !is_dbe(0, s) & !locked(s);
end;

function in_frontier(t: TableId): boolean;
begin
  return engine.fskip = TABLES | t != engine.fskip;
end;

-- One walk step on the data of a read that lane 0 has just performed
procedure walk_step();
var
  found: boolean;
  s: Slot;
  a: Slot;
  o: KeyId;
  pick: TableOrNone;
  t: TableId;
begin
  found := false;
  for ft: TableId do
    if !found & in_frontier(ft) then
      s := cand(engine.fkey, ft);
      if movable(s) then
        o := lanes[0].table[s.t][s.r].key;
        for at: TableId do
          if !found & at != ft then
            a := cand(o, at);
            if usable_empty(a) then
              found := true;
              engine.chain[engine.chained].slot := s;
              engine.chain[engine.chained].entry := lanes[0].table[s.t][s.r];
              engine.chained := engine.chained + 1;
              engine.target := a;
            endif;
          endif;
        endfor;
      endif;
    endif;
  endfor;

  if found then
    -- no slot may be planned for two entries
    for i: ChainIndex do
      for j: ChainIndex do
        if i < j & j < engine.chained then
          assert !same_slot(engine.chain[i].slot, engine.chain[j].slot)
            "walk plans two entries into one slot";
        endif;
      endfor;
      if i < engine.chained then
        assert !same_slot(engine.chain[i].slot, engine.target) "walk ends on its own path";
      endif;
    endfor;
    engine.phase := Move;
    engine.moving := engine.chained;
    undefine engine.fkey;
    undefine engine.fskip;
    return;
  endif;

  -- the bound counts moved entries: following one more gives paths of chained + 2 moves
  if engine.chained + 2 > BOUND then
    to_stash();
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
    to_stash();
    return;
  endif;
  engine.ptr := (engine.ptr + 1) % TABLES;
  s := cand(engine.fkey, pick);
  engine.chain[engine.chained].slot := s;
  engine.chain[engine.chained].entry := lanes[0].table[s.t][s.r];
  engine.chained := engine.chained + 1;
  engine.fkey := lanes[0].table[s.t][s.r].key;
  engine.fskip := pick;
  push_read();
end;

procedure insert_found();
var
  k: KeyId;
  present: boolean;
  fresh: StashId;
  have_fresh: boolean;
  s: Slot;
begin
  k := engine.key;
  present := false;
  -- a key already present has its result rewritten in place
  for t: TableId do
    s := cand(k, t);
    if view_holds(s, k) & !is_dbe(0, s) then
      present := true;
      add_slot_place(Rewrite, s, k, engine.result, false);
    endif;
  endfor;
  for e: StashId do
    if view_valid(e) & engine.stash[e].key = k then
      present := true;
      if FIX_STASH_REWRITE & set_in_open_batch(e) then
        -- still invalid in both lanes, so the shared word may change now
        engine.stash[e].result := engine.result;
      elsif FIX_STASH_REWRITE then
        have_fresh := false;
        for f: StashId do
          if !have_fresh & !engine.stash_used[f] then
            fresh := f;
            have_fresh := true;
          endif;
        endfor;
        if have_fresh then
          assert !lanes[0].valid[fresh] & !lanes[1].valid[fresh] "stash entry reused while valid in a lane";
          engine.stash[fresh].key := k;
          engine.stash[fresh].result := engine.result;
          engine.stash_used[fresh] := true;
          add_stash_place(StashSet, fresh, engine.result);
          add_stash_place(StashClear, e, engine.result);
        else
          -- no free entry: the rewrite fails and the key keeps its result
          finish_message();
          return;
        endif;
      else
        add_stash_place(StashRewrite, e, engine.result);
      endif;
    endif;
  endfor;
  if present then
    set_cur(k, true, engine.result);
    finish_message();
    return;
  endif;

  for t: TableId do
    s := cand(k, t);
    if present = false & usable_empty(s) then
      present := true;
      add_slot_place(Publish, s, k, engine.result, false);
    endif;
  endfor;
  if present then
    set_cur(k, true, engine.result);
    finish_message();
    return;
  endif;

  -- every slot of the key is taken: walk from its four slots
  engine.phase := Walk;
  engine.fkey := k;
  engine.fskip := TABLES;
  engine.chained := 0;
  push_read();
end;

-- A delete clears every live copy of its key, but never a slot with a pending publish (S4)
procedure delete_found();
var
  k: KeyId;
  s: Slot;
begin
  k := engine.key;
  for t: TableId do
    s := cand(k, t);
    if view_holds(s, k) & !is_dbe(0, s) & !pending_publish(s) then
      add_slot_place(ClearSlot, s, k, 0, false);
    endif;
  endfor;
  for e: StashId do
    if view_valid(e) & engine.stash[e].key = k & !pending_stash_set(e) then
      add_stash_place(StashClear, e, 0);
    endif;
  endfor;
  set_cur(k, false, 0);
  finish_message();
end;

procedure read_done();
begin
  switch engine.phase
  case Find:
    if engine.op = Insert then
      insert_found();
    else
      delete_found();
    endif;
  case Walk:
    walk_step();
  else
    error "read result that the engine does not expect";
  endswitch;
end;

-- Lane side

function wave_writes(t: TableId; e: BatchId): boolean;
begin
  return exists i: PlaceIndex do
           i < engine.waves[e].count & slot_place(engine.waves[e].place[i].kind)
           & (FIX_EM_HOLD | engine.waves[e].place[i].slot.t = t)
         endexists;
end;

-- An ordinary operation on a table waits while the loaded wave still holds a write for it
function held(l: LaneId; t: TableId): boolean;
begin
  return lanes[l].wave_loaded & wave_writes(t, lanes[l].epoch + 1);
end;

function any_held(l: LaneId): boolean;
begin
  return exists t: TableId do held(l, t) endexists;
end;

-- A write may replace only an empty slot or an entry that has another copy in the lane
procedure check_overwrite(l: LaneId; s: Slot; why: Entry);
var
  old: Entry;
begin
  assert !is_dbe(l, s) "a slot with an uncorrectable word is written";
  old := lanes[l].table[s.t][s.r];
  if !isundefined(old.key) then
    if !isundefined(why.key) then
      if why.key = old.key then
        return;
      endif;
    endif;
    assert copies(l, old.key) >= 2 "a write overwrites the last copy of a live entry";
  endif;
end;

procedure write_slot(l: LaneId; s: Slot; e: Entry);
begin
  if isundefined(e.key) then
    undefine lanes[l].table[s.t][s.r];
  else
    lanes[l].table[s.t][s.r] := e;
  endif;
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
begin
  b := lanes[l].epoch + 1;
  for i: PlaceIndex do
    if i < engine.waves[b].count then
      alias p: engine.waves[b].place[i] do
        switch p.kind
        case Publish, Rewrite:
          assert !is_dbe(l, p.slot) "a slot with an uncorrectable word is written";
          old := lanes[l].table[p.slot.t][p.slot.r];
          if !isundefined(old.key) then
            if old.key != p.entry.key then
              assert copies(l, old.key) >= 2 "a publish overwrites the last copy of a live entry";
            endif;
          endif;
          lanes[l].table[p.slot.t][p.slot.r] := p.entry;
        case ClearSlot:
          assert !is_dbe(l, p.slot) "a slot with an uncorrectable word is written";
          old := lanes[l].table[p.slot.t][p.slot.r];
          if !isundefined(old.key) then
            -- S4: a clear removes only a deleted key, a spare copy, or a key
            -- that a later write of the same wave puts back
            assert !engine.ref[b][old.key].present | copies(l, old.key) >= 2
                   | written_later(b, i, old.key)
              "a clear removes a live entry of the new epoch";
          endif;
          undefine lanes[l].table[p.slot.t][p.slot.r];
        case StashSet:
          lanes[l].valid[p.stash] := true;
        case StashClear:
          lanes[l].valid[p.stash] := false;
        case StashRewrite:
          -- one shared word: the first lane to apply the commit writes it
          if lanes[1 - l].epoch < b then
            engine.stash[p.stash].result := p.entry.result;
          endif;
        case Void:
        endswitch;
      endalias;
    endif;
  endfor;
  lanes[l].epoch := b;
  lanes[l].wave_loaded := false;

  if lanes[1 - l].epoch >= b then
    -- in both lanes: locks go, and stash entries cleared in both lanes are free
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

procedure reset_all(dbe: boolean; ptr: TableId);
begin
  undefine lanes;
  undefine engine;
  dbe_on := dbe;
  for l: LaneId do
    -- the start layout: keys 0 to 5, with table 0 row 0 and table 2 row 1 empty
    lanes[l].table[1][1].key := 0;
    lanes[l].table[0][1].key := 1;
    lanes[l].table[3][1].key := 2;
    lanes[l].table[1][0].key := 3;
    lanes[l].table[3][0].key := 4;
    lanes[l].table[2][0].key := 5;
    for t: TableId do
      for r: Row do
        if !isundefined(lanes[l].table[t][r].key) then
          lanes[l].table[t][r].result := 0;
        endif;
      endfor;
    endfor;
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
  engine.staled := 0;
  for b: BatchId do
    engine.waves[b].count := 0;
  endfor;
  for s: StashId do
    engine.stash_used[s] := false;
  endfor;
  for k: KeyId do
    set_cur(k, k != KEY_X & k != KEY_Y, 0);
  endfor;
  engine.ref[0] := engine.cur;
end;

-- The start layout and the hashes were chosen so that walks of one to five
-- moves, walks that run into their own path, bound hits and stash inserts all
-- occur (doc/cuckoo_model.rst). The start pointer of the walk is free.
ruleset dbe: boolean; ptr: TableId do
  startstate "reset"
  begin
    reset_all(dbe, ptr);
  end;
end;

-- Engine: messages of a batch, in order, one at a time

ruleset m: Msg do
  rule "message"
    engine.phase = Idle & engine.committed < BATCHES & engine.msgs < MSGS
    & engine.run_msgs < RUN_MSGS & lanes[0].queued < QUEUE_DEPTH
  ==>
  begin
    engine.run_msgs := engine.run_msgs + 1;
    engine.op := msg_op(m);
    engine.key := msg_key(m);
    if engine.cur[engine.key].present then
      engine.result := 1 - engine.cur[engine.key].result;
    else
      engine.result := 1;
    endif;
    engine.phase := Find;
    -- the quad read of the key's four slots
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
    if abort then
      -- publishes are dropped; the stale copies that moves left behind are cleared by ordinary writes
      for i: PlaceIndex do
        if i < engine.waves[b].count then
          alias p: engine.waves[b].place[i] do
            if p.vacated then
              engine.stale[engine.staled] := p.slot;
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
  -- from the empty end back to the new key's slot, make before break
  j := engine.moving - 1;
  undefine op;
  op.kind := OpWrite;
  if j = engine.chained - 1 then
    op.slot := engine.target;
  else
    op.slot := engine.chain[j + 1].slot;
  endif;
  op.entry := engine.chain[j].entry;
  push_both(op);
  engine.moving := j;
  if j = 0 then
    add_slot_place(Publish, engine.chain[0].slot, engine.key, engine.result, true);
    set_cur(engine.key, true, engine.result);
    finish_message();
  endif;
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
  -- With no wave loaded and no register busy, the write at the head is
  -- performed at once: nothing could pass it in its register, and no lookup
  -- sees the register.
  rule "perform a write at the head"
    lanes[l].queued > 0 & lanes[l].queue[0].kind = OpWrite
    & !lanes[l].wave_loaded & lanes[l].pended = 0
  ==>
  var
    op: Op;
  begin
    op := lanes[l].queue[0];
    check_overwrite(l, op.slot, op.entry);
    write_slot(l, op.slot, op.entry);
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

  -- the quad read sees every earlier operation of the lane
  rule "perform a read"
    lanes[l].queued > 0 & lanes[l].queue[0].kind = OpRead
    & lanes[l].pended = 0 & !any_held(l)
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

  -- free cycles are common to the four tables, so the oldest register that is not held goes first
  ruleset i: PendIndex do
    rule "perform a write"
      i < lanes[l].pended & !held(l, lanes[l].pend[i].slot.t)
      & forall j: PendIndex do j < i -> held(l, lanes[l].pend[j].slot.t) endforall
    ==>
    var
      op: Op;
    begin
      op := lanes[l].pend[i];
      check_overwrite(l, op.slot, op.entry);
      write_slot(l, op.slot, op.entry);
      for j: PendIndex do
        if j >= i & j < TABLES - 1 then
          lanes[l].pend[j] := lanes[l].pend[j + 1];
        endif;
      endfor;
      undefine lanes[l].pend[TABLES - 1];
      lanes[l].pended := lanes[l].pended - 1;
    end;
  end;

  -- admission of the wave is free: the lanes apply a commit at different times
  rule "wave lands"
    lanes[l].wave_loaded
  ==>
  begin
    land_wave(l);
  end;
end;

ruleset dbe: boolean; ptr: TableId do
  rule "start over"
    finished()
  ==>
  begin
    reset_all(dbe, ptr);
  end;
end;

-- A lookup at epoch E finds exactly the keys of epoch E, with their results
invariant "lookup in lane 0 matches its epoch"
  forall k: KeyId do lookup_ok(0, k) endforall;

invariant "lookup in lane 1 matches its epoch"
  forall k: KeyId do lookup_ok(1, k) endforall;

-- Once a lane has every operation of the closed batches performed, no key has two copies
invariant "no stale copy once a lane is drained"
  forall l: LaneId do
    (engine.phase = Idle | engine.phase = Done) & engine.msgs = 0 & drained(l)
    & lanes[l].epoch = engine.committed
    -> forall k: KeyId do copies(l, k) <= 1 endforall
  endforall;
