-- Guadalupe-FH gfh_seq pipeline

const
  SEQUENCE_LAST: 4;
  SKEW: 2;
  FAR: SEQUENCE_LAST + 2;
  SEQUENCE_TOP: FAR + 1;
  GAP_ENTRIES: 2;
  PORTS: 3;
  REPLAY: 2;
  FAILED_FRAMES: 1;
  LOSS_STEPS: 1;
  REFUSALS: 0;

type
  sequence_t: 0..SEQUENCE_TOP;
  sent_t: 0..SEQUENCE_LAST;
  port_t: 0..PORTS - 1;
  line_t: 0..1;
  gap_index_t: 0..GAP_ENTRIES - 1;

  result_t: enum { RESULT_NEW, RESULT_AHEAD, RESULT_FILL, RESULT_PENDING, RESULT_DUPLICATE,
                   RESULT_REFUSED };
  order_t: enum { ORDER_BELOW, ORDER_EQUAL, ORDER_ABOVE };
  claim_t: enum { CLAIM_NONE, CLAIM_NEW, CLAIM_AHEAD, CLAIM_FILL };
  event_t: enum { EVENT_NONE, EVENT_LOSS, EVENT_PASS_A, EVENT_FAIL_A, EVENT_PASS_B, EVENT_FAIL_B };

  -- line input: idle, one or two past the last sequence sent, in the
  -- current frame or starting one, or a corrupted field
  choice_t: enum { SEND_IDLE, SEND_NEXT, SEND_SKIP, SEND_NEXT_FRAME, SEND_SKIP_FRAME, SEND_CORRUPT };

  -- a message and the compares that stage 1 made against the registered state
  stage_t: record
    valid: boolean;
    sequence: sequence_t;
    speculative: boolean;
    below_next: boolean;
    equal_next: boolean;
    head_order: order_t;
    hit: boolean;
    flushed: boolean;
  end;

  outcome_t: record
    valid: boolean;
    port: port_t;
    sequence: sequence_t;
    result: result_t;
    speculative: boolean;
  end;

  gap_t: record
    valid: boolean;
    first: sequence_t;
    last: sequence_t;
  end;

  open_t: record
    valid: boolean;
    line: line_t;
    low: sequence_t;
    head: sequence_t;
  end;

var
  -- lines
  last_sent: array[line_t] of sent_t;
  published: sent_t;
  line_frame: array[line_t] of boolean;
  line_corrupt: array[line_t] of boolean;
  failures: 0..FAILED_FRAMES;
  losses: 0..LOSS_STEPS;
  refusals: 0..REFUSALS;

  -- pipeline
  stage1: array[port_t] of stage_t;
  stage2: array[port_t] of stage_t;
  previous: array[port_t] of outcome_t;
  advanced: boolean;

  -- sequence state
  next: sequence_t;
  head: sequence_t;
  gap: array[gap_index_t] of gap_t;
  open: open_t;
  claim: array[sequence_t] of claim_t;
  output_open: boolean;
  output_first: sequence_t;

  -- a replay fill that the stores refused, listed again at the end of the next cycle
  refusing: boolean;
  refused: sequence_t;
  relisting: boolean;

  -- checker: claimed sequences, and those a full-table merge listed while claimed
  claimed: array[sequence_t] of boolean;
  extra: array[sequence_t] of boolean;

-- Gap table

function listed(s: sequence_t): boolean;
begin
  for g: gap_index_t do
    if gap[g].valid & gap[g].first <= s & s <= gap[g].last then
      return true;
    end;
  end;
  return false;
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

  -- merge with every entry it overlaps or touches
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
    for s: sequence_t do
      if (s > gap[best].last & s < first) | (s > last & s < gap[best].first) then
        extra[s] := true;
      end;
    end;
    if first < gap[best].first then gap[best].first := first; end;
    if last > gap[best].last then gap[best].last := last; end;
  end;
  gap_sort();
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
    assert "a fill never splits an entry of a full table" gap_free();
    cover "fill splits an entry" true;
    tail := gap[target].last;
    gap[target].last := s - 1;
    gap_insert(s + 1, tail);
  end;
  gap_sort();
