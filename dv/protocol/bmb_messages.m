-- Read reorder, append hazard and abort, message level
--
-- Two descriptors A and B of one sequence, two physical pages, three slots and two
-- read IDs. A appends two chunks to page 1 and reads pages 0 and 1, B appends to page
-- 0 and reads page 1. The block table gives A's second chunk the same page as its
-- first, either on the next logical page or on a later one, and one descriptor is INT4
-- and the other INT8. The start state picks both. Every read and write may complete in
-- any order and any read or write response may carry an error. The host may abort the
-- sequence at any time.

const
  NUM_ITEMS: 6;
  NUM_PAGES: 2;
  NUM_SLOTS: 3;
  NUM_IDS: 2;
  NUM_DESC: 2;
  -- A chunk is one token, four writes for INT8 or FP8 and six for INT4
  INT8_WRITES: 4;
  INT4_WRITES: 6;

type
  item_t: 0..NUM_ITEMS-1;
  slot_t: 0..NUM_SLOTS-1;
  id_t: 0..NUM_IDS-1;
  desc_t: 0..NUM_DESC-1;
  page_t: 0..NUM_PAGES-1;
  burst_count_t: 0..2;
  write_count_t: 0..INT4_WRITES;
  pend_count_t: 0..2*INT4_WRITES;
  landed_t: 0..3*INT4_WRITES;
  step_t: enum {WAITING, SKIPPED, ALLOCATED, WRITING, DONE};

  item_r: record
    step: step_t;
    slot: slot_t;
    issued: burst_count_t;
    write_left: write_count_t;
    b_count: write_count_t;
  end;

  slot_r: record
    owner: item_t;
    expected: burst_count_t;
    done: burst_count_t;
  end;

  id_r: record
    busy: boolean;
    item: item_t;
    slot: slot_t;
    served: boolean;
    good: boolean;
  end;

var
  items: array [item_t] of item_r;
  slots: array [slot_t] of slot_r;
  ids: array [id_t] of id_r;
  landed: array [page_t] of landed_t;
  pending: array [desc_t] of pend_count_t;
  int4: array [desc_t] of boolean;
  aborted: array [desc_t] of boolean;
  bad_data: array [desc_t] of boolean;
  retired: array [desc_t] of boolean;
  quiet: boolean;
  next_item: 0..NUM_ITEMS;
  adjacent: boolean;

-- Program
function is_append(i: item_t): boolean;
begin
  return i = 0 | i = 1 | i = 4;
end;

-- A's second chunk opens its page again
function reopens(i: item_t): boolean;
begin
  return i = 1;
end;

function owner(i: item_t): desc_t;
begin
  if i <= 3 then return 0; else return 1; endif;
end;

function page_of(i: item_t): page_t;
begin
  if i = 2 | i = 4 then return 0; else return 1; endif;
end;

function append_page(d: desc_t): page_t;
begin
  if d = 0 then return 1; else return 0; endif;
end;

function writes(d: desc_t): write_count_t;
begin
  if int4[d] then return INT4_WRITES; else return INT8_WRITES; endif;
end;

-- A logical page holds one token here, so only an aliased page can pass the limit
function pend_max(d: desc_t): write_count_t;
begin
  return writes(d);
end;

function bursts(i: item_t): burst_count_t;
begin
  if is_append(i) then return 1; else return 2; endif;
end;

-- A page must hold exactly the appends of the reader and earlier descriptors
function data_good(i: item_t): boolean;
var expected: landed_t;
begin
  expected := 0;
  for j: item_t do
    if is_append(j) & owner(j) <= owner(i) & append_page(owner(j)) = page_of(i) then
      expected := expected + writes(owner(j));
    endif;
  endfor;
  return landed[page_of(i)] = expected;
end;

-- Slot and pending-append state
function slot_free(s: slot_t): boolean;
begin
  return isundefined(slots[s].owner);
end;

