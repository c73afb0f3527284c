-- Ring write, index, retirement, holds and one quadrant engine, cycle by cycle.
-- Ring of four entries in two banks, pointers modulo 16, tags modulo 8, D = 1, L = 0, window 0/0, latency 3,
-- retention R = 6, expiry at age 7, one drop range, trigger queue of two and an overflow record.
-- Each cycle is one rule; the choices are whether a hit is written and whether an L1A arrives.

const
  RING: 4;
  POINTER_MODULUS: 16;   -- two writes per crossing over eight crossings
  TAGS: 8;
  DELAY: 1;
  LATENCY: 3;
  RETENTION: 6;        -- LATENCY + before + after + L + DELAY + 2
  EXPIRY: 7;
  QUEUE: 2;
  CLOSE_AGE: 2;        -- after + DELAY + L + 1
  DEADLINE: 16;        -- cycles from the window's close to the marker
  CLAMP_EMPTY_FIX: true;   -- an empty range that lost nothing is not expired
  LOOKUP_FIRST: true;      -- lookups win the index slot unless retirement has waited three crossings

type
  pointer_t: 0..POINTER_MODULUS-1;
  tag_t: 0..TAGS-1;
  cell_t: 0..RING-1;
  count_t: 0..RING;
  owner_t: enum {NOBODY, RETIREMENT, LOOKUP_START, LOOKUP_END};
  engine_state_t: enum {ENGINE_IDLE, ENGINE_LOOKUP_START, ENGINE_LOOKUP_END, ENGINE_WAIT_END,
                        ENGINE_COMPARE, ENGINE_READ, ENGINE_DRAIN};
  response_t: record
    owner: owner_t;
    pointer: pointer_t;
    crossing: tag_t;
  end;
  trigger_t: record
    overflow: boolean;   -- an overflow record, skipped by the engine
    tag: tag_t;
    expired: boolean;
    waited: 0..DEADLINE;   -- ghost: cycles since the window closed
  end;

var
  phase: 0..1;
  tag: tag_t;

  -- ring
  write_pointer: pointer_t;
  retire_pointer: pointer_t;
  retire_crossing: tag_t;
  cell: array[cell_t] of tag_t;         -- ghost: crossing of the stored hit
  stored: array[tag_t] of count_t;      -- ghost: hits of each crossing in the ring
  index: array[tag_t] of pointer_t;
  retire_wait: 0..3;

  -- drop range
  drop_valid: boolean;
  drop_first: tag_t;
  drop_last: tag_t;

  -- index read pipeline: the macro read, then the output register
  slot_read: response_t;
  slot_response: response_t;

  -- trigger queue and engine
  queue: array[0..QUEUE-1] of trigger_t;
  queue_count: 0..QUEUE;
  record_waiting: boolean;
  engine_state: engine_state_t;
  start: pointer_t;
  finish: pointer_t;
  next_read: pointer_t;
  expired: boolean;
  found: count_t;
  read_stage: array[0..1] of boolean;   -- ring read pipeline, valid per stage
  read_tag: array[0..1] of tag_t;

-- HELPERS

function behind(p: pointer_t): 0..POINTER_MODULUS-1;
begin
  return (write_pointer + POINTER_MODULUS - p) % POINTER_MODULUS;
end;

function age(t: tag_t): tag_t;
begin
  return (tag + TAGS - t) % TAGS;
end;

function covered(t: tag_t): boolean;
begin
  return drop_valid & (t + TAGS - drop_first) % TAGS <= (drop_last + TAGS - drop_first) % TAGS;
end;

function needs_data(q: 0..QUEUE-1): boolean;
begin
  return q < queue_count & !queue[q].overflow & !queue[q].expired;
end;

function retire_target(): tag_t;
var target: tag_t;
var held: boolean;
begin
  target := (tag + TAGS - RETENTION) % TAGS;

  -- hold of the oldest pending trigger, from its acceptance on
  held := false;
  for q: 0..QUEUE-1 do
    if needs_data(q) & !held then
      held := true;
      if age((queue[q].tag + DELAY) % TAGS) > age(target) then
        target := (queue[q].tag + DELAY) % TAGS;
      end;
    end;
  end;
  return target;
end;

function overdue(): boolean;
var late: boolean;
begin
  late := false;
  for q: 0..QUEUE-1 do
    if q < queue_count then
      if !queue[q].overflow & queue[q].waited = DEADLINE then
        late := true;
      end;
    end;
  end;
  return late;
end;

