// Row state of bmb_smax. It finds each row's page maximum and new reference m',
// rescales and extends the row sum, and turns the page exponent and bound of every
// P row into the accumulator control (clear, old and part shifts) under the
// deferred-rescale rule. The state of the 16 rows lives in flops and is read out
// row by row for bmb_norm at the end of a tile, through a register at the port.
module bmb_smax_row
  import bmb_pkg::*;
  import bmb_smax_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_valid,
    input  smax_grp_t                                 i_grp,
    input  score_t            [  SMAX_LANES-1:0]      i_score,
    output expo_t                                     o_row_max,
    input  logic                                      i_rowsum_valid,
    input  row_t                                      i_rowsum_row,
    input  logic              [ROWSUM_ROW_W-1:0]      i_rowsum,
    input  logic                                      i_acc_valid,
    input  smax_grp_t                                 i_acc_grp,
    input  logic              [      PSUM_W-1:0]      i_psum,
    input  expo_t                                     i_block_max,
    input  logic                                      i_block_live,
    output logic                                      o_ctl_valid,
    output smax_grp_t                                 o_ctl_grp,
    output logic                                      o_ctl_clear,
    output logic              [ OLD_SHIFT_W-1:0]      o_ctl_old_shift,
    output logic signed       [PART_SHIFT_W-1:0]      o_ctl_part_shift,
    // A row read with i_state_read is in o_state on the next cycle and held until the next read
    input  logic                                      i_state_read,
    input  row_t                                      i_state_row,
    output row_state_t                                o_state
);

  localparam int MAX_STAGES = 3;
  localparam int CEIL_ADD = (1 << SCORE_FRAC) - 1;
  localparam int PEXP_OFFSET = 7;
  localparam int MAX_OLD_SHIFT = (1 << OLD_SHIFT_W) - 1;
  localparam int MAX_PART_SHIFT = 63;
  localparam int MAX_SMALL_GROWTH = 8;
  localparam int BIG_SHIFT = 32;
  localparam int WIDE_BOUND_W = BOUND_W + 1;

  // Row state. The read-out for norm comes at the end of a tile, when no row is in
  // the pipeline, so it shares the read ports of the pipeline stages.
  logic                started_m_r [MAX_ROWS];
  expo_t               row_max_r   [MAX_ROWS];
  logic [ROWSUM_W-1:0] row_sum_r   [MAX_ROWS];
  logic                started_a_r [MAX_ROWS];
  expo_t               acc_exp_r   [MAX_ROWS];
  logic [ BOUND_W-1:0] bound_r     [MAX_ROWS];

  // Page maximum: pairs, group, row
  logic      [MAX_STAGES-1:0] valid_r;
  smax_grp_t                  grp_r        [MAX_STAGES];
  score_t                     pair_max_r   [2];
  logic                       pair_live_r  [2];
  score_t                     group_max_r;
  logic                       group_live_r;
  score_t                     page_max_r;
  logic                       page_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[MAX_STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    grp_r[0] <= i_grp;
    for (int stage = 1; stage < MAX_STAGES; stage++) begin
      grp_r[stage] <= grp_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < 2; pair++) begin
      if (!i_grp.masked[2*pair] && (i_grp.masked[2*pair+1] || i_score[2*pair] >= i_score[2*pair+1])) begin
        pair_max_r[pair] <= i_score[2*pair];
      end else begin
        pair_max_r[pair] <= i_score[2*pair+1];
      end
      pair_live_r[pair] <= !i_grp.masked[2*pair] || !i_grp.masked[2*pair+1];
    end

    if (pair_live_r[0] && (!pair_live_r[1] || pair_max_r[0] >= pair_max_r[1])) begin
      group_max_r <= pair_max_r[0];
    end else begin
      group_max_r <= pair_max_r[1];
    end
    group_live_r <= pair_live_r[0] || pair_live_r[1];

    if (grp_r[1].group == '0) begin
      page_max_r  <= group_max_r;
      page_live_r <= group_live_r;
    end else begin
      if (group_live_r && (!page_live_r || group_max_r > page_max_r)) begin
        page_max_r <= group_max_r;
      end
      page_live_r <= page_live_r || group_live_r;
    end
  end

  // Ceiling of the page maximum in whole log2 units
  logic  ceil_valid_r;
  row_t  ceil_row_r;
  logic  ceil_first_r;
  logic  ceil_live_r;
  expo_t ceil_max_r;
  logic  [SCORE_W:0] ceil_sum;

  assign ceil_sum = (SCORE_W + 1)'(page_max_r) + (SCORE_W + 1)'(CEIL_ADD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ceil_valid_r <= 1'b0;
    end else begin
      ceil_valid_r <= valid_r[2] && grp_r[2].group == SMAX_GROUP_W'(SMAX_GROUPS - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    ceil_row_r   <= grp_r[2].row;
    ceil_first_r <= grp_r[2].tile_first;
    ceil_live_r  <= page_live_r;
    ceil_max_r   <= expo_t'($signed(ceil_sum) >>> SCORE_FRAC);
  end

  // New reference m', written back at once
  logic       ref_valid_r;
  row_t       ref_row_r;
  expo_t      ref_max_r;
  logic       ref_sum_zero_r;
  logic [5:0] ref_sum_shift_r;
  logic       ref_started;
  expo_t      ref_old_max;
  wide_expo_t ref_growth;

  logic  max_port_started;
  expo_t max_port_max;

  assign max_port_started = started_m_r[ceil_row_r];
  assign max_port_max     = row_max_r[ceil_row_r];

  assign ref_started = !ceil_first_r && max_port_started;
  assign ref_old_max = ceil_first_r ? '0 : max_port_max;
  assign ref_growth  = wide_expo_t'(ceil_max_r) - wide_expo_t'(ref_old_max);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_valid_r <= 1'b0;
    end else begin
      ref_valid_r <= ceil_valid_r;
    end
  end

  // The reference is held until the next row's maximum arrives
  always_ff @(posedge i_clk) begin
    if (ceil_valid_r) begin
      ref_row_r <= ceil_row_r;
      ref_sum_shift_r <= '0;
      if (!ceil_live_r) begin
        ref_max_r <= ref_old_max;
        ref_sum_zero_r <= ceil_first_r;
      end else if (!ref_started) begin
        ref_max_r <= ceil_max_r;
        ref_sum_zero_r <= 1'b1;
      end else if (ref_growth > 0) begin
        ref_max_r <= ceil_max_r;
        ref_sum_zero_r <= ref_growth >= wide_expo_t'(ROWSUM_W);
        ref_sum_shift_r <= 6'(ref_growth);
      end else begin
        ref_max_r <= ref_old_max;
        ref_sum_zero_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int row = 0; row < MAX_ROWS; row++) begin
        started_m_r[row] <= 1'b0;
      end
    end else if (ceil_valid_r) begin
      started_m_r[ceil_row_r] <= ref_started || ceil_live_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ceil_valid_r) begin
      if (!ceil_live_r) begin
        row_max_r[ceil_row_r] <= ref_old_max;
      end else if (!ref_started || ref_growth > 0) begin
        row_max_r[ceil_row_r] <= ceil_max_r;
      end
    end
  end

  assign o_row_max = ref_max_r;

  // Row sum: shift to the new reference, later add the page terms
  logic [ROWSUM_W-1:0] sum_rescaled;
  logic [ROWSUM_W-1:0] sum_extended;

  row_t                sum_port_row;
  logic [ROWSUM_W-1:0] sum_port;

  assign sum_port_row = ref_valid_r ? ref_row_r : i_state_row;
  assign sum_port     = row_sum_r[sum_port_row];
  assign sum_rescaled = ref_sum_zero_r ? '0 : sum_port >> ref_sum_shift_r;
  assign sum_extended = row_sum_r[i_rowsum_row] + ROWSUM_W'(i_rowsum);

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < MAX_ROWS; row++) begin
      if (ref_valid_r && ref_row_r == row_t'(row)) begin
        row_sum_r[row] <= sum_rescaled;
      end else if (i_rowsum_valid && i_rowsum_row == row_t'(row)) begin
        row_sum_r[row] <= sum_extended;
      end
    end
  end

  // Accumulator control, stage 1: page exponent and bound
  logic                        acc_1_valid_r;
  smax_grp_t                   acc_1_grp_r;
  logic                        acc_1_live_r;
  wide_expo_t                  acc_1_pexp_r;
  logic [PAGE_BOUND_W-1:0]     acc_1_bound_r;
  logic                        acc_1_started_r;
  wide_expo_t                  acc_1_exp_r;
  logic [     BOUND_W-1:0]     acc_1_sum_r;
  row_t                        acc_row;

  assign acc_row = i_acc_valid ? i_acc_grp.row : i_state_row;

  always_ff @(posedge i_clk) begin
    acc_1_grp_r     <= i_acc_grp;
    acc_1_live_r    <= i_block_live;
    acc_1_pexp_r    <= wide_expo_t'(i_block_max) - wide_expo_t'(PEXP_OFFSET) + wide_expo_t'(row_max_r[acc_row]);
    acc_1_bound_r   <= {i_psum, 7'd0};
    acc_1_started_r <= !i_acc_grp.tile_first && started_a_r[acc_row];
    acc_1_exp_r     <= i_acc_grp.tile_first ? '0 : wide_expo_t'(acc_exp_r[acc_row]);
    acc_1_sum_r     <= i_acc_grp.tile_first ? '0 : bound_r[acc_row];
  end

  // Stage 2: growth g = Pexp - Eacc and its negative
  logic                    acc_2_valid_r;
  smax_grp_t               acc_2_grp_r;
  logic                    acc_2_live_r;
  expo_t                   acc_2_pexp_r;
  logic [PAGE_BOUND_W-1:0] acc_2_bound_r;
  logic                    acc_2_started_r;
  wide_expo_t              acc_2_exp_r;
  logic [     BOUND_W-1:0] acc_2_sum_r;
  wide_expo_t              acc_2_growth_r;
  wide_expo_t              acc_2_drop_r;

  always_ff @(posedge i_clk) begin
    acc_2_grp_r     <= acc_1_grp_r;
    acc_2_live_r    <= acc_1_live_r;
    acc_2_pexp_r    <= expo_t'(acc_1_pexp_r);
    acc_2_bound_r   <= acc_1_bound_r;
    acc_2_started_r <= acc_1_started_r;
    acc_2_exp_r     <= acc_1_exp_r;
    acc_2_sum_r     <= acc_1_sum_r;
    acc_2_growth_r  <= acc_1_pexp_r - acc_1_exp_r;
    acc_2_drop_r    <= acc_1_exp_r - acc_1_pexp_r;
  end

  // Stage 3: shifted bounds and clamped shifts
  logic                    acc_3_valid_r;
  smax_grp_t               acc_3_grp_r;
  logic                    acc_3_live_r;
  expo_t                   acc_3_pexp_r;
  logic [PAGE_BOUND_W-1:0] acc_3_bound_r;
  logic                    acc_3_started_r;
  wide_expo_t              acc_3_exp_inc_r;
  logic [     BOUND_W-1:0] acc_3_sum_r;
  logic                    acc_3_grow_r;
  logic                    acc_3_grow_big_r;
  logic [     BOUND_W-1:0] acc_3_bound_shift_r;
  logic [     BOUND_W-1:0] acc_3_sum_down_r;
  logic [ OLD_SHIFT_W-1:0] acc_3_old_shift_r;
  logic signed [PART_SHIFT_W-1:0] acc_3_part_shift_r;
  logic signed [PART_SHIFT_W-1:0] acc_3_part_shift1_r;
  logic [PART_SHIFT_W-1:0] acc_3_part_grow_r;

  always_ff @(posedge i_clk) begin
    acc_3_grp_r      <= acc_2_grp_r;
    acc_3_live_r     <= acc_2_live_r;
    acc_3_pexp_r     <= acc_2_pexp_r;
    acc_3_bound_r    <= acc_2_bound_r;
    acc_3_started_r  <= acc_2_started_r;
    acc_3_exp_inc_r  <= acc_2_exp_r + 1'b1;
    acc_3_sum_r      <= acc_2_sum_r;
    acc_3_grow_r     <= acc_2_growth_r > 0;
    acc_3_grow_big_r <= acc_2_growth_r > wide_expo_t'(MAX_SMALL_GROWTH);
    // The page bound moves up by g when the page grows, else down by -g
    if (acc_2_growth_r > 0) begin
      acc_3_bound_shift_r <= BOUND_W'(acc_2_bound_r) << acc_2_growth_r[3:0];
    end else if (acc_2_drop_r >= wide_expo_t'(BIG_SHIFT)) begin
      acc_3_bound_shift_r <= '0;
    end else begin
      acc_3_bound_shift_r <= BOUND_W'(acc_2_bound_r) >> acc_2_drop_r[4:0];
    end
    acc_3_sum_down_r <= (acc_2_growth_r >= wide_expo_t'(BIG_SHIFT)) ? '0 :
        acc_2_sum_r >> acc_2_growth_r[4:0];
    acc_3_old_shift_r <= (acc_2_growth_r >= wide_expo_t'(MAX_OLD_SHIFT)) ? OLD_SHIFT_W'(MAX_OLD_SHIFT) :
        OLD_SHIFT_W'(acc_2_growth_r);
    acc_3_part_shift_r <= (acc_2_drop_r >= wide_expo_t'(MAX_PART_SHIFT)) ? PART_SHIFT_W'(-MAX_PART_SHIFT) :
        PART_SHIFT_W'(acc_2_growth_r);
    acc_3_part_shift1_r <= (acc_2_drop_r >= wide_expo_t'(MAX_PART_SHIFT - 1)) ? PART_SHIFT_W'(-MAX_PART_SHIFT) :
        PART_SHIFT_W'(acc_2_growth_r - 1'b1);
    // Zero-extended by hand. The synthesis frontend sign-extends a part-select of a
    // signed typedef, which turned a growth of 8 into a part shift of -8.
    acc_3_part_grow_r <= {4'b0000, acc_2_growth_r[3:0]};
  end

  // Stage 4: candidate bounds
  logic                    acc_4_valid_r;
  smax_grp_t               acc_4_grp_r;
  logic                    acc_4_live_r;
  expo_t                   acc_4_pexp_r;
  logic [PAGE_BOUND_W-1:0] acc_4_bound_r;
  logic                    acc_4_started_r;
  wide_expo_t              acc_4_exp_inc_r;
  logic [     BOUND_W-1:0] acc_4_sum_r;
  logic                    acc_4_grow_r;
  logic                    acc_4_grow_big_r;
  logic [ OLD_SHIFT_W-1:0] acc_4_old_shift_r;
  logic signed [PART_SHIFT_W-1:0] acc_4_part_shift_r;
  logic signed [PART_SHIFT_W-1:0] acc_4_part_shift1_r;
  logic [PART_SHIFT_W-1:0] acc_4_part_grow_r;
  logic [WIDE_BOUND_W-1:0] acc_4_sum_kept_r;
  logic [     BOUND_W-1:0] acc_4_sum_moved_r;

  always_ff @(posedge i_clk) begin
    acc_4_grp_r         <= acc_3_grp_r;
    acc_4_live_r        <= acc_3_live_r;
    acc_4_pexp_r        <= acc_3_pexp_r;
    acc_4_bound_r       <= acc_3_bound_r;
    acc_4_started_r     <= acc_3_started_r;
    acc_4_exp_inc_r     <= acc_3_exp_inc_r;
    acc_4_sum_r         <= acc_3_sum_r;
    acc_4_grow_r        <= acc_3_grow_r;
    acc_4_grow_big_r    <= acc_3_grow_big_r;
    acc_4_old_shift_r   <= acc_3_old_shift_r;
    acc_4_part_shift_r  <= acc_3_part_shift_r;
    acc_4_part_shift1_r <= acc_3_part_shift1_r;
    acc_4_part_grow_r   <= acc_3_part_grow_r;
    // A growing page needs U + (b << g) or the rescaled U, the others U + bt or the
    // halved U, so two adders serve both. b >> (1 - g) is (b >> -g) >> 1.
    acc_4_sum_kept_r <= WIDE_BOUND_W'(acc_3_sum_r) + WIDE_BOUND_W'(acc_3_bound_shift_r) +
        WIDE_BOUND_W'(!acc_3_grow_r);
    if (acc_3_grow_r) begin
      acc_4_sum_moved_r <= acc_3_sum_down_r + BOUND_W'(acc_3_bound_r) + 1'b1;
    end else begin
      acc_4_sum_moved_r <= (acc_3_sum_r >> 1) + (acc_3_bound_shift_r >> 1) + BOUND_W'(2);
    end
  end

  // Stage 5: pick the case, write the state and the control
  logic                           ctl_valid_r;
  smax_grp_t                      ctl_grp_r;
  logic                           ctl_clear_r;
  logic [ OLD_SHIFT_W-1:0]        ctl_old_shift_r;
  logic signed [PART_SHIFT_W-1:0] ctl_part_shift_r;
  logic                           next_started;
  expo_t                          next_exp;
  logic [BOUND_W-1:0]             next_sum;
  logic                           next_clear;
  logic [OLD_SHIFT_W-1:0]         next_old_shift;
  logic signed [PART_SHIFT_W-1:0] next_part_shift;
  row_t                           write_row;

  assign write_row = acc_4_grp_r.row;

  always_comb begin
    next_started    = acc_4_started_r;
    next_exp        = expo_t'(acc_4_exp_inc_r - 1'b1);
    next_sum        = acc_4_sum_r;
    next_clear      = 1'b0;
    next_old_shift  = '0;
    next_part_shift = '0;
    if (!acc_4_live_r) begin
      next_clear = !acc_4_started_r;
    end else if (!acc_4_started_r) begin
      next_started = 1'b1;
      next_clear   = 1'b1;
      next_exp     = acc_4_pexp_r;
      next_sum     = BOUND_W'(acc_4_bound_r);
    end else if (acc_4_grow_big_r || (acc_4_grow_r && acc_4_sum_kept_r >= ACC_BOUND)) begin
      next_old_shift = acc_4_old_shift_r;
      next_exp       = acc_4_pexp_r;
      next_sum       = acc_4_sum_moved_r;
    end else if (acc_4_grow_r) begin
      next_part_shift = acc_4_part_grow_r;
      next_sum        = BOUND_W'(acc_4_sum_kept_r);
    end else if (acc_4_sum_kept_r < ACC_BOUND) begin
      next_part_shift = acc_4_part_shift_r;
      next_sum        = BOUND_W'(acc_4_sum_kept_r);
    end else begin
      next_old_shift  = OLD_SHIFT_W'(1);
      next_part_shift = acc_4_part_shift1_r;
      next_exp        = expo_t'(acc_4_exp_inc_r);
      next_sum        = acc_4_sum_moved_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_1_valid_r <= 1'b0;
      acc_2_valid_r <= 1'b0;
      acc_3_valid_r <= 1'b0;
      acc_4_valid_r <= 1'b0;
      ctl_valid_r   <= 1'b0;
    end else begin
      acc_1_valid_r <= i_acc_valid;
      acc_2_valid_r <= acc_1_valid_r;
      acc_3_valid_r <= acc_2_valid_r;
      acc_4_valid_r <= acc_3_valid_r;
      ctl_valid_r   <= acc_4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int row = 0; row < MAX_ROWS; row++) begin
        started_a_r[row] <= 1'b0;
      end
    end else if (acc_4_valid_r) begin
      started_a_r[write_row] <= next_started;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_4_valid_r) begin
      acc_exp_r[write_row] <= next_exp;
      bound_r[write_row]   <= next_sum;
    end
    ctl_grp_r        <= acc_4_grp_r;
    ctl_clear_r      <= next_clear;
    ctl_old_shift_r  <= next_old_shift;
    ctl_part_shift_r <= next_part_shift;
  end

  assign o_ctl_valid      = ctl_valid_r;
  assign o_ctl_grp        = ctl_grp_r;
  assign o_ctl_clear      = ctl_clear_r;
  assign o_ctl_old_shift  = ctl_old_shift_r;
  assign o_ctl_part_shift = ctl_part_shift_r;

  // Read-out for bmb_norm. The maximum is read through the accumulator port, to keep
  // i_state_row off the path that writes m'.
  row_state_t state_r;

  always_ff @(posedge i_clk) begin
    if (i_state_read) begin
      state_r.row_sum <= sum_port;
      state_r.row_max <= row_max_r[acc_row];
      state_r.acc_exp <= acc_exp_r[acc_row];
      state_r.empty   <= !started_m_r[acc_row];
      state_r.started <= started_a_r[acc_row];
    end
  end

  assign o_state = state_r;

  // Assertions
`ifndef SYNTHESIS
  a_sum_ports_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ref_valid_r && i_rowsum_valid |-> ref_row_r != i_rowsum_row)
  else $error("bmb_smax_row: row sum rescale and extension hit row %0d together", ref_row_r);

  a_state_ports_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_state_read |-> !ceil_valid_r && !ref_valid_r && !i_acc_valid)
  else $error("bmb_smax_row: row state read for norm while row %0d is in the pipeline", i_state_row);

  a_softmax_rows_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !i_grp.score)
  else $error("bmb_smax_row: row %0d of a scoring page reached the row state", i_grp.row);

  a_bound_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc_4_valid_r && acc_4_live_r |-> next_sum < BOUND_W'(ACC_BOUND))
  else $error("bmb_smax_row: accumulator bound %0d reaches 2^30", next_sum);
`endif

endmodule
