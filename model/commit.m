-- Commit wave of two lanes, one clock cycle per rule

const
  LANES: 2;
  STAGE_FIRST: 1;
  STAGE_LAST: 2;
  SLACK: 3;
  QUEUE_DEPTH: 2;
  WAVE_MAX: 2;
  COMMITS: 2;
  SEQ_MAX: 6;
  SETTLE_MAX: 12;

type
  LaneId: 0..LANES - 1;
  RamId: 0..1;
  BlockId: 0..1;
  Epoch: 0..COMMITS;
  Age: 0..SLACK;
  OldestAge: -1..SLACK;
  Seq: 0..SEQ_MAX;
  WaveIndex: 0..WAVE_MAX - 1;
  WaveSize: 1..WAVE_MAX;
  WaveCount: 0..WAVE_MAX;
  WaveCycle: 0..WAVE_MAX + STAGE_LAST;
  StageOffset: STAGE_FIRST..STAGE_LAST;
  PipeIndex: 0..STAGE_LAST - 1;
  QueueIndex: 0..QUEUE_DEPTH - 1;
  QueueCount: 0..QUEUE_DEPTH;
  Settle: 0..SETTLE_MAX;

  -- RAM 0 holds the in-place pointer word, RAM 1 the two blocks it selects
  OpKind: enum { Shadow, InPlace };
  Op: record
    kind: OpKind;
    ram: RamId;
    block: BlockId;
    tag: Epoch;
    seq: Seq;
    index: WaveIndex;
    size: WaveSize;
  end;

  SlotKind: enum { Idle, Key, WaveSlot };
  Slot: record
    kind: SlotKind;
    epoch: Epoch;
    index: WaveIndex;
    ram: RamId;
    last: boolean;
  end;

  WavePhase: enum { WaveEmpty, WaveLoading, WaveReady, WaveRunning };
  WaveBuffer: record
    phase: WavePhase;
    size: WaveSize;
    loaded: WaveCount;
    entry: array [WaveIndex] of Op;
    issued: WaveCount;
    delivered: WaveCount;
    cycle: WaveCycle;
  end;

  Lane: record
    waiting: array [Age] of boolean;
    pipe: array [PipeIndex] of Slot;
    epoch: Epoch;
    queue: array [QueueIndex] of Op;
    queued: QueueCount;
    pending: array [RamId] of Op;
    wave: WaveBuffer;
    pointer_block: BlockId;
    pointer_tag: Epoch;
    block_tag: array [BlockId] of Epoch;
    performed: array [RamId] of Seq;
    passed: Epoch;
  end;

  CommitKind: enum { Flip, Patch, FlipPatch, PatchTwice };
  Contents: record
    pointer_block: BlockId;
    pointer_tag: Epoch;
    block_tag: Epoch;
  end;

  Engine: record
    issued: Epoch;
    completed: Epoch;
    wrote_spare: boolean;
    wrote_free: boolean;
    pushing: boolean;
    commit: CommitKind;
    next: WaveIndex;
    current_block: BlockId;
    reclaim: Epoch;
    pushed: array [RamId] of Seq;
    reference: array [Epoch] of Contents;
  end;

  Input: enum { Nothing, ShadowSpare, ShadowFree, CommitFlip, CommitPatch,
                CommitFlipPatch, CommitPatchTwice, CommitNext };

var
  lanes: array [LaneId] of Lane;
  engine: Engine;
  quiet_cycles: Settle;

function stage(ram: RamId): StageOffset;
begin
  if ram = 0 then
    return STAGE_FIRST;
  else
    return STAGE_LAST;
  endif;
end;

function holds(op: Op): boolean;
begin
  return !isundefined(op.kind);
end;

function commit_size(commit: CommitKind): WaveSize;
begin
  if commit = Flip | commit = Patch then
    return 1;
  else
    return 2;
  endif;
end;

function quiescent(lane: Lane): boolean;
begin
  return lane.queued = 0 & lane.wave.phase = WaveEmpty
         & !holds(lane.pending[0]) & !holds(lane.pending[1]);
end;

-- Nothing left to do but wait for more input
function settled(): boolean;
begin
  return engine.completed = engine.issued
         & forall lane: LaneId do
             lanes[lane].queued = 0 & !holds(lanes[lane].pending[0]) & !holds(lanes[lane].pending[1])
             & (lanes[lane].wave.phase = WaveEmpty
                | (lanes[lane].wave.phase = WaveLoading & engine.pushing))
           endforall;
end;

