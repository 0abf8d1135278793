// Bamburgh-ATTN shared types, field layouts and stream payloads
package bmb_pkg;

  // AXI and APB
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 5;
  localparam int AXI_LEN_W = 8;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;

  // Burst lengths are kept in beats minus one, at most 16 beats
  localparam int BURST_LEN_W = 4;
  localparam int MAX_BURST_BEATS = 16;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;

  // Read IDs and descriptor queue
  localparam int NUM_RD_IDS = 24;
  localparam int QUEUE_DEPTH = 16;
  localparam int QID_W = 4;
  localparam int DESC_BYTES = 64;
  localparam int DESC_W = DESC_BYTES * 8;
  localparam int CPL_BYTES = 32;

  // Slot pool
  localparam int NUM_SLOTS = 8;
  localparam int SLOT_W = 3;
  localparam int SLOT_WORDS = 64;
  localparam int WORD_ADDR_W = 6;
  localparam int SLOT_USERS_W = 2;
  localparam int SLOT_BURSTS_W = 3;

  // Tiles and pages
  localparam int MAX_ROWS = 16;
  localparam int ROW_W = 4;
  localparam int PAGE_TOKENS = 16;
  localparam int TOKEN_W = 4;
  localparam int MAX_CONTEXT = 32768;
  localparam int POS_W = 32;
  localparam int PAGE_W = 32;
  localparam int GROUP_W = 5;
  localparam int COUNT_W = 16;
  localparam int LPAGE_W = 11;

  // MAC array
  localparam int LANES = 16;
  localparam int LANE_MACS = 32;
  localparam int SLICE_DIMS = 32;

  // Number formats, see the numerics section of the design specification
  localparam int BF16_W = 16;
  localparam int FP32_W = 32;
  localparam int SCORE_DOT_W = 28;
  localparam int SCORE_ROW_W = PAGE_TOKENS * SCORE_DOT_W;
  localparam int QRES_W = 4;
  localparam int QRES_BEAT_W = SLICE_DIMS * QRES_W;
  localparam int SCORE_W = 24;
  localparam int SCORE_FRAC = 10;
  localparam int QMANT_W = 16;
  localparam int EXPO_W = 16;
  localparam int ACC_W = 32;
  localparam int ACC_WORD_W = SLICE_DIMS * ACC_W;
  localparam int ACC_WORDS = 64;
  localparam int ROWSUM_W = 48;
  localparam int ROWSUM_FRAC = 32;
  localparam int P_W = 8;
  localparam int P_ROW_W = PAGE_TOKENS * P_W;
  localparam int OLD_SHIFT_W = 6;
  localparam int PART_SHIFT_W = 8;

  // FP8 E4M3 KV: token exponent, decoded stationary operand and scale exponent offsets
  localparam int KV_EXP_W = 4;
  localparam int KV_EXP_ENTRIES = 32;
  localparam int STAT_W = 10;
  localparam int STAT_BEAT_W = LANE_MACS * STAT_W;
  localparam int K_EXP_BIAS = 15;
  localparam int V_EXP_BIAS = 13;

  // INT4 KV: two elements a byte and a 4-bit sub-scale per 32-element group. The side
  // entry of a page is 128 bytes, with the K and V sub-scale blocks after the token
  // scales, and each block lands in the slot word after the page data.
  localparam int INT4_W = 4;
  localparam int SUBSCALE_W = 4;
  localparam int SUBSCALE_MAX = 15;
  localparam int INT4_SIDE_BYTES = 128;
  localparam int INT4_SIDE_ALIGN_W = $clog2(INT4_SIDE_BYTES);
  localparam int SUBSCALE_K_OFF = 64;
  localparam int SUBSCALE_V_OFF = 96;
  localparam int SUBSCALE_WORD = 32;
  localparam int SUBSCALE_ROW_W = 4 * SUBSCALE_W;  // sub-scales of one D = 128 row

  // Sparse selection: at most TOPK_MAX selected pages per tile, ranked by a signed key
  localparam int TOPK_MAX = 32;
  localparam int TOPK_W = 6;
  localparam int KEY_W = 16;
  localparam int KEY_SHIFT = 4;
  localparam int SUM_PAGE_W = LPAGE_W - 4;

  // Q scale constant log2(e) / sqrt(D) / 127 as mantissa times 2^QCONST_EXP
  localparam logic [15:0] QCONST_MANT_D64 = 16'hba1e;
  localparam logic [15:0] QCONST_MANT_D128 = 16'h839b;
  localparam int QCONST_EXP = -25;

  localparam logic [31:0] VERSION = 32'h0001_0000;
  localparam logic [31:0] LSE_EMPTY = 32'hff80_0000;

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [QID_W-1:0] qid_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic signed [EXPO_W-1:0] expo_t;
  typedef logic [KV_EXP_W-1:0] kv_exp_t;
  typedef logic [1:0][KV_EXP_W-1:0] kv_exp_pair_t;

  // Error codes of ERR_STATUS beyond the status codes
  localparam logic [3:0] ERR_FETCH = 4'd8;
  localparam logic [3:0] ERR_CPL = 4'd9;

  // Completion status codes
  typedef enum logic [7:0] {
    ST_OK = 8'd0,
    ST_MALFORMED = 8'd1,
    ST_PAGE_RANGE = 8'd2,
    ST_READ_ERROR = 8'd3,
    ST_WRITE_ERROR = 8'd4,
    ST_ABORTED = 8'd5,
    ST_PAGE_ALIAS = 8'd6
  } status_e;

  // Descriptor byte offsets in the 64-byte ring entry
  localparam int DESC_OFF_SEQ = 0;
  localparam int DESC_OFF_FLAGS = 2;
  localparam int DESC_OFF_GROUP = 3;
  localparam int DESC_OFF_QCOUNT = 4;
  localparam int DESC_OFF_APPCOUNT = 6;
  localparam int DESC_OFF_QPOS = 8;
  localparam int DESC_OFF_CTXLEN = 12;
  localparam int DESC_OFF_WINDOW = 16;
  localparam int DESC_OFF_TOPK = 18;
  localparam int DESC_OFF_LOCAL = 19;
  localparam int DESC_OFF_POOLPAGES = 20;
  localparam int DESC_OFF_QPTR = 24;
  localparam int DESC_OFF_OUTPTR = 29;
  localparam int DESC_OFF_LSEPTR = 34;
  localparam int DESC_OFF_BTPTR = 39;
  localparam int DESC_OFF_KVBASE = 44;
  localparam int DESC_OFF_SCALEBASE = 49;
  localparam int DESC_OFF_APPPTR = 54;
  localparam int DESC_OFF_SUMBTPTR = 59;
  localparam int DESC_FLAG_D128 = 0;
  localparam int DESC_FLAG_CAUSAL = 1;
  localparam int DESC_FLAG_KV_FORMAT = 2;
  localparam int DESC_FLAG_SUMMARY = 4;
  localparam int KV_FORMAT_W = 2;
  localparam logic [KV_FORMAT_W-1:0] KV_FORMAT_INT8 = 2'd0;
  localparam logic [KV_FORMAT_W-1:0] KV_FORMAT_FP8 = 2'd1;
  localparam logic [KV_FORMAT_W-1:0] KV_FORMAT_INT4 = 2'd2;

  typedef struct packed {
    logic [15:0] seq_id;
    logic [7:0] flags;
    logic [7:0] group;
    logic [COUNT_W-1:0] q_count;
    logic [COUNT_W-1:0] app_count;
    pos_t q_pos;
    pos_t ctx_len;
    pos_t window;
    logic [7:0] top_k;
    logic [7:0] local_pages;
    page_t pool_pages;
    addr_t q_ptr;
    addr_t out_ptr;
    addr_t lse_ptr;
    addr_t bt_ptr;
    addr_t kv_base;
    addr_t scale_base;
    addr_t app_ptr;
    addr_t sum_bt_ptr;
  } desc_t;

  function automatic desc_t desc_unpack(input logic [DESC_W-1:0] raw);
    desc_t d;
    d.seq_id = raw[8*DESC_OFF_SEQ+:16];
    d.flags = raw[8*DESC_OFF_FLAGS+:8];
    d.group = raw[8*DESC_OFF_GROUP+:8];
    d.q_count = raw[8*DESC_OFF_QCOUNT+:16];
    d.app_count = raw[8*DESC_OFF_APPCOUNT+:16];
    d.q_pos = raw[8*DESC_OFF_QPOS+:32];
    d.ctx_len = raw[8*DESC_OFF_CTXLEN+:32];
    d.window = pos_t'(raw[8*DESC_OFF_WINDOW+:16]);
    d.top_k = raw[8*DESC_OFF_TOPK+:8];
    d.local_pages = raw[8*DESC_OFF_LOCAL+:8];
    d.pool_pages = raw[8*DESC_OFF_POOLPAGES+:32];
    d.q_ptr = raw[8*DESC_OFF_QPTR+:AXI_ADDR_W];
    d.out_ptr = raw[8*DESC_OFF_OUTPTR+:AXI_ADDR_W];
    d.lse_ptr = raw[8*DESC_OFF_LSEPTR+:AXI_ADDR_W];
    d.bt_ptr = raw[8*DESC_OFF_BTPTR+:AXI_ADDR_W];
    d.kv_base = raw[8*DESC_OFF_KVBASE+:AXI_ADDR_W];
    d.scale_base = raw[8*DESC_OFF_SCALEBASE+:AXI_ADDR_W];
    d.app_ptr = raw[8*DESC_OFF_APPPTR+:AXI_ADDR_W];
    d.sum_bt_ptr = raw[8*DESC_OFF_SUMBTPTR+:AXI_ADDR_W];
    return d;
  endfunction

  // Read requests to bmb_rdma
  typedef enum logic [1:0] {
    DEST_SLOT = 2'd0,
    DEST_SCALE = 2'd1,
    DEST_DESC = 2'd2,
    DEST_WALK = 2'd3
  } rd_dest_e;

  typedef struct packed {
    addr_t addr;
    logic [BURST_LEN_W-1:0] len;
    rd_dest_e dest;
    logic [3:0] dest_index;
    word_addr_t dest_word;
    qid_t qid;
  } rd_req_t;

  // Write requests to bmb_wdma
  typedef enum logic [1:0] {
    SRC_NORM = 2'd0,
    SRC_KVAPP = 2'd1,
    SRC_CMDQ = 2'd2
  } wr_src_e;

  localparam int WR_TAG_W = 5;

  typedef struct packed {
    addr_t addr;
    logic [BURST_LEN_W-1:0] len;
    qid_t qid;
    logic [WR_TAG_W-1:0] tag;
  } wr_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } wr_beat_t;

  typedef struct packed {
    wr_src_e src;
    qid_t qid;
    logic [WR_TAG_W-1:0] tag;
    logic error;
  } wr_resp_t;

  // Descriptor handed from bmb_cmdq to bmb_sched
  typedef struct packed {
    qid_t qid;
    logic [31:0] ring_index;
    desc_t desc;
  } desc_cmd_t;

  // Block-table walk job and its translations
  // summary names the summary block table, whose lines are tagged apart from the KV table's
  typedef struct packed {
    qid_t qid;
    logic summary;
    page_t first_page;
    page_t last_page;
    addr_t bt_ptr;
    page_t pool_pages;
  } walk_job_t;

  // skip marks a translation of an aborted entry or of a line whose read failed, and lpage
  // is the logical page (table index) it translates
  typedef struct packed {
    qid_t qid;
    logic [LPAGE_W-1:0] lpage;
    page_t page;
    logic out_of_range;
    logic skip;
  } walk_xlat_t;

  // Quantizer of bmb_qload, shared with bmb_kvapp
  typedef struct packed {
    slot_t slot;
    word_addr_t word;
    logic d128;
    logic q_fold;
    logic fp8;
    logic int4;
    logic release_slot;
  } quant_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [QRES_BEAT_W-1:0] residual;
    logic last;
    logic [BF16_W-1:0] scale;
    logic [SUBSCALE_ROW_W-1:0] subscale;
    logic [QMANT_W-1:0] q_mant;
    expo_t q_exp;
  } quant_beat_t;

  // Tile-level commands from bmb_sched, each consumer in its own program order
  typedef struct packed {
    slot_t slot0;
    slot_t slot1;
    row_t rows_m1;
    logic d128;
    logic qbuf;
  } qload_cmd_t;

  typedef struct packed {
    logic qk;
    slot_t slot;
    logic d128;
    logic fp8;
    logic int4;
    row_t rows_m1;
    logic qbuf;
    logic bank;
    logic acc_half;
    logic acc_full;
    logic tile_first;
    logic tile_last;
    logic release_slot;
    logic no_pages;
    logic summary;
  } mac_cmd_t;

  typedef struct packed {
    slot_t k_slot;
    logic d128;
    logic fp8;
    logic bank;
    logic qbuf;
    row_t rows_m1;
    logic [GROUP_W-1:0] group;
    pos_t row_pos;
    pos_t key_pos;
    pos_t ctx_len;
    pos_t window;
    logic causal;
    logic tile_first;
    logic tile_last;
    logic no_pages;
    logic score;
    logic score_abort;
    logic [LPAGE_W-1:0] cand;
    logic [TOPK_W-1:0] top_k;
  } smax_cmd_t;

  // Summary entries scored by bmb_smax, one a cycle, for bmb_topk
  typedef struct packed {
    logic signed [KEY_W-1:0] key;
    logic [LPAGE_W-1:0] page;
    logic keep;
    logic last;
    logic aborted;
    logic [TOPK_W-1:0] top_k;
  } cand_t;

  // One selection per scoring phase, pages in rank order
  typedef struct packed {
    logic [TOPK_W-1:0] count;
    logic [TOPK_MAX-1:0][LPAGE_W-1:0] pages;
  } selection_t;

  typedef struct packed {
    logic desc_end;
    qid_t qid;
    row_t rows_m1;
    logic d128;
    addr_t out_addr;
    addr_t lse_addr;
    logic acc_half;
    logic acc_full;
    logic no_pages;
  } norm_cmd_t;

  typedef struct packed {
    logic desc_end;
    logic aborted;
    qid_t qid;
    slot_t slot;
    logic [2:0] tokens_m1;
    pos_t pos;
    logic d128;
    logic fp8;
    logic int4;
    logic summary;
    addr_t kv_base;
    addr_t scale_base;
    page_t page0;
    page_t page1;
    logic [WR_TAG_W-1:0] tag0;
    logic [WR_TAG_W-1:0] tag1;
  } kvapp_cmd_t;

  // Per-row accumulate control that goes with each P row
  typedef struct packed {
    logic [P_ROW_W-1:0] p;
    logic clear;
    logic [OLD_SHIFT_W-1:0] old_shift;
    logic signed [PART_SHIFT_W-1:0] part_shift;
  } p_row_t;

  // Row state handed from bmb_smax to bmb_norm at the end of a tile
  typedef struct packed {
    logic [ROWSUM_W-1:0] row_sum;
    expo_t row_max;
    expo_t acc_exp;
    logic empty;
    logic started;
  } row_state_t;

  // Position of the leading one, 0 for a zero input
  function automatic logic [5:0] leading_one(input logic [63:0] value);
    logic [5:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (value[bit_index]) begin
        position = 6'(bit_index);
      end
    end
    return position;
  endfunction

endpackage