end;

-- A fill inside an entry, away from both ends, while every entry is taken
function splits_full(s: sequence_t): boolean;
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

procedure gap_trim_below(bound: sequence_t);
begin
  for s: sequence_t do
    if s < bound then
      claimed[s] := false;
      extra[s] := false;
    end;
  end;
  for g: gap_index_t do
    if gap[g].valid then
      if gap[g].last < bound then
        gap_clear(g);
      elsif gap[g].first < bound then
        gap[g].first := bound;
      end;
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
      extra[s] := false;
    end;
  end;
  gap_sort();
end;

-- Stage 1

function order_of(s: sequence_t; bound: sequence_t): order_t;
begin
  if s < bound then
    return ORDER_BELOW;
  elsif s = bound then
    return ORDER_EQUAL;
  end;
  return ORDER_ABOVE;
end;

procedure stage_clear(var entry: stage_t);
begin
  entry.valid := false;
  undefine entry.sequence;
  undefine entry.speculative;
  undefine entry.below_next;
  undefine entry.equal_next;
  undefine entry.head_order;
  undefine entry.hit;
  undefine entry.flushed;
end;

procedure stage_load(p: port_t; s: sequence_t; speculative: boolean);
begin
  alias entry: stage1[p] do
    entry.valid := true;
    entry.sequence := s;
    entry.speculative := speculative;
    entry.below_next := s < next;
    entry.equal_next := s = next;
    entry.head_order := order_of(s, head);
    entry.hit := listed(s);
    entry.flushed := false;
  end;
end;

-- A stream waits at its head at or above the open frame's lowest claim, and
-- a message of an unresolved frame waits while another frame is open.
function may_present(p: port_t; s: sequence_t; speculative: boolean): boolean;
begin
  if open.valid & open.line != p & (s >= open.low | speculative) then
    return false;
  end;
  return true;
end;

-- Stage 2

function claims(result: result_t): boolean;
begin
  return result = RESULT_NEW | result = RESULT_AHEAD | result = RESULT_FILL;
end;

-- Correct the stage-1 compares of a message for one older claim that wrote
-- the state after stage 1 read it.
procedure forward(p: port_t; s: sequence_t; speculative: boolean; older: outcome_t;
                  var order: order_t; var hit: boolean; var copy: boolean; var pending: boolean);
begin
  if older.valid then
    if claims(older.result) then
      -- rule 1 for a message already past its stream head
      if older.speculative & older.port != p & (s >= older.sequence | speculative) then
        pending := true;
      end;
      if s = older.sequence then
        copy := true;
        hit := false;
      end;
      if older.result = RESULT_NEW | older.result = RESULT_AHEAD then
        if s > older.sequence then
          if s = older.sequence + 1 then
            order := ORDER_EQUAL;
          else
            order := ORDER_ABOVE;
          end;
          hit := false;
        elsif s < older.sequence & order != ORDER_BELOW then
          -- inside the gap that the older AHEAD listed
          order := ORDER_BELOW;
          hit := older.result = RESULT_AHEAD;
        end;
      end;
    end;
  end;
end;

function classify_pipeline(p: port_t; current: array[port_t] of outcome_t): result_t;
var
  order: order_t;
  hit: boolean;
  copy: boolean;
  pending: boolean;
  below: boolean;
begin
  alias entry: stage2[p] do
    order := entry.head_order;
    hit := entry.hit;
    below := entry.below_next;
    copy := false;
    pending := entry.flushed;

    -- forward the previous cycle, then the earlier ports of this one
    for q: port_t do
      forward(p, entry.sequence, entry.speculative, previous[q], order, hit, copy, pending);
    end;
    for q: port_t do
      if q < p then
        forward(p, entry.sequence, entry.speculative, current[q], order, hit, copy, pending);
      end;
    end;

    if pending then
      return RESULT_PENDING;
    end;
    if below | copy then
      return RESULT_DUPLICATE;
    end;
    if order = ORDER_EQUAL & p != REPLAY then
      return RESULT_NEW;
    end;
    if order = ORDER_ABOVE & p != REPLAY then
      return RESULT_AHEAD;
    end;
    if order = ORDER_BELOW & hit then
      return RESULT_FILL;
    end;
  end;
  return RESULT_DUPLICATE;