-- Software side of the update channel
function allowed(input: Input): boolean;
begin
  if input = Nothing then
    return true;
  endif;
  if lanes[0].queued = QUEUE_DEPTH | lanes[1].queued = QUEUE_DEPTH then
    return false;
  endif;
  if input = CommitNext then
    return engine.pushing;
  endif;
  if engine.pushing | engine.issued = COMMITS then
    return false;
  endif;
  switch input
  case ShadowSpare:
    return !engine.wrote_spare;
  case ShadowFree:
    -- the free block may still be read by keys older than the commit that unlinked it
    return !engine.wrote_free & engine.completed >= engine.reclaim;
  case CommitFlip, CommitFlipPatch:
    return engine.wrote_free;
  else
    return true;
  endswitch;
end;

-- Write k of a commit, in stage order
procedure commit_write(var op: Op; commit: CommitKind; k: WaveIndex);
var
  free_block: BlockId;
begin
  free_block := 1 - engine.current_block;
  op.kind := InPlace;
  op.tag := engine.issued + 1;
  op.index := k;
  op.size := commit_size(commit);
  switch commit
  case Flip:
    op.ram := 0;
    op.block := free_block;
  case Patch, PatchTwice:
    op.ram := 1;
    op.block := engine.current_block;
  case FlipPatch:
    if k = 0 then
      op.ram := 0;
    else
      op.ram := 1;
    endif;
    op.block := free_block;
  endswitch;
end;

procedure record_reference(commit: CommitKind);
var
  epoch: Epoch;
begin
  epoch := engine.issued + 1;
  engine.reference[epoch] := engine.reference[epoch - 1];
  if commit = Flip | commit = FlipPatch then
    engine.reference[epoch].pointer_block := 1 - engine.current_block;
    engine.reference[epoch].pointer_tag := epoch;
  endif;
  engine.reference[epoch].block_tag := epoch;
end;

procedure close_batch();
begin
  engine.issued := engine.issued + 1;
  if engine.commit = Flip | engine.commit = FlipPatch then
    engine.current_block := 1 - engine.current_block;
    engine.reclaim := engine.issued;
  endif;
  engine.pushing := false;
  undefine engine.commit;
  undefine engine.next;
  engine.wrote_spare := false;
  engine.wrote_free := false;
end;

procedure make_op(var op: Op; input: Input);
var
  commit: CommitKind;
begin
  undefine op;
  switch input
  case ShadowSpare:
    op.kind := Shadow;
    op.ram := 0;
    engine.wrote_spare := true;
  case ShadowFree:
    op.kind := Shadow;
    op.ram := 1;
    op.block := 1 - engine.current_block;
    op.tag := engine.issued + 1;
    engine.wrote_free := true;
  case CommitNext:
    commit_write(op, engine.commit, engine.next);
  else
    switch input
    case CommitFlip: commit := Flip;
    case CommitPatch: commit := Patch;
    case CommitFlipPatch: commit := FlipPatch;
    case CommitPatchTwice: commit := PatchTwice;
    endswitch;
    record_reference(commit);
    engine.pushing := true;
    engine.commit := commit;
    engine.next := 0;
    commit_write(op, commit, 0);
  endswitch;

  op.seq := engine.pushed[op.ram];
  engine.pushed[op.ram] := engine.pushed[op.ram] + 1;

  if op.kind = InPlace then
    if op.index = op.size - 1 then
      close_batch();
    else
      engine.next := op.index + 1;
    endif;
  endif;
end;

procedure perform(var lane: Lane; op: Op);
begin
  assert op.seq = lane.performed[op.ram] "operation lost, repeated or out of order";
  lane.performed[op.ram] := op.seq + 1;
  if op.ram = 0 then
    if op.kind = InPlace then
      lane.pointer_block := op.block;
      lane.pointer_tag := op.tag;
    endif;
  else
    lane.block_tag[op.block] := op.tag;
  endif;
end;

procedure read_key(lane: Lane; ram: RamId; epoch: Epoch);
var
  expect: Contents;
begin
  expect := engine.reference[epoch];
  if ram = 0 then
    assert lane.pointer_block = expect.pointer_block & lane.pointer_tag = expect.pointer_tag
      "key reads a pointer of another epoch";
  else
    assert lane.block_tag[expect.pointer_block] = expect.block_tag
      "key reads a block of another epoch";
  endif;
end;

procedure issue_wave_slot(var lane: Lane; var slot: Slot);
var
  entry: Op;
