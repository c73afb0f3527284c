-- Trigger FIFO, quadrant engines and event builder as message passing.
-- Two entries, two engines, event FIFOs of two words, four triggers, L1ID modulo 8.
-- FREE_ON_ENGINES selects the freeing rule for trigger FIFO entries: false frees an entry when the
-- builder has sent its frames; true also waits for every engine to have passed it.

const
  DEPTH: 2;
  ENGINES: 2;
  EVENT_DEPTH: 2;
  TRIGGERS: 4;
  L1ID_MODULUS: 8;
  EC0_LIMIT: 2;
  LINK_RESET_LIMIT: 1;
  EXPIRY_LIMIT: 1;
  FREE_ON_ENGINES: true;

type
  pointer_t: 0..2*DEPTH-1;
  slot_t: 0..DEPTH-1;
  engine_t: 0..ENGINES-1;
  l1id_t: 0..L1ID_MODULUS-1;
  count_t: 0..TRIGGERS;
  kind_t: enum {KIND_TRIGGER, KIND_RECORD};
  entry_t: record
    kind: kind_t;
    l1id: l1id_t;
    count: count_t;
    count_ec0: count_t;
    ec0_overflow: boolean;
    expired: boolean;
    sequence: 0..TRIGGERS-1;   -- ghost: order in which entries were written
  end;
  word_kind_t: enum {HIT, MARKER};
  word_t: record
    kind: word_kind_t;
    slot: slot_t;
    expired: boolean;
  end;
  queue_index_t: 0..EVENT_DEPTH-1;
  queue_count_t: 0..EVENT_DEPTH;
  engine_state_t: enum {ENGINE_IDLE, ENGINE_SEARCH};
  builder_state_t: enum {BUILDER_IDLE, BUILDER_QUADRANT, BUILDER_RECORD, BUILDER_DRAIN};

var
  -- trigger FIFO
  fifo: array[slot_t] of entry_t;
  write_pointer: pointer_t;
  builder_pointer: pointer_t;
  engine_pointer: array[engine_t] of pointer_t;

  -- overflow record waiting for an entry
  record_active: boolean;
  record_first: l1id_t;
  record_count: count_t;
  record_count_ec0: count_t;
  record_ec0_seen: boolean;
  record_ec0_overflow: boolean;

  -- engines and event FIFOs
  engine_state: array[engine_t] of engine_state_t;
  engine_passed: array[engine_t] of 0..TRIGGERS;   -- ghost: entries this engine has passed
  engine_hits: array[engine_t] of 0..1;
  event_fifo: array[engine_t] of array[queue_index_t] of word_t;
  event_count: array[engine_t] of queue_count_t;

  -- builder
  builder_state: builder_state_t;
  builder_quadrant: engine_t;
  builder_frames_left: count_t;
  builder_after_ec0: boolean;
  builder_next_l1id: l1id_t;

  -- trigger source and checker
  next_l1id: l1id_t;
  issued: count_t;
  ec0_count: 0..EC0_LIMIT;
  link_reset_count: 0..LINK_RESET_LIMIT;
  expiry_count: 0..EXPIRY_LIMIT;
  issued_l1id: array[0..TRIGGERS-1] of l1id_t;
  framed: count_t;
  tolerate_numbering: boolean;
  written: 0..TRIGGERS;

-- HELPERS

function occupancy(): 0..2*DEPTH;
var oldest: pointer_t;
var distance: 0..2*DEPTH;
begin
  oldest := builder_pointer;
  if FREE_ON_ENGINES then
    for e: engine_t do
      if (write_pointer + 2*DEPTH - engine_pointer[e]) % (2*DEPTH) >
         (write_pointer + 2*DEPTH - oldest) % (2*DEPTH) then
        oldest := engine_pointer[e];
      end;
    end;
  end;
  distance := (write_pointer + 2*DEPTH - oldest) % (2*DEPTH);
  return distance;
