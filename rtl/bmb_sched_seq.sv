// Item sequencer: turns planner records into slot items in program order, with page items in
// the array's order K(0), K(1), V(0), K(2), and so on. Each step waits until everything it needs
// is there (a free slot, its translation, room for its segment and in every command FIFO it
// writes) and then does all of it in one cycle. A page segment whose page still owes appends goes
// to the park queue, so only its read falls behind. After an abort, items not yet started are
// skipped, a started item finishes, an open tile closes at its next page, and translations of the
// entry are dropped. A sparse tile comes as a scoring phase (its Q rows, then one QK step per
// summary page) and later an attention phase over its selected and window pages, which takes
// the tile's Q buffer and accumulator half from a two-entry FIFO the scoring phase filled.
module bmb_sched_seq
  import bmb_pkg::*;
  import bmb_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Records
    input  logic i_rec_valid,
    output logic o_rec_ready,
    input  rec_t i_rec,

    // Translations
    input  logic       i_xlat_valid,
    output logic       o_xlat_ready,
    input  walk_xlat_t i_xlat,

    // Abort flags, and ours for out-of-range and skipped translations
    input  logic [QUEUE_DEPTH-1:0] i_abort,
    input  logic                   i_retire_valid,
    input  qid_t                   i_retire_qid,
    output logic [QUEUE_DEPTH-1:0] o_aborted,

    // Pending-append table
    output logic [ PEND_PAGE_W-1:0] o_lookup_page,
    output logic                    o_lookup_load,
    output logic                    o_lookup_used,
    output qid_t                    o_own_qid,
    input  logic                    i_pend_fresh,
    input  logic [PEND_ENTRIES-1:0] i_pend_live,
    input  logic [PEND_ENTRIES-1:0] i_pend_block,
    input  logic                    i_pend_hit,
    input  logic [PEND_INDEX_W-1:0] i_pend_hit_index,
    input  logic                    i_pend_free_any,
    input  logic [PEND_INDEX_W-1:0] i_pend_free_index,
    input  logic [PEND_COUNT_W-1:0] i_pend_hit_count,
    output logic [PEND_INDEX_W-1:0] o_pend_tag_index,
    input  logic [PEND_COUNT_W-1:0] i_pend_tag_count,
    output logic                    o_pend_add_valid,
    output logic [PEND_INDEX_W-1:0] o_pend_add_index,
    output logic [ PEND_PAGE_W-1:0] o_pend_add_page,
    output logic [  PEND_ADD_W-1:0] o_pend_add_count,
    output logic                    o_pend_add_int4,
    output logic                    o_pend_add_summary,

    // Slot allocation
    output logic                      o_alloc_valid,
    input  logic                      i_alloc_ready,
    output logic  [ SLOT_USERS_W-1:0] o_alloc_users,
    output logic  [SLOT_BURSTS_W-1:0] o_alloc_bursts,
    input  slot_t                     i_alloc_slot,

    // Read segments
    output logic                    o_seg_valid,
    output logic                    o_seg_park,
    output logic [PEND_ENTRIES-1:0] o_seg_mask,
    input  logic                    i_seg_ready,
    input  logic                    i_park_ready,
    output segment_t                o_seg,

    // Consumer command FIFOs
    output logic       o_qload_valid,
    input  logic       i_qload_ready,
    output qload_cmd_t o_qload,
    output logic       o_mac_valid,
    input  logic       i_mac_ready,
    output mac_cmd_t   o_mac,
    output logic       o_smax_valid,
    input  logic       i_smax_ready,
    output smax_cmd_t  o_smax,
    output logic       o_vslot_valid,
    input  logic       i_vslot_ready,
    output slot_t      o_vslot,
    output logic       o_norm_valid,
    input  logic       i_norm_ready,
    output norm_cmd_t  o_norm,
    output logic       o_kvapp_valid,
    input  logic       i_kvapp_ready,
    output kvapp_cmd_t o_kvapp,

    // Status
    output logic    o_status_valid,
    output qid_t    o_status_qid,
    output status_e o_status
);

  localparam int PAGE_BEATS = 64;

  typedef enum logic [2:0] {
    S_FIRST,
    S_CHUNK_PAGE1,
    S_CHUNK_ISSUE,
    S_Q_SECOND,
    S_FETCH,
    S_LATE,
    S_SUMMARY
  } state_e;

  // What a scoring phase leaves for its attention phase
  typedef struct packed {
    logic started;
    logic qbuf;
    logic acc_half;
    logic acc_full;
  } tile_info_t;

  typedef struct packed {
    slot_t slot;
    logic [BEAT_ADDR_W-1:0] base;
    logic [SCALE_LINE_W-1:0] scale_line;
    logic [PEND_ENTRIES-1:0] mask;
    logic bank;
    logic first;
    logic last;
  } page_ctx_t;

  state_e state_r;
  state_e state_nxt;

  rec_desc_t rec_desc;
  rec_chunk_t rec_chunk;
  rec_tile_t rec_tile;
  rec_sphase_t rec_sphase;
  rec_aphase_t rec_aphase;
  // resume matters only in the record's own step
  /* verilator lint_off UNUSEDSIGNAL */
  rec_desc_t desc_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Abort state
  logic [QUEUE_DEPTH-1:0] local_abort_r;
  logic desc_abort_r;

  // Staged translation and the spare behind it
  logic xlat_valid_r;
  qid_t xlat_qid_r;
  logic [LPAGE_W-1:0] xlat_lpage_r;
  page_t xlat_page_r;
  logic xlat_range_r;
  logic xlat_skip_r;
  logic xlat_bad;
  logic xlat_free;
  logic xlat_load;
  logic xlat_drop;
  logic xlat_take;
  logic spare_valid_r;
  walk_xlat_t spare_r;
  walk_xlat_t xlat_next;
  logic spare_load;
  logic spare_keep;
  logic alloc_wait;

  // Append chunk
  page_t phys0_r;
  page_t phys1_r;
  logic [PEND_INDEX_W-1:0] tag0_r;
  logic [PEND_INDEX_W-1:0] tag1_r;
  logic [PEND_INDEX_W-1:0] enter_tag;
  logic enter_hold;
  logic [PEND_ADD_W-1:0] add_count;
  logic [PEND_COUNT_W-1:0] add_room;
  logic chunk_skip;
  logic chunk_fold;
  logic fold_known;
  logic page_repeat;
  logic hit_full;
  logic tag_full;
  logic chunk_alias;

  // Tile and pages. The tile fields come from the record at the head, a dense tile or
  // one of the two phases of a sparse tile.
  logic s_rec;
  logic a_rec;
  row_t tile_rows_m1;
  logic [BEAT_ADDR_W-1:0] tile_q_beat;
  pos_t tile_row_pos;
  addr_t tile_out_addr;
  addr_t tile_lse_addr;
  logic [LPAGE_W-1:0] tile_last_page;
  logic tile_empty;
  logic [SUM_PAGE_W-1:0] sum_last;
  slot_t q_slot0_r;
  logic tile_qbuf_r;
  logic tile_half_r;
  logic tile_full_r;
  logic tile_bit_r;
  logic half_bit_r;
  logic page_bit_r;
  logic tile_full;
  smax_cmd_t empty_smax;
  mac_cmd_t empty_mac;
  logic [LPAGE_W-1:0] lpage_r;
  logic first_r;
  logic fetch_first;
  logic fetch_last;
  logic fetch_end;
  logic closing;
  logic fetched_last_r;
  logic late_final_r;
  page_ctx_t cur_r;
  page_ctx_t prev_r;
  page_ctx_t late;
  page_ctx_t fetch_ctx;
  logic [PEND_ENTRIES-1:0] late_block;
  logic [BEAT_ADDR_W-1:0] page_offset;
  logic [BEAT_ADDR_W-1:0] page_base;
  logic [SEG_BEATS_W:0] page_beats;
  logic [SEG_BEATS_W-1:0] page_beats_m1;
  logic [SCALE_LINE_W-1:0] scale_line;
  logic [SLOT_BURSTS_W-1:0] page_bursts;

  // Tile-info FIFO
  logic info_push;
  logic info_push_ready;
  tile_info_t info_in;
  logic info_valid;
  logic info_pop;
  tile_info_t info_head;

  // Step control
  logic need_xlat;
  logic use_xlat;
  logic consume_xlat;
  logic need_alloc;
  logic need_seg;
  logic page_seg;
  logic blocked;
  logic zero_bursts;
  logic want_qload;
  logic want_mac;
  logic want_smax;
  logic want_vslot;
  logic want_norm;
  logic want_kvapp;
  logic want_add;
  logic want_info;
  logic want_info_pop;
  logic hold;
  logic seg_path_ready;
  logic step_ready;
  logic fire;
  logic last_step;
  logic xlat_abort;
  logic report_range;
  logic alias_found;
  logic alias_abort;
  logic step_abort;

  // Status
  logic status_valid_nxt;
  qid_t status_qid_nxt;
  status_e status_nxt;
  logic status_valid_r;
  qid_t status_qid_r;
  status_e status_r;

  assign rec_desc = rec_desc_t'(i_rec.payload[REC_DESC_W-1:0]);
  assign rec_chunk = rec_chunk_t'(i_rec.payload[REC_CHUNK_W-1:0]);
  assign rec_tile = rec_tile_t'(i_rec.payload[REC_TILE_W-1:0]);
  assign rec_sphase = rec_sphase_t'(i_rec.payload[REC_SPHASE_W-1:0]);
  assign rec_aphase = rec_aphase_t'(i_rec.payload[REC_APHASE_W-1:0]);

  // Translation stage. Translations of aborted entries are dropped on the way in and
  // while staged, except one held by a step whose slot request is up. A bad page number
  // is kept but never reaches an address or the table.
  assign xlat_drop = xlat_valid_r && o_aborted[xlat_qid_r] && !(o_alloc_valid && consume_xlat);
  assign xlat_free = !xlat_valid_r || xlat_take || xlat_drop;
  assign xlat_bad = xlat_range_r || xlat_skip_r;

  // The ready is only "spare empty", so bwalk never waits on a step. The spare goes first,
  // and nothing is taken from bwalk while it is full, which keeps the order.
  assign o_xlat_ready = !spare_valid_r;
  assign xlat_next = spare_valid_r ? spare_r : i_xlat;
  assign xlat_load = xlat_free && (spare_valid_r || i_xlat_valid) && !o_aborted[xlat_next.qid];
  assign spare_load = !xlat_free && !spare_valid_r && i_xlat_valid && !o_aborted[i_xlat.qid];
  assign spare_keep = !xlat_free && spare_valid_r && !o_aborted[spare_r.qid];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xlat_valid_r <= 1'b0;
      xlat_qid_r   <= '0;
      xlat_lpage_r <= '0;
      xlat_page_r  <= '0;
      xlat_range_r <= 1'b0;
      xlat_skip_r  <= 1'b0;
    end else if (xlat_free) begin
      xlat_valid_r <= xlat_load;
      if (xlat_load) begin
        xlat_qid_r   <= xlat_next.qid;
        xlat_lpage_r <= xlat_next.lpage;
        xlat_page_r  <= xlat_next.page;
        xlat_range_r <= xlat_next.out_of_range;
        xlat_skip_r  <= xlat_next.skip;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spare_valid_r <= 1'b0;
    end else begin
      spare_valid_r <= spare_load || spare_keep;
    end
  end

  always_ff @(posedge i_clk) begin
    if (spare_load) begin
      spare_r <= i_xlat;
    end
  end

  // The key depends on desc_r.d128, so a new descriptor makes the compare stale as a new
  // translation does.
  assign o_lookup_page = pend_key(xlat_page_r, desc_r.d128, desc_r.int4);
  assign o_lookup_load = xlat_load || (fire && state_r == S_FIRST && i_rec.kind == REC_DESC);
  assign o_own_qid = desc_r.qid;

  // Aborted entries
  assign o_aborted = i_abort | local_abort_r;

  // Item fields
  assign enter_tag = i_pend_hit ? i_pend_hit_index : i_pend_free_index;
  assign enter_hold = !i_pend_fresh || !(i_pend_hit || i_pend_free_any);
  assign chunk_skip = desc_abort_r || (rec_chunk.new_page && xlat_bad);

  // Append page checks. A new page whose number repeats the page before it in the append,
  // or an add that would take its entry past its limit (16 tokens), aborts with PAGE_ALIAS.
  // Both chunk steps find the page and entry before them in phys1_r and tag1_r. The planner
  // puts each page's add and the room it needs into the record, so the table's late counts
  // only meet a compare.
  assign add_count = (state_r == S_CHUNK_PAGE1) ? rec_chunk.add1 : rec_chunk.add0;
  assign add_room = (state_r == S_CHUNK_PAGE1) ? rec_chunk.room1 : rec_chunk.room0;
  assign page_repeat = xlat_page_r == phys1_r;
  assign o_pend_tag_index = tag1_r;
  assign hit_full = i_pend_hit_count > add_room;
  assign tag_full = i_pend_tag_count > add_room;
  assign chunk_alias = rec_chunk.new_page ? (!rec_chunk.first && page_repeat) || hit_full :
      tag_full;
  assign fold_known = desc_abort_r || xlat_bad || page_repeat;
  assign chunk_fold = fold_known || hit_full;

  // Tile fields of the record at the head
  assign s_rec = i_rec.kind == REC_SPHASE;
  assign a_rec = i_rec.kind == REC_APHASE;
  assign tile_rows_m1 = a_rec ? rec_aphase.rows_m1 : s_rec ? rec_sphase.rows_m1 : rec_tile.rows_m1;
  assign tile_q_beat = s_rec ? rec_sphase.q_addr[AXI_ADDR_W-1:5] : rec_tile.q_addr[AXI_ADDR_W-1:5];
  assign tile_row_pos = a_rec ? rec_aphase.row_pos : rec_tile.row_pos;
  assign tile_out_addr = a_rec ? rec_aphase.out_addr : rec_tile.out_addr;
  assign tile_lse_addr = a_rec ? rec_aphase.lse_addr : rec_tile.lse_addr;
  assign tile_last_page = a_rec ? rec_aphase.last_page : rec_tile.last_page;
  assign tile_empty = !s_rec && rec_tile.no_pages;

  // Summary page j holds the entries of logical pages 16 j to 16 j + 15
  assign sum_last = SUM_PAGE_W'((rec_sphase.cand - LPAGE_W'(1)) >> 4);

  // A D128 tile of more than 8 rows takes two Q slots and the whole accumulator. An
  // attention phase counts its selected pages in lpage_r up to first_page, so its last
  // page is found as a dense tile's.
  assign tile_full = desc_r.d128 && tile_rows_m1[3];
  assign fetch_first = first_r;
  assign fetch_last = (state_r == S_SUMMARY) ? lpage_r[SUM_PAGE_W-1:0] == sum_last :
      lpage_r == tile_last_page;
  assign closing = desc_abort_r || xlat_bad;
  assign fetch_end = fetch_last || closing;

  // Page and side-entry addresses. An INT4 page is half the size and its side entry takes
  // two scale lines.
  always_comb begin
    case ({desc_r.d128, desc_r.int4})
      2'b01:   page_offset = BEAT_ADDR_W'({xlat_page_r, 5'd0});
      2'b10:   page_offset = BEAT_ADDR_W'({xlat_page_r, 7'd0});
      default: page_offset = BEAT_ADDR_W'({xlat_page_r, 6'd0});
    endcase
  end

  assign page_base = desc_r.kv_base[AXI_ADDR_W-1:5] + page_offset;
  assign page_beats = desc_r.int4 ? (SEG_BEATS_W + 1)'(PAGE_BEATS / 2) :
      (SEG_BEATS_W + 1)'(PAGE_BEATS);
  assign page_beats_m1 = desc_r.int4 ? SEG_BEATS_W'(PAGE_BEATS / 2 - 1) :
      SEG_BEATS_W'(PAGE_BEATS - 1);
  assign scale_line = desc_r.scale_base[AXI_ADDR_W-1:6] +
      (desc_r.int4 ? SCALE_LINE_W'({xlat_page_r, 1'b0}) : SCALE_LINE_W'(xlat_page_r));
  assign late = late_final_r ? cur_r : prev_r;
  assign late_block = late.mask & i_pend_live;

  always_comb begin
    fetch_ctx.slot  = i_alloc_slot;
    fetch_ctx.base  = page_base;
    fetch_ctx.scale_line = scale_line;
    fetch_ctx.mask  = i_pend_block;
    fetch_ctx.bank  = page_bit_r;
    fetch_ctx.first = fetch_first;
    fetch_ctx.last  = fetch_end;
  end

  // A tile without pages still sends smax one command, which hands back the Q buffer,
  // and mac one marker, which retires the fill of that buffer in mac's own order
  always_comb begin
    empty_mac = '0;
    empty_mac.d128 = desc_r.d128;
    empty_mac.fp8 = desc_r.fp8;
    empty_mac.int4 = desc_r.int4;
    empty_mac.rows_m1 = tile_rows_m1;
    empty_mac.qbuf = tile_bit_r;
    empty_mac.tile_first = 1'b1;
    empty_mac.tile_last = 1'b1;
    empty_mac.no_pages = 1'b1;
  end

  always_comb begin
    empty_smax = '0;
    empty_smax.d128 = desc_r.d128;
    empty_smax.fp8 = desc_r.fp8;
    empty_smax.bank = page_bit_r;
    empty_smax.qbuf = tile_bit_r;
    empty_smax.rows_m1 = tile_rows_m1;
    empty_smax.group = desc_r.group;
    empty_smax.row_pos = tile_row_pos;
    empty_smax.ctx_len = desc_r.ctx_len;
    empty_smax.window = desc_r.window;
    empty_smax.causal = desc_r.causal;
    empty_smax.tile_first = 1'b1;
    empty_smax.tile_last = 1'b1;
    empty_smax.no_pages = 1'b1;
  end

  // Tile info of a scoring phase, or of one skipped by an abort
  assign info_in.started = want_qload;
  assign info_in.qbuf = tile_bit_r;
  assign info_in.acc_half = !tile_full && half_bit_r;
  assign info_in.acc_full = tile_full;

  // Step decode
  always_comb begin
    need_xlat = 1'b0;
    use_xlat = 1'b0;
    consume_xlat = 1'b0;
    need_alloc = 1'b0;
    need_seg = 1'b0;
    page_seg = 1'b0;
    blocked = 1'b0;
    zero_bursts = desc_abort_r;
    want_qload = 1'b0;
    want_mac = 1'b0;
    want_smax = 1'b0;
    want_vslot = 1'b0;
    want_norm = 1'b0;
    want_kvapp = 1'b0;
    want_add = 1'b0;
    want_info = 1'b0;
    want_info_pop = 1'b0;
    hold = 1'b0;
    last_step = 1'b0;
    alias_found = 1'b0;
    state_nxt = state_r;

    o_alloc_users = SLOT_USERS_W'(1);
    o_seg = '0;
    o_seg.qid = desc_r.qid;
    o_seg.slot = i_alloc_slot;
    o_seg.beats_m1 = SEG_BEATS_W'(PAGE_BEATS - 1);
    o_seg_mask = '0;

    o_pend_add_index = enter_tag;
    o_pend_add_page = pend_key(xlat_page_r, desc_r.d128, desc_r.int4);
    o_pend_add_count = add_count;

    o_qload = '0;
    o_qload.slot0 = tile_full ? q_slot0_r : i_alloc_slot;
    o_qload.slot1 = i_alloc_slot;
    o_qload.rows_m1 = tile_rows_m1;
    o_qload.d128 = desc_r.d128;
    o_qload.qbuf = tile_bit_r;

    o_mac = '0;
    o_mac.d128 = desc_r.d128;
    o_mac.fp8 = desc_r.fp8;
    o_mac.int4 = desc_r.int4;
    o_mac.rows_m1 = tile_rows_m1;
    o_mac.qbuf = tile_qbuf_r;
    o_mac.acc_half = tile_half_r;
    o_mac.acc_full = tile_full_r;

    o_smax = '0;
    o_smax.k_slot = i_alloc_slot;
    o_smax.d128 = desc_r.d128;
    o_smax.fp8 = desc_r.fp8;
    o_smax.bank = page_bit_r;
    o_smax.qbuf = tile_qbuf_r;
    o_smax.rows_m1 = tile_rows_m1;
    o_smax.group = desc_r.group;
    o_smax.row_pos = tile_row_pos;
    o_smax.key_pos = pos_t'({a_rec ? xlat_lpage_r : lpage_r, 4'd0});
    o_smax.ctx_len = desc_r.ctx_len;
    o_smax.window = desc_r.window;
    o_smax.causal = desc_r.causal;
    o_smax.tile_first = fetch_first;
    o_smax.tile_last = fetch_end;

    o_norm = '0;
    o_norm.qid = desc_r.qid;
    o_norm.rows_m1 = tile_rows_m1;
    o_norm.d128 = desc_r.d128;
    o_norm.out_addr = tile_out_addr;
    o_norm.lse_addr = tile_lse_addr;
    o_norm.acc_full = tile_full;
    o_norm.acc_half = !tile_full && half_bit_r;
    o_norm.no_pages = rec_tile.no_pages;

    o_kvapp = '0;
    o_kvapp.qid = desc_r.qid;
    o_kvapp.aborted = desc_abort_r;
    o_kvapp.slot = i_alloc_slot;
    o_kvapp.tokens_m1 = rec_chunk.tokens_m1;
    o_kvapp.pos = rec_chunk.pos;
    o_kvapp.d128 = desc_r.d128;
    o_kvapp.fp8 = desc_r.fp8 && !rec_chunk.summary;
    o_kvapp.int4 = desc_r.int4;
    o_kvapp.summary = rec_chunk.summary;
    o_kvapp.kv_base = desc_r.kv_base;
    o_kvapp.scale_base = desc_r.scale_base;
    o_kvapp.page0 = phys0_r;
    o_kvapp.page1 = phys1_r;
    o_kvapp.tag0 = WR_TAG_W'(tag0_r);
    o_kvapp.tag1 = WR_TAG_W'(tag1_r);

    case (state_r)
      S_FIRST: begin
        if (i_rec_valid) begin
          case (i_rec.kind)
            REC_DESC: begin
              last_step = 1'b1;
            end

            // Append chunk, first page. A chunk not started when the abort is seen, or
            // whose first page is bad or aliased, is skipped whole.
            REC_CHUNK: begin
              need_xlat = rec_chunk.new_page && !desc_abort_r;
              consume_xlat = need_xlat;
              use_xlat = need_xlat;
              if (chunk_skip) begin
                last_step = 1'b1;
              end else begin
                if (rec_chunk.new_page) begin
                  hold = enter_hold && (rec_chunk.first || !page_repeat);
                end else begin
                  o_pend_add_index = tag1_r;
                  o_pend_add_page  = pend_key(phys1_r, desc_r.d128, desc_r.int4);
                end
                if (chunk_alias) begin
                  last_step   = 1'b1;
                  alias_found = 1'b1;
                end else begin
                  want_add  = 1'b1;
                  state_nxt = rec_chunk.two_pages ? S_CHUNK_PAGE1 : S_CHUNK_ISSUE;
                end
              end
            end

            // Q rows, first slot, or the skip of a tile not started. A scoring phase has
            // no norm command, and one skipped still gives topk an empty selection and its
            // attention phase a tile-info entry to skip on.
            REC_TILE, REC_SPHASE: begin
              want_info = s_rec && (!tile_full || desc_abort_r);
              if (desc_abort_r) begin
                want_smax = s_rec;
                last_step = 1'b1;
                o_smax = empty_smax;
                o_smax.fp8 = 1'b0;
                o_smax.row_pos = '0;
                o_smax.score = 1'b1;
                o_smax.score_abort = 1'b1;
                o_smax.cand = rec_sphase.cand;
                o_smax.top_k = rec_sphase.top_k;
              end else begin
                need_alloc = 1'b1;
                need_seg = 1'b1;
                o_seg.beat_addr = tile_q_beat;
                if (!desc_r.d128) begin
                  o_seg.beats_m1 = {tile_rows_m1, 2'b11};
                end else if (!tile_full) begin
                  o_seg.beats_m1 = {tile_rows_m1[2:0], 3'b111};
                end
                if (!tile_full) begin
                  want_qload = 1'b1;
                  want_norm = !s_rec;
                  want_mac = tile_empty;
                  want_smax = tile_empty;
                  last_step = tile_empty;
                  state_nxt = s_rec ? S_SUMMARY : tile_empty ? S_FIRST : S_FETCH;
                  o_mac = empty_mac;
                  o_smax = empty_smax;
                end else begin
                  state_nxt = S_Q_SECOND;
                end
              end
            end

            // Attention phase: skipped with its scoring phase, or closed by the markers of
            // a tile without pages on the Q buffer its scoring phase filled if aborted
            // since, else a step that takes its tile info ahead of the pages
            REC_APHASE: begin
              want_info_pop = 1'b1;
              if (!info_head.started) begin
                last_step = 1'b1;
              end else if (desc_abort_r) begin
                want_mac = 1'b1;
                want_smax = 1'b1;
                want_norm = 1'b1;
                last_step = 1'b1;
                o_mac = empty_mac;
                o_mac.qbuf = info_head.qbuf;
                o_smax = empty_smax;
                o_smax.qbuf = info_head.qbuf;
                o_norm.acc_full = info_head.acc_full;
                o_norm.acc_half = info_head.acc_half;
                o_norm.no_pages = 1'b1;
              end else begin
                state_nxt = S_FETCH;
              end
            end

            REC_END: begin
              want_norm = 1'b1;
              want_kvapp = 1'b1;
              last_step = 1'b1;
              o_norm = '0;
              o_norm.desc_end = 1'b1;
              o_norm.qid = desc_r.qid;
              o_kvapp = '0;
              o_kvapp.desc_end = 1'b1;
              o_kvapp.qid = desc_r.qid;
              o_kvapp.fp8 = desc_r.fp8;
              o_kvapp.int4 = desc_r.int4;
            end

            // Unreachable, the case lists all six record kinds
            /* verilator coverage_off */
            default: ;
            /* verilator coverage_on */
          endcase
        end
      end

      // Append chunk, second page. Once the chunk has started, an abort folds the second
      // page's count into the first page's entry, so kvapp withdraws it all from tag0.
      // A fold waits while that entry has no room, until earlier writes of ours drain it.
      S_CHUNK_PAGE1: begin
        need_xlat = !desc_abort_r;
        consume_xlat = need_xlat;
        use_xlat = need_xlat;
        want_add = 1'b1;
        alias_found = !desc_abort_r && !xlat_bad && (page_repeat || hit_full);
        if (chunk_fold) begin
          o_pend_add_index = tag0_r;
          o_pend_add_page = pend_key(phys0_r, desc_r.d128, desc_r.int4);
          hold = tag_full || !(fold_known || i_pend_fresh);
        end else begin
          hold = enter_hold;
        end
        state_nxt = S_CHUNK_ISSUE;
      end

      // A summary entry's source row is 2 D bytes, half a token's K and V rows
      S_CHUNK_ISSUE: begin
        need_alloc = 1'b1;
        need_seg = !desc_abort_r;
        want_kvapp = 1'b1;
        last_step = 1'b1;
        o_seg.beat_addr = rec_chunk.src_addr[AXI_ADDR_W-1:5];
        case ({rec_chunk.summary, desc_r.d128})
          2'b00:   o_seg.beats_m1 = {rec_chunk.tokens_m1, 3'b111};
          2'b01:   o_seg.beats_m1 = {rec_chunk.tokens_m1[1:0], 4'hf};
          2'b10:   o_seg.beats_m1 = SEG_BEATS_W'({rec_chunk.tokens_m1, 2'b11});
          default: o_seg.beats_m1 = SEG_BEATS_W'({rec_chunk.tokens_m1[1:0], 3'b111});
        endcase
        state_nxt = S_FIRST;
      end

      // Q rows 8 to 15 at D128
      S_Q_SECOND: begin
        need_alloc = 1'b1;
        need_seg = !desc_abort_r;
        want_qload = 1'b1;
        want_norm = !s_rec;
        want_info = s_rec;
        want_mac = tile_empty;
        want_smax = tile_empty;
        last_step = tile_empty;
        o_mac = empty_mac;
        o_smax = empty_smax;
        o_seg.beat_addr = tile_q_beat + BEAT_ADDR_W'(PAGE_BEATS);
        o_seg.beats_m1 = {tile_rows_m1[2:0], 3'b111};
        state_nxt = s_rec ? S_SUMMARY : tile_empty ? S_FIRST : S_FETCH;
      end

      // K half, or the whole page at D64, with its scale line. After an abort this step
      // closes the tile with an empty slot. The first page of an attention phase brings
      // the tile's norm command.
      S_FETCH: begin
        need_xlat = !desc_abort_r;
        use_xlat = need_xlat;
        consume_xlat = need_xlat;
        need_alloc = 1'b1;
        need_seg = !closing;
        page_seg = 1'b1;
        zero_bursts = closing;
        blocked = i_pend_block != '0;
        hold = !closing && !i_pend_fresh;
        want_mac = 1'b1;
        want_smax = 1'b1;
        want_norm = a_rec && fetch_first;
        o_alloc_users = SLOT_USERS_W'(2);
        o_seg.beat_addr = page_base;
        o_seg.beats_m1 = page_beats_m1;
        o_seg.scale = 1'b1;
        o_seg.sub = desc_r.int4;
        o_seg.sub_two = !desc_r.d128;
        o_seg.scale_line = scale_line;
        o_seg_mask = i_pend_block;
        o_mac.qk = 1'b1;
        o_mac.slot = i_alloc_slot;
        o_mac.bank = page_bit_r;
        o_mac.tile_first = fetch_first;
        o_mac.tile_last = fetch_end;
        o_mac.release_slot = desc_r.d128;
        o_norm.acc_full = tile_full_r;
        o_norm.acc_half = tile_half_r;
        o_norm.no_pages = 1'b0;
        state_nxt = (fetch_first && !fetch_end) ? S_FETCH : S_LATE;
      end

      // PV of the page before, with its V half at D128. smax gets the V slot too, for the
      // page's V exponents, and that includes the empty one of a tile closed by an abort.
      S_LATE: begin
        want_mac = 1'b1;
        want_vslot = desc_r.d128;
        need_alloc = desc_r.d128;
        need_seg = desc_r.d128 && !desc_abort_r;
        page_seg = 1'b1;
        blocked = late_block != '0;
        o_seg.beat_addr = late.base + BEAT_ADDR_W'(page_beats);
        o_seg.beats_m1 = page_beats_m1;
        o_seg.sub = desc_r.int4;
        o_seg.sub_v = 1'b1;
        o_seg.scale_line = late.scale_line;
        o_seg_mask = late_block;
        o_mac.qk = 1'b0;
        o_mac.slot = desc_r.d128 ? i_alloc_slot : late.slot;
        o_mac.bank = late.bank;
        o_mac.tile_first = late.first;
        o_mac.tile_last = late.last;
        o_mac.release_slot = 1'b1;
        last_step = late_final_r;
        if (late_final_r) state_nxt = S_FIRST;
        else if (!fetched_last_r) state_nxt = S_FETCH;
      end

      // Summary page j of a scoring phase: the INT8 rows of its 16 entries and their K
      // scales, scored like a K page and never used for PV. After an abort this step
      // closes the phase with an empty slot, and smax passes the abort on to topk.
      S_SUMMARY: begin
        need_xlat = !desc_abort_r;
        use_xlat = need_xlat;
        consume_xlat = need_xlat;
        need_alloc = 1'b1;
        need_seg = !closing;
        page_seg = 1'b1;
        zero_bursts = closing;
        blocked = i_pend_block != '0;
        hold = !closing && !i_pend_fresh;
        want_mac = 1'b1;
        want_smax = 1'b1;
        last_step = fetch_end;
        o_alloc_users = SLOT_USERS_W'(2);
        o_seg.beat_addr = page_base;
        o_seg.beats_m1 = desc_r.d128 ? SEG_BEATS_W'(PAGE_BEATS - 1) :
            SEG_BEATS_W'(PAGE_BEATS / 2 - 1);
        o_seg.scale = 1'b1;
        o_seg.scale_one = 1'b1;
        o_seg.scale_line = scale_line;
        o_seg_mask = i_pend_block;
        o_mac.qk = 1'b1;
        o_mac.summary = 1'b1;
        o_mac.fp8 = 1'b0;
        o_mac.int4 = 1'b0;
        o_mac.slot = i_alloc_slot;
        o_mac.bank = page_bit_r;
        o_mac.tile_first = fetch_first;
        o_mac.tile_last = fetch_end;
        o_mac.release_slot = 1'b1;
        o_smax.fp8 = 1'b0;
        o_smax.row_pos = '0;
        o_smax.key_pos = pos_t'({lpage_r, 8'd0});
        o_smax.score = 1'b1;
        o_smax.score_abort = closing;
        o_smax.cand = rec_sphase.cand;
        o_smax.top_k = rec_sphase.top_k;
        if (fetch_end) state_nxt = S_FIRST;
      end

      default: state_nxt = S_FIRST;
    endcase
  end

  // A blocked page segment parks. A clear one parks too when the segment FIFO is full,
  // which keeps the step's readiness from falling while it waits for a slot.
  assign seg_path_ready = page_seg ? (i_park_ready || (!blocked && i_seg_ready)) : i_seg_ready;
  assign o_seg_park = page_seg && (blocked || !i_seg_ready);

  assign step_ready = (state_r != S_FIRST || i_rec_valid) && !hold &&
      (!need_xlat || xlat_valid_r) && (!need_seg || seg_path_ready) &&
      (!want_qload || i_qload_ready) && (!want_mac || i_mac_ready) &&
      (!want_smax || i_smax_ready) && (!want_vslot || i_vslot_ready) &&
      (!want_norm || i_norm_ready) && (!want_kvapp || i_kvapp_ready) &&
      (!want_info || info_push_ready) && (!want_info_pop || info_valid);
  assign o_alloc_valid = need_alloc && step_ready;
  assign alloc_wait = o_alloc_valid && !i_alloc_ready;
  assign fire = step_ready && (!need_alloc || i_alloc_ready);

  // Page segments start on a 1 KB line of an aligned kv_base, so their bursts depend on the
  // format alone. Taking them from the format keeps the page adder off the slot request.
  // Other segments have no scale or sub-scale burst. A summary page has no sub-scales and
  // half a page of rows at D = 64.
  always_comb begin
    if (state_r == S_SUMMARY) begin
      page_bursts = desc_r.d128 ? SLOT_BURSTS_W'(5) : SLOT_BURSTS_W'(3);
    end else begin
      page_bursts = desc_r.int4 ? SLOT_BURSTS_W'(3) + SLOT_BURSTS_W'(o_seg.scale) :
          SLOT_BURSTS_W'(4) + SLOT_BURSTS_W'(o_seg.scale);
    end
  end
  assign o_alloc_bursts = zero_bursts ? '0 : page_seg ? page_bursts :
      segment_bursts(o_seg.beat_addr[3:0], o_seg.beats_m1, 1'b0, 1'b0);

  assign xlat_take = fire && consume_xlat;
  assign o_rec_ready = fire && last_step;
  assign o_seg_valid = fire && need_seg;
  assign o_qload_valid = fire && want_qload;
  assign o_mac_valid = fire && want_mac;
  assign o_smax_valid = fire && want_smax;
  assign o_vslot_valid = fire && want_vslot;
  assign o_vslot = i_alloc_slot;
  assign o_norm_valid = fire && want_norm;
  assign o_kvapp_valid = fire && want_kvapp;
  assign o_pend_add_valid = fire && want_add;
  assign o_pend_add_int4 = desc_r.int4;
  assign o_pend_add_summary = rec_chunk.summary;
  assign o_lookup_used = fire && (state_r == S_FETCH || state_r == S_SUMMARY) && !closing;

  // Tile info from each scoring phase to its attention phase
  assign info_push = fire && want_info;
  assign info_pop = fire && want_info_pop;

  bmb_sched_fifo #(
      .WIDTH($bits(tile_info_t)),
      .DEPTH(2)
  ) u_info_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(info_push),
      .o_push_ready(info_push_ready),
      .i_push_data (info_in),
      .o_pop_valid (info_valid),
      .i_pop_ready (info_pop),
      .o_pop_data  (info_head)
  );

  // A page the step would use that is out of range or skipped aborts the descriptor here
  assign xlat_abort = fire && use_xlat && xlat_bad;
  assign report_range = xlat_abort && xlat_range_r && !xlat_skip_r;
  assign alias_abort = fire && alias_found;
  assign step_abort = xlat_abort || alias_abort;

  // Status, registered for cmdq. The step fires on the slot grant, so an unregistered
  // valid would run from kvbuf through us to cmdq in one period. The step that ends the
  // descriptor comes later, so cmdq still has the status before the descriptor completes.
  always_comb begin
    status_qid_nxt = desc_r.qid;
    status_nxt = (use_xlat && xlat_bad) ? ST_PAGE_RANGE : ST_PAGE_ALIAS;
    if (state_r == S_FIRST && i_rec.kind == REC_DESC) begin
      status_qid_nxt = rec_desc.qid;
      status_nxt = ST_MALFORMED;
    end
  end

  // A resumed descriptor was checked when it first came, so it reports nothing
  assign status_valid_nxt = report_range || alias_abort ||
      (fire && state_r == S_FIRST && i_rec.kind == REC_DESC && rec_desc.malformed &&
       !rec_desc.resume);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_valid_r <= 1'b0;
    end else begin
      status_valid_r <= status_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (status_valid_nxt) begin
      status_qid_r <= status_qid_nxt;
      status_r <= status_nxt;
    end
  end

  assign o_status_valid = status_valid_r;
  assign o_status_qid = status_qid_r;
  assign o_status = status_r;

  // Abort flags. The step view is registered, and a bad or aliased page counts at once.
  // The view is held while a slot request waits, so the request keeps the bursts it
  // asked for and the burst stage cancels the slot when the abort shows there.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      local_abort_r <= '0;
      desc_abort_r  <= 1'b0;
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (step_abort && desc_r.qid == qid_t'(q)) begin
          local_abort_r[q] <= 1'b1;
        end else if (i_retire_valid && i_retire_qid == qid_t'(q)) begin
          local_abort_r[q] <= 1'b0;
        end
      end
      if (fire && state_r == S_FIRST && i_rec.kind == REC_DESC) begin
        desc_abort_r <= o_aborted[rec_desc.qid];
      end else if (!alloc_wait) begin
        desc_abort_r <= o_aborted[desc_r.qid] || step_abort;
      end
    end
  end

  // Control state and running counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_FIRST;
      tile_bit_r <= 1'b0;
      half_bit_r <= 1'b0;
      page_bit_r <= 1'b0;
      fetched_last_r <= 1'b0;
      late_final_r <= 1'b0;
      lpage_r <= '0;
      first_r <= 1'b0;
    end else if (fire) begin
      state_r <= state_nxt;

      if (want_qload) begin
        tile_bit_r <= !tile_bit_r;
        if (!tile_full) half_bit_r <= !half_bit_r;
        lpage_r <= s_rec ? '0 : rec_tile.first_page;
        first_r <= 1'b1;
      end

      // Attention phase: the selected pages count up to first_page
      if (state_r == S_FIRST && a_rec && state_nxt == S_FETCH) begin
        lpage_r <= rec_aphase.first_page - LPAGE_W'(rec_aphase.sel_count);
        first_r <= 1'b1;
      end

      if (state_r == S_FETCH || state_r == S_SUMMARY) begin
        page_bit_r <= !page_bit_r;
        lpage_r <= lpage_r + LPAGE_W'(1);
        first_r <= 1'b0;
      end

      if (state_r == S_FETCH) begin
        fetched_last_r <= fetch_end;
        late_final_r   <= fetch_first && fetch_end;
      end

      if (state_r == S_LATE) begin
        late_final_r <= fetched_last_r;
      end
    end
  end

  // Item registers
  always_ff @(posedge i_clk) begin
    if (fire) begin
      if (state_r == S_FIRST && i_rec.kind == REC_DESC) begin
        desc_r <= rec_desc;
      end

      if (state_r == S_FIRST && i_rec.kind == REC_CHUNK) begin
        phys0_r <= rec_chunk.new_page ? xlat_page_r : phys1_r;
        phys1_r <= rec_chunk.new_page ? xlat_page_r : phys1_r;
        tag0_r  <= o_pend_add_index;
        tag1_r  <= o_pend_add_index;
      end

      if (state_r == S_CHUNK_PAGE1) begin
        phys1_r <= chunk_fold ? phys0_r : xlat_page_r;
        tag1_r  <= o_pend_add_index;
      end

      if (state_r == S_FIRST && (i_rec.kind == REC_TILE || s_rec)) begin
        q_slot0_r <= i_alloc_slot;
      end

      if (want_qload) begin
        tile_qbuf_r <= tile_bit_r;
        tile_full_r <= tile_full;
        tile_half_r <= !tile_full && half_bit_r;
      end

      if (state_r == S_FIRST && a_rec) begin
        tile_qbuf_r <= info_head.qbuf;
        tile_full_r <= info_head.acc_full;
        tile_half_r <= info_head.acc_half;
      end

      if (state_r == S_FETCH) begin
        prev_r <= cur_r;
        cur_r  <= fetch_ctx;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_alloc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_wait |=> o_alloc_valid && $stable(
      {state_r, desc_abort_r, o_alloc_users, o_alloc_bursts}
  ))
  else $error("bmb_sched_seq: slot request changed while waiting");

  a_alloc_xlat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_wait && consume_xlat |=> xlat_valid_r && $stable(
      {xlat_qid_r, xlat_page_r}
  ))
  else $error("bmb_sched_seq: translation dropped under a waiting slot request");

  a_seg_with_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire && need_alloc |-> o_seg_valid == (o_alloc_bursts != '0))
  else $error("bmb_sched_seq: segment push does not match the slot's bursts");

  a_kvapp_abort_view :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_kvapp_valid && !o_kvapp.desc_end |-> o_kvapp.aborted == (o_alloc_bursts == '0))
  else $error("bmb_sched_seq: kvapp aborted bit does not match the slot");

  a_read_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seg_valid && page_seg && !o_seg_park |-> !blocked)
  else $error("bmb_sched_seq: page read with a pending append");

  a_seg_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seg_valid |-> (o_seg_park ? i_park_ready : i_seg_ready))
  else $error("bmb_sched_seq: segment push without room");

  a_aborted_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seg_valid |-> !desc_abort_r && !xlat_abort)
  else $error("bmb_sched_seq: read pushed for an aborted descriptor");

  a_aborted_no_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pend_add_valid && state_r == S_FIRST |-> !desc_abort_r)
  else $error("bmb_sched_seq: append entry made for an aborted chunk");

  a_range_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      report_range |-> !local_abort_r[desc_r.qid])
  else $error("bmb_sched_seq: second PAGE_RANGE for entry %0d", desc_r.qid);

  a_chunk_page0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_CHUNK_PAGE1 |-> phys1_r == phys0_r && tag1_r == tag0_r)
  else $error("bmb_sched_seq: second chunk step lost the first page");

  // A tile without pages sends mac its marker in the step of smax's no_pages command,
  // on the Q buffer that qload fills for it. The marker of a skipped scoring phase goes to
  // smax alone.
  a_marker_with_empty_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mac_valid && o_mac.no_pages) == (o_smax_valid && o_smax.no_pages && !o_smax.score))
  else $error("bmb_sched_seq: no_pages marker and smax command apart");

  a_marker_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mac_valid && o_mac.no_pages && !a_rec |-> o_qload_valid && o_mac.qbuf == o_qload.qbuf &&
      o_smax.qbuf == o_qload.qbuf)
  else $error("bmb_sched_seq: no_pages marker on Q buffer %0d, qload fills %0d", o_mac.qbuf,
                  o_qload.qbuf);

  // An aborted attention phase closes on the Q buffer its scoring phase filled
  a_marker_info_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mac_valid && o_mac.no_pages && a_rec |-> info_pop && info_head.started &&
      o_mac.qbuf == info_head.qbuf && o_smax.qbuf == info_head.qbuf && o_norm_valid &&
      o_norm.no_pages)
  else $error("bmb_sched_seq: attention marker on Q buffer %0d, tile info names %0d",
                  o_mac.qbuf, info_head.qbuf);

  a_score_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_smax_valid && o_smax.score && o_smax.no_pages |-> s_rec && o_smax.score_abort &&
      o_smax.tile_first && o_smax.tile_last && info_push && !info_in.started && !o_mac_valid)
  else $error("bmb_sched_seq: scoring marker outside the skip of a scoring phase");

  a_status_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      status_valid_nxt |-> status_nxt == (report_range ? ST_PAGE_RANGE :
      alias_abort ? ST_PAGE_ALIAS : ST_MALFORMED))
  else $error("bmb_sched_seq: status %0d for entry %0d", status_nxt, status_qid_nxt);

  a_status_before_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      status_valid_nxt |-> !(o_norm_valid && o_norm.desc_end))
  else $error("bmb_sched_seq: status of entry %0d decided in its end step", status_qid_nxt);

  a_spare_behind_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> xlat_valid_r)
  else $error("bmb_sched_seq: spare translation with the stage empty");

  a_spare_moves_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      spare_valid_r && xlat_load |=> xlat_valid_r && xlat_qid_r == $past(
      spare_r.qid
  ) && xlat_page_r == $past(
      spare_r.page
  ))
  else $error("bmb_sched_seq: translation passed the spare");

  a_xlat_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_xlat_valid && o_xlat_ready |-> xlat_load || spare_load || o_aborted[i_xlat.qid])
  else $error("bmb_sched_seq: translation of entry %0d taken and lost", i_xlat.qid);

  a_xlat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_xlat_valid && !o_xlat_ready |=> i_xlat_valid && $stable(i_xlat))
  else $error("bmb_sched_seq: translation dropped or changed while waiting");

  a_alias_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alias_abort |-> !local_abort_r[desc_r.qid] && !desc_abort_r)
  else $error("bmb_sched_seq: PAGE_ALIAS for entry %0d after its abort", desc_r.qid);

  a_alias_no_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pend_add_valid && state_r == S_FIRST && rec_chunk.new_page && !rec_chunk.first |->
      xlat_page_r != phys1_r)
  else $error("bmb_sched_seq: page %0d entered twice in a row", xlat_page_r);

  a_alias_no_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_kvapp_valid && !o_kvapp.desc_end && !o_kvapp.aborted && rec_chunk.two_pages |->
      o_kvapp.page0 != o_kvapp.page1)
  else $error("bmb_sched_seq: two-page chunk pushed onto one page %0d", o_kvapp.page0);

  a_xlat_in_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_FETCH |-> lpage_r <= tile_last_page)
  else $error("bmb_sched_seq: page %0d past the tile", lpage_r);

  a_summary_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_SUMMARY |-> lpage_r <= LPAGE_W'(sum_last))
  else $error("bmb_sched_seq: summary page %0d past the candidates", lpage_r);

  // Translations in the order of the walk jobs: summary page j, then the attention phase's
  // window pages in order after its selected pages
  a_summary_lpage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire && state_r == S_SUMMARY && use_xlat && !xlat_bad |-> xlat_lpage_r == lpage_r)
  else $error("bmb_sched_seq: summary step %0d took the translation of %0d", lpage_r,
                  xlat_lpage_r);

  a_window_lpage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire && state_r == S_FETCH && a_rec && use_xlat && !xlat_bad |->
      (lpage_r < rec_aphase.first_page ? xlat_lpage_r < rec_aphase.first_page :
      xlat_lpage_r == lpage_r))
  else $error("bmb_sched_seq: attention step %0d took the translation of %0d", lpage_r,
                  xlat_lpage_r);

  a_record_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {S_CHUNK_PAGE1, S_CHUNK_ISSUE} |-> i_rec_valid && i_rec.kind == REC_CHUNK)
  else $error("bmb_sched_seq: chunk step without its record");

  a_tile_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != S_FIRST && !(state_r inside {S_CHUNK_PAGE1, S_CHUNK_ISSUE}) |-> i_rec_valid &&
      (state_r == S_Q_SECOND ? i_rec.kind inside {REC_TILE, REC_SPHASE} :
      state_r == S_SUMMARY ? s_rec : i_rec.kind inside {REC_TILE, REC_APHASE}))
  else $error("bmb_sched_seq: tile step without its record");

  a_malformed_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_FIRST && i_rec_valid && i_rec.kind != REC_DESC && desc_r.malformed |->
      i_rec.kind == REC_END)
  else $error("bmb_sched_seq: work issued for a malformed descriptor");

  a_aborted_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_abort_r |-> !need_xlat)
  else $error("bmb_sched_seq: aborted descriptor waits for a translation");

  a_page_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid && page_seg && !zero_bursts |-> o_alloc_bursts ==
      segment_bursts(o_seg.beat_addr[3:0], o_seg.beats_m1, o_seg.scale, o_seg.sub))
  else $error("bmb_sched_seq: page segment of %0d bursts at beat %h", o_alloc_bursts,
                  o_seg.beat_addr);

  a_plain_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid && !page_seg |-> !o_seg.scale && !o_seg.sub)
  else $error("bmb_sched_seq: scale or sub-scale burst outside a page segment");

  a_slot_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid |-> (o_alloc_bursts == '0) == zero_bursts &&
      o_alloc_bursts <= SLOT_BURSTS_W'(6))
  else $error("bmb_sched_seq: %0d bursts for one slot", o_alloc_bursts);

  // smax page commands at D = 128 still owed their V slot. A K step runs at most one page
  // ahead of the V step, so two can be owed, and none are once the tile has closed.
  logic [1:0] vslot_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vslot_owed_r <= '0;
    end else begin
      vslot_owed_r <= vslot_owed_r +
          2'(o_smax_valid && o_smax.d128 && !o_smax.no_pages && !o_smax.score) - 2'(o_vslot_valid);
    end
  end

  a_vslot_after_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vslot_valid |-> vslot_owed_r != '0)
  else $error("bmb_sched_seq: V slot sent to smax ahead of its page command");

  a_vslot_owed_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vslot_owed_r <= 2'd2)
  else $error("bmb_sched_seq: %0d smax pages wait for their V slot", vslot_owed_r);

  a_vslot_tile_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_FIRST |-> vslot_owed_r == '0)
  else $error("bmb_sched_seq: tile closed with %0d smax pages short of a V slot", vslot_owed_r);

  a_vslot_with_pv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_vslot_valid == (o_mac_valid && !o_mac.qk && !o_mac.no_pages && o_mac.d128) &&
      (!o_vslot_valid || o_vslot == o_mac.slot))
  else $error("bmb_sched_seq: V slot to smax apart from its PV command");

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!o_qload_valid || i_qload_ready) && (!o_mac_valid || i_mac_ready) &&
      (!o_smax_valid || i_smax_ready) && (!o_vslot_valid || i_vslot_ready) &&
      (!o_norm_valid || i_norm_ready) && (!o_kvapp_valid || i_kvapp_ready) &&
      (!info_push || info_push_ready) && (!info_pop || info_valid))
  else $error("bmb_sched_seq: command pushed into a full FIFO");

  // A scoring phase pushes no PV, V slot or norm command, and its pages are summaries
  a_summary_qk_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire && s_rec |-> !o_vslot_valid && !o_norm_valid &&
      (!o_mac_valid || o_mac.qk && o_mac.summary && o_mac.release_slot && !o_mac.fp8 &&
      !o_mac.int4) && (!o_smax_valid || o_smax.score && !o_smax.fp8))
  else $error("bmb_sched_seq: scoring phase step pushes a PV, V slot or norm command");

  a_score_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_smax_valid && o_smax.score || o_mac_valid && o_mac.summary) |-> s_rec)
  else $error("bmb_sched_seq: summary command outside a scoring phase");

  // One tile-info push per scoring phase and one pop per attention phase
  logic info_done_r;
  logic norm_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_done_r <= 1'b0;
      norm_done_r <= 1'b0;
    end else if (o_rec_ready) begin
      info_done_r <= 1'b0;
      norm_done_r <= 1'b0;
    end else begin
      if (info_push || info_pop) info_done_r <= 1'b1;
      if (o_norm_valid) norm_done_r <= 1'b1;
    end
  end

  a_info_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!info_push || s_rec) && (!info_pop || a_rec && state_r == S_FIRST))
  else $error("bmb_sched_seq: tile info moved by a record of kind %0d", i_rec.kind);

  a_info_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      info_push || info_pop |-> !info_done_r)
  else $error("bmb_sched_seq: second tile-info push or pop in one phase");

  a_info_per_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_ready && (s_rec || a_rec) |-> info_done_r || info_push || info_pop)
  else $error("bmb_sched_seq: phase of kind %0d ended without its tile info", i_rec.kind);

  // The planner emits an attention phase only behind its scoring phase
  a_info_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_FIRST && i_rec_valid && a_rec |-> info_valid)
  else $error("bmb_sched_seq: attention phase without a scoring phase before it");

  // An attention phase that started sends norm one command
  a_norm_per_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_ready && a_rec |-> (norm_done_r || o_norm_valid) ==
      (state_r != S_FIRST || info_head.started))
  else $error("bmb_sched_seq: attention phase ended with the wrong norm count");

  a_norm_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_norm_valid && a_rec |-> !norm_done_r)
  else $error("bmb_sched_seq: second norm command in one attention phase");
`endif

endmodule
