-- Q buffer hand-over between qload, mac and smax, with tiles without pages
--
-- Five tiles alternate between the two Q buffers, and the start state picks which of
-- them have a page. A tile with a page sends mac QK then PV and smax one page command,
-- and a tile without pages sends mac a no_pages marker and smax a no_pages command.
-- Every fill, command take, hand-back and norm write is a separate event, in any
-- order the rules allow, so norm can hold smax back for as long as it likes.

const
  NUM_TILES: 5;
  MAX_MARKERS: 2;

type
  tile_t: 0..NUM_TILES-1;
  tile_or_none_t: 0..NUM_TILES;
  qbuf_t: 0..1;
  part_t: enum {QK, PV};
  phase_t: enum {PAGE, ROWS};

var
  pages: array [tile_t] of boolean;

  -- qload
  fill_next: tile_or_none_t;
  free: array [qbuf_t] of boolean;
  ready: array [qbuf_t] of boolean;
  content: array [qbuf_t] of tile_or_none_t;

  -- mac
  input_tile: tile_or_none_t;
  input_part: part_t;
  stage_tile: tile_or_none_t;
  stage_part: part_t;
  spent: array [qbuf_t] of boolean;
  scored: array [tile_t] of boolean;
  accumulated: array [tile_t] of boolean;

  -- smax and norm. The count has room for one marker too many, so that the invariant
  -- rather than a range error reports it.
  marker_count: 0..MAX_MARKERS + 1;
  smax_tile: tile_or_none_t;
  smax_phase: phase_t;
  norm_tile: tile_or_none_t;
  written: tile_or_none_t;

function qbuf(t: tile_t): qbuf_t;
begin
  return t % 2;
end;

-- Start state: every pattern of pages
ruleset pattern: 0..(1 << NUM_TILES) - 1 do
  startstate
  begin
    for t: tile_t do
      pages[t] := ((pattern >> t) & 1) = 1;
      scored[t] := false;
      accumulated[t] := false;
    endfor;
    fill_next := 0;
    for b: qbuf_t do
      free[b] := true;
      ready[b] := false;
      content[b] := NUM_TILES;
      spent[b] := false;
    endfor;
    input_tile := 0;
    input_part := QK;
    stage_tile := NUM_TILES;
    stage_part := QK;
    marker_count := 0;
    smax_tile := 0;
    smax_phase := PAGE;
    norm_tile := NUM_TILES;
    written := 0;
  end;
endruleset;

-- qload fills in tile order, each into a buffer smax has handed back
rule "fill"
  fill_next < NUM_TILES & free[qbuf(fill_next)]
==>
var b: qbuf_t;
begin
  b := qbuf(fill_next);
  free[b] := false;
  ready[b] := true;
  content[b] := fill_next;
  spent[b] := false;
  fill_next := fill_next + 1;
endrule;

-- mac command input
rule "take marker"
  input_tile < NUM_TILES & !pages[input_tile]
  & ready[qbuf(input_tile)] & !spent[qbuf(input_tile)]
==>
var b: qbuf_t;
begin
  b := qbuf(input_tile);
  assert content[b] = input_tile "marker took another tile's fill";
  spent[b] := true;
  marker_count := marker_count + 1;
  input_tile := input_tile + 1;
  input_part := QK;
endrule;

rule "take command"
  input_tile < NUM_TILES & pages[input_tile] & stage_tile = NUM_TILES
==>
begin
  stage_tile := input_tile;
  stage_part := input_part;
  if input_part = QK then
    input_part := PV;
  else
    input_tile := input_tile + 1;
    input_part := QK;
  endif;
endrule;

-- Load stage. A one-page tile's QK is both its first and its last.
rule "start QK"
  stage_tile < NUM_TILES & stage_part = QK
  & ready[qbuf(stage_tile)] & !spent[qbuf(stage_tile)]
==>
begin
  assert content[qbuf(stage_tile)] = stage_tile "QK on another tile's queries";
  spent[qbuf(stage_tile)] := true;
  scored[stage_tile] := true;
  stage_tile := NUM_TILES;
endrule;

rule "start PV"
  stage_tile < NUM_TILES & stage_part = PV
  & (smax_tile > stage_tile | smax_phase = ROWS & smax_tile = stage_tile)
==>
begin
  accumulated[stage_tile] := true;
  stage_tile := NUM_TILES;
endrule;

-- smax makes P from the scores and hands the buffer back at the end of the tile
rule "smax page"
  smax_tile < NUM_TILES & smax_phase = PAGE & pages[smax_tile] & scored[smax_tile]
==>
begin
  free[qbuf(smax_tile)] := true;
  ready[qbuf(smax_tile)] := false;
  smax_phase := ROWS;
endrule;

-- An empty tile's buffer goes back only after mac has taken its marker
rule "smax no_pages"
  smax_tile < NUM_TILES & smax_phase = PAGE & !pages[smax_tile] & marker_count > 0
==>
begin
  marker_count := marker_count - 1;
  free[qbuf(smax_tile)] := true;
  ready[qbuf(smax_tile)] := false;
  smax_phase := ROWS;
endrule;

rule "rows to norm"
  smax_tile < NUM_TILES & smax_phase = ROWS & norm_tile = NUM_TILES
==>
begin
  norm_tile := smax_tile;
  smax_tile := smax_tile + 1;
  smax_phase := PAGE;
endrule;

-- norm writes a tile once its accumulators are done, and may be held for any time
rule "norm write"
  norm_tile < NUM_TILES & (!pages[norm_tile] | accumulated[norm_tile])
==>
begin
  norm_tile := NUM_TILES;
  written := written + 1;
endrule;

rule "finished"
  written = NUM_TILES
==>
begin
end;

invariant "at most two markers waiting"
  marker_count <= MAX_MARKERS;

liveness "every tile is written"
  written = NUM_TILES;