end;

-- The same classification made on the state as it stands now.
function classify_reference(p: port_t; s: sequence_t; speculative: boolean): result_t;
begin
  if open.valid & open.line != p & (s >= open.low | speculative) then
    return RESULT_PENDING;
  end;
  if s < next then
    return RESULT_DUPLICATE;
  end;
  if s = head & p != REPLAY then
    return RESULT_NEW;
  end;
  if s > head & p != REPLAY then
    return RESULT_AHEAD;
  end;
  if s < head & listed(s) then
    if splits_full(s) then
      return RESULT_REFUSED;
    end;
    return RESULT_FILL;
  end;
  return RESULT_DUPLICATE;
end;

procedure record_claim(p: port_t; s: sequence_t; speculative: boolean; kind: claim_t);
begin
  assert "a sequence is claimed once" !claimed[s] | extra[s];
  claimed[s] := true;
  if speculative then
    assert "a speculative claim belongs to an unresolved frame" p != REPLAY & line_frame[p];
    if !open.valid then
      open.valid := true;
      open.line := p;
      open.low := s;
      open.head := head;
    elsif s < open.low then
      open.low := s;
    end;
    assert "one frame open" open.line = p;
    claim[s] := kind;
  elsif open.valid then
    -- a claim by another source keeps head above it if the frame fails
    if s + 1 > open.head then
      cover "another source fills the gap of the open frame" true;
      open.head := s + 1;
    end;
  end;
end;

-- Whether a message compared at the old next would claim it while next steps on, which holds
-- every port for the cycle
function holds(stepping: boolean): boolean;
var
  current: array[port_t] of outcome_t;
  result: result_t;
begin
  for p: port_t do
    current[p].valid := false;
    if stage2[p].valid then
      result := classify_pipeline(p, current);
      if claims(result) then
        if stage2[p].equal_next & stepping then
          return true;
        end;
        current[p].valid := true;
        current[p].port := p;
        current[p].sequence := stage2[p].sequence;
        current[p].result := result;
        current[p].speculative := stage2[p].speculative;
      end;
    end;
  end;
  return false;
end;

procedure classify(p: port_t; hold: boolean; var current: array[port_t] of outcome_t);
var
  s: sequence_t;
  speculative: boolean;
  result: result_t;
  reference: result_t;
begin
  s := stage2[p].sequence;
  speculative := stage2[p].speculative;
  if hold then
    result := RESULT_PENDING;
  else
    result := classify_pipeline(p, current);
  end;
  -- the table refuses to split a full entry, so the copy is dropped unclaimed
  if result = RESULT_FILL & splits_full(s) then
    result := RESULT_REFUSED;
  end;
  reference := classify_reference(p, s, speculative);

  assert "the pipeline agrees with the state"
    result = reference | result = RESULT_PENDING
    | (result = RESULT_DUPLICATE & (reference = RESULT_FILL | reference = RESULT_REFUSED)
       & extra[s]);
  if result = RESULT_DUPLICATE & reference = RESULT_FILL then
    cover "a copy of a sequence bridged by a full-table merge is dropped" true;
  end;

  switch result
  case RESULT_NEW:
    record_claim(p, s, speculative, CLAIM_NEW);
    head := s + 1;
  case RESULT_AHEAD:
    record_claim(p, s, speculative, CLAIM_AHEAD);
    gap_insert(head, s - 1);
    head := s + 1;
  case RESULT_FILL:
    record_claim(p, s, speculative, CLAIM_FILL);
    gap_fill(s);
    if refusing & p = REPLAY then
      claimed[s] := false;
      refusals := refusals + 1;
      refused := s;
    end;
  case RESULT_REFUSED:
    cover "a fill that would split an entry of a full table is dropped" true;
  case RESULT_PENDING:
    -- rewind the line buffer to this message; younger ones in flight come round again as copies
    if p != REPLAY then
      cover "line message PENDING" true;
      if s != FAR & s <= last_sent[p] then
        last_sent[p] := s - 1;
      end;
    else
      cover "replay message PENDING" true;
    end;
  else
  end;

  -- keep claims for forwarding to the next cycle
  if claims(result) then
    current[p].valid := true;
    current[p].port := p;
    current[p].sequence := s;
    current[p].result := result;
    current[p].speculative := speculative;
  end;
