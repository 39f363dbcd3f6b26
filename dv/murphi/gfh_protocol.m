-- Guadalupe-FH message protocol

const
  SEQUENCE_LAST: 4;
  FRAME_MESSAGES: 2;
  GAP_ENTRIES: 2;
  REQUESTS: 2;
  BURST: 2;
  ATTEMPTS: 1;
  HOLD_WINDOW: 3;
  HOLD_CELLS: 4;
  LIVE_CELLS: 2;
  MESSAGE_CELLS: 2;
  SPILL_THRESHOLD: 1;
  FAILED_FRAMES: 1;
  LINE_DEPTH: 2;
  SPILL_DEPTH: SEQUENCE_LAST + FRAME_MESSAGES;
  FAR: SEQUENCE_LAST + 2;
  SEQUENCE_TOP: FAR + FRAME_MESSAGES;

type
  sequence_t: 0..SEQUENCE_TOP;
  payload_t: 1..SEQUENCE_LAST;
  line_t: 0..1;
  depth_t: 0..LINE_DEPTH;
  slot_t: 0..LINE_DEPTH - 1;
  spill_depth_t: 0..SPILL_DEPTH;
  spill_slot_t: 0..SPILL_DEPTH - 1;
  gap_index_t: 0..GAP_ENTRIES - 1;
  request_index_t: 0..REQUESTS - 1;
  attempt_t: 0..ATTEMPTS;
  size_t: 1..FRAME_MESSAGES;

  -- what a line does with one frame
  fate_t: enum { SENT_GOOD, SENT_BAD, SENT_LOST, SENT_FAR, SENT_NEAR };
  plain_fate_t: enum { PLAIN_GOOD, PLAIN_BAD, PLAIN_LOST };
  claim_t: enum { CLAIM_NONE, CLAIM_NEW, CLAIM_AHEAD, CLAIM_FILL };
  mode_t: enum { MODE_JOIN, MODE_CUT_THROUGH, MODE_HOLDING, MODE_SPILLING };
  route_t: enum { ROUTE_OUTPUT, ROUTE_HOLD, ROUTE_SPILL, ROUTE_REFUSED };

  -- line buffer entry, whose payload is the true sequence and frame the first sequence of its datagram
  entry_t: record
    heartbeat: boolean;
    sequence: sequence_t;
    payload: payload_t;
    frame: payload_t;
    good: boolean;
  end;

  -- passing is set once the frame at the head has passed its checks
  line_buffer_t: record
    count: depth_t;
    entry: array[slot_t] of entry_t;
    claimed: boolean;
    passing: boolean;
  end;

  gap_t: record
    valid: boolean;
    first: sequence_t;
    last: sequence_t;
  end;

  cell_t: record
    valid: boolean;
    payload: payload_t;
    speculative: boolean;
  end;

  spilled_t: record
    sequence: sequence_t;
    payload: payload_t;
    speculative: boolean;
  end;

  request_t: record
    valid: boolean;
    first: sequence_t;
    last: sequence_t;
    cursor: sequence_t;
    attempts: attempt_t;
  end;

  open_t: record
    valid: boolean;
    line: line_t;
    frame: payload_t;
    good: boolean;
    head: sequence_t;
    low: sequence_t;
  end;

  watch_t: record
    next: sequence_t;
    open: boolean;
    line: line_t;
    frame: payload_t;
    first: sequence_t;
    data: boolean;
  end;

var
  -- publisher and lines
  published: 1..SEQUENCE_LAST + 1;
  failures: 0..FAILED_FRAMES;
  line: array[line_t] of line_buffer_t;

  -- sequence state
  mode: mode_t;
  next: sequence_t;
  head: sequence_t;
  gap: array[gap_index_t] of gap_t;
  lost: array[sequence_t] of boolean;

  -- stores
  hold: array[sequence_t] of cell_t;
  spill_count: spill_depth_t;
  spill: array[spill_slot_t] of spilled_t;

  -- open speculative frame
  open: open_t;
  claim: array[sequence_t] of claim_t;
  output_open: boolean;
  output_first: sequence_t;

  -- recovery
  request: array[request_index_t] of request_t;

  -- output checker
  watch: watch_t;

  -- sequences a full table merged into an entry while stored, which may be stored twice
  extra: array[sequence_t] of boolean;

-- Queries

function listed(s: sequence_t): boolean;
begin
  for g: gap_index_t do
    if gap[g].valid & gap[g].first <= s & s <= gap[g].last then
      return true;
    end;
  end;
  return false;
end;

function held(s: sequence_t): boolean;
begin
  return hold[s].valid;
end;

