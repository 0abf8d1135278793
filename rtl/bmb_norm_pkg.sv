// Normalization widths and the per-row factors kept for a tile
package bmb_norm_pkg;

  import bmb_pkg::*;

  localparam int NORM_LANES = 8;
  localparam int RECIP_W = 17;
  localparam int NORM_EXPO_W = 18;
  localparam int LEAD_W = 16;
  localparam int ACC_MAG_W = ACC_W;
  localparam int NORM_PROD_W = 48;

  typedef logic signed [NORM_EXPO_W-1:0] norm_expo_t;

  // Everything the output stage needs of one row
  typedef struct packed {
    logic zero;
    logic [RECIP_W-1:0] recip;
    norm_expo_t scale_exp;
    logic [FP32_W-1:0] lse;
  } norm_row_t;

endpackage
