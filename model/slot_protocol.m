-- Slot protocol of the sequencer: descriptors, claims, jobs, aborts, outcomes and records

const
  ENTRIES: 3;
  CONTEXTS: 2;
  SIZES: 2;
  SLOTS: 3;
  CANDIDATES: 2;
  GENERATIONS: 2;
  IN_FLIGHT: 3;
  KEYS: 2;

  -- Rules of the design. A slot_open must wait for the abort of its context
  -- (false shows the counterexample), dispatch need not (true changes nothing).
  DISPATCH_WAITS_FOR_ABORT: false;
  OPEN_WAITS_FOR_ABORT: true;

  -- With true, a record waits in the writer until the host takes it, and only
  -- then are its entry, or for slot_done the slot's region and context, given
  -- back. Waiting records are counted, not tied to their entries, which lets
  -- any free entry be reused while the count still holds one back. False
  -- frees them at the hand-off to the writer, which keeps the run short.
  RECORDS_WAIT_FOR_HOST: false;

-- With records waiting for the host the full model runs about ten minutes, so
-- make model checks that rule again with one candidate per slot.
-- variant slot_protocol_host: RECORDS_WAIT_FOR_HOST true, CANDIDATES 1

type
  entry_t: scalarset(ENTRIES);
  context_t: 0..CONTEXTS-1;
  size_t: 0..SIZES-1;
  size_count_t: 1..SIZES;
  generation_t: 0..GENERATIONS-1;
  key_t: 0..KEYS-1;
  flight_t: scalarset(IN_FLIGHT);
  candidate_count_t: 0..CANDIDATES;

  decode_state_t: enum { DECODE_PENDING, DECODE_RUNNING, DECODE_FINISHED };
  head_t: enum { HEAD_NONE, HEAD_OPEN, HEAD_DCI, HEAD_CLOSE };

  tag_t: record
    context: context_t;
    entry: entry_t;
    size: size_t;
    generation: generation_t;
  end;

  decode_t: record
    state: decode_state_t;
    key: key_t;
    running: boolean;
    attached: array [entry_t] of boolean;
  end;

  entry_rec_t: record
    busy: boolean;
    context: context_t;
    generation: generation_t;
    waiting: 0..SIZES;
    passed: boolean;
    owns: array [size_t] of boolean;
    decode: array [size_t] of decode_t;
  end;

  slot_rec_t: record
    open: boolean;
    holds_region: boolean;
    closed: boolean;
    expired: boolean;
    admitted: candidate_count_t;
    recorded: candidate_count_t;
    done_sent: boolean;
  end;

  flight_rec_t: record
    valid: boolean;
    tag: tag_t;
    stale: boolean;
  end;

  outcome_rec_t: record
    valid: boolean;
    tag: tag_t;
    ok: boolean;
    stale: boolean;
  end;

var
  -- host and job ring
  opened: 0..SLOTS;
  current_valid: boolean;
  current: context_t;
  current_candidates: candidate_count_t;
  head: head_t;
  head_region: boolean;
  head_key: key_t;
  head_sizes: size_count_t;

  -- gather region ownership
  region_held: boolean;
  region_owner: context_t;

  -- sequencer
  table: array [entry_t] of entry_rec_t;
  slots: array [context_t] of slot_rec_t;

  -- result writer: records of freed entries that the host has not taken
  records_waiting: 0..ENTRIES;

  -- gather and core
  flights: array [flight_t] of flight_rec_t;
  outcome: outcome_rec_t;
  abort_busy: array [context_t] of boolean;

-- Helpers

function open_slots(): 0..CONTEXTS;
var count: 0..CONTEXTS;
begin
  count := 0;
  for c: context_t do
    if slots[c].open then count := count + 1; endif;
  endfor;
  return count;
end;

function free_entry_exists(): boolean;
var count: 0..ENTRIES;
begin
  count := 0;
  for e: entry_t do
    if !table[e].busy then count := count + 1; endif;
  endfor;
  return count > records_waiting;
end;

function flights_used(): 0..IN_FLIGHT;
var count: 0..IN_FLIGHT;
begin
  count := 0;
  for f: flight_t do
    if flights[f].valid then count := count + 1; endif;
  endfor;
  return count;
end;

-- A context is reusable once its abort is over and no outcome of it waits at the core
function context_reusable(c: context_t): boolean;
begin
  if !OPEN_WAITS_FOR_ABORT then return true; endif;
  if abort_busy[c] then return false; endif;
  if outcome.valid then
    if outcome.tag.context = c then return false; endif;
  endif;
  return true;
