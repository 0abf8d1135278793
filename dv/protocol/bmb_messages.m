-- Read reorder and append hazard, message level
--
-- Two descriptors A and B of one sequence, two physical pages, two slots and two
-- read IDs. A appends a token to page 1 and reads pages 0 and 1, B appends another
-- token to page 1 and reads page 1. The memory serves reads and writes in any
-- order and responses return in any order. Any read may return an error, which
-- aborts its descriptor and every later descriptor of the sequence.

const
  NUM_ITEMS: 5;
  NUM_SLOTS: 2;
  NUM_IDS: 2;
  NUM_PAGES: 2;
  NUM_DESC: 2;

type
  item_t: 0..NUM_ITEMS-1;
  slot_t: 0..NUM_SLOTS-1;
  id_t: 0..NUM_IDS-1;
  page_t: 0..NUM_PAGES-1;
  desc_t: 0..NUM_DESC-1;
  version_t: 0..2;
  step_t: enum {WAITING, ALLOCATED, ISSUED, RETURNED, CONSUMED, WRITTEN, DONE};
  slot_state_t: enum {FREE, FILLING, READY};

  item_r: record
    step: step_t;
    slot: slot_t;
    cancelled: boolean;
    entered: boolean;
    data: version_t;
  end;

  ar_r: record
    busy: boolean;
    item: item_t;
    served: boolean;
    data: version_t;
  end;

var
  items: array [item_t] of item_r;
  slots: array [slot_t] of slot_state_t;
  ids: array [id_t] of ar_r;
  memory: array [page_t] of version_t;
  pending: array [page_t] of 0..2;
  aw_flight: array [item_t] of boolean;
  b_flight: array [item_t] of boolean;
  aborted: array [desc_t] of boolean;
  next_item: 0..NUM_ITEMS;

-- Program: items in program order
function is_append(i: item_t): boolean;
begin
  return i = 0 | i = 3;
end;

function owner(i: item_t): desc_t;
begin
  if i <= 2 then return 0; else return 1; endif;
end;

function page_of(i: item_t): page_t;
begin
  if i = 1 then return 0; else return 1; endif;
end;

function expected(i: item_t): version_t;
begin
  if i = 1 then return 0; endif;
  if i = 2 then return 1; endif;
  return 2;
end;

-- An append may write once every read of an earlier descriptor has returned
function war_clear(i: item_t): boolean;
begin
  for j: item_t do
    if owner(j) < owner(i) & !is_append(j) & items[j].step = ISSUED then
      return false;
    endif;
  endfor;
  return true;
end;

-- The array consumes read items in program order, kvapp consumes append items
function consumer_turn(i: item_t): boolean;
begin
  for j: item_t do
    if j < i & is_append(j) = is_append(i) & items[j].step != CONSUMED
       & items[j].step != WRITTEN & items[j].step != DONE then
      return false;
    endif;
  endfor;
  return true;
end;

startstate
begin
  for i: item_t do
    items[i].step := WAITING;
    items[i].cancelled := false;
    items[i].entered := false;
    undefine items[i].slot;
    undefine items[i].data;
  endfor;
  for s: slot_t do slots[s] := FREE; endfor;
  for d: id_t do
    ids[d].busy := false;
    ids[d].served := false;
    undefine ids[d].item;
    undefine ids[d].data;
  endfor;
  for p: page_t do memory[p] := 0; pending[p] := 0; endfor;
  for i: item_t do aw_flight[i] := false; b_flight[i] := false; endfor;
  for d: desc_t do aborted[d] := false; endfor;
  next_item := 0;
end;

-- Sched: allocate the next item's slot, in program order
ruleset s: slot_t do
  rule "allocate"
    next_item < NUM_ITEMS & slots[s] = FREE & items[next_item].step = WAITING
  ==>
  var i: item_t;
  begin
    i := next_item;
    items[i].slot := s;
    items[i].step := ALLOCATED;
    slots[s] := FILLING;
    if aborted[owner(i)] then
      -- A cancelled slot expects no burst and is READY at once
      items[i].cancelled := true;
      items[i].step := RETURNED;
      slots[s] := READY;
      next_item := next_item + 1;
    elsif is_append(i) then
      pending[page_of(i)] := pending[page_of(i)] + 1;
      items[i].entered := true;
    endif;
  endrule;