end;

-- Frame resolution

procedure close_open();
begin
  for s: sequence_t do
    claim[s] := CLAIM_NONE;
  end;
  open.valid := false;
  undefine open.line;
  undefine open.low;
  undefine open.head;
end;

procedure retract();
var
  ahead: boolean;
begin
  ahead := false;
  for s: sequence_t do
    if claim[s] = CLAIM_FILL then
      claimed[s] := false;
      gap_insert(s, s);
    end;
    if claim[s] = CLAIM_NEW | claim[s] = CLAIM_AHEAD then
      claimed[s] := false;
      ahead := true;
    end;
  end;
  if ahead then
    head := open.head;
    gap_trim_above(head);
  end;
  if output_open then
    next := output_first;
    output_open := false;
    undefine output_first;
  end;
  close_open();
end;

procedure resolve(l: line_t; good: boolean);
begin
  if !good then
    failures := failures + 1;
  end;
  if open.valid & open.line = l then
    if good then
      close_open();
      output_open := false;
      undefine output_first;
    else
      cover "open frame fails" true;
      retract();
      -- send every other message in flight back to its stream
      for p: port_t do
        if p != l & stage1[p].valid then
          stage1[p].flushed := true;
        end;
      end;
    end;
  end;

  -- pass the result to the frame's messages still in stage 1
  if stage1[l].valid & stage1[l].speculative then
    if good then
      stage1[l].speculative := false;
    else
      stage_clear(stage1[l]);
    end;
  end;
  line_frame[l] := false;
  line_corrupt[l] := false;
end;

-- Start state

startstate "empty pipeline, nothing claimed"
begin
  for l: line_t do
    last_sent[l] := 0;
    line_frame[l] := false;
    line_corrupt[l] := false;
  end;
  published := 0;
  failures := 0;
  losses := 0;
  for p: port_t do
    stage_clear(stage1[p]);
    stage_clear(stage2[p]);
    previous[p].valid := false;
    undefine previous[p].port;
    undefine previous[p].sequence;
    undefine previous[p].result;
    undefine previous[p].speculative;
  end;
  advanced := false;
  next := 1;
  head := 1;
  for g: gap_index_t do
    gap_clear(g);
  end;
  open.valid := false;
  undefine open.line;
  undefine open.low;
  undefine open.head;
  for s: sequence_t do
    claim[s] := CLAIM_NONE;
    claimed[s] := false;
    extra[s] := false;
  end;
  output_open := false;
  undefine output_first;
  refusals := 0;
  refusing := false;
  refused := 0;
  relisting := false;
end;

-- Inputs

function line_sequence(l: line_t; choice: choice_t): sequence_t;
begin
  switch choice
  case SEND_NEXT, SEND_NEXT_FRAME:
    return last_sent[l] + 1;
  case SEND_SKIP, SEND_SKIP_FRAME:
    return last_sent[l] + 2;
  end;
  return FAR;
end;

function line_ready(l: line_t; choice: choice_t): boolean;
var
  speculative: boolean;