function spilled(s: sequence_t): boolean;
begin
  for i: spill_slot_t do
    if i < spill_count & spill[i].sequence = s then
      return true;
    end;
  end;
  return false;
end;

function waiting(s: sequence_t): boolean;
begin
  for l: line_t do
    if line[l].claimed & line[l].entry[0].sequence = s then
      return true;
    end;
  end;
  return false;
end;

function places(s: sequence_t): 0..4;
var
  count: 0..4;
begin
  count := 0;
  if listed(s) then count := count + 1; end;
  if held(s) then count := count + 1; end;
  if spilled(s) then count := count + 1; end;
  if waiting(s) then count := count + 1; end;
  return count;
end;

function gap_free(): boolean;
begin
  for g: gap_index_t do
    if !gap[g].valid then
      return true;
    end;
  end;
  return false;
end;

function gap_empty(): boolean;
begin
  for g: gap_index_t do
    if gap[g].valid then
      return false;
    end;
  end;
  return true;
end;

function used_cells(): 0..SEQUENCE_TOP * MESSAGE_CELLS + MESSAGE_CELLS;
var
  cells: 0..SEQUENCE_TOP * MESSAGE_CELLS + MESSAGE_CELLS;
begin
  cells := 0;
  for s: sequence_t do
    if hold[s].valid then
      cells := cells + MESSAGE_CELLS;
    end;
  end;
  return cells;
end;

function hold_empty(): boolean;
begin
  for s: sequence_t do
    if hold[s].valid then
      return false;
    end;
  end;
  return true;
end;

-- Live messages may not take the cells kept for replay.
function hold_fits(s: sequence_t; live: boolean): boolean;
begin
  if s < next | s >= next + HOLD_WINDOW then
    return false;
  end;
  if hold[s].valid then
    return true;
  end;
  if live then
    return used_cells() + MESSAGE_CELLS <= LIVE_CELLS;
  end;
  return used_cells() + MESSAGE_CELLS <= HOLD_CELLS;
end;

function hold_refusing(): boolean;
begin
  return used_cells() + MESSAGE_CELLS > HOLD_CELLS;
end;

function requested(s: sequence_t): boolean;
begin
  for r: request_index_t do
    if request[r].valid & request[r].first <= s & s <= request[r].last then
      return true;
    end;
  end;
  return false;
end;

function reserved(): 0..REQUESTS * BURST;
var
  count: 0..REQUESTS * BURST;
begin
  count := 0;
  for r: request_index_t do
    if request[r].valid & request[r].cursor <= request[r].last then
      count := count + request[r].last - request[r].cursor + 1;
    end;
  end;
  return count;
end;

-- A request at next needs no cell, since its first message goes to the output.
function admitted(first: sequence_t; count: 0..BURST): boolean;
begin
  if first = next then
    return true;
  end;
  return HOLD_CELLS - used_cells() >= reserved() + count;
end;

-- A gap that the open frame listed is not requested until the frame resolves.
function candidate(s: sequence_t): boolean;
begin
  if open.valid then
    if s >= open.head then
      return false;
    end;
  end;
  return s >= next & s < next + HOLD_WINDOW & s <= SEQUENCE_TOP
       & listed(s) & !lost[s] & !requested(s);
end;

function open_claim(l: line_t; e: entry_t): boolean;
begin
  return open.valid & open.line = l & open.frame = e.frame;
end;

-- Gap table

procedure gap_sort();
var
  swap: gap_t;
begin
  for pass: gap_index_t do
    for g := 0 to GAP_ENTRIES - 2 do
      if (!gap[g].valid & gap[g + 1].valid)
       | (gap[g].valid & gap[g + 1].valid & gap[g].first > gap[g + 1].first) then
        swap := gap[g];
        gap[g] := gap[g + 1];
        gap[g + 1] := swap;
      end;
    end;
  end;
end;

procedure gap_clear(g: gap_index_t);
begin
  gap[g].valid := false;
  undefine gap[g].first;
  undefine gap[g].last;
end;

procedure gap_insert(first: sequence_t; last: sequence_t);
var
  low: sequence_t;
  high: sequence_t;
  merged: boolean;
  best: gap_index_t;
  distance: sequence_t;
  best_distance: sequence_t;
