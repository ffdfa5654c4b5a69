-- PBCH history: keeps and combines of history candidates over two open slots, their start
-- order, the combine pass in rate recovery, expiry, abort and reset

-- Each rule switched off must fail with its message. make model runs these at two
-- candidates, where every one fails within a second.
-- counterexample history_start_order: CANDIDATES 2, HISTORY_START_ORDER false => history passes out of admission order
-- counterexample history_sharing: CANDIDATES 2, NO_HISTORY_SHARING false => a history candidate is answered by another hypothesis
-- counterexample history_tag_check: CANDIDATES 2, TAG_CHECK false => a combine reads another burst
-- counterexample history_same_tag: CANDIDATES 2, KEEP_SKIPS_SAME_TAG false => a combine skips an entry whose keep reported kept
-- counterexample history_abort: CANDIDATES 2, ABORT_INVALIDATES_KEEP false => a combine reads a partly written entry
-- counterexample history_expiry: CANDIDATES 2, PASS_SEES_EXPIRY false => a candidate already answered changes an entry
-- counterexample history_reset: CANDIDATES 2, RESET_CLEARS_HISTORY false => a combine reads a burst from before a reset

const
  ENTRIES: 2;
  -- the fewest with which a new burst finds a tag not in use while an entry holds another
  TAGS: 3;
  CANDIDATES: 3;

  -- Rules of the design, each can be switched off to see its counterexample
  HISTORY_START_ORDER: true;
  NO_HISTORY_SHARING: true;
  TAG_CHECK: true;
  KEEP_SKIPS_SAME_TAG: true;
  ABORT_INVALIDATES_KEEP: true;
  -- Not in the plan: rate recovery starts and ends no pass of an expired slot, without
  -- waiting for the abort, because the slot's candidates are answered at the expiry.
  PASS_SEES_EXPIRY: true;
  RESET_CLEARS_HISTORY: true;

type
  -- entries and tags are only compared, so states that differ by a renaming of either are
  -- explored once
  entry_t: scalarset(ENTRIES);
  tag_t: scalarset(TAGS);
  candidate_t: 0..CANDIDATES-1;
  candidate_count_t: 0..CANDIDATES;
  slot_t: 0..1;
  slot_count_t: 0..2;

  stage_t: enum { STAGE_PENDING, STAGE_SHARED, STAGE_QUEUED, STAGE_PASS, STAGE_GONE };

  -- valid and tag are the hardware's. data, whole and stale say what the rows hold: the
  -- burst named by data, all rows of it, and whether it is a burst from before a reset.
  history_rec_t: record
    valid: boolean;
    tag: tag_t;
    data: tag_t;
    whole: boolean;
    stale: boolean;
  end;

  -- what firmware counts on from earlier runs: the entry holds this tag
  carry_rec_t: record
    valid: boolean;
    tag: tag_t;
  end;

  candidate_rec_t: record
    stage: stage_t;
    recorded: boolean;
    slot: slot_t;
    keep: boolean;
    keep_entry: entry_t;
    keep_tag: tag_t;
    -- the mask and the tag named for each of its entries, until the pass starts
    combine: array [entry_t] of boolean;
    named: array [entry_t] of tag_t;
    -- the candidate whose decode answers this one, if not its own
    owner: candidate_t;
    -- the keep writes its entry (set at the pass start) and the kept bit (at the pass end)
    writes: boolean;
    kept: boolean;
  end;

  slot_rec_t: record
    opened: boolean;
    tag: tag_t;
    expired: boolean;
    abort_busy: boolean;
  end;

var
  history: array [entry_t] of history_rec_t;
  carry: array [entry_t] of carry_rec_t;

  -- one run: up to two slots, both open, and their candidates in admission order
  opened: slot_count_t;
  writes_done: boolean;
  slots: array [slot_t] of slot_rec_t;
  admitted: candidate_count_t;
  candidates: array [candidate_t] of candidate_rec_t;

  -- rate recovery takes dispatched history jobs in dispatch order
  queue: array [candidate_t] of candidate_t;
  queue_count: candidate_count_t;

  -- candidates below this one may start no more passes
  pass_floor: candidate_count_t;

-- Helpers

function before_pass(c: candidate_t): boolean;
begin
  return candidates[c].stage = STAGE_PENDING | candidates[c].stage = STAGE_SHARED |
         candidates[c].stage = STAGE_QUEUED;
end;

