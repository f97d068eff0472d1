-- engine ring (nks_qrd) feeding the detector ring (nks_top)

const
  ENGINE_SLOTS: 2;
  DETECTOR_SLOTS: 2;
  TAGS: 2;
  CONTEXTS: 4;
  VECTORS: 5;
  CONTEXT_BEATS: 2;

  ENGINE_INPUT_DEPTH: 2;
  ENGINE_OUTPUT_DEPTH: 2;
  DETECTOR_INPUT_DEPTH: 2;
  LLR_CREDITS: 2;

  -- which contexts wait for an earlier unmatched vector to reach the detector
  HOLD_NONE: 0;
  HOLD_LATER: 1;
  HOLD_SAME_CYCLE: 2;
  HOLD_RULE: HOLD_SAME_CYCLE;

  -- 1 holds a first channel beat while DETECTOR_SLOTS engine slots are open
  OPEN_LIMIT: 1;

  -- 1 lets a first channel beat and a vector handshake share one edge
  SAME_CYCLE: 1;

  UNMATCHED: CONTEXTS;

type
  tag_t: 0..TAGS-1;
  context_t: 0..CONTEXTS-1;
  context_count_t: 0..CONTEXTS;
  decision_t: 0..CONTEXTS;
  vector_id_t: 0..VECTORS-1;
  vector_count_t: 0..VECTORS;

  -- decision is the engine's binding on the link and the detector's own after its handshake
  vector_t: record
    id: vector_id_t;
    tag: tag_t;
    last: boolean;
    decision: decision_t;
  end;

  engine_slot_t: record
    allocated: boolean;
    tag: tag_t;
    context: context_t;
    hold: vector_count_t;
    bound: vector_count_t;
  end;

  phase_t: enum { RECEIVING, LOADING, LOADED };

  detector_slot_t: record
    allocated: boolean;
    phase: phase_t;
    tag: tag_t;
    context: context_t;
    bound: vector_count_t;
  end;

var
  -- upstream
  channel_sent: context_count_t;
  received: vector_count_t;

  -- engine ring, open slots are the newest engine_open contexts
  engine: array [0..ENGINE_SLOTS-1] of engine_slot_t;
  engine_open: 0..ENGINE_SLOTS;
  unmatched_mark: vector_count_t;

  -- engine vectors in handshake order, the first engine_started are in the output queue
  engine_queue: array [0..ENGINE_INPUT_DEPTH+ENGINE_OUTPUT_DEPTH-1] of vector_t;
  engine_queued: 0..ENGINE_INPUT_DEPTH+ENGINE_OUTPUT_DEPTH;
  engine_started: 0..ENGINE_OUTPUT_DEPTH;

  -- context link
  contexts_left: context_count_t;
  head_beats: 0..CONTEXT_BEATS-1;

  -- detector ring, open slots are the newest detector_open contexts seen
  detector: array [0..DETECTOR_SLOTS-1] of detector_slot_t;
  detector_open: 0..DETECTOR_SLOTS;
  contexts_seen: context_count_t;
  vectors_seen: vector_count_t;

  detector_buffer: array [0..DETECTOR_INPUT_DEPTH-1] of vector_t;
  detector_buffered: 0..DETECTOR_INPUT_DEPTH;

  -- output buffer and consumer
  llr_queue: array [0..LLR_CREDITS-1] of vector_id_t;
  llr_queued: 0..LLR_CREDITS;
  llr_out: vector_count_t;

-- engine ring

function engine_slot(context: context_t): 0..ENGINE_SLOTS-1;
begin
  return context % ENGINE_SLOTS;
end;

-- offset from the oldest open slot of the first open slot with the tag, ENGINE_SLOTS if none
function engine_match(tag: tag_t): 0..ENGINE_SLOTS;
var
  slot: 0..ENGINE_SLOTS-1;
begin
  for offset: 0..ENGINE_SLOTS-1 do
    if offset < engine_open then
      slot := engine_slot(channel_sent - engine_open + offset);
      if engine[slot].tag = tag then
        return offset;
      endif;
    endif;
  endfor;
  return ENGINE_SLOTS;
end;