function slot_ready(s: slot_t): boolean;
begin
  return !slot_free(s) & slots[s].done = slots[s].expected;
end;

function any_free_slot(): boolean;
begin
  return exists s: slot_t do slot_free(s) endexists;
end;

function lowest_free_slot(): slot_t;
begin
  for s: slot_t do
    if slot_free(s) then return s; endif;
  endfor;
  error "no free slot";
end;

-- Checks of an append step that abort with PAGE_ALIAS
function page_alias(i: item_t): boolean;
begin
  if !is_append(i) then return false; endif;
  if reopens(i) & adjacent then return true; endif;
  return pending[owner(i)] + writes(owner(i)) > pend_max(owner(i));
end;

function repeats_page(d: desc_t): boolean;
begin
  return adjacent & exists i: item_t do reopens(i) & owner(i) = d endexists;
end;

function blocked(i: item_t): boolean;
begin
  for d: desc_t do
    if d <= owner(i) & append_page(d) = page_of(i) & pending[d] != 0 then return true; endif;
  endfor;
  return false;
end;

-- A read is in flight from its step until its slot is READY
function war_clear(i: item_t): boolean;
begin
  for j: item_t do
    if !is_append(j) & owner(j) < owner(i) & items[j].step = ALLOCATED
       & !slot_ready(items[j].slot) then
      return false;
    endif;
  endfor;
  return true;
end;

-- A tile is started once one of its pages has a slot
function tile_started(i: item_t): boolean;
begin
  for j: item_t do
    if j < i & !is_append(j) & owner(j) = owner(i) & items[j].step != SKIPPED then
      return true;
    endif;
  endfor;
  return false;
end;

-- Consumers take their items in program order
function next_of_kind(i: item_t): boolean;
begin
  for j: item_t do
    if j < i & is_append(j) = is_append(i) & items[j].step != SKIPPED
       & items[j].step != DONE & !(is_append(j) & items[j].step = WRITING) then
      return false;
    endif;
  endfor;
  return true;
end;

function desc_idle(d: desc_t): boolean;
begin
  for i: item_t do
    if owner(i) = d & items[i].step != SKIPPED & items[i].step != DONE then
      return false;
    endif;
  endfor;
  for r: id_t do
    if ids[r].busy & owner(ids[r].item) = d then return false; endif;
  endfor;
  return true;
end;

procedure release_slot(i: item_t);
begin
  undefine slots[items[i].slot];
  undefine items[i].slot;
  undefine items[i].issued;
end;

procedure finish_writes(i: item_t);
begin
  if items[i].write_left = 0 & items[i].b_count = 0 then
    items[i].step := DONE;
    undefine items[i].write_left;
    undefine items[i].b_count;
  endif;
end;

-- Start state: A's second chunk on the next logical page or a later one, and which
-- descriptor is INT4
ruleset next_page: boolean; int4_desc: desc_t do
  startstate
  begin
    adjacent := next_page;
    for d: desc_t do int4[d] := d = int4_desc; endfor;
    for i: item_t do
      undefine items[i];
      items[i].step := WAITING;
    endfor;
    for s: slot_t do undefine slots[s]; endfor;
    for r: id_t do
      undefine ids[r];
      ids[r].busy := false;
    endfor;
    for p: page_t do landed[p] := 0; endfor;
    for d: desc_t do
      pending[d] := 0;
      aborted[d] := false;
      bad_data[d] := false;
      retired[d] := false;
    endfor;
    quiet := false;
    next_item := 0;
  end;
endruleset;

-- Sched steps in program order
rule "step"
  next_item < NUM_ITEMS & !aborted[owner(next_item)] & !page_alias(next_item)
  & any_free_slot()
==>
var i: item_t;
var s: slot_t;
begin
  i := next_item;
  s := lowest_free_slot();
  slots[s].owner := i;
  slots[s].expected := bursts(i);
  slots[s].done := 0;
  items[i].step := ALLOCATED;
  items[i].slot := s;
  items[i].issued := 0;
  if is_append(i) then
    pending[owner(i)] := pending[owner(i)] + writes(owner(i));
  endif;
  next_item := next_item + 1;
