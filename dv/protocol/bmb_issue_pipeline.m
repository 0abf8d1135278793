-- bmb_sched run-ahead reads, cycle by cycle
--
-- One rule firing is one clock cycle, and every decision in it reads the registers
-- of the cycle before (old). The ring holds A and B of sequence 0, which both append
-- to page 1 and read it, and C of sequence 1 between them, which reads page 0. One of
-- A and B is INT4, six writes to its token, and the other INT8, four writes.
-- The model picks each cycle which read returns, which write lands, which B
-- response comes back, whether it carries an error and whether the host aborts.

const
  NUM_ITEMS: 5;
  NUM_DESC: 3;
  NUM_SLOTS: 4;
  NUM_IDS: 2;
  PARK_DEPTH: 2;
  FIFO_DEPTH: 2;
  INT8_WRITES: 4;
  INT4_WRITES: 6;
  SHARED_ENTRY: false;

type
  item_t: 0..NUM_ITEMS-1;
  item_or_none_t: 0..NUM_ITEMS;
  desc_t: 0..NUM_DESC-1;
  desc_or_none_t: 0..NUM_DESC;
  write_count_t: 0..INT4_WRITES;
  landed_t: 0..2*INT4_WRITES;
  burst_count_t: 0..2;
  step_t: enum {WAITING, SKIPPED, SEGMENT, FILLING, FILLED, WRITING, DONE};

  state_r: record
    next_item: item_or_none_t;
    step: array [item_t] of step_t;
    good: array [item_t] of boolean;
    expected: array [item_t] of burst_count_t;
    issued: array [item_t] of burst_count_t;
    done: array [item_t] of burst_count_t;
    current: item_or_none_t;
    fifo: array [0..FIFO_DEPTH-1] of item_t;
    fifo_count: 0..FIFO_DEPTH;
    park: array [0..PARK_DEPTH-1] of item_t;
    park_count: 0..PARK_DEPTH;
    free_slots: 0..NUM_SLOTS;
    free_ids: 0..NUM_IDS;
    pending: array [desc_t] of write_count_t;
    write_left: array [desc_t] of write_count_t;
    aw_count: array [desc_t] of write_count_t;
    b_count: array [desc_t] of write_count_t;
    landed: landed_t;
    aborted: array [desc_t] of boolean;
    bad_data: array [desc_t] of boolean;
    retired: array [desc_t] of boolean;
    quiet: boolean;
  end;

var
  st: state_r;
  int4: array [0..1] of boolean;

-- Program
function is_append(i: item_t): boolean;
begin
  return i = 0 | i = 3;
end;

function owner(i: item_t): desc_t;
begin
  if i <= 1 then return 0; elsif i = 2 then return 2; else return 1; endif;
end;

function ring_pos(d: desc_t): desc_t;
begin
  if d = 0 then return 0; elsif d = 2 then return 1; else return 2; endif;
end;

function sequence(d: desc_t): 0..1;
begin
  if d = 2 then return 1; else return 0; endif;
end;

function chunk_of(d: desc_t): item_or_none_t;
begin
  if d = 0 then return 0; elsif d = 1 then return 3; else return NUM_ITEMS; endif;
end;

function bursts(i: item_t): burst_count_t;
begin
  if is_append(i) then return 1; else return 2; endif;
end;

function page_of(i: item_t): 0..1;
begin
  if i = 2 then return 0; else return 1; endif;
end;

function writes(d: desc_t): write_count_t;
begin
  if d < 2 & int4[d] then return INT4_WRITES; else return INT8_WRITES; endif;
end;

-- Page 1 must hold exactly the appends of the reader and earlier descriptors
function data_good(i: item_t; landed: landed_t): boolean;
begin
  if page_of(i) = 0 then return true; endif;
  if owner(i) = 0 then return landed = writes(0); endif;
  return landed = writes(0) + writes(1);
end;

-- Same sequence and earlier in ring order
function earlier(e: desc_t; d: desc_t): boolean;
begin
  return sequence(e) = sequence(d) & ring_pos(e) < ring_pos(d);
end;

-- Table lookup of a page read, on registered counts
function blocked(old: state_r; i: item_t): boolean;
begin
  if page_of(i) = 0 then return false; endif;
  for d: desc_t do
    if old.pending[d] != 0 & (SHARED_ENTRY | d = owner(i) | earlier(d, owner(i))) then
      return true;
    endif;
  endfor;
  return false;