-- A tag firmware must not give to a new burst: an entry may hold it, firmware counts on
-- it, an open slot's burst has it, or a waiting candidate names it
function tag_in_use(t: tag_t): boolean;
begin
  for k: entry_t do
    -- an entry with no data is invalid
    if !isundefined(history[k].data) then
      if !history[k].stale then
        if history[k].data = t then return true; endif;
        if history[k].valid then
          if history[k].tag = t then return true; endif;
        endif;
      endif;
    endif;
    if carry[k].valid then
      if carry[k].tag = t then return true; endif;
    endif;
  endfor;
  for s: slot_t do
    if s < opened then
      if slots[s].tag = t then return true; endif;
    endif;
  endfor;
  for c: candidate_t do
    if c < admitted then
      if before_pass(c) then
        for k: entry_t do
          if candidates[c].combine[k] then
            if candidates[c].named[k] = t then return true; endif;
          endif;
        endfor;
      endif;
    endif;
  endfor;
  return false;
end;

-- Firmware counts on entry k holding tag t for the candidate admitted after the first
-- limit ones: the last keep of k before it has tag t, and it or an earlier keep of k with
-- tag t, with no keep of another tag between them, was kept
function promised(limit: candidate_count_t; k: entry_t; t: tag_t): boolean;
var i: candidate_count_t;
begin
  i := limit;
  while i > 0 do
    i := i - 1;
    if candidates[i].keep then
      if candidates[i].keep_entry = k then
        if candidates[i].keep_tag != t then return false; endif;
        if candidates[i].kept then return true; endif;
      endif;
    endif;
  endwhile;
  if carry[k].valid then
    return carry[k].tag = t;
  endif;
  return false;
end;

function older_waits(c: candidate_t): boolean;
begin
  for i: candidate_t do
    if i < c then
      if candidates[i].stage = STAGE_PENDING then return true; endif;
      if candidates[i].stage = STAGE_SHARED & !candidates[i].recorded then return true; endif;
    endif;
  endfor;
  return false;
end;

procedure answer(c: candidate_t);
begin
  assert !candidates[c].recorded "second record of a candidate";
  candidates[c].recorded := true;
end;

-- Only the keep and its kept bit stay of a candidate that is gone
procedure retire(c: candidate_t);
begin
  candidates[c].stage := STAGE_GONE;
  undefine candidates[c].combine;
  undefine candidates[c].named;
  undefine candidates[c].owner;
  undefine candidates[c].writes;
  undefine candidates[c].slot;
end;

procedure forget_data(k: entry_t);
begin
  undefine history[k].data;
  undefine history[k].whole;
  undefine history[k].stale;
end;

procedure pop_queue();
begin
  for i: candidate_t do
    if i + 1 < queue_count then
      queue[i] := queue[i + 1];
    endif;
  endfor;
  queue_count := queue_count - 1;
  undefine queue[queue_count];
end;

-- An expiry or an abort stops the pass of the queue's head
procedure cut_pass();
var c: candidate_t;
    k: entry_t;
begin
  c := queue[0];
  if candidates[c].keep then
    if candidates[c].writes then
      k := candidates[c].keep_entry;
      if !history[k].valid then
        undefine history[k].tag;
        forget_data(k);
      endif;
    endif;
  endif;
  retire(c);
  pop_queue();
end;

-- The abort: the pass of the slot is cut and its queued jobs dropped
procedure abort(s: slot_t);
var remaining: candidate_count_t;
    c: candidate_t;
begin
  if queue_count > 0 then
    if candidates[queue[0]].stage = STAGE_PASS then
      if candidates[queue[0]].slot = s then cut_pass(); endif;
    endif;
  endif;
  remaining := 0;
  for i: candidate_t do
    if i < queue_count then
      c := queue[i];
      if candidates[c].slot = s then
        retire(c);
      else
        queue[remaining] := c;
        remaining := remaining + 1;
      endif;
    endif;
  endfor;
  for i: candidate_t do
    if i >= remaining then undefine queue[i]; endif;
  endfor;
  queue_count := remaining;
end;

procedure clear_run();
begin
  opened := 0;
  writes_done := false;
  for s: slot_t do
    undefine slots[s];
    slots[s].opened := false;
  endfor;
  admitted := 0;
  undefine candidates;
  undefine queue;
  queue_count := 0;
  pass_floor := 0;
end;

startstate "power on"
begin
  for k: entry_t do
    history[k].valid := false;
    undefine history[k].tag;
    forget_data(k);
    carry[k].valid := false;
    undefine carry[k].tag;
  endfor;
  clear_run();
end;