begin
  if choice = SEND_IDLE then
    return true;
  end;
  if line_frame[l] & (choice = SEND_NEXT_FRAME | choice = SEND_SKIP_FRAME) then
    return false;
  end;
  speculative := line_frame[l] | choice = SEND_NEXT_FRAME | choice = SEND_SKIP_FRAME | choice = SEND_CORRUPT;
  if choice = SEND_CORRUPT then
    -- a corrupted field fails its frame, so it needs the failure budget
    if failures = FAILED_FRAMES | line_corrupt[0] | line_corrupt[1] then
      return false;
    end;
  elsif line_sequence(l, choice) > SEQUENCE_LAST
      | line_sequence(l, choice) > last_sent[1 - l] + SKEW then
    return false;
  end;
  return may_present(l, line_sequence(l, choice), speculative);
end;

procedure line_present(l: line_t; choice: choice_t);
var
  s: sequence_t;
begin
  if choice != SEND_IDLE then
    if choice = SEND_NEXT_FRAME | choice = SEND_SKIP_FRAME | choice = SEND_CORRUPT then
      line_frame[l] := true;
    end;
    s := line_sequence(l, choice);
    stage_load(l, s, line_frame[l]);
    if choice = SEND_CORRUPT then
      line_corrupt[l] := true;
    else
      last_sent[l] := s;
      if s > published then
        published := s;
      end;
    end;
  end;
end;

-- Replay answers requests, which cover published sequences listed before
-- the open frame claimed anything, lowest first. It is kept to one message
-- in flight.
function replay_sequence(): sequence_t;
begin
  for s: sequence_t do
    if s >= next & listed(s) then
      if open.valid then
        if s >= open.head then
          return 0;
        end;
      end;
      if s <= published & may_present(REPLAY, s, false) & !stage2[REPLAY].valid then
        return s;
      end;
      return 0;
    end;
  end;
  return 0;
end;

-- Clock

function event_ready(event: event_t): boolean;
begin
  switch event
  case EVENT_NONE:
    return true;
  case EVENT_LOSS:
    -- a gap that the open frame listed is never requested, so never lost
    if open.valid then
      if next >= open.head then
        return false;
      end;
    end;
    return next < head & listed(next) & !claimed[next] & !output_open & losses < LOSS_STEPS
      & refusals = 0;
  case EVENT_PASS_A:
    return line_frame[0] & !line_corrupt[0];
  case EVENT_PASS_B:
    return line_frame[1] & !line_corrupt[1];
  case EVENT_FAIL_A:
    return line_frame[0] & failures < FAILED_FRAMES & (line_corrupt[0] | !line_corrupt[1]);
  case EVENT_FAIL_B:
    return line_frame[1] & failures < FAILED_FRAMES & (line_corrupt[1] | !line_corrupt[0]);
  end;
  return false;
end;