end;

function open_admissible(): boolean;
var context_free: boolean;
begin
  context_free := false;
  for c: context_t do
    if !slots[c].open & context_reusable(c) then
      context_free := true;
    endif;
  endfor;
  return open_slots() < CONTEXTS & context_free & !(head_region & region_held);
end;

function head_admissible(): boolean;
begin
  switch head
    case HEAD_NONE: return false;
    case HEAD_OPEN: return open_admissible();
    case HEAD_DCI: return free_entry_exists();
    case HEAD_CLOSE: return true;
  endswitch;
end;

-- The reader cannot admit its next descriptor
function reader_blocked(): boolean;
begin
  return head != HEAD_NONE & !head_admissible();
end;

function size_key(key: key_t; size: size_t): key_t;
begin
  return (key + size) % KEYS;
end;

-- Marks every job and outcome of a freed entry, so a later acceptance can be caught
procedure mark_stale(e: entry_t);
begin
  for f: flight_t do
    if flights[f].valid then
      if flights[f].tag.entry = e then flights[f].stale := true; endif;
    endif;
  endfor;
  if outcome.valid then
    if outcome.tag.entry = e then outcome.stale := true; endif;
  endif;
end;

procedure free_entry(e: entry_t);
var generation: generation_t;
begin
  generation := (table[e].generation + 1) % GENERATIONS;
  mark_stale(e);
  undefine table[e];
  table[e].busy := false;
  table[e].generation := generation;
end;

procedure clear_flight(f: flight_t);
begin
  undefine flights[f];
  flights[f].valid := false;
end;

procedure clear_outcome();
begin
  undefine outcome;
  outcome.valid := false;
end;

procedure clear_head();
begin
  undefine head_region;
  undefine head_key;
  undefine head_sizes;
  head := HEAD_NONE;
end;

procedure clear_slot(c: context_t);
begin
  undefine slots[c];
  slots[c].open := false;
end;

procedure reset_model();
begin
  opened := 0;
  current_valid := false;
  undefine current;
  current_candidates := 0;
  clear_head();
  region_held := false;
  undefine region_owner;
  for e: entry_t do
    undefine table[e];
    table[e].busy := false;
    table[e].generation := 0;
  endfor;
  records_waiting := 0;
  for c: context_t do
    clear_slot(c);
    abort_busy[c] := false;
  endfor;
  for f: flight_t do
    clear_flight(f);
  endfor;
  clear_outcome();
end;

startstate "reset"
begin
  reset_model();
end;

-- Firmware writes the next descriptor

ruleset region: boolean do
  rule "firmware writes slot_open"
    head = HEAD_NONE & !current_valid & opened < SLOTS
  ==>
  begin
    head := HEAD_OPEN;
    head_region := region;
  end;
end;

ruleset key: key_t; sizes: size_count_t do
  rule "firmware writes dci"
    head = HEAD_NONE & current_valid & current_candidates < CANDIDATES
  ==>
  begin
    head := HEAD_DCI;
    head_key := key;
    head_sizes := sizes;
  end;
end;

rule "firmware writes slot_close"
  head = HEAD_NONE & current_valid
==>
begin
  head := HEAD_CLOSE;
end;

-- Admission

rule "admit slot_open"
  head = HEAD_OPEN & open_admissible()
==>
var context: context_t;
begin
  undefine context;
  for c: context_t do
    if isundefined(context) & !slots[c].open & context_reusable(c) then
      context := c;
    endif;
  endfor;

  slots[context].open := true;
  slots[context].holds_region := head_region;
  slots[context].closed := false;
  slots[context].expired := false;
  slots[context].admitted := 0;
  slots[context].recorded := 0;
  slots[context].done_sent := false;

  -- claim to gather
  if head_region then
    assert !region_held "claim of a held region";
    region_held := true;
    region_owner := context;
  endif;

  current_valid := true;
  current := context;
  current_candidates := 0;
  opened := opened + 1;
  clear_head();
end;

rule "admit slot_close"
  head = HEAD_CLOSE
==>
begin
  assert current_valid "slot_close without a current slot";
  slots[current].closed := true;
  current_valid := false;
  undefine current;
  current_candidates := 0;
  clear_head();
end;

-- A candidate answered at once (error or late) is counted but needs no decode
rule "admit dci answered at once"
  head = HEAD_DCI & free_entry_exists() &
  (!slots[current].holds_region | slots[current].expired)
==>
begin
  slots[current].admitted := slots[current].admitted + 1;
  slots[current].recorded := slots[current].recorded + 1;
  current_candidates := current_candidates + 1;
  clear_head();