begin
  low := first;
  high := last;
  merged := false;

  -- merge with every entry it touches
  for g: gap_index_t do
    if gap[g].valid & gap[g].first <= last + 1 & first <= gap[g].last + 1 then
      if gap[g].first < low then low := gap[g].first; end;
      if gap[g].last > high then high := gap[g].last; end;
      gap_clear(g);
      merged := true;
    end;
  end;

  if merged | gap_free() then
    -- place in the first free entry
    best := 0;
    for g: gap_index_t do
      if !gap[GAP_ENTRIES - 1 - g].valid then
        best := GAP_ENTRIES - 1 - g;
      end;
    end;
    gap[best].valid := true;
    gap[best].first := low;
    gap[best].last := high;
  else
    -- merge a full table with the nearest entry, ties to the lower one
    best_distance := SEQUENCE_TOP;
    best := 0;
    for g: gap_index_t do
      if gap[g].last < first then
        distance := first - gap[g].last;
      else
        distance := gap[g].first - last;
      end;
      if distance < best_distance then
        best_distance := distance;
        best := g;
      end;
    end;
    cover "full table merges with its nearest entry" true;

    -- the sequences bridged are stored or on their way, not missing
    for s: sequence_t do
      if s > gap[best].last & s < first then extra[s] := true; end;
      if s > last & s < gap[best].first then extra[s] := true; end;
    end;
    if first < gap[best].first then gap[best].first := first; end;
    if last > gap[best].last then gap[best].last := last; end;
  end;
  gap_sort();
end;

-- A fill inside an entry of a full table, at neither end, is refused.
function split_refused(s: sequence_t): boolean;
begin
  if gap_free() then
    return false;
  end;
  for g: gap_index_t do
    if gap[g].valid & gap[g].first < s & s < gap[g].last then
      return true;
    end;
  end;
  return false;
end;

procedure gap_fill(s: sequence_t);
var
  target: gap_index_t;
  tail: sequence_t;
begin
  for g: gap_index_t do
    if gap[g].valid & gap[g].first <= s & s <= gap[g].last then
      target := g;
    end;
  end;

  if gap[target].first = gap[target].last then
    gap_clear(target);
  elsif s = gap[target].first then
    gap[target].first := s + 1;
  elsif s = gap[target].last then
    gap[target].last := s - 1;
  else
    cover "fill splits an entry" true;
    tail := gap[target].last;
    gap[target].last := s - 1;
    gap_insert(s + 1, tail);
  end;

  if !listed(s) then
    lost[s] := false;
  end;
  gap_sort();
end;

procedure gap_trim_below(bound: sequence_t);
begin
  for g: gap_index_t do
    if gap[g].valid then
      if gap[g].last < bound then
        gap_clear(g);
      elsif gap[g].first < bound then
        gap[g].first := bound;
      end;
    end;
  end;
  for s: sequence_t do
    if s < bound then
      lost[s] := false;
    end;
  end;
  gap_sort();
end;

procedure gap_trim_above(bound: sequence_t);
begin
  for g: gap_index_t do
    if gap[g].valid then
      if gap[g].first >= bound then
        gap_clear(g);
      elsif gap[g].last >= bound then
        gap[g].last := bound - 1;
      end;
    end;
  end;
  for s: sequence_t do
    if s >= bound then
      lost[s] := false;
      extra[s] := false;
    end;
  end;
  gap_sort();
end;

-- Output checker

procedure watch_close();
begin
  watch.open := false;
  undefine watch.line;
  undefine watch.frame;
  undefine watch.first;
  undefine watch.data;
end;

procedure watch_message(s: sequence_t; payload: payload_t; speculative: boolean; l: line_t; frame: payload_t);
begin
  assert "output sequences are consecutive" s = watch.next;
  if watch.open then
    assert "only the open frame follows a speculative message"
      speculative & watch.line = l & watch.frame = frame;
  end;

  if speculative then
    if !watch.open then
      watch.open := true;
      watch.line := l;
      watch.frame := frame;
      watch.first := s;
      watch.data := true;
    end;
    if payload != s then
      watch.data := false;
    end;
  else
    assert "a message carries its own data" payload = s;
    extra[s] := false;
  end;
  watch.next := s + 1;
end;

procedure watch_commit();
begin
  assert "COMMIT follows a speculative message" watch.open;
  assert "a committed frame carries its own data" watch.data;
  for s: sequence_t do
    if s >= watch.first & s < watch.next then
      extra[s] := false;
    end;
  end;
  watch_close();
end;

procedure watch_retract();
begin
  assert "RETRACT follows a speculative message" watch.open;
  watch.next := watch.first;
  watch_close();
end;

procedure watch_loss(s: sequence_t);
begin
  assert "LOSS never splits a speculative run" !watch.open;
  assert "output sequences are consecutive" s = watch.next;
  assert "LOSS only for a published sequence" s < published;
  assert "LOSS only for a sequence nowhere stored" !held(s) & !spilled(s) & !waiting(s);
  extra[s] := false;
  watch.next := s + 1;
end;

-- Merge

