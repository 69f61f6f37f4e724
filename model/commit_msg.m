-- Commit messages between update engine, lanes and software, any delay

const
  LANES: 2;
  COMMITS: 3;
  QUEUE_DEPTH: 2;
  WAVE_MAX: 2;
  SLOT_DEPTH: 3;
  PASSED_DEPTH: 2;
  COMPLETION_DEPTH: 2;
  SEQ_MAX: 6;

type
  LaneId: scalarset(LANES);
  RamId: 0..1;
  Epoch: 0..COMMITS;
  Seq: 0..SEQ_MAX;
  WaveIndex: 0..WAVE_MAX - 1;
  WaveSize: 1..WAVE_MAX;
  WaveCount: 0..WAVE_MAX;
  QueueIndex: 0..QUEUE_DEPTH - 1;
  QueueCount: 0..QUEUE_DEPTH;
  SlotIndex: 0..SLOT_DEPTH - 1;
  SlotCount: 0..SLOT_DEPTH;
  PassedIndex: 0..PASSED_DEPTH - 1;
  PassedCount: 0..PASSED_DEPTH;
  CompletionIndex: 0..COMPLETION_DEPTH - 1;
  CompletionCount: 0..COMPLETION_DEPTH;

  -- An aborted commit keeps one wave write that writes nothing
  OpKind: enum { Shadow, InPlace, Empty };
  Op: record
    kind: OpKind;
    ram: RamId;
    tag: Epoch;
    seq: Seq;
    index: WaveIndex;
    size: WaveSize;
  end;

  -- Pipeline marks as the table memory sees them
  MarkKind: enum { KeyMark, SlotMark };
  Mark: record
    kind: MarkKind;
    epoch: Epoch;
    index: WaveIndex;
  end;

  BufferPhase: enum { BufferEmpty, BufferLoading, BufferFull };
  ControlPhase: enum { ControlIdle, ControlReady, ControlIssuing };

  Lane: record
    queue: array [QueueIndex] of Op;
    queued: QueueCount;
    pending: array [RamId] of Op;
    performed: array [RamId] of Seq;
    word_tag: array [RamId] of Epoch;

    buffer: BufferPhase;
    entry: array [WaveIndex] of Op;
    size: WaveSize;
    loaded: WaveCount;
    done: WaveCount;

    ready_sent: boolean;
    ready_epoch: Epoch;
    ready_size: WaveSize;

    control: ControlPhase;
    wave_epoch: Epoch;
    wave_size: WaveSize;
    issued: WaveCount;
    epoch: Epoch;
    key_sent: boolean;

    marks: array [SlotIndex] of Mark;
    marked: SlotCount;

    passed_out: array [PassedIndex] of Epoch;
    passed_count: PassedCount;
  end;

  Status: enum { Applied, Aborted };
  Completion: record
    epoch: Epoch;
    status: Status;
  end;

  Engine: record
    issued: Epoch;
    pushing: boolean;
    size: WaveSize;
    next: WaveIndex;
    wrote: boolean;
    pushed: array [RamId] of Seq;
    passed: array [LaneId] of Epoch;
    recorded: Epoch;
    outcome: array [Epoch] of Status;
    written: array [Epoch] of array [RamId] of boolean;
  end;

  Software: record
    aborted: array [Epoch] of boolean;
    completions: array [CompletionIndex] of Completion;
    held: CompletionCount;
    received: Epoch;
  end;

var
  lanes: array [LaneId] of Lane;
  engine: Engine;
  software: Software;

function holds(op: Op): boolean;
begin
  return !isundefined(op.kind);
end;

function queues_have_room(): boolean;
begin
  return forall lane: LaneId do lanes[lane].queued < QUEUE_DEPTH endforall;
end;

-- Epoch in which a key of epoch e finds word ram last written
function expected_tag(epoch: Epoch; ram: RamId): Epoch;
var
  tag: Epoch;
begin
  tag := 0;
  for e: Epoch do
    if e > 0 & e <= epoch then
      if engine.written[e][ram] then
        tag := e;
      endif;
    endif;
  endfor;
  return tag;
end;

procedure push_op(op: Op);
begin
  for lane: LaneId do
    lanes[lane].queue[lanes[lane].queued] := op;
    lanes[lane].queued := lanes[lane].queued + 1;
  endfor;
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