end;

-- Each size either owns a new decode or attaches to a pending decode with its key
ruleset attach0: boolean; target0: entry_t; target_size0: size_t;
        attach1: boolean; target1: entry_t; target_size1: size_t do
  rule "admit dci with decodes"
    head = HEAD_DCI & free_entry_exists() &
    slots[current].holds_region & !slots[current].expired &
    (head_sizes = 2 | !attach1)
  ==>
  var e: entry_t;
      attach: boolean;
      target: entry_t;
      target_size: size_t;
      ok: boolean;
  begin
    undefine e;
    for f: entry_t do
      if isundefined(e) & !table[f].busy then e := f; endif;
    endfor;

    -- check every attach choice before changing anything
    ok := true;
    for s: size_t do
      if s < head_sizes then
        if s = 0 then attach := attach0; target := target0; target_size := target_size0;
        else attach := attach1; target := target1; target_size := target_size1; endif;
        if attach then
          if target = e | !table[target].busy then
            ok := false;
          elsif table[target].context != current | !table[target].owns[target_size] then
            ok := false;
          elsif table[target].decode[target_size].state != DECODE_PENDING |
                table[target].decode[target_size].key != size_key(head_key, s) then
            ok := false;
          endif;
        endif;
      endif;
    endfor;

    if ok then
      table[e].busy := true;
      table[e].context := current;
      table[e].waiting := head_sizes;
      table[e].passed := false;
      for s: size_t do
        table[e].owns[s] := false;
      endfor;

      for s: size_t do
        if s < head_sizes then
          if s = 0 then attach := attach0; target := target0; target_size := target_size0;
          else attach := attach1; target := target1; target_size := target_size1; endif;
          if attach then
            table[target].decode[target_size].attached[e] := true;
          else
            table[e].owns[s] := true;
            table[e].decode[s].state := DECODE_PENDING;
            table[e].decode[s].key := size_key(head_key, s);
            table[e].decode[s].running := false;
            for a: entry_t do
              table[e].decode[s].attached[a] := (a = e);
            endfor;
          endif;
        endif;
      endfor;

      slots[current].admitted := slots[current].admitted + 1;
      current_candidates := current_candidates + 1;
      clear_head();
    endif;
  end;
end;

-- Dispatch to gather: eligible once slot_close is in or the reader is blocked

ruleset e: entry_t; s: size_t do
  rule "dispatch"
    table[e].busy & table[e].owns[s] & table[e].decode[s].state = DECODE_PENDING &
    (slots[table[e].context].closed | reader_blocked()) &
    flights_used() < IN_FLIGHT &
    (!DISPATCH_WAITS_FOR_ABORT | !abort_busy[table[e].context])
  ==>
  var placed: boolean;
  begin
    assert !slots[table[e].context].expired "dispatch in an expired slot";
    table[e].decode[s].state := DECODE_RUNNING;
    table[e].decode[s].running := true;
    placed := false;
    for f: flight_t do
      if !placed & !flights[f].valid then
        flights[f].valid := true;
        flights[f].tag.context := table[e].context;
        flights[f].tag.entry := e;
        flights[f].tag.size := s;
        flights[f].tag.generation := table[e].generation;
        flights[f].stale := false;
        placed := true;
      endif;
    endfor;
  end;
end;

-- Gather and core

ruleset f: flight_t; ok: boolean do
  rule "core hands back an outcome"
    flights[f].valid & !outcome.valid
  ==>
  begin
    outcome.valid := true;
    outcome.tag := flights[f].tag;
    outcome.ok := ok;
    outcome.stale := flights[f].stale;
    clear_flight(f);
  end;
end;

ruleset c: context_t do
  rule "core finishes an abort"
    abort_busy[c]
  ==>
  var e: entry_t;
      s: size_t;
  begin
    for f: flight_t do
      if flights[f].valid then
        if flights[f].tag.context = c then
          e := flights[f].tag.entry;
          s := flights[f].tag.size;
          -- a job may only be dropped if the sequencer gave up on it
          if table[e].busy & table[e].generation = flights[f].tag.generation &
             table[e].context = c then
            if table[e].owns[s] then
              assert !table[e].decode[s].running "abort dropped a running decode of a live slot";
            endif;
          endif;
          clear_flight(f);
        endif;
      endif;
    endfor;
    abort_busy[c] := false;
  end;
end;

-- Outcome acceptance: tag and running mark must match, anything else is discarded

rule "accept outcome"
  outcome.valid
==>
var e: entry_t;
    s: size_t;
    live: boolean;