procedure emit(s: sequence_t; payload: payload_t; speculative: boolean; l: line_t; frame: payload_t);
begin
  watch_message(s, payload, speculative, l, frame);
  if speculative & !output_open then
    output_open := true;
    output_first := s;
  end;

  -- drop a second copy left in hold
  if hold[s].valid then
    hold[s].valid := false;
    undefine hold[s].payload;
    undefine hold[s].speculative;
  end;
  next := s + 1;
  gap_trim_below(next);
end;

procedure emit_committed(s: sequence_t; payload: payload_t);
begin
  emit(s, payload, false, 0, 1);
end;

function route(s: sequence_t; live: boolean; speculative: boolean): route_t;
begin
  if s = next & (speculative | !output_open) & !(live & mode = MODE_SPILLING) then
    return ROUTE_OUTPUT;
  end;
  if mode != MODE_SPILLING & hold_fits(s, live) then
    return ROUTE_HOLD;
  end;
  if live then
    if spill_count = 0 then
      return ROUTE_SPILL;
    end;
    if s > spill[spill_count - 1].sequence then
      return ROUTE_SPILL;
    end;
  end;
  if hold_fits(s, live) then
    return ROUTE_HOLD;
  end;
  return ROUTE_REFUSED;
end;

function switch_ready(s: sequence_t): boolean;
begin
  return head = s + 1 & gap_empty() & hold_empty() & spill_count = 0;
end;

procedure deliver(s: sequence_t; payload: payload_t; live: boolean; speculative: boolean;
                  l: line_t; frame: payload_t; target: route_t);
begin
  switch target
  case ROUTE_OUTPUT:
    if live & mode = MODE_HOLDING & switch_ready(s) then
      cover "switch to cut-through" true;
      mode := MODE_CUT_THROUGH;
    end;
    emit(s, payload, speculative, l, frame);
  case ROUTE_HOLD:
    -- a write to a valid slot is a second copy and is dropped
    if !hold[s].valid then
      hold[s].valid := true;
      hold[s].payload := payload;
      hold[s].speculative := speculative;
    end;
    if mode = MODE_CUT_THROUGH then
      mode := MODE_HOLDING;
    end;
  case ROUTE_SPILL:
    assert "spill ring never fills in this model" spill_count < SPILL_DEPTH;
    spill[spill_count].sequence := s;
    spill[spill_count].payload := payload;
    spill[spill_count].speculative := speculative;
    spill_count := spill_count + 1;
    mode := MODE_SPILLING;
  else
    error "a refused message cannot be delivered";
  end;
end;

procedure spill_pop();
begin
  for i := 0 to SPILL_DEPTH - 2 do
    if i + 1 < spill_count then
      spill[i] := spill[i + 1];
    end;
  end;
  spill_count := spill_count - 1;
  undefine spill[spill_count];
end;

-- Lines

procedure line_pop(l: line_t);
var
  frame: payload_t;
  heartbeat: boolean;
begin
  heartbeat := line[l].entry[0].heartbeat;
  if !heartbeat then
    frame := line[l].entry[0].frame;
  end;
  for i := 0 to LINE_DEPTH - 2 do
    if i + 1 < line[l].count then
      line[l].entry[i] := line[l].entry[i + 1];
    end;
  end;
  line[l].count := line[l].count - 1;
  undefine line[l].entry[line[l].count];
  line[l].claimed := false;

  -- the pass belongs to the frame, not the line
  if line[l].count = 0 | heartbeat then
    line[l].passing := false;
  elsif line[l].entry[0].heartbeat then
    line[l].passing := false;
  elsif line[l].entry[0].frame != frame then
    line[l].passing := false;
  end;
end;

procedure line_purge(l: line_t; frame: payload_t);
begin
  while line[l].count > 0 & !line[l].entry[0].heartbeat & line[l].entry[0].frame = frame do
    line_pop(l);
  end;
end;

procedure line_send(l: line_t; fate: fate_t; size: size_t);
begin
  if fate != SENT_LOST then
    for k := 0 to FRAME_MESSAGES - 1 do
      if k < size then
        assert "line buffer never overflows in this model" line[l].count < LINE_DEPTH;
        alias e: line[l].entry[line[l].count] do
          e.heartbeat := false;
          e.sequence := published + k;
          if fate = SENT_FAR then e.sequence := FAR + k; end;
          if fate = SENT_NEAR then e.sequence := published + k + 1; end;
          e.payload := published + k;
          e.frame := published;
          e.good := fate = SENT_GOOD;
        end;
        line[l].count := line[l].count + 1;
      end;
    end;
  end;
end;

procedure join(s: sequence_t);
begin
  head := s;
  if s > next then
    gap_insert(next, s - 1);
  end;
  mode := MODE_SPILLING;