endrule;

-- The next page of a started tile closes it with a slot that expects no burst
rule "closing step"
  next_item < NUM_ITEMS & aborted[owner(next_item)] & !is_append(next_item)
  & tile_started(next_item) & any_free_slot()
==>
var i: item_t;
var s: slot_t;
begin
  i := next_item;
  s := lowest_free_slot();
  slots[s].owner := i;
  slots[s].expected := 0;
  slots[s].done := 0;
  items[i].step := ALLOCATED;
  items[i].slot := s;
  items[i].issued := 0;
  next_item := next_item + 1;
endrule;

-- A chunk that fails a PAGE_ALIAS check is skipped and adds nothing to its entry
rule "page alias"
  next_item < NUM_ITEMS & !aborted[owner(next_item)] & page_alias(next_item)
==>
begin
  assert reopens(next_item) | pending[owner(next_item)] != 0 "token turned away from an empty entry";
  aborted[owner(next_item)] := true;
  items[next_item].step := SKIPPED;
  next_item := next_item + 1;
endrule;

rule "skip"
  next_item < NUM_ITEMS & aborted[owner(next_item)]
  & (is_append(next_item) | !tile_started(next_item))
==>
begin
  items[next_item].step := SKIPPED;
  next_item := next_item + 1;
endrule;

-- Burst stage: the first burst of a page read waits for its entries
ruleset i: item_t do
  rule "burst"
    items[i].step = ALLOCATED & items[i].issued < slots[items[i].slot].expected
    & !aborted[owner(i)] & (items[i].issued > 0 | is_append(i) | !blocked(i))
    & exists r: id_t do !ids[r].busy endexists
  ==>
  var r: id_t;
  begin
    r := 0;
    while ids[r].busy do r := r + 1; endwhile;
    ids[r].busy := true;
    ids[r].item := i;
    ids[r].slot := items[i].slot;
    ids[r].served := false;
    items[i].issued := items[i].issued + 1;
  endrule;

  rule "cancel"
    items[i].step = ALLOCATED & items[i].issued < slots[items[i].slot].expected
    & aborted[owner(i)]
  ==>
  begin
    slots[items[i].slot].expected := items[i].issued;
  endrule;
endruleset;

-- Memory and read responses
ruleset r: id_t do
  rule "serve read"
    ids[r].busy & !ids[r].served
  ==>
  begin
    ids[r].served := true;
    ids[r].good := is_append(ids[r].item) | data_good(ids[r].item);
  endrule;
endruleset;

ruleset r: id_t; fault: boolean do
  rule "read response"
    ids[r].busy & ids[r].served & (!fault | !quiet)
  ==>
  var i: item_t;
  var s: slot_t;
  begin
    i := ids[r].item;
    s := ids[r].slot;
    assert !slot_free(s) & slots[s].owner = i "burst delivered to a slot its item no longer owns";
    assert slots[s].done < slots[s].expected "burst beyond the expected count";
    -- Short data needs an abort of the reader or an earlier descriptor, which stays set.
    -- Checking here and not only at retirement keeps the failing runs of the variants short.
    assert ids[r].good | exists e: desc_t do e <= owner(i) & aborted[e] endexists
      "stale or early page data";
    slots[s].done := slots[s].done + 1;
    if !ids[r].good then bad_data[owner(i)] := true; endif;
    if fault then aborted[owner(i)] := true; endif;
    undefine ids[r];
    ids[r].busy := false;
  endrule;
endruleset;

-- Aborts

-- From every state the run must also finish without further error or host abort,
-- because an abort always ends the run and would otherwise hide a hang.
rule "no further aborts"
  !quiet
==>
begin
  quiet := true;