-- Firmware: each slot carries one burst, and its burst gets a tag that is not in use

ruleset t: tag_t do
  rule "firmware opens a slot"
    !writes_done & opened < 2 & !tag_in_use(t)
  ==>
  begin
    slots[opened].opened := true;
    slots[opened].tag := t;
    slots[opened].expired := false;
    slots[opened].abort_busy := false;
    opened := opened + 1;
  end;
end;

rule "firmware ends the run"
  !writes_done & opened > 0
==>
begin
  writes_done := true;
end;

-- A history candidate of the current slot. It keeps its slot's burst into keep_entry
-- if keep is set, and combines up to two entries, each under a tag in use. Firmware
-- never names an entry twice, and a keep entry in its own mask is answered with error.
ruleset keep: boolean; keep_entry: entry_t; combines: 0..2;
        first: entry_t; first_tag: tag_t; second: entry_t; second_tag: tag_t do
  rule "firmware posts a history candidate"
    !writes_done & opened > 0 & admitted < CANDIDATES &
    (keep | combines > 0) &
    (combines < 2 | first != second) &
    (combines < 1 | tag_in_use(first_tag)) & (combines < 2 | tag_in_use(second_tag))
  ==>
  var c: candidate_t;
      refused: boolean;
  begin
    c := admitted;
    admitted := admitted + 1;
    candidates[c].slot := opened - 1;
    candidates[c].recorded := false;
    candidates[c].keep := keep;
    if keep then
      candidates[c].keep_entry := keep_entry;
      candidates[c].keep_tag := slots[opened - 1].tag;
    endif;
    for k: entry_t do
      candidates[c].combine[k] := false;
    endfor;
    if combines >= 1 then
      candidates[c].combine[first] := true;
      candidates[c].named[first] := first_tag;
    endif;
    if combines = 2 then
      candidates[c].combine[second] := true;
      candidates[c].named[second] := second_tag;
    endif;
    candidates[c].kept := false;

    refused := false;
    if keep then refused := candidates[c].combine[keep_entry]; endif;
    if refused | slots[opened - 1].expired then
      answer(c);
      retire(c);
    else
      candidates[c].stage := STAGE_PENDING;
    endif;
  end;
end;

-- Deduplication, which the design leaves out for history candidates: the candidate just
-- admitted attaches to an older pending decode of its slot

ruleset c: candidate_t; e: candidate_t do
  rule "admission shares a decode"
    !NO_HISTORY_SHARING & c + 1 = admitted & e < c &
    candidates[c].stage = STAGE_PENDING & candidates[e].stage = STAGE_PENDING
  ==>
  begin
    if candidates[e].slot = candidates[c].slot then
      candidates[c].stage := STAGE_SHARED;
      candidates[c].owner := e;
    endif;
  end;
end;

-- Dispatch: readiness, slot eligibility and room in flight are free, so any pending decode
-- may go unless an older history candidate still waits

ruleset c: candidate_t do
  rule "dispatch"
    c < admitted & candidates[c].stage = STAGE_PENDING &
    (!HISTORY_START_ORDER | !older_waits(c))
  ==>
  begin
    candidates[c].stage := STAGE_QUEUED;
    queue[queue_count] := c;
    queue_count := queue_count + 1;
  end;
end;

-- The combine pass of the queue's head

rule "pass starts"
  queue_count > 0 &
  candidates[queue[0]].stage = STAGE_QUEUED &
  (!PASS_SEES_EXPIRY | !slots[candidates[queue[0]].slot].expired)
==>
var c: candidate_t;
    k: entry_t;
    t: tag_t;
    used: boolean;
begin
  c := queue[0];
  assert c >= pass_floor "history passes out of admission order";
  pass_floor := c + 1;

  -- the combined set
  for j: entry_t do
    if candidates[c].combine[j] then
      used := false;
      if history[j].valid then
        used := !TAG_CHECK | history[j].tag = candidates[c].named[j];
      endif;
      if used then
        assert !history[j].stale "a combine reads a burst from before a reset";
        assert history[j].whole "a combine reads a partly written entry";
        assert history[j].data = candidates[c].named[j] "a combine reads another burst";
      else
        assert !promised(c, j, candidates[c].named[j])
          "a combine skips an entry whose keep reported kept";
      endif;
    endif;
  endfor;

  -- the keep
  if candidates[c].keep then
    k := candidates[c].keep_entry;
    t := candidates[c].keep_tag;
    candidates[c].writes := true;
    if KEEP_SKIPS_SAME_TAG & history[k].valid then
      if history[k].tag = t then candidates[c].writes := false; endif;
    endif;
    if candidates[c].writes then
      assert !candidates[c].recorded "a candidate already answered changes an entry";
      if ABORT_INVALIDATES_KEEP then
        history[k].valid := false;
        undefine history[k].tag;
      endif;
      history[k].data := t;
      history[k].whole := false;
      history[k].stale := false;
    endif;
  endif;

  undefine candidates[c].combine;
  undefine candidates[c].named;
  candidates[c].stage := STAGE_PASS;