end;

-- No read of an earlier descriptor of the sequence between segment push and last beat
function war_clear(old: state_r; d: desc_t): boolean;
begin
  for j: item_t do
    if !is_append(j) & earlier(owner(j), d)
       & (old.step[j] = SEGMENT | old.step[j] = FILLING) then
      return false;
    endif;
  endfor;
  return true;
end;

-- Next item of a consumer, in program order
function next_read(old: state_r): item_or_none_t;
begin
  for j: item_t do
    if !is_append(j) & old.step[j] != SKIPPED & old.step[j] != DONE then return j; endif;
  endfor;
  return NUM_ITEMS;
end;

function next_chunk(old: state_r): item_or_none_t;
begin
  for j: item_t do
    if is_append(j) & old.step[j] != SKIPPED & old.step[j] != WRITING & old.step[j] != DONE then
      return j;
    endif;
  endfor;
  return NUM_ITEMS;
end;

function writing_chunk(old: state_r): item_or_none_t;
begin
  for j: item_t do
    if is_append(j) & old.step[j] = WRITING then
      if old.write_left[owner(j)] > 0 then return j; endif;
    endif;
  endfor;
  return NUM_ITEMS;
end;

function next_retire(old: state_r): desc_or_none_t;
begin
  for p: desc_t do
    for d: desc_t do
      if ring_pos(d) = p & !old.retired[d] then return d; endif;
    endfor;
  endfor;
  return NUM_DESC;
end;

function desc_idle(old: state_r; d: desc_t): boolean;
begin
  for j: item_t do
    if owner(j) = d & old.step[j] != SKIPPED & old.step[j] != DONE then return false; endif;
  endfor;
  return true;
end;

-- An abort reaches the later descriptors of its sequence one cycle after it is set
function abort_spreading(old: state_r; d: desc_t): boolean;
begin
  for e: desc_t do
    if earlier(d, e) & old.aborted[d] & !old.aborted[e] then return true; endif;
  endfor;
  return false;
end;

function holding_slot(old: state_r): 0..NUM_ITEMS;
var n: 0..NUM_ITEMS;
begin
  n := 0;
  for j: item_t do
    if old.step[j] = SEGMENT | old.step[j] = FILLING | old.step[j] = FILLED then n := n + 1; endif;
  endfor;
  return n;
end;

function in_flight(old: state_r): 0..NUM_ITEMS;
var n: 0..NUM_ITEMS;
begin
  n := 0;
  for j: item_t do
    if old.step[j] = SEGMENT | old.step[j] = FILLING then n := n + old.issued[j] - old.done[j]; endif;
  endfor;
  return n;
end;

ruleset int4_desc: 0..1 do
startstate
begin
  for e: 0..1 do int4[e] := e = int4_desc; endfor;
  undefine st;
  st.next_item := 0;
  for i: item_t do st.step[i] := WAITING; endfor;
  st.current := NUM_ITEMS;
  st.fifo_count := 0;
  st.park_count := 0;
  st.free_slots := NUM_SLOTS;
  st.free_ids := NUM_IDS;
  for d: desc_t do
    st.pending[d] := 0;
    st.aborted[d] := false;
    st.bad_data[d] := false;
    st.retired[d] := false;
  endfor;
  st.landed := 0;
  st.quiet := false;
end;
endruleset;

-- From every state the run must also finish without further error or host abort,
-- because an abort always ends the run and would otherwise hide a livelock.
rule "no further aborts"
  !st.quiet
==>
begin
  st.quiet := true;
endrule;

-- Events the clock rule can pick this cycle
function can_return(old: state_r; i: item_t): boolean;
begin
  return (old.step[i] = SEGMENT | old.step[i] = FILLING) & old.issued[i] > old.done[i];
end;

function can_land(old: state_r; e: 0..1): boolean;
begin
  return old.step[chunk_of(e)] = WRITING & old.aw_count[e] > 0;
end;

function can_respond(old: state_r; e: 0..1): boolean;
begin
  return old.step[chunk_of(e)] = WRITING & old.b_count[e] > 0;
end;

function can_abort(old: state_r): boolean;
begin
  return exists e: desc_t do sequence(e) = 0 & !old.retired[e] & !old.aborted[e] endexists;
end;