endrule;
rule "abort later descriptor"
  aborted[0] & !aborted[1]
==>
begin
  aborted[1] := true;
endrule;

rule "host abort"
  !quiet & exists d: desc_t do !retired[d] & !aborted[d] endexists
==>
begin
  for d: desc_t do
    if !retired[d] then aborted[d] := true; endif;
  endfor;
endrule;

-- Consumers
ruleset i: item_t do
  rule "consume page"
    !is_append(i) & items[i].step = ALLOCATED & slot_ready(items[i].slot) & next_of_kind(i)
  ==>
  begin
    release_slot(i);
    items[i].step := DONE;
  endrule;

  rule "take append rows"
    is_append(i) & items[i].step = ALLOCATED & slot_ready(items[i].slot) & next_of_kind(i)
    & (aborted[owner(i)] | war_clear(i))
  ==>
  begin
    release_slot(i);
    items[i].step := WRITING;
    items[i].write_left := writes(owner(i));
    items[i].b_count := 0;
  endrule;

  -- A write lands as it issues. Every read that may overlap it waits for its B response
  -- or, from an earlier descriptor, has returned before the issue, so a later landing
  -- adds no order that the properties can see.
  rule "append write"
    items[i].step = WRITING & items[i].write_left > 0 & !aborted[owner(i)] & war_clear(i)
  ==>
  begin
    assert !(reopens(i) & adjacent) "token written to a repeated page";
    items[i].write_left := items[i].write_left - 1;
    items[i].b_count := items[i].b_count + 1;
    landed[append_page(owner(i))] := landed[append_page(owner(i))] + 1;
  endrule;

  rule "withdraw"
    items[i].step = WRITING & items[i].write_left > 0 & aborted[owner(i)]
  ==>
  begin
    assert pending[owner(i)] >= items[i].write_left "count taken below zero";
    pending[owner(i)] := pending[owner(i)] - items[i].write_left;
    items[i].write_left := 0;
    finish_writes(i);
  endrule;
endruleset;

ruleset i: item_t; fault: boolean do
  rule "write response"
    items[i].step = WRITING & items[i].b_count > 0 & (!fault | !quiet)
  ==>
  begin
    items[i].b_count := items[i].b_count - 1;
    assert pending[owner(i)] > 0 "count taken below zero";
    pending[owner(i)] := pending[owner(i)] - 1;
    if fault then aborted[owner(i)] := true; endif;
    finish_writes(i);
  endrule;
endruleset;

-- Retirement in ring order, once the abort has reached every later descriptor
ruleset d: desc_t do
  rule "retire"
    !retired[d] & (d = 0 | retired[d - 1]) & desc_idle(d)
    & !(d < NUM_DESC - 1 & aborted[d] & !aborted[d + 1])
  ==>
  begin
    assert pending[d] = 0 "append entry left behind";
    assert aborted[d] | !bad_data[d] "stale or early page data";
    assert aborted[d] | !repeats_page(d) "repeated append page completed OK";
    retired[d] := true;
  endrule;
endruleset;

rule "finished"
  forall d: desc_t do retired[d] endforall
==>
begin
end;

invariant "slot owned by exactly its item"
  forall s: slot_t do
    slot_free(s) |
    (items[slots[s].owner].step = ALLOCATED & items[slots[s].owner].slot = s)
  endforall &
  forall i: item_t do
    items[i].step != ALLOCATED | (!slot_free(items[i].slot) & slots[items[i].slot].owner = i)
  endforall;

invariant "pending count within its limit"
  forall d: desc_t do pending[d] <= pend_max(d) endforall;

invariant "everything free at the end"
  (forall d: desc_t do retired[d] endforall) ->
  ((forall s: slot_t do slot_free(s) endforall) &
   (forall r: id_t do !ids[r].busy endforall) &
   (forall d: desc_t do pending[d] = 0 endforall));

liveness "every descriptor retires"
  forall d: desc_t do retired[d] endforall;
