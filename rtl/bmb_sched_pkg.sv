// Types passed between the bmb_sched sub-modules
package bmb_sched_pkg;
  import bmb_pkg::*;

  // Addresses in 32-byte beats
  localparam int BEAT_ADDR_W = AXI_ADDR_W - 5;
  localparam int SCALE_LINE_W = AXI_ADDR_W - 6;

  // Logical pages of a context of at most 32768 tokens
  localparam int LPAGE_W = 11;

  // Pending-append table. Pages are compared on the bits that reach a 40-bit address at
  // D = 128, so two pages that differ only above them share a key and at worst wait longer.
  localparam int PEND_ENTRIES = 16;
  localparam int PEND_INDEX_W = 4;
  localparam int PEND_COUNT_MAX = 64;
  localparam int PEND_COUNT_W = 7;
  localparam int PEND_ADD_W = 6;
  localparam int WITHDRAW_W = 2;
  localparam int PEND_PAGE_W = AXI_ADDR_W - 12;

  // Park queue for page segments that wait on appends
  localparam int PARK_DEPTH = 4;

  // Read segments hold at most one slot, 64 beats
  localparam int SEG_BEATS_W = 6;

  // Append chunks
  localparam int CHUNK_TOKENS_D64 = 8;
  localparam int CHUNK_TOKENS_D128 = 4;

  typedef enum logic [1:0] {
    REC_DESC  = 2'd0,
    REC_CHUNK = 2'd1,
    REC_TILE  = 2'd2,
    REC_END   = 2'd3
  } rec_kind_e;

  typedef struct packed {
    qid_t qid;
    logic malformed;
    logic d128;
    logic causal;
    logic [GROUP_W-1:0] group;
    pos_t ctx_len;
    pos_t window;
    addr_t kv_base;
    addr_t scale_base;
  } rec_desc_t;

  typedef struct packed {
    pos_t pos;
    logic [2:0] tokens_m1;
    logic [3:0] page0_tokens;
    logic two_pages;
    logic new_page;
    addr_t src_addr;
  } rec_chunk_t;

  typedef struct packed {
    addr_t q_addr;
    addr_t out_addr;
    addr_t lse_addr;
    row_t rows_m1;
    pos_t row_pos;
    logic [LPAGE_W-1:0] first_page;
    logic [LPAGE_W-1:0] last_page;
    logic no_pages;
  } rec_tile_t;

  localparam int REC_DESC_W = $bits(rec_desc_t);
  localparam int REC_CHUNK_W = $bits(rec_chunk_t);
  localparam int REC_TILE_W = $bits(rec_tile_t);
  localparam int REC_PAYLOAD_W = (REC_DESC_W > REC_TILE_W) ?
      ((REC_DESC_W > REC_CHUNK_W) ? REC_DESC_W : REC_CHUNK_W) :
      ((REC_TILE_W > REC_CHUNK_W) ? REC_TILE_W : REC_CHUNK_W);

  typedef struct packed {
    rec_kind_e kind;
    logic [REC_PAYLOAD_W-1:0] payload;
  } rec_t;

  // One slot's worth of contiguous reads, plus the page's scale line when scale is set
  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] beat_addr;
    logic [SEG_BEATS_W-1:0] beats_m1;
    slot_t slot;
    qid_t qid;
    logic scale;
    logic [SCALE_LINE_W-1:0] scale_line;
  } segment_t;

  // A parked page segment. Page segments are 64 beats from a 2 KB boundary, so the address
  // is kept in 2 KB units, and mask names the table entries that still block it.
  localparam int PAGE_ADDR_W = AXI_ADDR_W - 11;

  typedef struct packed {
    logic [PAGE_ADDR_W-1:0] page_addr;
    slot_t slot;
    qid_t qid;
    logic scale;
    logic [SCALE_LINE_W-1:0] scale_line;
    logic [PEND_ENTRIES-1:0] mask;
  } park_t;

  // Bursts of a segment split at 512-byte boundaries, which also keeps them inside 4 KB
  function automatic logic [SLOT_BURSTS_W-1:0] segment_bursts(
      input logic [3:0] beat_offset, input logic [SEG_BEATS_W-1:0] beats_m1, input logic scale);
    logic [SEG_BEATS_W:0] last_beat;
    last_beat = {1'b0, beats_m1} + (SEG_BEATS_W + 1)'(beat_offset);
    return SLOT_BURSTS_W'(last_beat >> 4) + SLOT_BURSTS_W'(1) + SLOT_BURSTS_W'(scale);
  endfunction

endpackage