ruleset choice_a: choice_t; choice_b: choice_t; replay: boolean; event: event_t;
        refuse: boolean do
  rule "cycle"
    event_ready(event)
    & (!refuse | (refusals < REFUSALS & losses = 0 & refused = 0 & !open.valid
                  & !line_frame[0] & !line_frame[1] & stage2[REPLAY].valid))
    & line_ready(0, choice_a) & line_ready(1, choice_b)
    & !(choice_a = SEND_CORRUPT & choice_b = SEND_CORRUPT)
    & (!replay | replay_sequence() != 0)
  ==>
  var
    current: array[port_t] of outcome_t;
    busy: boolean;
    hold: boolean;
  begin
    -- present this cycle's inputs to stage 1, which compares them against the registered state
    line_present(0, choice_a);
    line_present(1, choice_b);
    if replay then
      stage_load(REPLAY, replay_sequence(), false);
    end;

    -- hold every port if a message compared at the old next would claim it after next stepped
    -- on, or while the merge steps over it as a LOSS in this cycle
    hold := holds(advanced | event = EVENT_LOSS);
    if hold then
      cover "a claim of the old next holds every port" true;
    end;

    -- classify stage 2 in port order; a store may refuse this cycle's replay fill
    refusing := refuse;
    for p: port_t do
      current[p].valid := false;
      if stage2[p].valid then
        classify(p, hold, current);
      end;
    end;

    -- apply what the other units asked for this cycle, once this cycle's
    -- claims are in, so a LOSS step never passes a sequence just claimed
    advanced := false;
    if !event_ready(event) then
      cover "a step of next is refused after a claim in the same cycle" true;
    end;
    switch (event_ready(event) ? event : EVENT_NONE)
    case EVENT_LOSS:
      cover "loss steps next over a listed sequence" true;
      losses := losses + 1;
      next := next + 1;
      advanced := true;
      gap_trim_below(next);
    case EVENT_PASS_A:
      resolve(0, true);
    case EVENT_FAIL_A:
      resolve(0, false);
    case EVENT_PASS_B:
      resolve(1, true);
    case EVENT_FAIL_B:
      resolve(1, false);
    else
    end;

    -- list a refused sequence again a cycle after the refusal, after this cycle's claims; the
    -- messages that stage 1 compared before it go back to their streams
    if relisting then
      gap_insert(refused, refused);
      refused := 0;
      relisting := false;
      for p: port_t do
        if stage1[p].valid then
          stage1[p].flushed := true;
        end;
      end;
    elsif refused != 0 then
      relisting := true;
    end;
    refusing := false;

    -- send next as soon as it is claimed, one step of next per cycle, and
    -- nothing but the open frame after a speculative message
    if !advanced & next < head & !listed(next) & next != refused
        & (claim[next] != CLAIM_NONE | !output_open) then
      if claim[next] != CLAIM_NONE & !output_open then
        output_open := true;
        output_first := next;
      end;
      next := next + 1;
      advanced := true;
      gap_trim_below(next);
    end;

    -- advance the pipeline, keeping this cycle's claims only while stage 2 has a message to forward to
    busy := exists q: port_t do stage1[q].valid end;
    for p: port_t do
      if current[p].valid & busy then
        previous[p] := current[p];
      else
        previous[p].valid := false;
        undefine previous[p].port;
        undefine previous[p].sequence;
        undefine previous[p].result;
        undefine previous[p].speculative;
      end;
      stage2[p] := stage1[p];
      stage_clear(stage1[p]);
    end;
    if !exists p: port_t do stage2[p].valid end then
      advanced := false;
    end;
  end;
end;

-- Properties

invariant "every sequence from next to head is claimed or listed"
  forall s: sequence_t do
    (next <= s & s < head) -> (claimed[s] | listed(s) | s = refused)
  end;

invariant "a refused sequence is neither claimed nor listed while it waits"
  refused != 0 -> (refused >= next & refused < head & !claimed[refused] & !listed(refused));

invariant "a claimed sequence is listed only where a full-table merge left it"
  forall s: sequence_t do
    (next <= s & s < head & claimed[s] & listed(s)) -> extra[s]
  end;

invariant "nothing claimed or listed at or above head"
  forall s: sequence_t do
    s >= head -> (!claimed[s] & !listed(s))
  end;

invariant "nothing listed below next"
  forall s: sequence_t do
    s < next -> !listed(s)
  end;

invariant "gap entries are ordered, apart and within next to head"
  forall g: gap_index_t do
    gap[g].valid ->
      (gap[g].first <= gap[g].last & gap[g].first >= next & gap[g].last < head
       & (g + 1 < GAP_ENTRIES -> (gap[g + 1].valid -> gap[g].last + 1 < gap[g + 1].first)))
  end;

invariant "claims of the open frame lie at or above its lowest claim"
  forall s: sequence_t do
    claim[s] != CLAIM_NONE -> (open.valid & s >= open.low & (claimed[s] | s < next))
  end;

invariant "head stays within the feed unless a failing frame is open"
  (open.valid -> !line_corrupt[open.line]) -> head <= published + 1;

liveness "both lines reach the end of the feed with nothing open"
  last_sent[0] = SEQUENCE_LAST & last_sent[1] = SEQUENCE_LAST & !open.valid
  & forall p: port_t do !stage1[p].valid & !stage2[p].valid end;