procedure perform(var lane: Lane; op: Op);
begin
  assert op.seq = lane.performed[op.ram] "operation lost, repeated or out of order";
  lane.performed[op.ram] := op.seq + 1;
  if op.kind = InPlace then
    lane.word_tag[op.ram] := op.tag;
  endif;
end;

procedure send_passed(var lane: Lane; epoch: Epoch);
begin
  if lane.passed_count = PASSED_DEPTH then
    error "wave-passed channel overflow";
  endif;
  lane.passed_out[lane.passed_count] := epoch;
  lane.passed_count := lane.passed_count + 1;
end;

function can_dispatch(lane: Lane): boolean;
var
  head: Op;
begin
  if lane.queued = 0 then
    return false;
  endif;
  head := lane.queue[0];
  if head.kind = Shadow then
    return !holds(lane.pending[head.ram]);
  elsif head.index = 0 then
    -- barrier: every earlier operation and wave performed
    return !holds(lane.pending[0]) & !holds(lane.pending[1]) & lane.buffer = BufferEmpty;
  else
    return true;
  endif;
end;

-- A RAM with a wave write still in the buffer serves no ordinary operation
function held(lane: Lane; ram: RamId): boolean;
begin
  if lane.buffer = BufferEmpty then
    return false;
  endif;
  return exists index: WaveIndex do
           index >= lane.done & index < lane.loaded
           & lane.entry[index].kind = InPlace & lane.entry[index].ram = ram
         endexists;
end;

function finished(): boolean;
begin
  return software.received = COMMITS
         & forall lane: LaneId do
             lanes[lane].queued = 0 & lanes[lane].buffer = BufferEmpty & lanes[lane].marked = 0
             & lanes[lane].key_sent & lanes[lane].passed_count = 0
           endforall;
end;

-- Software, with at most one shadow write in a batch

ruleset ram: RamId do
  rule "shadow write"
    !engine.pushing & engine.issued < COMMITS & !engine.wrote & queues_have_room()
  ==>
  var
    op: Op;
  begin
    undefine op;
    op.kind := Shadow;
    op.ram := ram;
    op.seq := engine.pushed[ram];
    engine.pushed[ram] := engine.pushed[ram] + 1;
    engine.wrote := true;
    push_op(op);
  end;
end;

-- Commit shapes: one write to either RAM, or one to each in stage order
ruleset first: RamId; size: WaveSize; abort: boolean do
  rule "commit"
    !engine.pushing & engine.issued < COMMITS & queues_have_room()
    & (abort -> size = 1 & first = 0)
    & (size = 2 -> first = 0)
    -- a completion record place is kept for every commit in flight
    & engine.issued - engine.recorded + software.held < COMPLETION_DEPTH
  ==>
  var
    op: Op;
    epoch: Epoch;
  begin
    epoch := engine.issued + 1;
    undefine op;
    op.tag := epoch;
    op.index := 0;
    op.size := size;
    for ram: RamId do
      engine.written[epoch][ram] := false;
    endfor;
    software.aborted[epoch] := abort;
    if abort then
      op.kind := Empty;
      engine.outcome[epoch] := Aborted;
    else
      op.kind := InPlace;
      op.ram := first;
      op.seq := engine.pushed[first];
      engine.pushed[first] := engine.pushed[first] + 1;
      engine.written[epoch][first] := true;
      engine.outcome[epoch] := Applied;
    endif;
    push_op(op);
    if size = 1 then
      engine.issued := epoch;
      engine.wrote := false;
    else
      engine.pushing := true;
      engine.size := size;
      engine.next := 1;
    endif;
  end;
end;

rule "commit second write"
  engine.pushing & queues_have_room()
==>
var
  op: Op;
  epoch: Epoch;
begin
  epoch := engine.issued + 1;
  undefine op;
  op.kind := InPlace;
  op.ram := 1;
  op.tag := epoch;
  op.index := engine.next;
  op.size := engine.size;
  op.seq := engine.pushed[1];
  engine.pushed[1] := engine.pushed[1] + 1;
  engine.written[epoch][1] := true;
  push_op(op);
  engine.issued := epoch;
  engine.pushing := false;
  undefine engine.size;
  undefine engine.next;
  engine.wrote := false;
end;

rule "software reads a completion record"
  software.held > 0