begin
  e := outcome.tag.entry;
  s := outcome.tag.size;
  live := false;
  if table[e].busy then
    if table[e].context = outcome.tag.context & table[e].generation = outcome.tag.generation &
       table[e].owns[s] then
      live := table[e].decode[s].running;
    endif;
  endif;

  if live then
    assert !outcome.stale "outcome merged into a reused entry";
    assert table[e].decode[s].state = DECODE_RUNNING "outcome for a decode that is not running";
    table[e].decode[s].state := DECODE_FINISHED;
    table[e].decode[s].running := false;
    for a: entry_t do
      if table[e].decode[s].attached[a] then
        assert table[a].busy & table[a].waiting > 0 "merge into an entry that waits for nothing";
        table[a].waiting := table[a].waiting - 1;
        if outcome.ok then table[a].passed := true; endif;
      endif;
    endfor;
  endif;
  clear_outcome();
end;

-- Completion: the record is handed to the writer and the entry is freed

ruleset e: entry_t do
  rule "complete candidate"
    table[e].busy & table[e].waiting = 0 &
    -- an owner stays while candidates attached to its pending decodes wait
    forall s: size_t do
      !table[e].owns[s] | table[e].decode[s].state = DECODE_FINISHED
    endforall
  ==>
  var c: context_t;
  begin
    c := table[e].context;
    assert slots[c].open "record for a slot that is done";
    assert slots[c].recorded < slots[c].admitted "second record of a candidate";
    slots[c].recorded := slots[c].recorded + 1;
    free_entry(e);
    if RECORDS_WAIT_FOR_HOST then
      records_waiting := records_waiting + 1;
    endif;
  end;
end;

-- The host takes records in any order, which covers the writer's own order

rule "host takes record"
  records_waiting > 0
==>
begin
  records_waiting := records_waiting - 1;
end;

-- Deadline expiry: drop pending decodes, clear running marks, abort in gather and core

ruleset c: context_t do
  rule "deadline expires"
    slots[c].open & !slots[c].expired & !slots[c].done_sent
  ==>
  begin
    slots[c].expired := true;
    abort_busy[c] := true;
    for e: entry_t do
      if table[e].busy then
        if table[e].context = c then
          table[e].waiting := 0;
          for s: size_t do
            if table[e].owns[s] then
              table[e].decode[s].state := DECODE_FINISHED;
              table[e].decode[s].running := false;
            endif;
          endfor;
        endif;
      endif;
    endfor;
  end;
end;

-- slot_done after slot_close and every record, released to gather when the host takes it

ruleset c: context_t do
  rule "slot_done"
    slots[c].open & slots[c].closed & !slots[c].done_sent &
    slots[c].recorded = slots[c].admitted &
    !(exists e: entry_t do table[e].busy & table[e].context = c endexists)
  ==>
  begin
    if RECORDS_WAIT_FOR_HOST then
      slots[c].done_sent := true;
    else
      if slots[c].holds_region then
        assert region_held & region_owner = c "release of a region the slot does not hold";
        region_held := false;
        undefine region_owner;
      endif;
      clear_slot(c);
    endif;
  end;

  rule "host takes slot_done"
    slots[c].open & slots[c].done_sent
  ==>
  begin
    if slots[c].holds_region then
      assert region_held & region_owner = c "release of a region the slot does not hold";
      region_held := false;
      undefine region_owner;
    endif;
    clear_slot(c);
  end;
end;

-- All slots of the run done: start again, which also keeps deadlock detection meaningful

rule "run complete"
  opened = SLOTS & !current_valid & head = HEAD_NONE & open_slots() = 0 &
  flights_used() = 0 & !outcome.valid &
  forall c: context_t do !abort_busy[c] endforall &
  records_waiting = 0
==>
begin
  reset_model();
end;

invariant "table entries belong to open slots"
  forall e: entry_t do
    table[e].busy -> slots[table[e].context].open
  endforall;

invariant "at most two decodes in the engine and one in gather"
  flights_used() <= IN_FLIGHT;

invariant "a running mark has its job in flight or its outcome waiting"
  forall e: entry_t do
    forall s: size_t do
      (table[e].busy & table[e].owns[s]) ->
        (table[e].decode[s].running ->
          ((exists f: flight_t do
              flights[f].valid & flights[f].tag.entry = e & flights[f].tag.size = s &
              flights[f].tag.generation = table[e].generation endexists) |
           (outcome.valid & outcome.tag.entry = e & outcome.tag.size = s &
            outcome.tag.generation = table[e].generation)))
    endforall
  endforall;