end;

-- A claim by another source inside the gap that the open frame listed
-- keeps head above it if the frame fails.
procedure record_other(s: sequence_t);
begin
  if open.valid then
    if s + 1 > open.head then
      cover "another source fills the gap of the open frame" true;
      open.head := s + 1;
    end;
  end;
end;

procedure record_claim(l: line_t; e: entry_t; speculative: boolean; kind: claim_t);
begin
  if !speculative then
    record_other(e.sequence);
  else
    if !open.valid then
      open.valid := true;
      open.line := l;
      open.frame := e.frame;
      open.good := e.good;
      open.head := head;
      open.low := e.sequence;
    elsif e.sequence < open.low then
      open.low := e.sequence;
    end;
    claim[e.sequence] := kind;
  end;
end;

-- A message may claim while its own frame is unresolved only if no other
-- frame is open, and never at or above the open frame's lowest claim.
function eligible(l: line_t; speculative: boolean): boolean;
var
  other: line_t;
begin
  alias e: line[l].entry[0] do
    if speculative & open.valid & !open_claim(l, e) then
      return false;
    end;
    -- the line's own open frame resolves before its next frame claims
    if open.valid & open.line = l & !open_claim(l, e) then
      return false;
    end;
    if open.valid & !open_claim(l, e) & e.sequence >= open.low then
      return false;
    end;
    if mode = MODE_JOIN & speculative then
      return false;
    end;
    -- follow a waiting AHEAD message of the other line, whose arrival stamp is earlier
    other := 1 - l;
    if line[other].claimed & line[other].entry[0].sequence < e.sequence then
      return false;
    end;
  end;
  return true;
end;

procedure classify_line(l: line_t; speculative: boolean);
var
  e: entry_t;
  s: sequence_t;
  target: route_t;
begin
  e := line[l].entry[0];
  s := e.sequence;
  if mode = MODE_JOIN then
    cover "join learns the head from a frame" true;
    join(s);
  end;

  if s < next then
    -- drop a DUPLICATE
    line_pop(l);
  elsif s = head then
    -- route a NEW message at once
    record_claim(l, e, speculative, CLAIM_NEW);
    head := s + 1;
    target := route(s, true, speculative);
    assert "a NEW message always has a place" target != ROUTE_REFUSED;
    deliver(s, e.payload, true, speculative, l, e.frame, target);
    line_pop(l);
  elsif s > head then
    -- list the gap below an AHEAD message, which then waits for the skew window
    record_claim(l, e, speculative, CLAIM_AHEAD);
    gap_insert(head, s - 1);
    head := s + 1;
    line[l].claimed := true;
  elsif listed(s) & lost[s] then
    -- drop a copy that arrives after its range was declared lost
    cover "late copy of a sequence declared lost" true;
    line_pop(l);
  elsif split_refused(s) then
    -- drop a copy that would split an entry of a full table (GAP_SPLITS_REFUSED)
    cover "line copy refused as a split of a full table" true;
    line_pop(l);
  elsif listed(s) then
    -- FILL, unless its store refuses it and the gap stays listed
    target := route(s, true, speculative);
    if target != ROUTE_REFUSED then
      record_claim(l, e, speculative, CLAIM_FILL);
      gap_fill(s);
      deliver(s, e.payload, true, speculative, l, e.frame, target);
    end;
    line_pop(l);
  else
    -- drop a DUPLICATE of a stored or waiting sequence
    line_pop(l);
  end;
end;

procedure replay_message(s: sequence_t);
var
  target: route_t;
begin
  -- drop copies below next, at or above head, of stored sequences and of those declared lost
  if s >= next & s < head & listed(s) & !lost[s] & split_refused(s) then
    cover "replay copy refused as a split of a full table" true;
  elsif s >= next & s < head & listed(s) & !lost[s] then
    target := route(s, false, false);
    if target != ROUTE_REFUSED then
      record_other(s);
      gap_fill(s);
      deliver(s, s, false, false, 0, 1, target);
    else
      cover "hold refuses a replay message" true;
    end;
  end;
end;

-- Resolution

procedure close_open();
begin
  for s: sequence_t do
    claim[s] := CLAIM_NONE;
  end;
  open.valid := false;
  undefine open.line;
  undefine open.frame;
  undefine open.good;
  undefine open.head;
  undefine open.low;
end;

procedure commit();
begin
  for s: sequence_t do
    if hold[s].valid then
      hold[s].speculative := false;
    end;
  end;
  for i: spill_slot_t do
    if i < spill_count then
      spill[i].speculative := false;
    end;
  end;
  if output_open then
    watch_commit();
    output_open := false;
    undefine output_first;
  end;
  close_open();
