// Quantizer test: Q rows through bmb_qload, K and V rows through bmb_kvapp
/* verilator lint_off UNUSEDSIGNAL */
module tb_bmb_quant;
  import bmb_pkg::*;

  // Record layout written by gen_vectors.py
  localparam int MAX_D = 128;
  localparam int X_LSB = 0;
  localparam int Q_LSB = X_LSB + 16 * MAX_D;
  localparam int SCALE_LSB = Q_LSB + 8 * MAX_D;
  localparam int QM_LSB = SCALE_LSB + 16;
  localparam int QE_LSB = QM_LSB + 16;
  localparam int R_LSB = QE_LSB + 16;
  localparam int HEAD_LSB = R_LSB + 4 * MAX_D;
  localparam int KIND_LSB = HEAD_LSB + 4;
  localparam int SUB_LSB = KIND_LSB + 4;
  localparam int RECORD_BITS = SUB_LSB + 16;
  localparam int MAX_RECORDS = 4096;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int KV_START_DELAY = 600;
  localparam int TIMED_MARGIN = 16;
  localparam int MAX_REPORTS = 20;
  localparam int KV_SLOT_FIRST = 4;
  localparam int ADDR_BITS = 40;

  // Append chunks run first: tokens, position within the page, D128
  localparam int DIRECTED = 5;
  localparam int DIRECTED_TOKENS[DIRECTED] = '{1, 4, 1, 4, 8};
  localparam int DIRECTED_SLOT[DIRECTED] = '{15, 14, 15, 13, 10};
  localparam bit DIRECTED_D128[DIRECTED] = '{0, 0, 1, 1, 0};

  logic clk;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   cycle;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #5 clk = 1'b1;
      cycle++;
      #5 clk = 1'b0;
    end
  end

  function automatic void fail(input string text);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endfunction

  // Vectors
  logic [RECORD_BITS-1:0] records[MAX_RECORDS];
  int q_list[$];
  int kv_list[$];

  function automatic bit rec_d128(input int n);
    return records[n][HEAD_LSB+2];
  endfunction

  function automatic bit rec_fp8(input int n);
    return records[n][HEAD_LSB];
  endfunction

  function automatic bit rec_int4(input int n);
    return records[n][KIND_LSB];
  endfunction

  function automatic logic [15:0] rec_x(input int n, input int i);
    return records[n][X_LSB+16*i+:16];
  endfunction

  function automatic logic [7:0] rec_q(input int n, input int i);
    return records[n][Q_LSB+8*i+:8];
  endfunction

  function automatic logic [3:0] rec_r(input int n, input int i);
    return records[n][R_LSB+4*i+:4];
  endfunction

  function automatic logic [15:0] rec_field(input int n, input int lsb);
    return records[n][lsb+:16];
  endfunction

  // DUT signals
  logic                                                     qcmd_valid = 1'b0;
  logic                                                     qcmd_ready;
  qload_cmd_t                                               qcmd = '0;
  logic                                                     quant_rd_valid;
  slot_t                                                    quant_rd_slot;
  word_addr_t                                               quant_rd_word;
  logic        [          255:0]                            quant_rd_data;
  logic        [  NUM_SLOTS-1:0]                            slot_ready = '0;
  logic                                                     quant_release_valid;
  slot_t                                                    quant_release_slot;
  logic                                                     app_req_valid;
  logic                                                     app_req_ready;
  quant_req_t                                               app_req;
  logic                                                     app_beat_valid;
  logic                                                     app_beat_ready;
  quant_beat_t                                              app_beat;
  logic                                                     qbuf_rd_valid = 1'b0;
  logic                                                     qbuf_rd_buf = 1'b0;
  word_addr_t                                               qbuf_rd_word = '0;
  logic        [          255:0]                            qbuf_rd_data;
  logic        [            1:0]                            qbuf_ready;
  logic                                                     qres_rd_valid = 1'b0;
  logic                                                     qres_rd_buf = 1'b0;
  row_t                                                     qres_rd_row = '0;
  logic        [            1:0]                            qres_rd_slice = '0;
  logic        [QRES_BEAT_W-1:0]                            qres_rd_data;
  logic        [            1:0][MAX_ROWS-1:0][QMANT_W-1:0] qscale_mant;
  expo_t       [            1:0][MAX_ROWS-1:0]              qscale_exp;
  logic                                                     qbuf_release_valid = 1'b0;
  logic                                                     qbuf_release_buf = 1'b0;

  logic                                                     kcmd_valid = 1'b0;
  logic                                                     kcmd_ready;
  kvapp_cmd_t                                               kcmd = '0;
  logic        [QUEUE_DEPTH-1:0]                            war_clear = '0;
  logic                                                     wr_req_valid;
  logic                                                     wr_req_ready = 1'b0;
  wr_req_t                                                  wr_req;
  logic                                                     wr_beat_valid;
  logic                                                     wr_beat_ready = 1'b0;
  wr_beat_t                                                 wr_beat;
  logic                                                     done_valid;
  qid_t                                                     done_qid;

  bmb_qload u_qload (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_cmd_valid          (qcmd_valid),
      .o_cmd_ready          (qcmd_ready),
      .i_cmd                (qcmd),
      .o_quant_rd_valid     (quant_rd_valid),
      .o_quant_rd_slot      (quant_rd_slot),
      .o_quant_rd_word      (quant_rd_word),
      .i_quant_rd_data      (quant_rd_data),
      .i_slot_ready         (slot_ready),
      .o_quant_release_valid(quant_release_valid),
      .o_quant_release_slot (quant_release_slot),
      .i_app_req_valid      (app_req_valid),
      .o_app_req_ready      (app_req_ready),
      .i_app_req            (app_req),
      .o_app_beat_valid     (app_beat_valid),
      .i_app_beat_ready     (app_beat_ready),
      .o_app_beat           (app_beat),
      .i_qbuf_rd_valid      (qbuf_rd_valid),
      .i_qbuf_rd_buf        (qbuf_rd_buf),
      .i_qbuf_rd_word       (qbuf_rd_word),
      .o_qbuf_rd_data       (qbuf_rd_data),
      .o_qbuf_ready         (qbuf_ready),
      .i_qres_rd_valid      (qres_rd_valid),
      .i_qres_rd_buf        (qres_rd_buf),
      .i_qres_rd_row        (qres_rd_row),
      .i_qres_rd_slice      (qres_rd_slice),
      .o_qres_rd_data       (qres_rd_data),
      .o_qscale_mant        (qscale_mant),
      .o_qscale_exp         (qscale_exp),
      .i_qbuf_release_valid (qbuf_release_valid),
      .i_qbuf_release_buf   (qbuf_release_buf)
  );

  bmb_kvapp u_kvapp (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cmd_valid    (kcmd_valid),
      .o_cmd_ready    (kcmd_ready),
      .i_cmd          (kcmd),
      .i_war_clear    (war_clear),
      .o_req_valid    (app_req_valid),
      .i_req_ready    (app_req_ready),
      .o_req          (app_req),
      .i_beat_valid   (app_beat_valid),
      .o_beat_ready   (app_beat_ready),
      .i_beat         (app_beat),
      .i_slot_ready   (slot_ready),
      .o_wr_req_valid (wr_req_valid),
      .i_wr_req_ready (wr_req_ready),
      .o_wr_req       (wr_req),
      .o_wr_beat_valid(wr_beat_valid),
      .i_wr_beat_ready(wr_beat_ready),
      .o_wr_beat      (wr_beat),
      .o_done_valid   (done_valid),
      .o_done_qid     (done_qid)
  );

  // Testbench drives just after the rising edge and samples handshakes at the falling edge
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // Slot pool model: 1-cycle reads, a slot is ready from its fill to its release
  logic [255:0] slot_mem[NUM_SLOTS][SLOT_WORDS];
  int releases = 0;

  always @(posedge clk) begin
    if (quant_rd_valid) begin
      quant_rd_data <= slot_mem[quant_rd_slot][quant_rd_word];
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && quant_rd_valid && !slot_ready[quant_rd_slot]) begin
        fail($sformatf("quantizer read of slot %0d which is not ready", quant_rd_slot));
      end
      if (rst_n && quant_release_valid) begin
        automatic slot_t slot = quant_release_slot;
        releases++;
        if (!slot_ready[slot]) begin
          fail($sformatf("release of slot %0d which is not ready", slot));
        end
        tick();
        slot_ready[slot] = 1'b0;
      end
    end
  end

  task automatic fill_row(input int slot, input int word, input int n);
    int words = rec_d128(n) ? 8 : 4;
    for (int w = 0; w < words; w++) begin
      for (int e = 0; e < 16; e++) begin
        slot_mem[slot][word+w][16*e+:16] = rec_x(n, 16 * w + e);
      end
    end
  endtask

  task automatic wait_slot_free(input int slot);
    while (slot_ready[slot]) begin
      tick();
    end
  endtask

  // Q stream: tiles of up to 16 rows of one head size
  typedef struct {
    int first;
    int rows;
    bit d128;
    bit qbuf;
    bit timed;
    int start;
  } qtile_t;

  qtile_t qtiles                [$];
  int     qtiles_sent = 0;
  int     qtiles_checked = 0;
  int     q_rows_checked = 0;
  int     zero_rows = 0;
  int     power_rows = 0;
  int     residual_seen         [2] [16];
  int     expected_releases = 0;
  bit     q_done = 1'b0;

  initial begin : q_driver
    automatic int next = 0;
    wait (rst_n);
    tick();
    while (next < q_list.size()) begin
      automatic qtile_t tile;
      automatic int pair_first;
      automatic int limit;
      tile.first = next;
      tile.d128 = rec_d128(q_list[next]);
      limit = (qtiles_sent < 2) ? 16 : 1 + int'($urandom_range(15));
      tile.rows = 0;
      while (tile.rows < limit && next < q_list.size() && rec_d128(
          q_list[next]
      ) == tile.d128) begin
        tile.rows++;
        next++;
      end
      tile.qbuf  = qtiles_sent[0];
      tile.timed = qtiles_sent < 2;
      pair_first = 2 * qtiles_sent[0];

      wait_slot_free(pair_first);
      wait_slot_free(pair_first + 1);
      for (int r = 0; r < tile.rows; r++) begin
        automatic int slot = (tile.d128 && r >= 8) ? pair_first + 1 : pair_first;
        automatic int word = tile.d128 ? (r % 8) * 8 : r * 4;
        fill_row(slot, word, q_list[tile.first+r]);
      end
      slot_ready[pair_first] = 1'b1;
      expected_releases++;
      if (tile.d128 && tile.rows > 8) begin
        slot_ready[pair_first+1] = 1'b1;
        expected_releases++;
      end

      qcmd.slot0 = slot_t'(pair_first);
      qcmd.slot1 = slot_t'(pair_first + 1);
      qcmd.rows_m1 = row_t'(tile.rows - 1);
      qcmd.d128 = tile.d128;
      qcmd.qbuf = tile.qbuf;
      qcmd_valid = 1'b1;
      do @(negedge clk); while (!qcmd_ready);
      tile.start = cycle;
      qtiles.push_back(tile);
      qtiles_sent++;
      tick();
      qcmd_valid = 1'b0;
      repeat ($urandom_range(3)) tick();
    end
    q_done = 1'b1;
  end

  // Zero rows and rows whose absmax is a power of two
  function automatic void classify_row(input int n);
    logic [14:0] peak = '0;
    for (int i = 0; i < (rec_d128(n) ? 128 : 64); i++) begin
      if (rec_x(n, i) [14:0] > peak) peak = rec_x(n, i) [14:0];
    end
    if (peak == '0) zero_rows++;
    else if (peak[6:0] == '0) power_rows++;
  endfunction

  // Stands in for mac and smax: reads every loaded row, then hands the buffer back
  initial begin : q_checker
    wait (rst_n);
    forever begin
      automatic qtile_t tile;
      automatic int words;
      wait (qtiles.size() > 0);
      tile  = qtiles.pop_front();
      words = tile.d128 ? 4 : 2;
      do @(negedge clk); while (!qbuf_ready[tile.qbuf]);
      if (tile.timed && cycle - tile.start > tile.rows * 2 * (tile.d128 ? 8 : 4) + TIMED_MARGIN) begin
        fail($sformatf(
             "tile of %0d D%0d rows took %0d cycles",
             tile.rows,
             tile.d128 ? 128 : 64,
             cycle - tile.start
             ));
      end
      if (tile.timed) begin
        $display("tb_bmb_quant: %0d rows of D%0d loaded in %0d cycles", tile.rows,
                 tile.d128 ? 128 : 64, cycle - tile.start);
      end
      tick();
      for (int r = 0; r < tile.rows; r++) begin
        automatic int n = q_list[tile.first+r];
        automatic logic [15:0] got_mant = qscale_mant[tile.qbuf][r];
        automatic shortint got_exp = qscale_exp[tile.qbuf][r];
        automatic shortint want_exp = rec_field(n, QE_LSB);
        if (got_mant != rec_field(n, QM_LSB) || got_exp != want_exp) begin
          fail($sformatf(
               "Q row %0d (record %0d): scale %h/%0d, expected %h/%0d",
               r,
               n,
               got_mant,
               got_exp,
               rec_field(
                   n, QM_LSB
               ),
               want_exp
               ));
        end
        for (int c = 0; c < words; c++) begin
          qbuf_rd_valid = 1'b1;
          qbuf_rd_buf   = tile.qbuf;
          qbuf_rd_word  = word_addr_t'(r * words + c);
          qres_rd_valid = 1'b1;
          qres_rd_buf   = tile.qbuf;
          qres_rd_row   = row_t'(r);
          qres_rd_slice = 2'(c);
          tick();
          qbuf_rd_valid = 1'b0;
          qres_rd_valid = 1'b0;
          @(negedge clk);
          for (int i = 0; i < 32; i++) begin
            if (qres_rd_data[4*i+:4] != rec_r(n, 32 * c + i)) begin
              fail($sformatf(
                   "Q row %0d (record %0d) element %0d: residual %0d, expected %0d",
                   r,
                   n,
                   32 * c + i,
                   $signed(
                       qres_rd_data[4*i+:4]
                   ),
                   $signed(
                       rec_r(n, 32 * c + i)
                   )
                   ));
            end
            residual_seen[tile.d128][qres_rd_data[4*i+:4]]++;
          end
          for (int i = 0; i < 32; i++) begin
            if (qbuf_rd_data[8*i+:8] != rec_q(n, 32 * c + i)) begin
              fail($sformatf(
                   "Q row %0d (record %0d) element %0d: %0d, expected %0d",
                   r,
                   n,
                   32 * c + i,
                   byte'(qbuf_rd_data[8*i+:8]),
                   byte'(rec_q(
                       n, 32 * c + i
                   ))
                   ));
            end
          end
          tick();
        end
        q_rows_checked++;
        classify_row(n);
      end
      repeat ($urandom_range(40)) tick();
      qbuf_release_valid = 1'b1;
      qbuf_release_buf   = tile.qbuf;
      tick();
      qbuf_release_valid = 1'b0;
      qtiles_checked++;
    end
  end

  // Expected append writes, computed from the memory layout
  typedef struct packed {
    logic [ADDR_BITS-1:0] addr;
    logic [3:0] len;
    qid_t qid;
    logic [WR_TAG_W-1:0] tag;
    logic [4*256-1:0] data;
    logic [4*32-1:0] strb;
    int chunk;
  } write_t;

  typedef struct {
    qid_t qid;
    int   chunks_before;
  } end_t;

  write_t expected_writes     [$];
  end_t   expected_ends       [$];
  int     chunks_sent = 0;
  int     writes_checked = 0;
  int     ends_checked = 0;
  int     kv_rows_sent = 0;
  int     fp8_rows_sent = 0;
  int     int4_rows_sent = 0;
  int     crossing_chunks = 0;
  bit     kv_done = 1'b0;

  function automatic void expect_token(input int k_rec, input int v_rec, input int chunk,
                                       input kvapp_cmd_t cmd, input int j);
    longint unsigned d = cmd.d128 ? 128 : 64;
    longint unsigned position = 64'(cmd.pos) + 64'(j);
    bit second = (int'(cmd.pos[3:0]) + j) >= 16;
    longint unsigned page = second ? 64'(cmd.page1) : 64'(cmd.page0);
    longint unsigned token_slot = position & 15;
    longint unsigned page_bytes = cmd.int4 ? 16 * d : 32 * d;
    longint unsigned row_bytes = cmd.int4 ? d / 2 : d;
    longint unsigned page_addr = 64'(cmd.kv_base) + page * page_bytes;
    longint unsigned line = 64'(cmd.scale_base) + (cmd.int4 ? 128 : 64) * page;
    write_t w;

    for (int v = 0; v < 2; v++) begin
      int n = (v != 0) ? v_rec : k_rec;
      w = '0;
      w.addr = ADDR_BITS'(page_addr + (v != 0 ? 16 * row_bytes : 0) + token_slot * row_bytes);
      w.len = 4'(row_bytes / 32 - 1);
      w.qid = cmd.qid;
      w.tag = second ? cmd.tag1 : cmd.tag0;
      w.chunk = chunk;
      for (int i = 0; i < int'(d); i++) begin
        if (cmd.int4) begin
          w.data[4*i+:4] = rec_q(n, i) [3:0];
        end else begin
          w.data[8*i+:8] = rec_q(n, i);
        end
      end
      for (int b = 0; b <= int'(w.len); b++) begin
        w.strb[32*b+:32] = '1;
      end
      expected_writes.push_back(w);

      w = '0;
      w.addr = ADDR_BITS'(line + (v != 0 ? 32 : 0) + ((2 * token_slot) & ~longint'(31)));
      w.len = '0;
      w.qid = cmd.qid;
      w.tag = second ? cmd.tag1 : cmd.tag0;
      w.chunk = chunk;
      w.strb[31:0] = 32'h3 << ((2 * token_slot) & 31);
      w.data[8*int'((2*token_slot)&31)+:16] = rec_field(n, SCALE_LSB);
      expected_writes.push_back(w);

      // Sub-scales of an INT4 token: D/64 bytes in the K or V block of the side entry
      if (cmd.int4) begin
        w = '0;
        w.addr = ADDR_BITS'(line + (v != 0 ? 96 : 64));
        w.len = '0;
        w.qid = cmd.qid;
        w.tag = second ? cmd.tag1 : cmd.tag0;
        w.chunk = chunk;
        if (cmd.d128) begin
          w.strb[31:0] = 32'h3 << (2 * token_slot);
          w.data[16*token_slot+:16] = rec_field(n, SUB_LSB);
        end else begin
          w.strb[31:0] = 32'h1 << token_slot;
          w.data[8*token_slot+:8] = rec_field(n, SUB_LSB) & 16'hff;
        end
        expected_writes.push_back(w);
      end
    end
  endfunction

  initial begin : kv_driver
    automatic int next = 0;
    automatic int slot_turn = 0;
    automatic int descriptors = 0;
    wait (rst_n);
    repeat (KV_START_DELAY) tick();
    while (next < kv_list.size()) begin
      automatic qid_t qid = qid_t'(descriptors);
      automatic int   chunks = int'($urandom_range(3));
      for (int c = 0; c < chunks && next < kv_list.size(); c++) begin
        automatic kvapp_cmd_t cmd;
        automatic int tokens;
        automatic int slot = KV_SLOT_FIRST + slot_turn;
        automatic bit d128 = rec_d128(kv_list[next]);
        automatic bit fp8 = rec_fp8(kv_list[next]);
        automatic bit int4 = rec_int4(kv_list[next]);
        automatic int limit = d128 ? 4 : 8;
        automatic int low;

        if (chunks_sent < DIRECTED) begin
          if (DIRECTED_D128[chunks_sent] != d128) begin
            fail($sformatf("directed chunk %0d has the wrong head size in the vectors", chunks_sent
                 ));
          end
          limit = DIRECTED_TOKENS[chunks_sent];
          low   = DIRECTED_SLOT[chunks_sent];
        end else begin
          limit = 1 + int'($urandom_range(limit - 1));
          low   = int'($urandom_range(15));
        end
        tokens = 0;
        while (tokens < limit && next + 2 * tokens + 1 < kv_list.size() && rec_d128(
            kv_list[next+2*tokens]
        ) == d128 && rec_fp8(
            kv_list[next+2*tokens]
        ) == fp8 && rec_int4(
            kv_list[next+2*tokens]
        ) == int4) begin
          tokens++;
        end
        if (chunks_sent < DIRECTED && tokens != limit) begin
          fail($sformatf("directed chunk %0d found %0d tokens", chunks_sent, tokens));
        end

        cmd = '0;
        cmd.qid = qid;
        cmd.slot = slot_t'(slot);
        cmd.tokens_m1 = 3'(tokens - 1);
        cmd.pos = {12'($urandom_range(4095)), 16'($urandom), 4'(low)} & 32'h0fff_ffff;
        cmd.d128 = d128;
        cmd.fp8 = fp8;
        cmd.int4 = int4;
        cmd.kv_base = {8'($urandom_range(127)), 20'($urandom), 12'h000};
        cmd.scale_base = {8'($urandom_range(127)), 26'($urandom), 6'h00};
        if (int4) begin
          cmd.scale_base[6] = 1'b0;
        end
        cmd.page0 = page_t'($urandom_range(1 << 20));
        cmd.page1 = page_t'($urandom_range(1 << 20));
        cmd.tag0 = WR_TAG_W'($urandom);
        cmd.tag1 = WR_TAG_W'($urandom);
        if (low + tokens > 16) begin
          crossing_chunks++;
        end

        wait_slot_free(slot);
        for (int j = 0; j < tokens; j++) begin
          automatic int k_rec = kv_list[next+2*j];
          automatic int v_rec = kv_list[next+2*j+1];
          fill_row(slot, d128 ? 16 * j : 8 * j, k_rec);
          fill_row(slot, d128 ? 16 * j + 8 : 8 * j + 4, v_rec);
          expect_token(k_rec, v_rec, chunks_sent, cmd, j);
        end
        next += 2 * tokens;
        kv_rows_sent += 2 * tokens;
        if (fp8) fp8_rows_sent += 2 * tokens;
        if (int4) int4_rows_sent += 2 * tokens;
        slot_ready[slot] = 1'b1;
        expected_releases++;
        slot_turn = (slot_turn + 1) % 4;

        // Reads of older descriptors finish some time after the chunk is queued
        if (!war_clear[qid]) begin
          fork
            begin
              automatic qid_t clear_qid = qid;
              repeat (50 + $urandom_range(300)) tick();
              war_clear[clear_qid] = 1'b1;
            end
          join_none
        end

        kcmd = cmd;
        kcmd_valid = 1'b1;
        do @(negedge clk); while (!kcmd_ready);
        chunks_sent++;
        tick();
        kcmd_valid = 1'b0;
        repeat ($urandom_range(2)) tick();
      end

      // Descriptor end
      expected_ends.push_back('{qid: qid, chunks_before: chunks_sent});
      kcmd = '0;
      kcmd.desc_end = 1'b1;
      kcmd.qid = qid;
      kcmd_valid = 1'b1;
      do @(negedge clk); while (!kcmd_ready);
      tick();
      kcmd_valid = 1'b0;
      descriptors++;
      repeat ($urandom_range(2)) tick();
    end
    kv_done = 1'b1;
  end

  // Write DMA model with random stalls
  initial begin
    forever begin
      tick();
      wr_req_ready  = $urandom_range(3) != 0;
      wr_beat_ready = $urandom_range(3) != 0;
    end
  end

  initial begin : wr_monitor
    automatic write_t got;
    automatic int beats_left = 0;
    automatic int beat = 0;
    wait (rst_n);
    forever begin
      @(negedge clk);
      if (wr_req_valid && wr_req_ready) begin
        if (beats_left != 0) begin
          fail("write request inside an open burst");
        end
        if (!war_clear[wr_req.qid]) begin
          fail($sformatf("append write for qid %0d before its reads finished", wr_req.qid));
        end
        got = '0;
        got.addr = wr_req.addr;
        got.len = wr_req.len;
        got.qid = wr_req.qid;
        got.tag = wr_req.tag;
        beats_left = int'(wr_req.len) + 1;
        beat = 0;
      end else if (wr_beat_valid && wr_beat_ready) begin
        if (beats_left == 0) begin
          fail("write beat without a request");
        end else begin
          if (wr_beat.last != (beats_left == 1)) begin
            fail("write burst last flag misplaced");
          end
          for (int i = 0; i < 32; i++) begin
            if (wr_beat.strb[i]) begin
              got.data[256*beat+8*i+:8] = wr_beat.data[8*i+:8];
            end
          end
          got.strb[32*beat+:32] = wr_beat.strb;
          beat++;
          beats_left--;
          if (beats_left == 0) begin
            match_write(got);
          end
        end
      end
    end
  end

  task automatic match_write(input write_t got);
    automatic int found = -1;
    automatic int chunk;
    if (expected_writes.size() == 0) begin
      fail($sformatf("unexpected write at %h", got.addr));
      return;
    end
    chunk = expected_writes[0].chunk;
    for (int k = 0; k < expected_writes.size() && expected_writes[k].chunk == chunk; k++) begin
      automatic write_t want = expected_writes[k];
      if (want.addr == got.addr && want.len == got.len && want.qid == got.qid
          && want.tag == got.tag && want.strb == got.strb) begin
        found = k;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "write at %h len %0d qid %0d tag %0d strb %h matches no write of chunk %0d",
           got.addr,
           got.len,
           got.qid,
           got.tag,
           got.strb[31:0],
           chunk
           ));
      return;
    end
    if (expected_writes[found].data != got.data) begin
      fail($sformatf("write at %h (chunk %0d) has wrong data", got.addr, chunk));
    end
    expected_writes.delete(found);
    writes_checked++;
  endtask

  initial begin : done_monitor
    wait (rst_n);
    forever begin
      @(negedge clk);
      if (done_valid) begin
        if (expected_ends.size() == 0) begin
          fail("unexpected done");
        end else begin
          automatic end_t want = expected_ends.pop_front();
          if (done_qid != want.qid) begin
            fail($sformatf("done for qid %0d, expected %0d", done_qid, want.qid));
          end
          if (expected_writes.size() != 0 && expected_writes[0].chunk < want.chunks_before) begin
            fail($sformatf("done for qid %0d before its writes were taken", done_qid));
          end
          ends_checked++;
        end
      end
    end
  end

  // Coverage of the arbiter, the append stall path and the Q buffer wait
  int contention_cycles;
  int append_stall_cycles;
  int qbuf_wait_cycles;

  initial begin
    contention_cycles = 0;
    append_stall_cycles = 0;
    qbuf_wait_cycles = 0;
    forever begin
      @(negedge clk);
      if (rst_n) begin
        if (app_req_valid && u_qload.load_req_valid) contention_cycles++;
        if (app_beat_valid && !app_beat_ready) append_stall_cycles++;
        if (u_qload.cmd_valid_r && !u_qload.cmd_started_r
            && u_qload.qbuf_busy_r[u_qload.cmd_r.qbuf]) begin
          qbuf_wait_cycles++;
        end
      end
    end
  end

  // Unused scale fields of the quantizer beats are zero: the BF16 scale on query rows,
  // and QM and QE on K and V rows
  always @(negedge clk) begin
    if (rst_n && u_qload.quant_beat_valid && u_qload.quant_beat.last
        && u_qload.quant_beat.scale != '0) begin
      fail($sformatf(
           "query row %0d beat carries BF16 scale %04h",
           u_qload.quant_beat_tag.row,
           u_qload.quant_beat.scale
           ));
    end
    if (rst_n && app_beat_valid && app_beat_ready && app_beat.last
        && (app_beat.q_mant != '0 || app_beat.q_exp != '0)) begin
      fail("K or V row beat carries a query scale");
    end
    if (rst_n && app_beat_valid && app_beat.residual != '0) begin
      fail("K or V row beat carries a residual");
    end
  end

  // Watchdog
  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $display("ERROR watchdog: %0d Q tiles of %0d checked, %0d writes left", qtiles_checked,
             qtiles_sent, expected_writes.size());
    $display("FAIL tb_bmb_quant");
    $fatal(1);
  end

  initial begin
    automatic string path;
    automatic int total;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL tb_bmb_quant: +vectors=<file> missing");
      $fatal(1);
    end
    for (int n = 0; n < MAX_RECORDS; n++) begin
      records[n] = '0;
    end
    $readmemh(path, records);
    for (int n = 0; n < MAX_RECORDS && records[n][HEAD_LSB+3]; n++) begin
      if (records[n][HEAD_LSB+1]) q_list.push_back(n);
      else kv_list.push_back(n);
    end
    total = q_list.size() + kv_list.size();
    if (q_list.size() == 0 || kv_list.size() == 0) begin
      $display("FAIL tb_bmb_quant: no vectors read from %s", path);
      $fatal(1);
    end

    repeat (4) tick();
    rst_n = 1'b1;

    wait (q_done && kv_done);
    wait (qtiles_checked == qtiles_sent && expected_writes.size() == 0 && expected_ends.size() == 0);
    repeat (20) tick();

    if (slot_ready != '0) fail($sformatf("slots %b never released", slot_ready));
    if (releases != expected_releases) begin
      fail($sformatf("%0d slot releases, expected %0d", releases, expected_releases));
    end
    if (q_rows_checked != q_list.size()) fail("not every Q row was checked");
    if (kv_rows_sent != kv_list.size()) fail("not every K/V row was sent");
    if (contention_cycles == 0 || append_stall_cycles == 0 || qbuf_wait_cycles == 0) begin
      fail($sformatf(
           "coverage hole: %0d contention, %0d append stall, %0d Q buffer wait cycles",
           contention_cycles,
           append_stall_cycles,
           qbuf_wait_cycles
           ));
    end
    if (crossing_chunks < DIRECTED) fail("too few chunks cross a page");
    if (fp8_rows_sent == 0) fail("no FP8 K/V rows were sent");
    if (int4_rows_sent == 0) fail("no INT4 K/V rows were sent");
    if (zero_rows == 0 || power_rows == 0) begin
      fail($sformatf(
           "coverage hole: %0d zero Q rows, %0d with a power-of-two absmax", zero_rows, power_rows
           ));
    end
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < 16; v++) begin
        if (residual_seen[d][v] == 0) begin
          fail($sformatf(
               "coverage hole: residual %0d never seen at D%0d", $signed(4'(v)), (d != 0) ? 128 : 64
               ));
        end
      end
    end

    $display(
        "tb_bmb_quant: %0d rows, %0d Q tiles, %0d Q rows, %0d K/V rows (%0d FP8, %0d INT4) in %0d chunks (%0d crossing a page), %0d writes, %0d done pulses",
        total, qtiles_checked, q_rows_checked, kv_rows_sent, fp8_rows_sent, int4_rows_sent,
        chunks_sent,
        crossing_chunks, writes_checked, ends_checked);
    $display(
        "tb_bmb_quant: %0d cycles, %0d with both clients waiting, %0d append beat stalls, %0d Q buffer waits",
        cycle, contention_cycles, append_stall_cycles, qbuf_wait_cycles);
    $display("tb_bmb_quant: %0d zero Q rows, %0d Q rows with a power-of-two absmax", zero_rows,
             power_rows);
    if (errors != 0) begin
      $display("FAIL tb_bmb_quant: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_bmb_quant");
    $finish;
  end

endmodule