end;

function quiet(): boolean;
var idle: boolean;
begin
  idle := !record_active & builder_state = BUILDER_IDLE & builder_pointer = write_pointer;
  for e: engine_t do
    if engine_pointer[e] != write_pointer | engine_state[e] != ENGINE_IDLE | event_count[e] != 0 then
      idle := false;
    end;
  end;
  return idle;
end;

function behind(p: pointer_t; q: pointer_t): boolean;
begin
  -- p is older than q, seen from the write pointer
  return (write_pointer + 2*DEPTH - p) % (2*DEPTH) > (write_pointer + 2*DEPTH - q) % (2*DEPTH);
end;

procedure advance(var p: pointer_t);
begin
  p := (p + 1) % (2*DEPTH);
end;

procedure push_word(e: engine_t; kind: word_kind_t; slot: slot_t; expired: boolean);
begin
  assert event_count[e] < EVENT_DEPTH "event FIFO written while full";
  event_fifo[e][event_count[e]].kind := kind;
  event_fifo[e][event_count[e]].slot := slot;
  event_fifo[e][event_count[e]].expired := expired;
  event_count[e] := event_count[e] + 1;
end;

procedure pop_word(e: engine_t);
begin
  for i: queue_index_t do
    if i + 1 < event_count[e] then
      event_fifo[e][i] := event_fifo[e][i + 1];
    end;
  end;
  event_count[e] := event_count[e] - 1;
  undefine event_fifo[e][event_count[e]];
end;

procedure idle_if_passed(p: pointer_t);
var needed: boolean;
begin
  -- an entry is idle once every reader that counts for freeing has passed it
  needed := !behind(p, builder_pointer);
  if FREE_ON_ENGINES then
    for e: engine_t do
      if !behind(p, engine_pointer[e]) then
        needed := true;
      end;
    end;
  end;
  if !needed then
    undefine fifo[p % DEPTH];
  end;
end;

procedure engine_moves(e: engine_t);
var passed: pointer_t;
begin
  assert fifo[engine_pointer[e] % DEPTH].sequence = engine_passed[e] "engine read a reused entry";
  engine_passed[e] := engine_passed[e] + 1;
  passed := engine_pointer[e];
  advance(engine_pointer[e]);
  idle_if_passed(passed);
end;

procedure builder_moves();
var passed: pointer_t;
begin
  passed := builder_pointer;
  advance(builder_pointer);
  idle_if_passed(passed);
end;

procedure frame_sent(l1id: l1id_t; flagged: boolean);
begin
  assert framed < issued "frame without a trigger";
  if !flagged & !tolerate_numbering then
    assert issued_l1id[framed] = l1id "frame out of L1ID order";
  end;
  framed := framed + 1;
end;

procedure place_entry(kind: kind_t; l1id: l1id_t; count: count_t; count_ec0: count_t;
                      ec0_overflow: boolean);
var slot: slot_t;
begin
  slot := write_pointer % DEPTH;
  fifo[slot].kind := kind;
  fifo[slot].l1id := l1id;
  fifo[slot].count := count;
  fifo[slot].count_ec0 := count_ec0;
  fifo[slot].ec0_overflow := ec0_overflow;
  fifo[slot].expired := false;
  fifo[slot].sequence := written;
  written := written + 1;
  advance(write_pointer);
end;

-- TRIGGER SOURCE

rule "trigger"
  issued < TRIGGERS
==>
begin
  issued_l1id[issued] := next_l1id;
  issued := issued + 1;
  if !record_active & occupancy() < DEPTH then
    place_entry(KIND_TRIGGER, next_l1id, 0, 0, false);
  elsif record_active then
    if record_ec0_seen then
      record_count_ec0 := record_count_ec0 + 1;
    else
      record_count := record_count + 1;
    end;
  else
    record_active := true;
    record_first := next_l1id;
    record_count := 1;
    record_count_ec0 := 0;
    record_ec0_seen := false;
    record_ec0_overflow := false;
  end;
  next_l1id := (next_l1id + 1) % L1ID_MODULUS;