end;

-- Undo each claim by kind. Head goes back to where the frame found it, or
-- above the highest sequence another source claimed since, and every gap
-- listed above that point is delisted.
procedure retract();
var
  ahead: boolean;
begin
  ahead := false;
  for s: sequence_t do
    if claim[s] = CLAIM_FILL then
      gap_insert(s, s);
    end;
    if claim[s] = CLAIM_NEW | claim[s] = CLAIM_AHEAD then
      ahead := true;
    end;
  end;
  if ahead then
    head := open.head;
    gap_trim_above(head);
  end;

  -- discard the frame in hold, the spill writer and its line buffer
  for s: sequence_t do
    if hold[s].valid then
      if hold[s].speculative then
        hold[s].valid := false;
        undefine hold[s].payload;
        undefine hold[s].speculative;
      end;
    end;
  end;
  for i := SPILL_DEPTH - 1 to 0 by -1 do
    if i < spill_count then
      if spill[i].speculative then
        for j := 0 to SPILL_DEPTH - 2 do
          if j >= i & j + 1 < spill_count then
            spill[j] := spill[j + 1];
          end;
        end;
        spill_count := spill_count - 1;
        undefine spill[spill_count];
      end;
    end;
  end;
  line_purge(open.line, open.frame);

  -- void what reached the output and resume from its first sequence
  if output_open then
    cover "retract a frame on the output" true;
    watch_retract();
    next := output_first;
    output_open := false;
    undefine output_first;
    if mode = MODE_CUT_THROUGH then
      mode := MODE_HOLDING;
    end;
  end;
  close_open();
end;

-- Recovery

function retry_first(r: request_index_t): sequence_t;
begin
  for s: sequence_t do
    if s >= request[r].first & s <= request[r].last & listed(s) & !lost[s] then
      return s;
    end;
  end;
  return request[r].first;
end;

function retry_last(r: request_index_t): sequence_t;
var
  last: sequence_t;
begin
  last := request[r].first;
  for s: sequence_t do
    if s >= request[r].first & s <= request[r].last & listed(s) & !lost[s] then
      last := s;
    end;
  end;
  return last;
end;

function retry_due(r: request_index_t): boolean;
begin
  for s: sequence_t do
    if s >= request[r].first & s <= request[r].last & listed(s) & !lost[s] then
      return true;
    end;
  end;
  return false;
end;

-- The deadline of a request freezes while hold refuses replay, except for
-- the request covering next, whose first message needs no cell.
function frozen(r: request_index_t): boolean;
begin
  return hold_refusing() & !(request[r].first <= next & next <= request[r].last);
end;

procedure request_sort();
var
  swap: request_t;
begin
  for pass: request_index_t do
    for r := 0 to REQUESTS - 2 do
      if (!request[r].valid & request[r + 1].valid)
       | (request[r].valid & request[r + 1].valid & request[r].first > request[r + 1].first) then
        swap := request[r];
        request[r] := request[r + 1];
        request[r + 1] := swap;
      end;
    end;
  end;
end;

procedure request_clear(r: request_index_t);
begin
  request[r].valid := false;
  undefine request[r].first;
  undefine request[r].last;
  undefine request[r].cursor;
  undefine request[r].attempts;
  request_sort();
end;

function request_start(): sequence_t;
begin
  for s: sequence_t do
    if candidate(s) then
      return s;
    end;
  end;
  return 0;
end;

function request_end(first: sequence_t): sequence_t;
var
  last: sequence_t;
begin
  last := first;
  for s: sequence_t do
    if s = last + 1 & s < first + BURST & candidate(s) then
      last := s;
    end;
  end;
  return last;
end;

function request_free(): boolean;
begin
  return !request[REQUESTS - 1].valid;
end;

-- Drop a spill copy that the output has passed, and retire a request
-- once nothing in its range is listed. Both happen as soon as they can, so
-- every rule ends with this step.
procedure settle();
var
  busy: boolean;
begin
  while spill_count > 0 & spill[0].sequence < next do
    cover "spill holds a second copy" true;
    spill_pop();
  end;
  for r := REQUESTS - 1 to 0 by -1 do
    if request[r].valid then
      busy := false;
      for s: sequence_t do
        if s >= request[r].first & s <= request[r].last & listed(s) then
          busy := true;
        end;
      end;
      if !busy then
        request_clear(r);
      end;
    end;
  end;
end;

-- Start state