endruleset;

-- Sched: issue the allocated item's read; a page read waits for pending appends
ruleset d: id_t do
  rule "issue"
    next_item < NUM_ITEMS & items[next_item].step = ALLOCATED & !ids[d].busy
    & (is_append(next_item) | pending[page_of(next_item)] = 0)
  ==>
  begin
    ids[d].busy := true;
    ids[d].item := next_item;
    ids[d].served := false;
    items[next_item].step := ISSUED;
    next_item := next_item + 1;
  endrule;
endruleset;

-- Memory serves a read at any time
ruleset d: id_t do
  rule "serve read"
    ids[d].busy & !ids[d].served
  ==>
  begin
    ids[d].served := true;
    ids[d].data := memory[page_of(ids[d].item)];
  endrule;
endruleset;

-- R beats return in any order, with or without an error
ruleset d: id_t; fault: boolean do
  rule "return read"
    ids[d].busy & ids[d].served
  ==>
  var i: item_t;
  begin
    i := ids[d].item;
    items[i].data := ids[d].data;
    items[i].step := RETURNED;
    slots[items[i].slot] := READY;
    if fault then
      -- Abort this descriptor and the later ones of its sequence
      for k: desc_t do
        if k >= owner(i) then aborted[k] := true; endif;
      endfor;
      items[i].cancelled := true;
      for j: item_t do
        if is_append(j) & owner(j) >= owner(i) & items[j].step = ALLOCATED then
          pending[page_of(j)] := pending[page_of(j)] - 1;
          items[j].entered := false;
          items[j].cancelled := true;
          items[j].step := RETURNED;
          slots[items[j].slot] := READY;
          if next_item = j then next_item := next_item + 1; endif;
        endif;
      endfor;
    endif;
    ids[d].busy := false;
    undefine ids[d].item;
    undefine ids[d].data;
    ids[d].served := false;
  endrule;
endruleset;

-- Consumers free their slots in program order
ruleset i: item_t do
  rule "consume read"
    !is_append(i) & items[i].step = RETURNED & consumer_turn(i)
  ==>
  begin
    if !items[i].cancelled & !aborted[owner(i)] then
      assert items[i].data = expected(i) "stale or early page data";
    endif;
    slots[items[i].slot] := FREE;
    undefine items[i].slot;
    undefine items[i].data;
    items[i].step := DONE;
  endrule;

  rule "append write"
    is_append(i) & items[i].step = RETURNED & consumer_turn(i)
    & (items[i].cancelled | aborted[owner(i)] | war_clear(i))
  ==>
  begin
    slots[items[i].slot] := FREE;
    undefine items[i].slot;
    undefine items[i].data;
    if items[i].cancelled | aborted[owner(i)] then
      -- An append that will never be written withdraws its entry
      if items[i].entered then
        pending[page_of(i)] := pending[page_of(i)] - 1;
        items[i].entered := false;
      endif;
      items[i].step := DONE;
    else
      aw_flight[i] := true;
      items[i].step := WRITTEN;
    endif;
  endrule;

  rule "memory write"
    aw_flight[i]
  ==>
  begin
    aw_flight[i] := false;
    memory[page_of(i)] := memory[page_of(i)] + 1;
    b_flight[i] := true;
  endrule;

  rule "write response"
    b_flight[i]
  ==>
  begin
    b_flight[i] := false;
    pending[page_of(i)] := pending[page_of(i)] - 1;
    items[i].entered := false;
    items[i].step := DONE;
  endrule;
endruleset;

-- Quiescent end state, so that completion is not reported as a deadlock
rule "finished"
  forall i: item_t do items[i].step = DONE endforall
==>
begin
end;

invariant "slot owned by one item"
  forall s: slot_t do
    (slots[s] = FREE) |
    (exists i: item_t do !isundefined(items[i].slot) & items[i].slot = s endexists)
  endforall;

invariant "done means every slot and id free"
  (forall i: item_t do items[i].step = DONE endforall) ->
  ((forall s: slot_t do slots[s] = FREE endforall) &
   (forall d: id_t do !ids[d].busy endforall) &
   (forall p: page_t do pending[p] = 0 endforall));

liveness "every item completes"
  forall i: item_t do items[i].step = DONE endforall;