end;

rule "ec0"
  ec0_count < EC0_LIMIT
==>
begin
  ec0_count := ec0_count + 1;
  next_l1id := 0;
  if record_active then
    if record_ec0_seen then
      record_ec0_overflow := true;
    else
      record_ec0_seen := true;
    end;
  end;
end;

rule "place record"
  record_active & occupancy() < DEPTH
==>
begin
  place_entry(KIND_RECORD, record_first, record_count, record_count_ec0, record_ec0_overflow);
  record_active := false;
  record_first := 0;
  record_count := 0;
  record_count_ec0 := 0;
  record_ec0_seen := false;
  record_ec0_overflow := false;
end;

-- EXPIRY SWEEP

ruleset s: slot_t do
  rule "expire"
    expiry_count < EXPIRY_LIMIT & !isundefined(fifo[s].kind) & fifo[s].kind = KIND_TRIGGER &
    !fifo[s].expired
  ==>
  begin
    fifo[s].expired := true;
    expiry_count := expiry_count + 1;
  end;
end;

-- QUADRANT ENGINES

ruleset e: engine_t do
  rule "engine skips record"
    engine_pointer[e] != write_pointer & engine_state[e] = ENGINE_IDLE &
    fifo[engine_pointer[e] % DEPTH].kind = KIND_RECORD
  ==>
  begin
    engine_moves(e);
  end;

  ruleset hits: 0..1 do
    rule "engine starts"
      engine_pointer[e] != write_pointer & engine_state[e] = ENGINE_IDLE &
      fifo[engine_pointer[e] % DEPTH].kind = KIND_TRIGGER & !fifo[engine_pointer[e] % DEPTH].expired
    ==>
    begin
      engine_state[e] := ENGINE_SEARCH;
      engine_hits[e] := hits;
    end;
  end;

  rule "engine passes expired entry"
    engine_pointer[e] != write_pointer & event_count[e] < EVENT_DEPTH &
    fifo[engine_pointer[e] % DEPTH].kind = KIND_TRIGGER & fifo[engine_pointer[e] % DEPTH].expired
  ==>
  begin
    push_word(e, MARKER, engine_pointer[e] % DEPTH, true);
    engine_state[e] := ENGINE_IDLE;
    engine_hits[e] := 0;
    engine_moves(e);
  end;

  rule "engine writes hit"
    engine_state[e] = ENGINE_SEARCH & engine_hits[e] > 0 & event_count[e] < EVENT_DEPTH &
    !fifo[engine_pointer[e] % DEPTH].expired
  ==>
  begin
    push_word(e, HIT, engine_pointer[e] % DEPTH, false);
    engine_hits[e] := engine_hits[e] - 1;
  end;

  rule "engine writes end marker"
    engine_state[e] = ENGINE_SEARCH & engine_hits[e] = 0 & event_count[e] < EVENT_DEPTH &
    !fifo[engine_pointer[e] % DEPTH].expired
  ==>
  begin
    push_word(e, MARKER, engine_pointer[e] % DEPTH, false);
    engine_state[e] := ENGINE_IDLE;
    engine_moves(e);
  end;
end;

-- EVENT BUILDER

rule "builder starts trigger frame"
  builder_state = BUILDER_IDLE & builder_pointer != write_pointer &
  fifo[builder_pointer % DEPTH].kind = KIND_TRIGGER
==>
begin
  builder_state := BUILDER_QUADRANT;
  builder_quadrant := 0;
end;

rule "builder starts record frames"
  builder_state = BUILDER_IDLE & builder_pointer != write_pointer &
  fifo[builder_pointer % DEPTH].kind = KIND_RECORD