procedure engine_release();
begin
  for slot: 0..ENGINE_SLOTS-1 do
    alias entry: engine[slot] do
      if entry.allocated then
        if entry.context < channel_sent - engine_open
           & entry.context < contexts_left
           & entry.bound = 0 then
          entry.allocated := false;
          undefine entry.tag;
          undefine entry.context;
          undefine entry.hold;
          undefine entry.bound;
        endif;
      endif;
    endalias;
  endfor;
end;

function channel_ready(): boolean;
begin
  return channel_sent < CONTEXTS
         & !engine[engine_slot(channel_sent)].allocated
         & (OPEN_LIMIT = 0 | engine_open < DETECTOR_SLOTS);
end;

function vector_ready(): boolean;
begin
  return received < VECTORS
         & engine_open > 0
         & engine_queued - engine_started < ENGINE_INPUT_DEPTH;
end;

procedure engine_allocate(tag: tag_t; hold: vector_count_t);
begin
  alias entry: engine[engine_slot(channel_sent)] do
    assert !entry.allocated "engine allocates a busy slot";
    entry.allocated := true;
    entry.tag := tag;
    entry.context := channel_sent;
    entry.hold := hold;
    entry.bound := 0;
  endalias;
  engine_open := engine_open + 1;
  channel_sent := channel_sent + 1;
end;

-- bind at the handshake on the slots open at the start of the cycle
procedure engine_receive(tag: tag_t; last: boolean);
var
  offset: 0..ENGINE_SLOTS;
  slot: 0..ENGINE_SLOTS-1;
  decision: decision_t;
begin
  offset := engine_match(tag);
  if offset = ENGINE_SLOTS then
    decision := UNMATCHED;
    unmatched_mark := received + 1;
  else
    slot := engine_slot(channel_sent - engine_open + offset);
    decision := engine[slot].context;
    engine[slot].bound := engine[slot].bound + 1;

    -- older open slots close as stale, the bound slot on TLAST
    engine_open := engine_open - offset;
    if last then
      engine_open := engine_open - 1;
    endif;
  endif;

  alias entry: engine_queue[engine_queued] do
    entry.id := received;
    entry.tag := tag;
    entry.last := last;
    entry.decision := decision;
  endalias;
  engine_queued := engine_queued + 1;
  received := received + 1;
  engine_release();
end;

function hold_mark(before: vector_count_t): vector_count_t;
begin
  switch HOLD_RULE
    case HOLD_NONE:
      return 0;
    case HOLD_LATER:
      return before;
  else
    return unmatched_mark;
  endswitch;
end;

-- detector ring

function detector_slot(context: context_t): 0..DETECTOR_SLOTS-1;
begin
  return context % DETECTOR_SLOTS;
end;

function detector_match(tag: tag_t): 0..DETECTOR_SLOTS;
var
  slot: 0..DETECTOR_SLOTS-1;
begin
  for offset: 0..DETECTOR_SLOTS-1 do
    if offset < detector_open then
      slot := detector_slot(contexts_seen - detector_open + offset);
      if detector[slot].tag = tag then
        return offset;
      endif;
    endif;
  endfor;
  return DETECTOR_SLOTS;
end;

procedure detector_release();
begin
  for slot: 0..DETECTOR_SLOTS-1 do
    alias entry: detector[slot] do
      if entry.allocated then
        if entry.context < contexts_seen - detector_open
           & entry.phase = LOADED
           & entry.bound = 0 then
          entry.allocated := false;
          undefine entry.phase;
          undefine entry.tag;
          undefine entry.context;
          undefine entry.bound;
        endif;
      endif;
    endalias;
  endfor;
end;

-- chain idle, every context either open in the detector or waiting for a slot that upstream must close
function chain_idle(): boolean;
begin
  if engine_queued > 0 | detector_buffered > 0 | llr_queued > 0 | head_beats > 0 then
    return false;
  endif;
  for slot: 0..DETECTOR_SLOTS-1 do
    if detector[slot].allocated then
      if detector[slot].context < contexts_seen - detector_open
         | detector[slot].phase != LOADED then
        return false;
      endif;
    endif;
  endfor;
  for slot: 0..ENGINE_SLOTS-1 do
    if engine[slot].allocated then
      if engine[slot].context < channel_sent - engine_open then
        return false;
      endif;
    endif;
  endfor;
  return contexts_left = channel_sent
         | detector[detector_slot(contexts_seen)].allocated;
