// Softmax pipeline widths and the per-group record
package bmb_smax_pkg;

  import bmb_pkg::*;

  // Four scores per cycle, so a row is four groups
  localparam int SMAX_LANES = 4;
  localparam int SMAX_GROUPS = PAGE_TOKENS / SMAX_LANES;
  localparam int SMAX_GROUP_W = 2;

  // Score scaling
  localparam int ABS_DOT_W = SCORE_DOT_W - 1;
  localparam int KMANT_W = 8;
  localparam int SCALE_PROD_W = QMANT_W + KMANT_W;
  localparam int SCORE_PROD_W = ABS_DOT_W + SCALE_PROD_W;
  localparam int SCORE_MAG_W = SCORE_W - 1;
  localparam int WIDE_EXPO_W = 18;
  localparam int KEXP_W = 10;
  localparam int PROD_SPLIT = ABS_DOT_W - 2;

  // Exp lanes and row sum
  localparam int EXP_VAL_W = 16;
  localparam int EXP_INDEX_W = 5;
  localparam int EXP_FRAC_W = 5;
  localparam int EXP_DIFF_W = 10;
  localparam int DELTA_W = 26;
  localparam int ROWSUM_TERM_W = 33;
  localparam int ROWSUM_GROUP_W = ROWSUM_TERM_W + 2;
  localparam int ROWSUM_ROW_W = ROWSUM_GROUP_W + 2;

  // V fold and P
  localparam int VMANT_W = 8;
  localparam int VFOLD_W = EXP_VAL_W + VMANT_W;
  localparam int VFOLD_TOP_LSB = 13;
  localparam int VFOLD_TOP_W = VFOLD_W - VFOLD_TOP_LSB;
  localparam int PSUM_GROUP_W = P_W + 2;
  localparam int PSUM_W = PSUM_GROUP_W + 2;
  localparam int PAGE_BOUND_W = PSUM_W + 7;

  // Accumulator bound tracking
  localparam int BOUND_W = 32;
  localparam logic [BOUND_W:0] ACC_BOUND = 33'h0_4000_0000;

  typedef logic signed [SCORE_W-1:0] score_t;
  typedef logic signed [WIDE_EXPO_W-1:0] wide_expo_t;

  // Token exponent add of an FP8 page, Et minus its bias (0 for INT8)
  localparam int EXP_OFF_W = 5;

  typedef logic signed [EXP_OFF_W-1:0] exp_off_t;

  typedef struct packed {
    row_t row;
    logic [SMAX_GROUP_W-1:0] group;
    logic bank;
    logic qbuf;
    logic last_row;
    logic tile_first;
    logic tile_last;
    logic [SMAX_LANES-1:0] masked;
    logic score;
  } smax_grp_t;

  // A page as handed from the command stage to the row issuer. The gaps are the
  // mask limits relative to the page's first key: row_pos - key_pos for causal,
  // that minus window, and ctx_len - key_pos.
  localparam int GAP_W = POS_W + 3;

  typedef logic signed [GAP_W-1:0] gap_t;

  // Scoring pages. Summary page j holds the entries of logical pages 16 j to 16 j + 15, so
  // its key_pos is 256 j.
  localparam int SUM_PAGE_LSB = 2 * TOKEN_W;
  localparam int KEEP_W = TOKEN_W + 1;

  // What a scoring page carries for its candidates: its summary page, how many of its
  // entries lie below the candidate count, and the fields that go with every candidate
  typedef struct packed {
    logic [SUM_PAGE_W-1:0] sum_page;
    logic [KEEP_W-1:0] keep;
    logic aborted;
    logic [TOPK_W-1:0] top_k;
  } cand_page_t;

  // A group of four candidates, claimed by the row issuer before its scores come out of
  // the lanes, or the single beat of a scoring marker
  typedef struct packed {
    logic marker;
    logic [SMAX_GROUP_W-1:0] group;
    logic last;
    cand_page_t page;
  } cand_claim_t;

  typedef struct packed {
    logic bank;
    logic qbuf;
    row_t rows_m1;
    logic [GROUP_W-1:0] group;
    logic causal;
    logic window_on;
    logic tile_first;
    logic tile_last;
    logic fp8;
    gap_t causal_gap;
    gap_t window_gap;
    gap_t ctx_gap;
    logic score;
    cand_page_t cand;
  } smax_page_t;

endpackage
