-- bmb_sched issue pipeline, cycle by cycle
--
-- One rule fires per clock cycle. Items pass in program order through the
-- allocate stage (slot taken, an append enters the pending-append table) and
-- the issue stage (a page read checks the table, then takes a read ID). Two
-- descriptors of one sequence both append to page 0 and read it. Reads and
-- writes complete after a latency the model picks each cycle, so every
-- interleaving of completions with the pipeline is covered.
--
-- The allocate stage runs ahead of a read that waits in the issue stage, so an
-- entry of a later descriptor can be in the table when an earlier read checks it.
-- Entries are therefore kept per descriptor, and a read waits only for entries of
-- its own and earlier descriptors. With one shared count per page the model ends
-- in a livelock: B's append waits for A's read, which waits for B's entry.

const
  NUM_ITEMS: 4;
  NUM_SLOTS: 2;
  NUM_IDS: 2;

type
  item_t: 0..NUM_ITEMS-1;
  stage_item_t: 0..NUM_ITEMS;
  version_t: 0..2;

var
  alloc_stage: stage_item_t;
  issue_stage: stage_item_t;
  next_item: stage_item_t;
  free_slots: 0..NUM_SLOTS;
  free_ids: 0..NUM_IDS;
  pending: array [0..1] of 0..1;
  memory: version_t;
  read_flight: array [item_t] of boolean;
  read_data: array [item_t] of version_t;
  read_back: array [item_t] of boolean;
  write_flight: array [item_t] of boolean;
  write_landed: array [item_t] of boolean;
  consumed: array [item_t] of boolean;

function is_append(i: item_t): boolean;
begin
  return i = 0 | i = 2;
end;

function owner(i: item_t): 0..1;
begin
  if i <= 1 then return 0; else return 1; endif;
end;

function expected(i: item_t): version_t;
begin
  if i = 1 then return 1; else return 2; endif;
end;

-- Reads of earlier descriptors have returned
function war_clear(i: item_t): boolean;
begin
  for j: item_t do
    if owner(j) < owner(i) & !is_append(j) & !read_back[j] then
      return false;
    endif;
  endfor;
  return true;
end;

-- No append entry of this or an earlier descriptor is pending
function older_clear(i: item_t): boolean;
begin
  for d: 0..1 do
    if d <= owner(i) & pending[d] != 0 then
      return false;
    endif;
  endfor;
  return true;
end;

startstate
begin
  alloc_stage := NUM_ITEMS;
  issue_stage := NUM_ITEMS;
  next_item := 0;
  free_slots := NUM_SLOTS;
  free_ids := NUM_IDS;
  for d: 0..1 do pending[d] := 0; endfor;
  memory := 0;
  for i: item_t do
    read_flight[i] := false;
    undefine read_data[i];
    read_back[i] := false;
    write_flight[i] := false;
    write_landed[i] := false;
    consumed[i] := false;
  endfor;
end;

-- One clock: serve, retire, consume, then advance the pipeline from the back
ruleset serve_mask: 0..3; land_mask: 0..3 do
  rule "clock"
    true
  ==>
  var advance_issue: boolean;
  var k: 0..1;
  begin
    -- Memory: reads sample the page, writes land, in any order the masks pick
    for i: item_t do
      k := owner(i);
      if !is_append(i) & read_flight[i] & ((serve_mask >> k) & 1) = 1 then
        read_flight[i] := false;
        read_data[i] := memory;
        read_back[i] := true;
        free_ids := free_ids + 1;
      endif;
      if is_append(i) & write_flight[i] & ((land_mask >> k) & 1) = 1 then
        write_flight[i] := false;
        write_landed[i] := true;
        memory := memory + 1;
        pending[owner(i)] := pending[owner(i)] - 1;
      endif;
    endfor;

    -- Consumers in program order: the array checks data, kvapp writes once clear
    for i: item_t do
      if !consumed[i] & (i = 0 | consumed[i-1] | is_append(i) != is_append(i-1)) then
        if !is_append(i) & read_back[i] then
          assert read_data[i] = expected(i) "stale or early page data";
          consumed[i] := true;
          free_slots := free_slots + 1;
        elsif is_append(i) & i < next_item & i != alloc_stage & war_clear(i) then
          write_flight[i] := true;
          consumed[i] := true;
          free_slots := free_slots + 1;
        endif;
      endif;
    endfor;

    -- Issue stage: a page read waits for the table and a free ID
    advance_issue := true;
    if issue_stage < NUM_ITEMS then
      if is_append(issue_stage) then
        issue_stage := NUM_ITEMS;
      elsif older_clear(issue_stage) & free_ids > 0 then
        free_ids := free_ids - 1;
        read_flight[issue_stage] := true;
        issue_stage := NUM_ITEMS;
      else
        advance_issue := false;
      endif;
    endif;

    -- Allocate stage: an append enters the table here, ahead of any later check
    if advance_issue & issue_stage = NUM_ITEMS & alloc_stage < NUM_ITEMS then
      issue_stage := alloc_stage;
      alloc_stage := NUM_ITEMS;
    endif;
    if alloc_stage = NUM_ITEMS & next_item < NUM_ITEMS & free_slots > 0 then
      free_slots := free_slots - 1;
      alloc_stage := next_item;
      if is_append(next_item) then
        pending[owner(next_item)] := pending[owner(next_item)] + 1;
      endif;
      next_item := next_item + 1;
    endif;
  endrule;
endruleset;

invariant "finished means tables empty"
  (forall i: item_t do consumed[i] endforall &
   forall i: item_t do !write_flight[i] endforall) ->
  (pending[0] = 0 & pending[1] = 0 & free_slots = NUM_SLOTS & free_ids = NUM_IDS);

liveness "every item completes"
  forall i: item_t do consumed[i] endforall;