procedure pop_trigger();
begin
  if queue_count = 2 then
    queue[0] := queue[1];
  end;
  queue_count := queue_count - 1;
  undefine queue[queue_count];
  engine_state := ENGINE_IDLE;
  undefine start;
  undefine finish;
  undefine next_read;
  expired := false;
  found := 0;
end;

procedure finish_search();
var t: tag_t;
begin
  t := queue[0].tag;
  if !expired & !queue[0].expired & !covered(t) then
    assert found = stored[t] "stored hit missing from its frame, unflagged";
  end;
  if !expired & !queue[0].expired then
    assert found <= stored[t] "hit framed twice";
  end;
  if expired & !queue[0].expired then
    assert found < stored[t] "expired flag on a frame that lost nothing";
  end;
  pop_trigger();
end;

-- ONE CYCLE

-- No cycle starts once a queued trigger has waited DEADLINE cycles since its window closed, so a
-- marker that comes too late leaves a state with no rule enabled, which the checker reports as a
-- deadlock.
ruleset hit: 0..1; l1a: 0..1 do
  rule "cycle"
    (l1a = 0 | phase = 0) & !overdue()
  ==>
  var granted: owner_t;
  var written_bank: 0..2;
  var t: tag_t;
  var moved: pointer_t;
  begin
    -- returning ring reads
    if read_stage[1] then
      if read_tag[1] = queue[0].tag then
        found := found + 1;
      end;
    end;
    read_stage[1] := read_stage[0];
    if read_stage[0] then
      read_tag[1] := read_tag[0];
    else
      undefine read_tag[1];
    end;
    read_stage[0] := false;
    undefine read_tag[0];

    -- index response reaches its owner
    if !isundefined(slot_response.owner) then
      if slot_response.owner = RETIREMENT then
        moved := slot_response.pointer;
        if behind(moved) < behind(retire_pointer) then
          retire_pointer := moved;
        end;
        retire_crossing := slot_response.crossing;
      elsif slot_response.owner = LOOKUP_START then
        start := slot_response.pointer;
      else
        finish := slot_response.pointer;
        engine_state := ENGINE_COMPARE;
      end;
    end;
    if isundefined(slot_read.owner) then
      undefine slot_response;
    else
      slot_response := slot_read;
    end;
    undefine slot_read;

    -- index entry of a new crossing takes the pointer before this cycle's write
    if phase = 0 then
      index[tag] := write_pointer;
    end;

    -- write side: a hit of crossing tag - D
    written_bank := 2;
    if hit = 1 then
      t := (tag + TAGS - DELAY) % TAGS;
      if behind(retire_pointer) < RING then
        cell[write_pointer % RING] := t;
        stored[t] := stored[t] + 1;
        written_bank := write_pointer % 2;
        write_pointer := (write_pointer + 1) % POINTER_MODULUS;
      else
        if drop_valid then
          drop_last := t;
        else
          drop_valid := true;
          drop_first := t;
          drop_last := t;
        end;
      end;
    end;

    -- engine
    if engine_state = ENGINE_IDLE & queue_count > 0 then
      if queue[0].overflow then
        pop_trigger();
      elsif queue[0].expired then
        expired := true;
        finish_search();
      else
        engine_state := ENGINE_LOOKUP_START;
      end;
    elsif engine_state = ENGINE_COMPARE then
      if behind(finish) >= behind(retire_pointer) & start != finish then
        expired := true;
        engine_state := ENGINE_DRAIN;
      elsif start = finish & (CLAMP_EMPTY_FIX | behind(start) < behind(retire_pointer)) then
        engine_state := ENGINE_DRAIN;
      elsif behind(finish) >= behind(retire_pointer) then
        expired := true;
        engine_state := ENGINE_DRAIN;
      else
        if behind(start) > behind(retire_pointer) then
          start := retire_pointer;
          expired := true;
        end;
        next_read := start;
        engine_state := ENGINE_READ;
      end;
    elsif engine_state = ENGINE_READ then
      if queue[0].expired then
        expired := true;
        engine_state := ENGINE_DRAIN;
      elsif next_read = finish then
        engine_state := ENGINE_DRAIN;
      elsif written_bank != next_read % 2 then
        assert behind(next_read) <= behind(retire_pointer) & next_read != write_pointer
          "read outside the live ring";
        read_stage[0] := true;
        read_tag[0] := cell[next_read % RING];
        next_read := (next_read + 1) % POINTER_MODULUS;
      end;
    elsif engine_state = ENGINE_DRAIN & !read_stage[0] & !read_stage[1] then
      finish_search();
    end;

    -- index slot: phase 1 reads
    if phase = 1 then
      granted := NOBODY;
      if retire_wait = 3 | !LOOKUP_FIRST then
        granted := RETIREMENT;
      elsif engine_state = ENGINE_LOOKUP_START & age(queue[0].tag) >= DELAY + 1 then
        granted := LOOKUP_START;
      elsif engine_state = ENGINE_LOOKUP_END then
        granted := LOOKUP_END;
      else
        granted := RETIREMENT;
      end;
      if granted = RETIREMENT then
        retire_wait := 0;
        slot_read.owner := RETIREMENT;
        slot_read.crossing := retire_target();
        slot_read.pointer := index[retire_target()];
      else
        retire_wait := retire_wait + 1;
        if granted = LOOKUP_START then
          slot_read.owner := LOOKUP_START;
          slot_read.crossing := (queue[0].tag + DELAY) % TAGS;
          slot_read.pointer := index[(queue[0].tag + DELAY) % TAGS];
          engine_state := ENGINE_LOOKUP_END;
        elsif granted = LOOKUP_END then
          slot_read.owner := LOOKUP_END;
          slot_read.crossing := (queue[0].tag + DELAY + 1) % TAGS;
          slot_read.pointer := index[(queue[0].tag + DELAY + 1) % TAGS];
          engine_state := ENGINE_WAIT_END;
        end;
      end;
    end;

    -- crossing boundary
    if phase = 1 then
      phase := 0;
      tag := (tag + 1) % TAGS;

      -- the new crossing reuses its tag
      stored[tag] := 0;

      -- expiry sweep
      for q: 0..QUEUE-1 do
        if q < queue_count then
          if !queue[q].overflow then
            if age(queue[q].tag) >= EXPIRY then
              queue[q].expired := true;
            end;
          end;
        end;
      end;

      -- drop range leaves once older than the retire crossing less D
      if drop_valid then
        if age(drop_last) > age((retire_crossing + TAGS - DELAY) % TAGS) then
          drop_valid := false;
          undefine drop_first;
          undefine drop_last;
        elsif age(drop_first) > age((retire_crossing + TAGS - DELAY) % TAGS) then
          drop_first := (retire_crossing + TAGS - DELAY) % TAGS;
        end;
      end;
    else
      phase := 1;
    end;

    -- deadline count of the queued triggers
    for q: 0..QUEUE-1 do
      if q < queue_count then
        if !queue[q].overflow then
          queue[q].waited := queue[q].waited + 1;
        end;
      end;
    end;

    -- overflow record takes the first free place, and an L1A in that cycle joins it
    if record_waiting & queue_count < QUEUE then
      queue[queue_count].overflow := true;
      queue_count := queue_count + 1;
      record_waiting := false;
    elsif l1a = 1 & queue_count < QUEUE then
      queue[queue_count].overflow := false;
      queue[queue_count].tag := (tag + TAGS - LATENCY) % TAGS;
      queue[queue_count].expired := false;
      queue[queue_count].waited := 2 * (LATENCY - CLOSE_AGE) + 1;
      queue_count := queue_count + 1;
    elsif l1a = 1 then
      record_waiting := true;
    end;

    -- idle ring cells hold nothing
    for c: cell_t do
      if (write_pointer + POINTER_MODULUS - retire_pointer) % POINTER_MODULUS <= (c + RING - retire_pointer % RING) % RING then
        undefine cell[c];
      end;
    end;
  end;
end;

-- START STATE

startstate "long idle after reset"
begin
  phase := 0;
  tag := 0;
  write_pointer := 0;
  retire_pointer := 0;
  retire_crossing := 0;
  undefine cell;
  for t: tag_t do
    stored[t] := 0;
    index[t] := 0;
  end;
  retire_wait := 0;
  drop_valid := false;
  undefine drop_first;
  undefine drop_last;
  undefine slot_read;
  undefine slot_response;
  undefine queue;
  queue_count := 0;
  record_waiting := false;
  engine_state := ENGINE_IDLE;
  undefine start;
  undefine finish;
  undefine next_read;
  expired := false;
  found := 0;
  read_stage[0] := false;
  read_stage[1] := false;
  undefine read_tag;
end;

-- INVARIANTS

invariant "ring never over-full"
  behind(retire_pointer) <= RING;

invariant "drop range shorter than the tag space"
  !drop_valid | age(drop_first) >= age(drop_last);

invariant "retirement passed a pending trigger's first crossing"
  forall q: 0..QUEUE-1 do
    !needs_data(q) | behind(retire_pointer) >= behind(index[(queue[q].tag + DELAY) % TAGS])
  end;
