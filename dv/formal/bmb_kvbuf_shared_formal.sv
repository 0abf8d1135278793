// Shared descriptor and scale macro of bmb_kvbuf against a cmdq-like and an smax-like reader
module bmb_kvbuf_shared_formal
  import bmb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Beats from rdma
    input logic                        i_scale_wr_go,
    input word_addr_t                  i_scale_wr_word,
    input logic                        i_desc_wr_go,
    input qid_t                        i_desc_wr_qid,
    input logic                        i_desc_wr_word,
    input logic       [AXI_DATA_W-1:0] i_wr_data,

    // Reader choices
    input logic  i_desc_go,
    input qid_t  i_desc_qid,
    input logic  i_desc_take,
    input logic  i_scale_go,
    input slot_t i_scale_slot,

    // Word under watch, held from reset
    input word_addr_t i_watch_word
);

  localparam int WAIT_W = 3;

  logic                        scale_wr_valid;
  word_addr_t                  scale_wr_word;
  logic                        desc_wr_valid;
  logic                        desc_rd_valid;
  word_addr_t                  desc_rd_word;
  logic                        desc_rd_grant;
  logic       [AXI_DATA_W-1:0] desc_rd_data;
  logic                        scale_rd_valid;
  word_addr_t                  scale_rd_word;
  logic                        scale_rd_grant;
  logic       [AXI_DATA_W-1:0] scale_rd_data;

  /* verilator lint_off PINCONNECTEMPTY */
  bmb_kvbuf u_kvbuf (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_alloc_valid        (1'b0),
      .o_alloc_ready        (),
      .i_alloc_users        ('0),
      .i_alloc_bursts       ('0),
      .o_alloc_slot         (),
      .i_slot_wr_valid      (1'b0),
      .i_slot_wr_slot       ('0),
      .i_slot_wr_word       ('0),
      .i_slot_wr_data       ('0),
      .i_scale_wr_valid     (scale_wr_valid),
      .i_scale_wr_word      (scale_wr_word),
      .i_scale_wr_data      (i_wr_data),
      .i_desc_wr_valid      (desc_wr_valid),
      .i_desc_wr_qid        (i_desc_wr_qid),
      .i_desc_wr_word       (i_desc_wr_word),
      .i_desc_wr_data       (i_wr_data),
      .i_burst_done_valid   (1'b0),
      .i_burst_done_slot    ('0),
      .i_burst_done_error   (1'b0),
      .o_slot_ready         (),
      .i_load_valid         (1'b0),
      .i_load_slot          ('0),
      .i_load_word          ('0),
      .i_load_d128          (1'b0),
      .o_load_data          (),
      .o_load_exp           (),
      .i_exp_rd_valid       (1'b0),
      .i_exp_rd_slot        ('0),
      .i_exp_rd_d128        (1'b0),
      .i_exp_rd_v           (1'b0),
      .o_exp_rd_data        (),
      .i_quant_rd_valid     (1'b0),
      .i_quant_rd_slot      ('0),
      .i_quant_rd_word      ('0),
      .o_quant_rd_data      (),
      .i_scale_rd_valid     (scale_rd_valid),
      .i_scale_rd_word      (scale_rd_word),
      .o_scale_rd_grant     (scale_rd_grant),
      .o_scale_rd_data      (scale_rd_data),
      .i_desc_rd_valid      (desc_rd_valid),
      .i_desc_rd_word       (desc_rd_word),
      .o_desc_rd_grant      (desc_rd_grant),
      .o_desc_rd_data       (desc_rd_data),
      .i_mac_release_valid  (1'b0),
      .i_mac_release_slot   ('0),
      .i_smax_release_valid (1'b0),
      .i_smax_release_slot  ('0),
      .i_quant_release_valid(1'b0),
      .i_quant_release_slot ('0),
      .i_cancel_valid       (1'b0),
      .i_cancel_slot        ('0),
      .i_cancel_bursts      ('0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Beats
  word_addr_t write_addr;
  logic       write_valid;

  assign scale_wr_valid = i_scale_wr_go;
  assign scale_wr_word = WORD_ADDR_W'(i_scale_wr_word[SLOT_W:0]);
  assign desc_wr_valid = i_desc_wr_go && !i_scale_wr_go;
  assign write_valid = scale_wr_valid || desc_wr_valid;
  assign write_addr = scale_wr_valid ? {1'b1, scale_wr_word[WORD_ADDR_W-2:0]} :
      {1'b0, i_desc_wr_qid, i_desc_wr_word};

  // Descriptor reader
  // Like cmdq it moves on a grant whether or not it asked, so a stray grant skips a word.
  typedef enum logic [1:0] {
    DESC_IDLE,
    DESC_WORD0,
    DESC_WORD1,
    DESC_HOLD
  } desc_state_e;

  desc_state_e desc_state_r;
  qid_t        desc_qid_r;

  assign desc_rd_valid = desc_state_r == DESC_WORD0 || desc_state_r == DESC_WORD1;
  assign desc_rd_word  = {1'b0, desc_qid_r, desc_state_r == DESC_WORD1};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_state_r <= DESC_IDLE;
      desc_qid_r   <= '0;
    end else begin
      case (desc_state_r)
        DESC_IDLE: begin
          if (desc_rd_grant) desc_state_r <= DESC_WORD1;
          else if (i_desc_go) desc_state_r <= DESC_WORD0;
          if (i_desc_go) desc_qid_r <= i_desc_qid;
        end
        DESC_WORD0: if (desc_rd_grant) desc_state_r <= DESC_WORD1;
        DESC_WORD1: if (desc_rd_grant) desc_state_r <= DESC_HOLD;
        DESC_HOLD:  if (i_desc_take) desc_state_r <= DESC_IDLE;
        default:    desc_state_r <= DESC_IDLE;
      endcase
    end
  end

  // Scale reader
  // Like smax it reads the even word of a slot, then the odd one, then rests a cycle.
  typedef enum logic [1:0] {
    SCALE_IDLE,
    SCALE_KEYS,
    SCALE_VALUES,
    SCALE_LAST
  } scale_state_e;

  scale_state_e scale_state_r;
  slot_t        scale_slot_r;

  assign scale_rd_valid = scale_state_r == SCALE_KEYS || scale_state_r == SCALE_VALUES;
  assign scale_rd_word  = WORD_ADDR_W'({scale_slot_r, scale_state_r == SCALE_VALUES});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_state_r <= SCALE_IDLE;
      scale_slot_r  <= '0;
    end else begin
      case (scale_state_r)
        SCALE_IDLE: begin
          if (i_scale_go) begin
            scale_state_r <= SCALE_KEYS;
            scale_slot_r  <= i_scale_slot;
          end
        end
        SCALE_KEYS:   if (scale_rd_grant) scale_state_r <= SCALE_VALUES;
        SCALE_VALUES: if (scale_rd_grant) scale_state_r <= SCALE_LAST;
        SCALE_LAST:   scale_state_r <= SCALE_IDLE;
        default:      scale_state_r <= SCALE_IDLE;
      endcase
    end
  end

  // Reads at the macro
  logic       desc_read;
  logic       scale_read;
  word_addr_t scale_addr;

  assign desc_read  = desc_rd_grant;
  assign scale_read = scale_rd_valid && scale_rd_grant;
  assign scale_addr = {1'b1, scale_rd_word[WORD_ADDR_W-2:0]};

  // Shadow of the watched word
  logic                  watch_known_r;
  logic [AXI_DATA_W-1:0] watch_data_r;
  logic                  desc_check_r;
  logic                  scale_check_r;
  logic [AXI_DATA_W-1:0] expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_known_r <= 1'b0;
      desc_check_r  <= 1'b0;
      scale_check_r <= 1'b0;
    end else begin
      if (write_valid && write_addr == i_watch_word) begin
        watch_known_r <= 1'b1;
      end
      desc_check_r  <= watch_known_r && desc_read && desc_rd_word == i_watch_word;
      scale_check_r <= watch_known_r && scale_read && scale_addr == i_watch_word;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_valid && write_addr == i_watch_word) begin
      watch_data_r <= i_wr_data;
    end
    expect_r <= watch_data_r;
  end

  // Cycles a descriptor read has waited with no beat arriving
  logic [WAIT_W-1:0] desc_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_wait_r <= '0;
    end else if (!desc_rd_valid || desc_rd_grant || write_valid) begin
      desc_wait_r <= '0;
    end else if (desc_wait_r != '1) begin
      desc_wait_r <= desc_wait_r + WAIT_W'(1);
    end
  end

  // Properties
`ifdef FORMAL
  logic       init_r = 1'b1;
  word_addr_t watch_first_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    watch_first_r <= i_watch_word;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!init_r) assume (i_watch_word == watch_first_r);

    // rdma never writes a word that a reader takes in the same cycle
    assume (!(write_valid && desc_read && write_addr == desc_rd_word));
    assume (!(write_valid && scale_read && write_addr == scale_addr));
  end

  // Proof helpers: the macro or the write buffer holds the watched word, and no slot is
  // cancelled, so scale reads are never zeroed
  logic [AXI_DATA_W-1:0] watch_stored;

  assign watch_stored = u_kvbuf.buffer_valid_r && u_kvbuf.buffer_addr_r == i_watch_word ?
      u_kvbuf.buffer_data_r : u_kvbuf.u_shared.g_flops.mem_r[i_watch_word];

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      h_watch_stored : assert (!watch_known_r || watch_stored == watch_data_r);
      h_buffer_no_grant :
      assert (!u_kvbuf.buffer_valid_r || !(u_kvbuf.scale_grant_r || u_kvbuf.desc_grant_r));
      h_none_cancelled : assert (u_kvbuf.cancelled_r == '0 && !u_kvbuf.scale_zero_r);
      p_desc_data : assert (!desc_check_r || desc_rd_data == expect_r);
      p_scale_data : assert (!scale_check_r || scale_rd_data == expect_r);
      p_desc_grant_requested : assert (!desc_rd_grant || desc_rd_valid);
      p_grants_exclusive : assert (!(desc_rd_grant && scale_rd_grant));
      p_desc_wait : assert (desc_wait_r < WAIT_W'(4));
      c_desc_checked : cover (desc_check_r);
      c_scale_checked : cover (scale_check_r);
      c_desc_wait_longest : cover (desc_wait_r == WAIT_W'(3));
    end
  end
`endif

endmodule