==>
var
  completion: Completion;
begin
  completion := software.completions[0];
  if completion.epoch != software.received + 1 | completion.epoch > engine.issued then
    error "completion for a commit not in flight";
  endif;
  assert (completion.status = Aborted) = software.aborted[completion.epoch]
    "completion with the wrong outcome";
  assert forall lane: LaneId do forall i: SlotIndex do
           i < lanes[lane].marked & lanes[lane].marks[i].kind = KeyMark
           -> lanes[lane].marks[i].epoch >= completion.epoch
         endforall endforall
    "completion while a key of an older epoch still reads";
  software.received := completion.epoch;
  for i: CompletionIndex do
    if i < COMPLETION_DEPTH - 1 then
      software.completions[i] := software.completions[i + 1];
    endif;
  endfor;
  undefine software.completions[COMPLETION_DEPTH - 1];
  software.held := software.held - 1;
end;

-- Update engine: completion records

ruleset lane_id: LaneId do
  rule "engine takes wave passed"
    lanes[lane_id].passed_count > 0
  ==>
  var
    epoch: Epoch;
  begin
    epoch := lanes[lane_id].passed_out[0];
    if epoch != engine.passed[lane_id] + 1 | epoch > engine.issued then
      error "wave passed for a commit not in flight";
    endif;
    engine.passed[lane_id] := epoch;
    for i: PassedIndex do
      if i < lanes[lane_id].passed_count - 1 then
        lanes[lane_id].passed_out[i] := lanes[lane_id].passed_out[i + 1];
      endif;
    endfor;
    undefine lanes[lane_id].passed_out[PASSED_DEPTH - 1];
    lanes[lane_id].passed_count := lanes[lane_id].passed_count - 1;
  end;
end;

rule "engine pushes a completion record"
  forall lane: LaneId do engine.passed[lane] > engine.recorded endforall
==>
begin
  if software.held = COMPLETION_DEPTH then
    error "completion record overflow";
  endif;
  engine.recorded := engine.recorded + 1;
  software.completions[software.held].epoch := engine.recorded;
  software.completions[software.held].status := engine.outcome[engine.recorded];
  software.held := software.held + 1;
end;

-- Lane: dispatcher and wave buffer