end;

startstate
begin
  channel_sent := 0;
  received := 0;

  for slot: 0..ENGINE_SLOTS-1 do
    engine[slot].allocated := false;
    undefine engine[slot].tag;
    undefine engine[slot].context;
    undefine engine[slot].hold;
    undefine engine[slot].bound;
  endfor;
  engine_open := 0;
  unmatched_mark := 0;
  undefine engine_queue;
  engine_queued := 0;
  engine_started := 0;

  contexts_left := 0;
  head_beats := 0;

  for slot: 0..DETECTOR_SLOTS-1 do
    detector[slot].allocated := false;
    undefine detector[slot].phase;
    undefine detector[slot].tag;
    undefine detector[slot].context;
    undefine detector[slot].bound;
  endfor;
  detector_open := 0;
  contexts_seen := 0;
  vectors_seen := 0;
  undefine detector_buffer;
  detector_buffered := 0;

  undefine llr_queue;
  llr_queued := 0;
  llr_out := 0;
end;

-- upstream into the engine

ruleset tag: tag_t do
  rule "channel packet"
    channel_ready()
  ==>
  begin
    engine_allocate(tag, hold_mark(unmatched_mark));
  end;
end;

ruleset tag: tag_t; last: boolean do
  rule "received vector"
    vector_ready()
  ==>
  begin
    engine_receive(tag, last);
  end;
end;

-- a first channel beat and a vector handshake at one edge, the vector decides first
ruleset channel_tag: tag_t; tag: tag_t; last: boolean do
  rule "channel packet and vector in one cycle"
    SAME_CYCLE = 1 & channel_ready() & vector_ready()
  ==>
  var
    before: vector_count_t;
  begin
    before := unmatched_mark;
    engine_receive(tag, last);
    engine_allocate(channel_tag, hold_mark(before));
  end;
end;

-- engine vector path

rule "engine starts vector"
  engine_started < engine_queued
  & engine_started < ENGINE_OUTPUT_DEPTH
  & (engine_queue[engine_started].decision = UNMATCHED
     | engine_queue[engine_started].decision < contexts_left)
==>
begin
  alias entry: engine_queue[engine_started] do
    if entry.decision != UNMATCHED then
      alias slot: engine[engine_slot(entry.decision)] do
        assert slot.allocated & slot.context = entry.decision "engine slot lost its context";
        slot.bound := slot.bound - 1;
      endalias;
    endif;
  endalias;
  engine_started := engine_started + 1;
  engine_release();
end;

-- context link, one beat a rule

rule "context beat"
  contexts_left < channel_sent
  & (head_beats > 0
     | (vectors_seen >= engine[engine_slot(contexts_left)].hold
        & !detector[detector_slot(contexts_left)].allocated))
==>
begin
  if head_beats = 0 then
    assert contexts_seen = contexts_left "detector missed a context";
    alias source: engine[engine_slot(contexts_left)]; entry: detector[detector_slot(contexts_left)] do
      assert source.allocated & source.context = contexts_left "engine slot lost its context";
      entry.allocated := true;
      entry.phase := RECEIVING;
      entry.tag := source.tag;
      entry.context := contexts_left;
      entry.bound := 0;
      undefine source.hold;
    endalias;
    detector_open := detector_open + 1;
    contexts_seen := contexts_seen + 1;
  endif;

  if head_beats = CONTEXT_BEATS - 1 then
    detector[detector_slot(contexts_left)].phase := LOADING;
    head_beats := 0;
    contexts_left := contexts_left + 1;
    engine_release();
  else
    head_beats := head_beats + 1;
  endif;
end;

-- vector link, binding in the detector

rule "detector takes vector"
  engine_started > 0
  & detector_open > 0
  & detector_buffered < DETECTOR_INPUT_DEPTH
==>
var
  offset: 0..DETECTOR_SLOTS;
  slot: 0..DETECTOR_SLOTS-1;
  vector: vector_t;