==>
begin
  builder_state := BUILDER_RECORD;
  builder_frames_left := fifo[builder_pointer % DEPTH].count + fifo[builder_pointer % DEPTH].count_ec0;
  builder_after_ec0 := false;
  builder_next_l1id := fifo[builder_pointer % DEPTH].l1id;
end;

rule "builder sends record frame"
  builder_state = BUILDER_RECORD & builder_frames_left > 0
==>
var entry: entry_t;
begin
  entry := fifo[builder_pointer % DEPTH];
  if !builder_after_ec0 & builder_frames_left = entry.count_ec0 then
    builder_after_ec0 := true;
    builder_next_l1id := 0;
  end;
  frame_sent(builder_next_l1id, entry.ec0_overflow);
  if entry.ec0_overflow then
    tolerate_numbering := true;
  end;
  builder_next_l1id := (builder_next_l1id + 1) % L1ID_MODULUS;
  builder_frames_left := builder_frames_left - 1;
end;

rule "builder ends records"
  builder_state = BUILDER_RECORD & builder_frames_left = 0
==>
begin
  builder_moves();
  builder_state := BUILDER_IDLE;
  builder_frames_left := 0;
  builder_after_ec0 := false;
  builder_next_l1id := 0;
end;

rule "builder takes word"
  (builder_state = BUILDER_QUADRANT | builder_state = BUILDER_DRAIN) &
  event_count[builder_quadrant] > 0
==>
var word: word_t;
begin
  word := event_fifo[builder_quadrant][0];
  pop_word(builder_quadrant);
  assert word.slot = builder_pointer % DEPTH "end marker or hit of another trigger";
  if word.kind = MARKER then
    if builder_quadrant = ENGINES - 1 then
      frame_sent(fifo[builder_pointer % DEPTH].l1id, builder_state = BUILDER_DRAIN);
      builder_moves();
      builder_state := BUILDER_IDLE;
      builder_quadrant := 0;
    else
      builder_quadrant := builder_quadrant + 1;
    end;
  end;
end;

rule "link reset in mid-frame"
  builder_state = BUILDER_QUADRANT & link_reset_count < LINK_RESET_LIMIT
==>
begin
  -- the rest of the event is drained, then resent as a flagged header and trailer
  link_reset_count := link_reset_count + 1;
  builder_state := BUILDER_DRAIN;
end;

rule "link reset between frames"
  builder_state = BUILDER_IDLE & link_reset_count < LINK_RESET_LIMIT
==>
begin
  link_reset_count := link_reset_count + 1;
end;

-- the run ends only with every trigger framed and every reader past every entry
rule "all triggers framed"
  issued = TRIGGERS & framed = TRIGGERS & quiet()
==>
begin
end;

-- START STATE

startstate "reset"
begin
  undefine fifo;
  write_pointer := 0;
  builder_pointer := 0;
  for e: engine_t do
    engine_pointer[e] := 0;
    engine_state[e] := ENGINE_IDLE;
    engine_hits[e] := 0;
    engine_passed[e] := 0;
    event_count[e] := 0;
    undefine event_fifo[e];
  end;
  record_active := false;
  record_first := 0;
  record_count := 0;
  record_count_ec0 := 0;
  record_ec0_seen := false;
  record_ec0_overflow := false;
  builder_state := BUILDER_IDLE;
  builder_quadrant := 0;
  builder_frames_left := 0;
  builder_after_ec0 := false;
  builder_next_l1id := 0;
  next_l1id := 0;
  issued := 0;
  ec0_count := 0;
  link_reset_count := 0;
  expiry_count := 0;
  undefine issued_l1id;
  framed := 0;
  tolerate_numbering := false;
  written := 0;
end;

-- INVARIANTS

invariant "occupancy within the FIFO"
  occupancy() <= DEPTH;

invariant "every trigger framed once at the end"
  !(issued = TRIGGERS & !record_active & write_pointer = builder_pointer) | framed = TRIGGERS;