-- A pick of an event that cannot happen would repeat the cycle without it, so the guard
-- drops it to keep the rule count and the run time down.
ruleset ret: item_or_none_t; land: 0..2; resp: 0..2;
        fault: 0..2; host: boolean do
  rule "clock"
    ((fault = 0 & !host) | !st.quiet)
    & (ret = NUM_ITEMS | can_return(st, ret)) & (land = 2 | can_land(st, land))
    & (resp = 2 | can_respond(st, resp))
    & (fault != 1 | ret < NUM_ITEMS) & (fault != 2 | resp < 2) & (!host | can_abort(st))
  ==>
  var old: state_r;
  var i: item_or_none_t;
  var d: desc_or_none_t;
  var leave: 0..PARK_DEPTH;
  begin
    old := st;

    -- Read return, one burst per cycle on R
    if ret < NUM_ITEMS then
      if (old.step[ret] = SEGMENT | old.step[ret] = FILLING) & old.issued[ret] > old.done[ret] then
        st.done[ret] := st.done[ret] + 1;
        st.free_ids := st.free_ids + 1;
        if !data_good(ret, old.landed) then st.good[ret] := false; endif;
        if fault = 1 then st.aborted[owner(ret)] := true; endif;
      endif;
    endif;

    -- Write lands in memory
    if land < 2 then
      if old.step[chunk_of(land)] = WRITING & old.aw_count[land] > 0 then
        st.aw_count[land] := st.aw_count[land] - 1;
        st.b_count[land] := st.b_count[land] + 1;
        st.landed := st.landed + 1;
      endif;
    endif;

    -- B response, one per cycle
    if resp < 2 then
      if old.step[chunk_of(resp)] = WRITING & old.b_count[resp] > 0 then
        st.b_count[resp] := st.b_count[resp] - 1;
        assert old.pending[resp] > 0 "count taken below zero";
        st.pending[resp] := st.pending[resp] - 1;
        if fault = 2 then st.aborted[resp] := true; endif;
      endif;
    endif;

    -- Host abort of sequence 0 and the spread to later descriptors
    for e: desc_t do
      if host & sequence(e) = 0 & !old.retired[e] then st.aborted[e] := true; endif;
      for f: desc_t do
        if earlier(f, e) & old.aborted[f] & !old.retired[e] then st.aborted[e] := true; endif;
      endfor;
    endfor;

    -- kvapp rows, once the chunk slot is READY and the write-after-read rule allows.
    -- The rows of an aborted chunk are never written, so they do not wait for the rule.
    i := next_chunk(old);
    if i < NUM_ITEMS then
      if old.step[i] = FILLED & (old.aborted[owner(i)] | war_clear(old, owner(i))) then
        st.step[i] := WRITING;
        st.free_slots := st.free_slots + 1;
        undefine st.good[i];
        undefine st.expected[i];
        undefine st.issued[i];
        undefine st.done[i];
        st.write_left[owner(i)] := writes(owner(i));
        st.aw_count[owner(i)] := 0;
        st.b_count[owner(i)] := 0;
      endif;
    endif;

    -- kvapp writes, or withdraw of the bursts an aborted chunk will not issue
    i := writing_chunk(old);
    if i < NUM_ITEMS then
      d := owner(i);
      if old.aborted[d] then
        assert st.pending[d] >= old.write_left[d] "count taken below zero";
        st.pending[d] := st.pending[d] - old.write_left[d];
        st.write_left[d] := 0;
      elsif war_clear(old, d) then
        st.write_left[d] := st.write_left[d] - 1;
        st.aw_count[d] := st.aw_count[d] + 1;
      endif;
    endif;

    -- A chunk is done once its last B response is in
    for e: 0..1 do
      i := chunk_of(e);
      if old.step[i] = WRITING then
        if old.write_left[e] = 0 & old.aw_count[e] = 0 & old.b_count[e] = 0 then
          st.step[i] := DONE;
          undefine st.write_left[e];
          undefine st.aw_count[e];
          undefine st.b_count[e];
        endif;
      endif;
    endfor;

    -- mac takes its next page once the slot is READY
    i := next_read(old);
    if i < NUM_ITEMS then
      if old.step[i] = FILLED then
        st.step[i] := DONE;
        st.free_slots := st.free_slots + 1;
        if !old.good[i] then st.bad_data[owner(i)] := true; endif;
        undefine st.good[i];
        undefine st.expected[i];
        undefine st.issued[i];
        undefine st.done[i];
      endif;
    endif;

    -- Burst stage: between segments the oldest aborted parked segment goes first, then
    -- an unblocked park head, then the segment FIFO
    i := old.current;
    if i = NUM_ITEMS & old.park_count > 0 then
      leave := PARK_DEPTH;
      for k: 0..PARK_DEPTH-1 do
        if leave = PARK_DEPTH & k < old.park_count then
          if old.aborted[owner(old.park[k])] then leave := k; endif;
        endif;
      endfor;
      if leave = PARK_DEPTH & !blocked(old, old.park[0]) then leave := 0; endif;
      if leave < PARK_DEPTH then
        i := old.park[leave];
        for k: 0..PARK_DEPTH-1 do
          if k >= leave then
            if k + 1 < old.park_count then st.park[k] := old.park[k + 1]; else undefine st.park[k]; endif;
          endif;
        endfor;
        st.park_count := old.park_count - 1;
      endif;
    endif;
    if i = NUM_ITEMS & old.fifo_count > 0 then
      i := old.fifo[0];
      for k: 0..FIFO_DEPTH-1 do
        if k + 1 < st.fifo_count then st.fifo[k] := st.fifo[k + 1]; else undefine st.fifo[k]; endif;
      endfor;
      st.fifo_count := st.fifo_count - 1;
    endif;

    -- The abort flag is checked before every burst
    st.current := NUM_ITEMS;
    if i < NUM_ITEMS then
      if old.aborted[owner(i)] then
        st.expected[i] := old.issued[i];
        st.step[i] := FILLING;
      elsif old.free_ids > 0 then
        st.issued[i] := old.issued[i] + 1;
        st.free_ids := st.free_ids - 1;
        if !data_good(i, old.landed) then st.good[i] := false; endif;
        if old.issued[i] + 1 = old.expected[i] then
          st.step[i] := FILLING;
        else
          st.current := i;
        endif;
      else
        st.current := i;
      endif;
    endif;

    -- Sequencer step in program order. A blocked page read parks and the step fires.
    i := old.next_item;
    if i < NUM_ITEMS then
      d := owner(i);
      if old.aborted[d] then
        st.step[i] := SKIPPED;
        st.next_item := i + 1;
      elsif old.free_slots > 0 then
        if !is_append(i) & blocked(old, i) then
          if old.park_count < PARK_DEPTH then
            st.park[st.park_count] := i;
            st.park_count := st.park_count + 1;
            st.step[i] := SEGMENT;
          endif;
        elsif old.fifo_count < FIFO_DEPTH then
          st.fifo[st.fifo_count] := i;
          st.fifo_count := st.fifo_count + 1;
          st.step[i] := SEGMENT;
          if is_append(i) then st.pending[d] := st.pending[d] + writes(d); endif;
        endif;
        if st.step[i] = SEGMENT then
          st.expected[i] := bursts(i);
          st.issued[i] := 0;
          st.done[i] := 0;
          st.good[i] := true;
          st.free_slots := st.free_slots - 1;
          st.next_item := i + 1;
        endif;
      endif;
    endif;

    -- A slot is READY once every burst it still expects is done
    for j: item_t do
      if st.step[j] = FILLING & st.done[j] = st.expected[j] then st.step[j] := FILLED; endif;
    endfor;

    -- Retirement in ring order
    d := next_retire(old);
    if d < NUM_DESC then
      if desc_idle(old, d) & !abort_spreading(old, d) then
        assert old.pending[d] = 0 "append entry left behind";
        assert old.aborted[d] | !old.bad_data[d] "stale or early page data";
        st.retired[d] := true;
        st.aborted[d] := false;
        st.bad_data[d] := false;
      endif;
    endif;
  endrule;
endruleset;

invariant "slots and IDs accounted"
  st.free_slots + holding_slot(st) = NUM_SLOTS & st.free_ids + in_flight(st) = NUM_IDS;

invariant "everything free at the end"
  (forall d: desc_t do st.retired[d] endforall) ->
  (st.free_slots = NUM_SLOTS & st.free_ids = NUM_IDS & st.park_count = 0
   & st.fifo_count = 0 & forall d: desc_t do st.pending[d] = 0 endforall);

liveness "every descriptor retires"
  forall d: desc_t do st.retired[d] endforall;