begin
  entry := lane.wave.entry[lane.wave.issued];
  slot.kind := WaveSlot;
  slot.epoch := entry.tag;
  slot.index := entry.index;
  slot.ram := entry.ram;
  slot.last := entry.index = lane.wave.size - 1;
  lane.wave.issued := lane.wave.issued + 1;
  if slot.last then
    assert entry.tag = lane.epoch + 1 "waves out of order";
    lane.epoch := entry.tag;
  endif;
end;

procedure pop_queue(var lane: Lane);
begin
  for i: QueueIndex do
    if i < QUEUE_DEPTH - 1 then
      lane.queue[i] := lane.queue[i + 1];
    endif;
  endfor;
  undefine lane.queue[QUEUE_DEPTH - 1];
  lane.queued := lane.queued - 1;
end;

-- A RAM with a wave write still in the buffer serves no ordinary operation
function held(lane: Lane; ram: RamId): boolean;
begin
  if lane.wave.phase = WaveEmpty then
    return false;
  endif;
  return exists index: WaveIndex do
           index >= lane.wave.delivered & index < lane.wave.loaded
           & lane.wave.entry[index].ram = ram
         endexists;
end;

-- The buffer's next write, if its slot reaches its RAM in this cycle
function wave_due(lane: Lane; ram: RamId): boolean;
var
  entry: Op;
begin
  if lane.wave.phase != WaveRunning | lane.wave.delivered = lane.wave.size then
    return false;
  endif;
  entry := lane.wave.entry[lane.wave.delivered];
  return entry.ram = ram & entry.index + stage(ram) = lane.wave.cycle;
end;

procedure lane_cycle(var lane: Lane; arrive: boolean);
var
  here: Slot;
  slot: Slot;
  entry: Op;
  head: Op;
  oldest: OldestAge;
  served: boolean;
  busy: array [RamId] of boolean;
  idle: boolean;
begin
  -- Registered state seen by the dispatcher
  for ram: RamId do
    busy[ram] := holds(lane.pending[ram]);
  endfor;
  idle := lane.wave.phase = WaveEmpty;

  -- RAM service and key reads
  for ram: RamId do
    here := lane.pipe[stage(ram) - 1];
    served := true;
    if wave_due(lane, ram) then
      entry := lane.wave.entry[lane.wave.delivered];
      assert here.kind = WaveSlot & here.ram = ram & here.index = entry.index & here.epoch = entry.tag
        "wave write performed outside its own slot";
      perform(lane, entry);
      lane.wave.delivered := lane.wave.delivered + 1;
    elsif here.kind = WaveSlot & here.ram = ram then
      error "wave write missing from its own slot";
    elsif holds(lane.pending[ram]) & here.kind != Key & !held(lane, ram) then
      perform(lane, lane.pending[ram]);
      undefine lane.pending[ram];
    else
      served := false;
    endif;
    if here.kind = Key then
      assert !served "RAM serves an operation in a key's read cycle";
      read_key(lane, ram, here.epoch);
    endif;
  endfor;

  -- Slot leaving the last table-reading stage
  here := lane.pipe[STAGE_LAST - 1];
  if here.kind = WaveSlot then
    if here.last then
      assert here.epoch = lane.passed + 1 "wave passed out of order";
      lane.passed := here.epoch;
    endif;
  elsif here.kind = Key then
    assert here.epoch >= lane.passed "key of an old epoch behind its wave";
  endif;

  -- Slot issue
  oldest := -1;
  for age: Age do
    if lane.waiting[age] then
      oldest := age;
    endif;
  endfor;
  undefine slot;
  slot.kind := Idle;
  if lane.wave.phase = WaveRunning & lane.wave.issued < lane.wave.size then
    issue_wave_slot(lane, slot);
  elsif lane.wave.phase = WaveReady & (oldest < 0 | oldest + lane.wave.size <= SLACK) then
    lane.wave.phase := WaveRunning;
    lane.wave.issued := 0;
    lane.wave.cycle := 0;
    issue_wave_slot(lane, slot);
  elsif oldest >= 0 then
    slot.kind := Key;
    slot.epoch := lane.epoch;
    lane.waiting[oldest] := false;
  endif;

  -- Dispatcher
  if lane.queued > 0 then
    head := lane.queue[0];
    if head.kind = Shadow then
      if !busy[head.ram] then
        lane.pending[head.ram] := head;
        pop_queue(lane);
      endif;
    elsif head.index = 0 then
      -- barrier: every earlier operation and wave performed
      if !busy[0] & !busy[1] & idle then
        if lane.wave.phase != WaveEmpty then
          error "commit loaded into a busy wave buffer";
        endif;
        lane.wave.size := head.size;
        lane.wave.entry[0] := head;
        lane.wave.loaded := 1;
        lane.wave.delivered := 0;
        if head.size = 1 then
          lane.wave.phase := WaveReady;
        else
          lane.wave.phase := WaveLoading;
        endif;
        pop_queue(lane);
      endif;
    else
      if lane.wave.phase != WaveLoading | head.index != lane.wave.loaded then
        error "wave write without its commit";
      endif;
      lane.wave.entry[head.index] := head;
      lane.wave.loaded := lane.wave.loaded + 1;
      if lane.wave.loaded = lane.wave.size then
        lane.wave.phase := WaveReady;
      endif;
      pop_queue(lane);
    endif;
  endif;

  -- Wave buffer time
  if lane.wave.phase = WaveRunning then
    if lane.wave.delivered = lane.wave.size & lane.wave.issued = lane.wave.size then
      undefine lane.wave;
      lane.wave.phase := WaveEmpty;
    else
      lane.wave.cycle := lane.wave.cycle + 1;
    endif;
  endif;

  -- Slip FIFO ages
  if lane.waiting[SLACK] then
    error "key waited more than B cycles";
  endif;
  for age := SLACK to 1 by -1 do
    lane.waiting[age] := lane.waiting[age - 1];
  endfor;
  lane.waiting[0] := arrive;

  -- Pipeline advance
  for index := STAGE_LAST - 1 to 1 by -1 do
    lane.pipe[index] := lane.pipe[index - 1];
  endfor;
  lane.pipe[0] := slot;