end;

-- The pass ends, and the decode that follows answers the candidate and any that share it

rule "pass ends"
  queue_count > 0 &
  candidates[queue[0]].stage = STAGE_PASS &
  (!PASS_SEES_EXPIRY | !slots[candidates[queue[0]].slot].expired)
==>
var c: candidate_t;
    k: entry_t;
    t: tag_t;
begin
  c := queue[0];
  if candidates[c].keep then
    k := candidates[c].keep_entry;
    t := candidates[c].keep_tag;
    if candidates[c].writes then
      assert !candidates[c].recorded "a candidate already answered changes an entry";
      history[k].valid := true;
      history[k].tag := t;
      history[k].whole := true;
    endif;
    candidates[c].kept := false;
    if history[k].valid then
      candidates[c].kept := history[k].tag = t;
    endif;
    if candidates[c].kept then
      assert history[k].whole & history[k].data = t & !history[k].stale
        "kept bit over rows of another burst";
    endif;
  endif;

  if !candidates[c].recorded then
    answer(c);
    for i: candidate_t do
      if i < admitted then
        if candidates[i].stage = STAGE_SHARED then
          if candidates[i].owner = c then
            assert NO_HISTORY_SHARING "a history candidate is answered by another hypothesis";
            answer(i);
            retire(i);
          endif;
        endif;
      endif;
    endfor;
  endif;
  retire(c);
  pop_queue();
end;

-- Deadline expiry: candidates not yet answered get late. The abort follows at once when
-- the pass sees the expiry itself, and otherwise as a step of its own.

ruleset s: slot_t do
  rule "deadline expires"
    s < opened & !slots[s].expired
  ==>
  begin
    slots[s].expired := true;
    for c: candidate_t do
      if c < admitted then
        if candidates[c].stage != STAGE_GONE then
          if candidates[c].slot = s then
            if !candidates[c].recorded then answer(c); endif;
            if candidates[c].stage = STAGE_PENDING | candidates[c].stage = STAGE_SHARED then
              retire(c);
            endif;
          endif;
        endif;
      endif;
    endfor;
    if PASS_SEES_EXPIRY then
      abort(s);
    else
      slots[s].abort_busy := true;
    endif;
  end;

  rule "abort"
    slots[s].opened & slots[s].abort_busy
  ==>
  begin
    abort(s);
    slots[s].abort_busy := false;
  end;
end;

-- Soft or hard reset, at any time: no records, and the history's valid bits cleared

rule "reset"
  true
==>
begin
  for k: entry_t do
    if RESET_CLEARS_HISTORY then
      history[k].valid := false;
      undefine history[k].tag;
      forget_data(k);
    elsif history[k].valid then
      history[k].stale := true;
    else
      undefine history[k].tag;
      forget_data(k);
    endif;
    carry[k].valid := false;
    undefine carry[k].tag;
  endfor;
  clear_run();
end;

-- Every candidate answered: what firmware counts on is carried into the next run

rule "run complete"
  writes_done & queue_count = 0 &
  forall c: candidate_t do c < admitted -> candidates[c].stage = STAGE_GONE endforall &
  forall s: slot_t do !slots[s].opened | !slots[s].abort_busy endforall
==>
var found: boolean;
    t: tag_t;
begin
  for k: entry_t do
    found := false;
    undefine t;
    for c: candidate_t do
      if c < admitted then
        if candidates[c].keep then
          if candidates[c].keep_entry = k then
            found := true;
            t := candidates[c].keep_tag;
          endif;
        endif;
      endif;
    endfor;
    if found then
      carry[k].valid := promised(admitted, k, t);
      if carry[k].valid then carry[k].tag := t; else undefine carry[k].tag; endif;
    endif;
  endfor;
  clear_run();
end;

invariant "a candidate that is gone has its record"
  forall c: candidate_t do
    (c < admitted & candidates[c].stage = STAGE_GONE) -> candidates[c].recorded
  endforall;
