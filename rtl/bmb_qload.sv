// Q loader: quantizes the Q rows of a tile into one of two Q buffers
//
// Each command names a Q buffer and the slot(s) that hold the tile's BF16 Q rows.
// We wait for the buffer to come back from smax, then hand the rows to the shared
// quantizer one at a time and write the INT8 beats and per-row Q scales beside
// that buffer, with the residual beats in their own store. The quantizer is granted
// per row, round-robin between our own rows and the append path. Our beats come
// back with a tag that names their buffer and row.
module bmb_qload
  import bmb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_cmd_valid,
    output logic       o_cmd_ready,
    input  qload_cmd_t i_cmd,

    output logic                        o_quant_rd_valid,
    output slot_t                       o_quant_rd_slot,
    output word_addr_t                  o_quant_rd_word,
    input  logic       [AXI_DATA_W-1:0] i_quant_rd_data,
    input  logic       [ NUM_SLOTS-1:0] i_slot_ready,
    output logic                        o_quant_release_valid,
    output slot_t                       o_quant_release_slot,

    input  logic        i_app_req_valid,
    output logic        o_app_req_ready,
    input  quant_req_t  i_app_req,
    output logic        o_app_beat_valid,
    input  logic        i_app_beat_ready,
    output quant_beat_t o_app_beat,

    input  logic                        i_qbuf_rd_valid,
    input  logic                        i_qbuf_rd_buf,
    input  word_addr_t                  i_qbuf_rd_word,
    output logic       [AXI_DATA_W-1:0] o_qbuf_rd_data,
    output logic       [           1:0] o_qbuf_ready,

    input  logic                   i_qres_rd_valid,
    input  logic                   i_qres_rd_buf,
    input  row_t                   i_qres_rd_row,
    input  logic [            1:0] i_qres_rd_slice,
    output logic [QRES_BEAT_W-1:0] o_qres_rd_data,

    output logic  [1:0][MAX_ROWS-1:0][QMANT_W-1:0] o_qscale_mant,
    output expo_t [1:0][MAX_ROWS-1:0]              o_qscale_exp,
    input  logic                                   i_qbuf_release_valid,
    input  logic                                   i_qbuf_release_buf
);

  localparam int QBUFS = 2;
  localparam int BEAT_INDEX_W = 2;
  localparam row_t D128_LAST_SLOT0_ROW = 4'd7;

  // Quantizer tag: last row of the command, buffer, row, head size
  typedef struct packed {
    logic last_row;
    logic qbuf;
    row_t row;
    logic d128;
  } load_tag_t;

  localparam int TAG_W = $bits(load_tag_t);

  // Command and row counter
  qload_cmd_t                 cmd_r;
  logic                       cmd_valid_r;
  logic                       cmd_started_r;
  row_t                       row_r;
  logic       [    QBUFS-1:0] qbuf_busy_r;
  logic       [    QBUFS-1:0] qbuf_ready_r;
  logic       [NUM_SLOTS-1:0] slot_ready_r;

  slot_t                      row_slot;
  word_addr_t                 row_word;
  logic                       row_last;
  logic                       row_release;
  logic                       load_req_valid;
  quant_req_t                 load_req;
  load_tag_t                  load_tag;
  logic                       load_fire;

  assign o_cmd_ready = !cmd_valid_r;

  assign row_slot = (cmd_r.d128 && row_r[ROW_W-1]) ? cmd_r.slot1 : cmd_r.slot0;
  assign row_word = cmd_r.d128 ? {row_r[ROW_W-2:0], 3'b000} : {row_r, 2'b00};
  assign row_last = row_r == cmd_r.rows_m1;
  assign row_release = row_last || (cmd_r.d128 && row_r == D128_LAST_SLOT0_ROW);

  // kvbuf's slot flags are taken a cycle late, so the kvapp ready comes from flops. A
  // slot's flag falls only after its last row is read here, and no command can name the
  // slot again before the stale flag has caught up.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_ready_r <= '0;
    end else begin
      slot_ready_r <= i_slot_ready;
    end
  end

  // A tile's first row waits until smax has handed the buffer back
  assign load_req_valid = cmd_valid_r && (cmd_started_r || !qbuf_busy_r[cmd_r.qbuf])
      && slot_ready_r[row_slot];

  assign load_req.slot = row_slot;
  assign load_req.word = row_word;
  assign load_req.d128 = cmd_r.d128;
  assign load_req.q_fold = 1'b1;
  assign load_req.fp8 = 1'b0;
  assign load_req.int4 = 1'b0;
  assign load_req.release_slot = row_release;

  assign load_tag.last_row = row_last;
  assign load_tag.qbuf = cmd_r.qbuf;
  assign load_tag.row = row_r;
  assign load_tag.d128 = cmd_r.d128;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r <= '0;
      cmd_valid_r <= 1'b0;
      cmd_started_r <= 1'b0;
      row_r <= '0;
    end else if (i_cmd_valid && o_cmd_ready) begin
      cmd_r <= i_cmd;
      cmd_valid_r <= 1'b1;
      cmd_started_r <= 1'b0;
      row_r <= '0;
    end else if (load_fire) begin
      cmd_started_r <= !row_last;
      cmd_valid_r <= !row_last;
      row_r <= row_r + 1'b1;
    end
  end

  // Round-robin per row
  logic       last_grant_app_r;
  logic       app_turn;
  logic       grant_app;
  logic       quant_req_valid;
  logic       quant_req_ready;
  quant_req_t quant_req;

  // The kvapp ready does not wait for its valid, so it comes from flops only
  assign app_turn = !load_req_valid || !last_grant_app_r;
  assign grant_app = i_app_req_valid && app_turn;
  assign quant_req_valid = load_req_valid || i_app_req_valid;
  assign quant_req = grant_app ? i_app_req : load_req;
  assign o_app_req_ready = quant_req_ready && app_turn;
  assign load_fire = quant_req_ready && load_req_valid && !grant_app;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_grant_app_r <= 1'b0;
    end else if (quant_req_valid && quant_req_ready) begin
      last_grant_app_r <= grant_app;
    end
  end

  // Shared quantizer
  logic        quant_beat_valid;
  // The BF16 scale field of a query beat is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  quant_beat_t quant_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  load_tag_t   quant_beat_tag;

  bmb_quant #(
      .TAG_W(TAG_W)
  ) u_quant (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (quant_req_valid),
      .o_req_ready     (quant_req_ready),
      .i_req           (quant_req),
      .i_req_tag       (load_tag),
      .o_rd_valid      (o_quant_rd_valid),
      .o_rd_slot       (o_quant_rd_slot),
      .o_rd_word       (o_quant_rd_word),
      .i_rd_data       (i_quant_rd_data),
      .o_release_valid (o_quant_release_valid),
      .o_release_slot  (o_quant_release_slot),
      .o_q_beat_valid  (quant_beat_valid),
      .o_q_beat        (quant_beat),
      .o_q_beat_tag    (quant_beat_tag),
      .o_app_beat_valid(o_app_beat_valid),
      .i_app_beat_ready(i_app_beat_ready),
      .o_app_beat      (o_app_beat)
  );

  // Our beats, written as they come
  logic                          load_beat;
  logic       [BEAT_INDEX_W-1:0] beat_index_r;
  word_addr_t                    write_word;

  assign load_beat = quant_beat_valid;

  assign write_word = quant_beat_tag.d128 ? {quant_beat_tag.row, beat_index_r}
                                          : {1'b0, quant_beat_tag.row, beat_index_r[0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_index_r <= '0;
    end else if (load_beat) begin
      beat_index_r <= quant_beat.last ? '0 : beat_index_r + 1'b1;
    end
  end

  // Q scales live beside their buffer. QE of a BF16 row is -150 to 103, so we
  // keep 9 bits of it.
  localparam int QEXP_W = 9;

  logic        [QBUFS-1:0][MAX_ROWS-1:0][QMANT_W-1:0] qscale_mant_r;
  logic signed [QBUFS-1:0][MAX_ROWS-1:0][ QEXP_W-1:0] qscale_exp_r;

  always_ff @(posedge i_clk) begin
    if (load_beat && quant_beat.last) begin
      qscale_mant_r[quant_beat_tag.qbuf][quant_beat_tag.row] <= quant_beat.q_mant;
      qscale_exp_r[quant_beat_tag.qbuf][quant_beat_tag.row]  <= QEXP_W'(quant_beat.q_exp);
    end
  end

  assign o_qscale_mant = qscale_mant_r;

  for (genvar b = 0; b < QBUFS; b++) begin : g_qscale
    for (genvar r = 0; r < MAX_ROWS; r++) begin : g_row
      assign o_qscale_exp[b][r] = expo_t'($signed(qscale_exp_r[b][r]));
    end
  end

  // Buffer state: busy from the first row request, ready after the last beat
  logic load_done;

  assign load_done = load_beat && quant_beat.last && quant_beat_tag.last_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qbuf_busy_r  <= '0;
      qbuf_ready_r <= '0;
    end else begin
      for (int b = 0; b < QBUFS; b++) begin
        if (load_fire && !cmd_started_r && cmd_r.qbuf == b[0]) begin
          qbuf_busy_r[b] <= 1'b1;
        end else if (i_qbuf_release_valid && i_qbuf_release_buf == b[0]) begin
          qbuf_busy_r[b] <= 1'b0;
        end
        if (load_done && quant_beat_tag.qbuf == b[0]) begin
          qbuf_ready_r[b] <= 1'b1;
        end else if (i_qbuf_release_valid && i_qbuf_release_buf == b[0]) begin
          qbuf_ready_r[b] <= 1'b0;
        end
      end
    end
  end

  assign o_qbuf_ready = qbuf_ready_r;

  // Q buffers: we write one while mac reads the other
  logic [AXI_DATA_W-1:0] qbuf_rdata[QBUFS];
  logic                  rd_buf_r;

  for (genvar b = 0; b < QBUFS; b++) begin : g_qbuf
    logic write;
    logic read;

    assign write = load_beat && quant_beat_tag.qbuf == b[0];
    assign read  = i_qbuf_rd_valid && i_qbuf_rd_buf == b[0];

    bmb_ram_sp #(
        .DEPTH(SLOT_WORDS),
        .WIDTH(AXI_DATA_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (write || read),
        .i_we   (write),
        .i_addr (write ? write_word : i_qbuf_rd_word),
        .i_wdata(quant_beat.data),
        .o_rdata(qbuf_rdata[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_buf_r <= 1'b0;
    end else if (i_qbuf_rd_valid) begin
      rd_buf_r <= i_qbuf_rd_buf;
    end
  end

  assign o_qbuf_rd_data = qbuf_rdata[rd_buf_r];

  // Residual store, word {buffer, row, slice[1]}. Even slices sit in the low half
  // and odd slices in the high half, and each half has its own write enable so that
  // a beat is written alone.
  localparam int QRES_WORDS = SLOT_WORDS;

  logic       [QRES_BEAT_W-1:0] qres_rdata    [2];
  word_addr_t                   qres_waddr;
  word_addr_t                   qres_raddr;
  logic                         qres_rd_odd_r;

  assign qres_waddr = {quant_beat_tag.qbuf, quant_beat_tag.row, beat_index_r[1]};
  assign qres_raddr = {i_qres_rd_buf, i_qres_rd_row, i_qres_rd_slice[1]};

  for (genvar half = 0; half < 2; half++) begin : g_qres
    bmb_ram_1r1w #(
        .DEPTH(QRES_WORDS),
        .WIDTH(QRES_BEAT_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (i_qres_rd_valid && i_qres_rd_slice[0] == half[0]),
        .i_raddr(qres_raddr),
        .o_rdata(qres_rdata[half]),
        .i_we   (load_beat && beat_index_r[0] == half[0]),
        .i_waddr(qres_waddr),
        .i_wdata(quant_beat.residual)
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qres_rd_odd_r <= 1'b0;
    end else if (i_qres_rd_valid) begin
      qres_rd_odd_r <= i_qres_rd_slice[0];
    end
  end

  assign o_qres_rd_data = qres_rdata[qres_rd_odd_r];

  // Assertions
`ifndef SYNTHESIS
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ))
  else $error("bmb_qload: command changed while stalled");

  a_app_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_app_req_valid && !o_app_req_ready |=> i_app_req_valid && $stable(
      i_app_req
  ))
  else $error("bmb_qload: append request changed while stalled");

  a_app_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_app_beat_valid && !i_app_beat_ready |=> o_app_beat_valid && $stable(
      o_app_beat
  ))
  else $error("bmb_qload: append beat changed while stalled");

  a_slot_ready_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_fire |-> i_slot_ready[row_slot])
  else $error("bmb_qload: row of slot %0d requested after the slot left", row_slot);

  a_app_req_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_app_req_valid |-> !i_app_req.q_fold && i_slot_ready[i_app_req.slot])
  else $error("bmb_qload: append request with Q fold or on a slot that is not ready");

  a_read_ready_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_quant_rd_valid |-> i_slot_ready[o_quant_rd_slot])
  else $error("bmb_qload: quantizer read of slot %0d which is not ready", o_quant_rd_slot);

  a_mac_reads_other_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qbuf_rd_valid && load_beat |-> i_qbuf_rd_buf != quant_beat_tag.qbuf)
  else $error("bmb_qload: mac read Q buffer %0d while it is written", i_qbuf_rd_buf);

  a_mac_reads_ready_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qbuf_rd_valid |-> qbuf_ready_r[i_qbuf_rd_buf])
  else $error("bmb_qload: mac read Q buffer %0d before it was loaded", i_qbuf_rd_buf);

  a_qexp_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_beat && quant_beat.last |-> quant_beat.q_exp == expo_t'($signed(
      QEXP_W'(quant_beat.q_exp)
  )))
  else $error("bmb_qload: QE %0d beyond 9 bits", quant_beat.q_exp);

  a_mac_reads_ready_residual :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qres_rd_valid |-> qbuf_ready_r[i_qres_rd_buf])
  else $error("bmb_qload: mac read residuals of Q buffer %0d before it was loaded", i_qres_rd_buf);

  a_residual_slice_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_beat && !quant_beat_tag.d128 |-> !beat_index_r[1])
  else $error("bmb_qload: D = 64 row with more than two beats");

  a_release_ready_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qbuf_release_valid |-> qbuf_ready_r[i_qbuf_release_buf])
  else $error("bmb_qload: release of Q buffer %0d which is not ready", i_qbuf_release_buf);

  a_write_loading_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_beat |-> qbuf_busy_r[quant_beat_tag.qbuf] && !qbuf_ready_r[quant_beat_tag.qbuf])
  else $error("bmb_qload: Q beat for buffer %0d which is not being loaded", quant_beat_tag.qbuf);

  a_ready_implies_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (qbuf_ready_r & ~qbuf_busy_r) == '0)
  else $error("bmb_qload: Q buffer ready without being busy");
`endif

endmodule