ruleset lane_id: LaneId do
  rule "dispatch"
    can_dispatch(lanes[lane_id])
  ==>
  var
    head: Op;
  begin
    alias lane: lanes[lane_id] do
      head := lane.queue[0];
      if head.kind = Shadow then
        lane.pending[head.ram] := head;
        pop_queue(lane);
      elsif head.index = 0 then
        if lane.buffer != BufferEmpty then
          error "commit loaded into a busy wave buffer";
        endif;
        lane.entry[0] := head;
        lane.size := head.size;
        lane.loaded := 1;
        lane.done := 0;
        lane.buffer := BufferLoading;
        pop_queue(lane);
      else
        if lane.buffer != BufferLoading | head.index != lane.loaded then
          error "wave write without its commit";
        endif;
        lane.entry[head.index] := head;
        lane.loaded := lane.loaded + 1;
        pop_queue(lane);
      endif;

      if lane.buffer = BufferLoading & lane.loaded = lane.size then
        lane.buffer := BufferFull;
        if lane.ready_sent then
          error "wave ready while the last one is unread";
        endif;
        lane.ready_sent := true;
        lane.ready_epoch := lane.entry[0].tag;
        lane.ready_size := lane.size;
      endif;
    endalias;
  end;

  ruleset ram: RamId do
    rule "free cycle"
      holds(lanes[lane_id].pending[ram]) & !held(lanes[lane_id], ram)
    ==>
    begin
      perform(lanes[lane_id], lanes[lane_id].pending[ram]);
      undefine lanes[lane_id].pending[ram];
    end;
  end;

  -- Lane controller

  rule "controller takes wave ready"
    lanes[lane_id].ready_sent
  ==>
  begin
    alias lane: lanes[lane_id] do
      if lane.control != ControlIdle then
        error "wave ready while a wave is in hand";
      endif;
      lane.control := ControlReady;
      lane.wave_epoch := lane.ready_epoch;
      lane.wave_size := lane.ready_size;
      lane.issued := 0;
      lane.ready_sent := false;
      undefine lane.ready_epoch;
      undefine lane.ready_size;
    endalias;
  end;

  -- one key per lane and epoch is enough to see the epoch's contents
  rule "controller issues a key"
    !lanes[lane_id].key_sent & lanes[lane_id].control != ControlIssuing
    & lanes[lane_id].marked < SLOT_DEPTH
  ==>
  begin
    alias lane: lanes[lane_id] do
      lane.key_sent := true;
      lane.marks[lane.marked].kind := KeyMark;
      lane.marks[lane.marked].epoch := lane.epoch;
      lane.marked := lane.marked + 1;
    endalias;
  end;

  rule "controller issues a wave slot"
    lanes[lane_id].control != ControlIdle & lanes[lane_id].marked < SLOT_DEPTH
  ==>
  begin
    alias lane: lanes[lane_id] do
      lane.control := ControlIssuing;
      lane.marks[lane.marked].kind := SlotMark;
      lane.marks[lane.marked].epoch := lane.wave_epoch;
      lane.marks[lane.marked].index := lane.issued;
      lane.marked := lane.marked + 1;
      lane.issued := lane.issued + 1;
      if lane.issued = lane.wave_size then
        assert lane.wave_epoch = lane.epoch + 1 "waves out of order";
        lane.epoch := lane.wave_epoch;
        lane.key_sent := false;
        lane.control := ControlIdle;
        undefine lane.wave_epoch;
        undefine lane.wave_size;
        undefine lane.issued;
      endif;
    endalias;
  end;

  -- Table memory at the mark's stage

  rule "table memory takes a mark"
    lanes[lane_id].marked > 0
  ==>
  var
    mark: Mark;
    op: Op;
  begin
    alias lane: lanes[lane_id] do
      mark := lane.marks[0];
      if mark.kind = KeyMark then
        for ram: RamId do
          assert lane.word_tag[ram] = expected_tag(mark.epoch, ram) "key reads a word of another epoch";
        endfor;
      else
        if lane.buffer != BufferFull then
          error "wave slot with an empty wave buffer";
        endif;
        op := lane.entry[lane.done];
        if op.tag != mark.epoch | op.index != mark.index then
          error "wave slot for another write";
        endif;
        if op.kind = InPlace then
          perform(lane, op);
        endif;
        lane.done := lane.done + 1;
        if lane.done = lane.size then
          send_passed(lane, op.tag);
          lane.buffer := BufferEmpty;
          undefine lane.entry;
          undefine lane.size;
          undefine lane.loaded;
          undefine lane.done;
        endif;
      endif;
      for i: SlotIndex do
        if i < SLOT_DEPTH - 1 then
          lane.marks[i] := lane.marks[i + 1];
        endif;
      endfor;
      undefine lane.marks[SLOT_DEPTH - 1];
      lane.marked := lane.marked - 1;
    endalias;
  end;
end;

procedure reset_all();
begin
  undefine lanes;
  undefine engine;
  undefine software;
  for lane: LaneId do
    lanes[lane].queued := 0;
    for ram: RamId do
      lanes[lane].performed[ram] := 0;
      lanes[lane].word_tag[ram] := 0;
    endfor;
    lanes[lane].buffer := BufferEmpty;
    lanes[lane].ready_sent := false;
    lanes[lane].control := ControlIdle;
    lanes[lane].epoch := 0;
    lanes[lane].key_sent := false;
    lanes[lane].marked := 0;
    lanes[lane].passed_count := 0;
    engine.passed[lane] := 0;
  endfor;
  engine.issued := 0;
  engine.pushing := false;
  engine.wrote := false;
  for ram: RamId do
    engine.pushed[ram] := 0;
  endfor;
  engine.recorded := 0;
  software.held := 0;
  software.received := 0;
end;

startstate "reset"
begin
  reset_all();
end;

invariant "drained lane performed every operation"
  forall lane: LaneId do
    lanes[lane].queued = 0 & lanes[lane].buffer = BufferEmpty
    & !holds(lanes[lane].pending[0]) & !holds(lanes[lane].pending[1])
    -> lanes[lane].performed[0] = engine.pushed[0] & lanes[lane].performed[1] = engine.pushed[1]
  endforall;

-- The run starts over once every commit is reported, so any other stuck state is a deadlock
rule "start over"
  finished()
==>
begin
  reset_all();
end;