begin
  vector := engine_queue[0];
  assert vector.id = vectors_seen "vector out of order";

  offset := detector_match(vector.tag);
  if offset = DETECTOR_SLOTS then
    assert vector.decision = UNMATCHED "binding differs, detector finds no match";
  else
    slot := detector_slot(contexts_seen - detector_open + offset);
    assert vector.decision = detector[slot].context "binding differs";
    assert detector[slot].phase != RECEIVING "vector ahead of its context";
    detector[slot].bound := detector[slot].bound + 1;
    detector_open := detector_open - offset;
    if vector.last then
      detector_open := detector_open - 1;
    endif;
  endif;
  detector_buffer[detector_buffered] := vector;
  detector_buffered := detector_buffered + 1;

  for index: 0..ENGINE_INPUT_DEPTH+ENGINE_OUTPUT_DEPTH-2 do
    if index + 1 < engine_queued then
      engine_queue[index] := engine_queue[index + 1];
    endif;
  endfor;
  undefine engine_queue[engine_queued - 1];
  engine_queued := engine_queued - 1;
  engine_started := engine_started - 1;
  vectors_seen := vectors_seen + 1;
  detector_release();
end;

ruleset slot: 0..DETECTOR_SLOTS-1 do
  rule "detector slot loaded"
    detector[slot].allocated & detector[slot].phase = LOADING
  ==>
  begin
    detector[slot].phase := LOADED;
    detector_release();
  end;
end;

-- admission in order, a vector bound to a slot waits for its tables
rule "detector admits vector"
  detector_buffered > 0
  & llr_queued < LLR_CREDITS
  & (detector_buffer[0].decision = UNMATCHED
     | detector[detector_slot(detector_buffer[0].decision)].phase = LOADED)
==>
begin
  alias entry: detector_buffer[0] do
    if entry.decision != UNMATCHED then
      alias slot: detector[detector_slot(entry.decision)] do
        assert slot.allocated & slot.context = entry.decision "detector slot lost its context";
        slot.bound := slot.bound - 1;
      endalias;
    endif;
    llr_queue[llr_queued] := entry.id;
  endalias;
  llr_queued := llr_queued + 1;

  for index: 0..DETECTOR_INPUT_DEPTH-2 do
    if index + 1 < detector_buffered then
      detector_buffer[index] := detector_buffer[index + 1];
    endif;
  endfor;
  undefine detector_buffer[detector_buffered - 1];
  detector_buffered := detector_buffered - 1;
  detector_release();
end;

rule "consumer takes llr beat"
  llr_queued > 0
==>
begin
  assert llr_queue[0] = llr_out "llr beat out of order";
  for index: 0..LLR_CREDITS-2 do
    if index + 1 < llr_queued then
      llr_queue[index] := llr_queue[index + 1];
    endif;
  endfor;
  undefine llr_queue[llr_queued - 1];
  llr_queued := llr_queued - 1;
  llr_out := llr_out + 1;
end;

-- lets a finished run stop without a deadlock report
rule "chain idle"
  chain_idle()
==>
begin
  assert llr_out = received "vector lost";
  assert engine_open = detector_open + channel_sent - contexts_seen "rings disagree at rest";
end;

-- invariants

invariant "vectors conserved"
  received = engine_queued + detector_buffered + llr_queued + llr_out;

invariant "contexts in order"
  contexts_left <= contexts_seen
  & contexts_seen <= contexts_left + 1
  & contexts_seen <= channel_sent
  & (head_beats > 0 -> contexts_seen = contexts_left + 1)
  & (head_beats = 0 -> contexts_seen = contexts_left);

invariant "engine open slots hold the newest contexts"
  engine_open <= channel_sent
  & forall offset: 0..ENGINE_SLOTS-1 do
      offset < engine_open
      -> engine[engine_slot(channel_sent - 1 - offset)].allocated
         & engine[engine_slot(channel_sent - 1 - offset)].context = channel_sent - 1 - offset
    end;

invariant "detector open slots hold the newest contexts"
  detector_open <= contexts_seen
  & forall offset: 0..DETECTOR_SLOTS-1 do
      offset < detector_open
      -> detector[detector_slot(contexts_seen - 1 - offset)].allocated
         & detector[detector_slot(contexts_seen - 1 - offset)].context = contexts_seen - 1 - offset
    end;

invariant "detector closes no context the engine keeps open"
  contexts_seen - detector_open <= channel_sent - engine_open;