end;

ruleset arrive_0: boolean; arrive_1: boolean; input: Input do
  rule "cycle"
    allowed(input)
  ==>
  var
    op: Op;
    complete: boolean;
  begin
    complete := engine.completed < lanes[0].passed & engine.completed < lanes[1].passed;

    if input != Nothing then
      make_op(op, input);
    endif;

    lane_cycle(lanes[0], arrive_0);
    lane_cycle(lanes[1], arrive_1);

    if input != Nothing then
      for lane: LaneId do
        lanes[lane].queue[lanes[lane].queued] := op;
        lanes[lane].queued := lanes[lane].queued + 1;
      endfor;
    endif;

    if complete then
      assert engine.completed < engine.issued "completion for a commit not in flight";
      engine.completed := engine.completed + 1;
      assert forall lane: LaneId do forall index: PipeIndex do
               lanes[lane].pipe[index].kind = Key -> lanes[lane].pipe[index].epoch >= engine.completed
             endforall endforall
        "completion while a key of an older epoch still reads";
    endif;

    -- Drain bound once keys and operations stop
    if settled() | arrive_0 | arrive_1 | input != Nothing then
      quiet_cycles := 0;
    else
      assert quiet_cycles < SETTLE_MAX "work still outstanding after the drain bound";
      quiet_cycles := quiet_cycles + 1;
    endif;
  end;
end;

startstate "reset"
begin
  undefine lanes;
  undefine engine;
  for lane: LaneId do
    for age: Age do
      lanes[lane].waiting[age] := false;
    endfor;
    for index: PipeIndex do
      lanes[lane].pipe[index].kind := Idle;
    endfor;
    lanes[lane].epoch := 0;
    lanes[lane].queued := 0;
    lanes[lane].wave.phase := WaveEmpty;
    lanes[lane].pointer_block := 0;
    lanes[lane].pointer_tag := 0;
    lanes[lane].block_tag[0] := 0;
    lanes[lane].block_tag[1] := 0;
    lanes[lane].performed[0] := 0;
    lanes[lane].performed[1] := 0;
    lanes[lane].passed := 0;
  endfor;
  quiet_cycles := 0;
  engine.issued := 0;
  engine.completed := 0;
  engine.wrote_spare := false;
  engine.wrote_free := false;
  engine.pushing := false;
  engine.current_block := 0;
  engine.reclaim := 0;
  engine.pushed[0] := 0;
  engine.pushed[1] := 0;
  engine.reference[0].pointer_block := 0;
  engine.reference[0].pointer_tag := 0;
  engine.reference[0].block_tag := 0;
end;

invariant "drained lane performed every operation"
  forall lane: LaneId do
    quiescent(lanes[lane]) ->
      lanes[lane].performed[0] = engine.pushed[0] & lanes[lane].performed[1] = engine.pushed[1]
  endforall;

invariant "completions follow both lanes"
  forall lane: LaneId do
    engine.completed <= lanes[lane].passed & lanes[lane].passed <= lanes[lane].epoch
      & lanes[lane].epoch <= engine.issued
  endforall;