startstate "join from sequence 1"
begin
  published := 1;
  failures := 0;
  for l: line_t do
    line[l].count := 0;
    line[l].claimed := false;
    line[l].passing := false;
    undefine line[l].entry;
  end;

  mode := MODE_JOIN;
  next := 1;
  head := 1;
  for g: gap_index_t do
    gap_clear(g);
  end;
  for s: sequence_t do
    lost[s] := false;
    hold[s].valid := false;
    undefine hold[s].payload;
    undefine hold[s].speculative;
    claim[s] := CLAIM_NONE;
    extra[s] := false;
  end;
  spill_count := 0;
  undefine spill;

  open.valid := false;
  undefine open.line;
  undefine open.frame;
  undefine open.good;
  undefine open.head;
  undefine open.low;
  output_open := false;
  undefine output_first;

  for r: request_index_t do
    request[r].valid := false;
    undefine request[r].first;
    undefine request[r].last;
    undefine request[r].cursor;
    undefine request[r].attempts;
  end;

  watch.next := 1;
  watch_close();
end;

-- Publisher

function failed(fate: fate_t): 0..1;
begin
  if fate = SENT_BAD | fate = SENT_FAR | fate = SENT_NEAR then
    return 1;
  end;
  return 0;
end;

function plain(fate: plain_fate_t): fate_t;
begin
  switch fate
  case PLAIN_GOOD:
    return SENT_GOOD;
  case PLAIN_BAD:
    return SENT_BAD;
  end;
  return SENT_LOST;
end;

-- Only line A corrupts a sequence field, since the lines are alike.
ruleset size: size_t; fate_a: fate_t; fate_b: plain_fate_t do
  rule "publisher: send frame"
    published + size - 1 <= SEQUENCE_LAST
    & failures + failed(fate_a) + failed(plain(fate_b)) <= FAILED_FRAMES
    & line[0].count + size <= LINE_DEPTH & line[1].count + size <= LINE_DEPTH
  ==>
  begin
    failures := failures + failed(fate_a) + failed(plain(fate_b));
    line_send(0, fate_a, size);
    line_send(1, plain(fate_b), size);
    published := published + size;
    settle();
  end;
end;

ruleset l: line_t do
  rule "publisher: send heartbeat"
    published = SEQUENCE_LAST + 1 & line[l].count = 0
  ==>
  begin
    alias e: line[l].entry[0] do
      e.heartbeat := true;
      e.sequence := SEQUENCE_LAST + 1;
      e.good := true;
    end;
    line[l].count := 1;
    settle();
  end;
end;

-- Lines

ruleset l: line_t do
  rule "line: open frame resolves"
    open.valid & open.line = l
  ==>
  begin
    if open.good then
      if line[l].count > 0 & !line[l].entry[0].heartbeat then
        if line[l].entry[0].frame = open.frame then
          line[l].passing := true;
        end;
      end;
      commit();
    else
      cover "an open frame fails" true;
      retract();
    end;
    settle();
  end;

  -- A frame can also resolve before any of its messages is read.
  rule "line: frame resolves before it is read"
    line[l].count > 0 & !line[l].claimed & !line[l].passing
    & !line[l].entry[0].heartbeat & !(open.valid & open.line = l)
  ==>
  begin
    if line[l].entry[0].good then
      line[l].passing := true;
    else
      line_purge(l, line[l].entry[0].frame);
    end;
    settle();
  end;

  -- A heartbeat acts only after its checks pass and while no frame is open.
  rule "line: heartbeat"
    line[l].count > 0 & line[l].entry[0].heartbeat & !open.valid
  ==>
  var
    s: sequence_t;
  begin
    s := line[l].entry[0].sequence;
    if mode = MODE_JOIN then
      cover "join learns the head from a heartbeat" true;
      join(s);
    elsif s > head then
      cover "heartbeat lists a gap" true;
      gap_insert(head, s - 1);
      head := s;
    end;
    line_pop(l);
    settle();
  end;

  rule "line: classify"
    line[l].count > 0 & !line[l].claimed & !line[l].entry[0].heartbeat
    & eligible(l, !line[l].passing)
  ==>
  begin
    classify_line(l, !line[l].passing);
    settle();
  end;

  rule "line: forward waiting message"
    line[l].claimed
  ==>
  var
    target: route_t;
  begin
    alias e: line[l].entry[0] do
      target := route(e.sequence, true, !line[l].passing);
      assert "a claimed message always has a place" target != ROUTE_REFUSED;
      deliver(e.sequence, e.payload, true, !line[l].passing, l, e.frame, target);
    end;
    line_pop(l);
    settle();
  end;
end;

-- Merge

rule "merge: drain hold"
  mode != MODE_JOIN & next <= SEQUENCE_TOP
  & hold[next].valid & (!output_open | hold[next].speculative)
==>
begin
  if hold[next].speculative then
    emit(next, hold[next].payload, true, open.line, open.frame);
  else
    emit_committed(next, hold[next].payload);
  end;
  settle();
end;

rule "merge: drain spill"
  spill_count > 0 & spill[0].sequence = next & !spill[0].speculative & !output_open
==>
begin
  emit_committed(next, spill[0].payload);
  spill_pop();
  settle();
end;

-- LOSS goes out only for a sequence that no store holds and no line has claimed.
rule "merge: emit loss"
  mode != MODE_JOIN & !output_open & listed(next) & lost[next]
  & !held(next) & !spilled(next) & !waiting(next)
==>
begin
  cover "loss emitted" true;
  watch_loss(next);
  next := next + 1;
  gap_trim_below(next);
  settle();
end;

rule "merge: leave spilling"
  mode = MODE_SPILLING & spill_count <= SPILL_THRESHOLD & !open.valid
==>
begin
  mode := MODE_HOLDING;
  settle();
end;

-- Recovery

rule "recovery: issue request"
  mode != MODE_JOIN & request_free() & request_start() != 0
  & admitted(request_start(), request_end(request_start()) - request_start() + 1)
==>
var
  first: sequence_t;
  last: sequence_t;
begin
  first := request_start();
  last := request_end(first);
  if hold_refusing() then
    cover "request at next issued while hold is full" true;
  end;
  alias r: request[REQUESTS - 1] do
    r.valid := true;
    r.first := first;
    r.last := last;
    r.cursor := first;
    r.attempts := 0;
  end;
  request_sort();
  settle();
end;

ruleset r: request_index_t do
  rule "replay: message arrives"
    request[r].valid & request[r].cursor <= request[r].last
    & request[r].cursor < published
    & !(open.valid & request[r].cursor >= open.low)
  ==>
  var
    s: sequence_t;
  begin
    s := request[r].cursor;
    request[r].cursor := s + 1;
    replay_message(s);
    settle();
  end;

  rule "replay: datagram lost"
    request[r].valid & request[r].cursor <= request[r].last
  ==>
  begin
    request[r].cursor := request[r].cursor + 1;
    settle();
  end;

  rule "recovery: time out"
    request[r].valid & request[r].cursor > request[r].last
    & retry_due(r) & !frozen(r)
    & (request[r].attempts = ATTEMPTS
       | admitted(retry_first(r), retry_last(r) - retry_first(r) + 1))
  ==>
  var
    first: sequence_t;
    last: sequence_t;
  begin
    if request[r].attempts < ATTEMPTS then
      first := retry_first(r);
      last := retry_last(r);
      request[r].first := first;
      request[r].last := last;
      request[r].cursor := first;
      request[r].attempts := request[r].attempts + 1;
      request_sort();
    else
      -- declare the listed part lost, which stays listed until the output reaches it
      cover "range declared lost" true;
      for s: sequence_t do
        if s >= request[r].first & s <= request[r].last & listed(s) then
          lost[s] := true;
        end;
      end;
      request_clear(r);
    end;
    settle();
  end;
end;

-- Properties

-- Check the places of every sequence in one pass.
function sequences_in_place(): boolean;
var
  count: 0..4;
begin
  for s: sequence_t do
    count := places(s);
    if mode != MODE_JOIN & next <= s & s < head then
      assert "every sequence from next to head is listed, stored or waiting" count >= 1;
      assert "a sequence is in exactly one place" extra[s] | count = 1;
    end;
    if mode != MODE_JOIN & s >= head then
      assert "nothing at or above head" count = 0;
    end;
    if s < next then
      assert "nothing listed, held or waiting below next" !listed(s) & !held(s) & !waiting(s);
    end;
    if lost[s] then
      assert "only listed sequences are marked lost" listed(s);
    end;
  end;
  return true;
end;

invariant "sequence state"
  sequences_in_place();

invariant "spill is in sequence order"
  forall i: spill_slot_t do
    (i + 1 < spill_count) -> spill[i].sequence < spill[i + 1].sequence
  end;

invariant "cut-through holds nothing"
  mode = MODE_CUT_THROUGH -> (hold_empty() & spill_count = 0);

invariant "head stays within the feed unless a failing frame is open"
  (!open.valid | open.good) -> head <= published;

invariant "merge and output agree"
  next = watch.next & output_open = watch.open;

invariant "requests stay within outstanding"
  forall r: request_index_t do
    request[r].valid -> request[r].last - request[r].first + 1 <= BURST
  end;

liveness "the whole feed is delivered or reported lost"
  watch.next = SEQUENCE_LAST + 1 & !watch.open;
