// Encoder between a free information source and a free coded sink, for the order, release and drain proofs.

// The drain run takes the order properties and their helpers, which the enc
// run proves, as assumptions.
`ifdef FORMAL_DRAIN
`define ENC_ORDER assume
`else
`define ENC_ORDER assert
`endif

module btn_enc_formal
  import btn_pkg::*;
  import btn_enc_pkg::*;
#(
    parameter  int Z         = 4,
    parameter  int NUM_CODES = 2,
    parameter  int QUIET     = 185,  // least value for which the drain induction closes
    localparam int IN_KEEP_W = COLS_PER_BEAT * Z / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // FREE INFORMATION SOURCE, CODED SINK AND REGISTER BLOCK
    input logic                                      i_tvalid,
    input logic      [ IN_KEEP_W-1:0]                i_tkeep,
    input logic                                      i_tlast,
    input logic      [TUSER_IN_W-1:0]                i_tuser,
    input logic                                      i_cw_tready,
    input mcs_map_t                                  i_map,
    input code_cfg_t [ NUM_BANKS-1:0][MAX_CODES-1:0] i_code_cfg,
    input logic                                      i_abort,
    input logic                                      i_abort_next,

    // FREE CODE TABLE READS
    input logic [MAX_ROWS-1:0][COLS_PER_WORD-1:0]              i_rd_mask,
    input logic [MAX_ROWS-1:0][COLS_PER_WORD-1:0][SHIFT_W-1:0] i_rd_shift,
    input logic [MAX_ROWS-1:0][      SHIFT_W-1:0]              i_rd_diag,
    input logic [MAX_ROWS-1:0][      SHIFT_W-1:0]              i_rd_sub
);

  localparam int SEQ_W = ENTRY_W + 1;  // more than the frames the encoder holds
  localparam int GROUP_SHIFT = $clog2(COLS_PER_WORD * Z);
  localparam int IN_DEPTH = 4;  // beat queue of the input
  localparam int OUT_DEPTH = 4;  // coded beat queue
  localparam int PAR_STAGES = MAX_ROWS / 2;
  localparam logic [1:0] PORT_IDLE = 2'd0;  // the input's own state encoding
  localparam logic [1:0] PORT_GOOD = 2'd1;

  // RESET IN THE FIRST CYCLE ONLY
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // DEVICE UNDER PROOF
  logic                  tready;
  logic                  ref_inc;
  logic                  ref_bank;
  logic                  cw_tvalid;
  logic                  cw_tlast;
  logic [TUSER_CW_W-1:0] cw_tuser;
  logic                  ref_dec;
  logic                  ref_dec_bank;

  btn_enc #(
      .Z(Z),
      .NUM_CODES(NUM_CODES)
  ) u_enc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enc_tvalid(i_tvalid),
      .o_enc_tready(tready),
      .i_enc_tdata('0),
      .i_enc_tkeep(i_tkeep),
      .i_enc_tlast(i_tlast),
      .i_enc_tuser(i_tuser),
      .o_cw_tvalid(cw_tvalid),
      .i_cw_tready(i_cw_tready),
      .o_cw_tdata(),
      .o_cw_tkeep(),
      .o_cw_tlast(cw_tlast),
      .o_cw_tuser(cw_tuser),
      .i_map(i_map),
      .i_code_cfg(i_code_cfg),
      .i_abort(i_abort),
      .i_abort_next(i_abort_next),
      .o_in_frame(),
      .o_frame_end(),
      .o_ref_inc(ref_inc),
      .o_ref_bank(ref_bank),
      .o_hdr_err(),
      .o_len_err(),
      .o_ref_dec(ref_dec),
      .o_ref_dec_bank(ref_dec_bank),
      .o_frame_sent(),
      .o_frame_entry(),
      .o_enc_rd_en(),
      .o_enc_rd_bank(),
      .o_enc_rd_code(),
      .o_enc_rd_group(),
      .i_enc_rd_mask(i_rd_mask),
      .i_enc_rd_shift(i_rd_shift),
      .i_enc_rd_diag(i_rd_diag),
      .i_enc_rd_sub(i_rd_sub)
  );

  // RECORD OF THE FRAMES
  logic             in_frame;
  logic             header;
  logic [SEQ_W-1:0] hdr_seq;
  logic [SEQ_W-1:0] out_seq;
  logic             ref_ok;
  logic             beat_ok;
  logic             release_ok;
  logic             drain_ok;

  btn_enc_record #(
      .SEQ_W(SEQ_W),
      .QUIET(QUIET)
  ) u_record (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tvalid(i_tvalid),
      .i_tready(tready),
      .i_tlast(i_tlast),
      .i_tuser(i_tuser),
      .i_abort(i_abort),
      .i_map(i_map),
      .i_code_cfg(i_code_cfg),
      .i_ref_inc(ref_inc),
      .i_ref_bank(ref_bank),
      .i_cw_tvalid(cw_tvalid),
      .i_cw_tready(i_cw_tready),
      .i_cw_tlast(cw_tlast),
      .i_cw_tuser(cw_tuser),
      .i_ref_dec(ref_dec),
      .i_ref_dec_bank(ref_dec_bank),
      .o_in_frame(in_frame),
      .o_header(header),
      .o_good(),
      .o_hdr_seq(hdr_seq),
      .o_out_seq(out_seq),
      .o_drained(),
      .o_ref_ok(ref_ok),
      .o_beat_ok(beat_ok),
      .o_release_ok(release_ok),
      .o_drain_ok(drain_ok)
  );

  // FRAME NUMBERS
  // Each header carries the number of the good headers before it, modulo
  // 16, in its MCS entry field, so a frame out of order or lost shows on the
  // coded TUSER. The map is free, so the entry chooses nothing else.
  always_comb begin
    if (i_rst_n && header) begin
      assume (i_tuser[ENTRY_W-1:0] == hdr_seq[ENTRY_W-1:0]);
    end
  end

  // REGISTER BLOCK RULES
  // A valid MCS entry has a shortening up to 16Z, and a valid code is one of
  // the built codes with four to ten rows.
  always_comb begin
    if (i_rst_n) begin
      for (int e = 0; e < MCS_ENTRIES; e++) begin
        if (i_map[e].valid) begin
          assume (i_map[e].shorten[2:0] == '0);
          assume (32'(i_map[e].shorten) <= max_shorten(Z));
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int n = 0; n < MAX_CODES; n++) begin
          if (i_code_cfg[b][n].valid) begin
            assume (n < NUM_CODES);
            assume (i_code_cfg[b][n].rows >= ROWS_W'(MIN_ROWS));
            assume (i_code_cfg[b][n].rows <= ROWS_W'(MAX_ROWS));
          end
        end
      end
    end
  end

  // ABORT LOOK-AHEAD
  logic abort_next_r;

  always_ff @(posedge i_clk) begin
    abort_next_r <= i_abort_next;
  end

  // PROPERTIES
  always_comb begin
    if (i_rst_n) begin
      // one reference per good header, to the bank of its valid active entry
      `ENC_ORDER (ref_ok);

      // coded frames leave in acceptance order, none duplicated
      `ENC_ORDER (beat_ok);

      // one release per frame, in the cycle after its last coded beat
      `ENC_ORDER (release_ok);

      // TREADY low in the cycle of an abort that follows its look-ahead and
      // closes a frame
      if (i_abort && abort_next_r && in_frame) begin
        `ENC_ORDER (!tready);
      end
    end
  end

  // HELPER INVARIANTS
`ifndef FORMAL_NO_HELPERS
  // Frames held by the encoder, oldest first: coded beats in the output
  // queue and the assembly register, the frame being issued, the parity
  // stages, the row sum stage, the group stage, the frame being split and
  // the beats of the input queue. Each carries the MCS entry and bank of
  // its frame, and the frames follow one another from the oldest frame not
  // yet sent.
  always_comb begin
    if (i_rst_n) begin
      logic [SEQ_W-1:0] expect_seq;
      logic             beat_open;
      logic [      2:0] index;
      logic [      2:0] last_beat;
      logic [      2:0] frame_last_beat;
      logic             frame_open;

      `ENC_ORDER (u_record.in_frame_r == (u_enc.u_in.state_r != PORT_IDLE));
      `ENC_ORDER (u_enc.u_out.ref_dec_r == u_record.sent_r);
      if (u_record.sent_r) begin
        `ENC_ORDER (u_enc.u_out.ref_dec_bank_r == u_record.sent_bank_r);
      end

      // frame numbers of the record
      for (int n = 0; n < (1 << SEQ_W); n++) begin
        if (SEQ_W'(SEQ_W'(n) - out_seq) < SEQ_W'(hdr_seq - out_seq)) begin
          `ENC_ORDER (u_record.entry_r[n] == ENTRY_W'(n));
        end
      end

      // queue pointers
      `ENC_ORDER (32'(u_enc.u_out.count_r) + 32'(u_enc.u_out.asm_valid_r) <= OUT_DEPTH);
      `ENC_ORDER (u_enc.u_out.wr_ptr_r == u_enc.u_out.rd_ptr_r + 2'(u_enc.u_out.count_r));
      `ENC_ORDER (32'(u_enc.u_in.count_r) <= IN_DEPTH);
      `ENC_ORDER (u_enc.u_in.wr_ptr_r == u_enc.u_in.rd_ptr_r + 2'(u_enc.u_in.count_r));
      if (u_enc.u_in.tready_r) begin
        `ENC_ORDER (32'(u_enc.u_in.count_r) < IN_DEPTH);
      end

      // coded beats, and the frame they end
      expect_seq = out_seq;
      frame_open = 1'b0;
      for (int k = 0; k < OUT_DEPTH; k++) begin
        if (k < 32'(u_enc.u_out.count_r)) begin
          frame_open = !u_enc.u_out.queue_r[u_enc.u_out.rd_ptr_r+2'(k)].last;
          `ENC_ORDER (u_enc.u_out.queue_r[u_enc.u_out.rd_ptr_r+2'(k)].user[ENTRY_W:0]
                  == {1'b1, u_record.entry_r[expect_seq]});
          `ENC_ORDER (u_enc.u_out.queue_r[u_enc.u_out.rd_ptr_r+2'(k)].bank == u_record.bank_r[expect_seq]);
          if (u_enc.u_out.queue_r[u_enc.u_out.rd_ptr_r+2'(k)].last) begin
            expect_seq = expect_seq + 1'b1;
          end
        end
      end
      if (u_enc.u_out.asm_valid_r) begin
        frame_open = !u_enc.u_out.asm_last_r;
        `ENC_ORDER (u_enc.u_out.asm_user_r[ENTRY_W:0] == {1'b1, u_record.entry_r[expect_seq]});
        `ENC_ORDER (u_enc.u_out.asm_bank_r == u_record.bank_r[expect_seq]);
        if (u_enc.u_out.asm_last_r) begin
          expect_seq = expect_seq + 1'b1;
        end else begin
          `ENC_ORDER (u_enc.u_out.cur_valid_r);
        end
      end
      if (u_enc.u_out.cur_valid_r) begin
        `ENC_ORDER (u_enc.u_out.cur_user_r[ENTRY_W:0] == {1'b1, u_record.entry_r[expect_seq]});
        `ENC_ORDER (u_enc.u_out.cur_bank_r == u_record.bank_r[expect_seq]);
        expect_seq = expect_seq + 1'b1;
      end else begin
        `ENC_ORDER (!frame_open);
      end

      // whole frames in back-substitution and the row sum stage
      for (int stage = PAR_STAGES; stage >= 0; stage--) begin
        if (u_enc.u_par.valid_r[stage]) begin
          `ENC_ORDER (u_enc.u_par.stage_frame_r[stage].entry == u_record.entry_r[expect_seq]);
          `ENC_ORDER (u_enc.u_par.stage_frame_r[stage].bank == u_record.bank_r[expect_seq]);
          expect_seq = expect_seq + 1'b1;
        end
      end
      if (u_enc.u_par.t_valid_r) begin
        `ENC_ORDER (u_enc.u_par.t_frame_r.entry == u_record.entry_r[expect_seq]);
        `ENC_ORDER (u_enc.u_par.t_frame_r.bank == u_record.bank_r[expect_seq]);
        expect_seq = expect_seq + 1'b1;
      end

      // group stage and the frame being split
      if (u_enc.u_acc.x_valid_r) begin
        `ENC_ORDER (u_enc.u_acc.x_frame_r.entry == u_record.entry_r[expect_seq]);
        `ENC_ORDER (u_enc.u_acc.x_frame_r.bank == u_record.bank_r[expect_seq]);
        if (u_enc.u_acc.x_last_r) begin
          expect_seq = expect_seq + 1'b1;
        end else begin
          `ENC_ORDER (u_enc.u_in.open_r);
        end
      end
      frame_open = u_enc.u_in.open_r;
      beat_open = frame_open && !u_enc.u_in.tail_r && !u_enc.u_in.close_r;
      index = '0;
      frame_last_beat = '0;
      if (frame_open) begin
        `ENC_ORDER (u_enc.u_in.frame_r.entry == u_record.entry_r[expect_seq]);
        `ENC_ORDER (u_enc.u_in.frame_r.bank == u_record.bank_r[expect_seq]);
        `ENC_ORDER (32'(u_enc.u_in.frame_r.info_bits) >= 1);
        `ENC_ORDER (32'((u_enc.u_in.frame_r.info_bits - 1'b1) >> GROUP_SHIFT) < ENC_GROUPS);
        `ENC_ORDER (32'(u_enc.u_in.group_r) <= 32'((u_enc.u_in.frame_r.info_bits - 1'b1) >> GROUP_SHIFT));
        if (beat_open) begin
          `ENC_ORDER (u_enc.u_in.half_r == u_enc.u_in.group_r[0]);
          if (u_enc.u_in.half_r) begin
            `ENC_ORDER (u_enc.u_in.count_r != '0);
          end
        end
        frame_last_beat = 3'((u_enc.u_in.frame_r.info_bits - 1'b1) >> (GROUP_SHIFT + 1));
        index = 3'(u_enc.u_in.group_r >> 1) - 1'b1;  // the last beat taken in
        expect_seq = expect_seq + 1'b1;
      end

      // beats of the input queue
      for (int k = 0; k < IN_DEPTH; k++) begin
        if (k < 32'(u_enc.u_in.count_r)) begin
          if ((k == 0) && beat_open && u_enc.u_in.half_r) begin
            // lower half already split
            index = index + 1'b1;
          end else if (u_enc.u_in.tag_r[u_enc.u_in.rd_ptr_r+2'(k)].first) begin
            `ENC_ORDER (!beat_open);
            `ENC_ORDER (u_enc.u_in.tag_r[u_enc.u_in.rd_ptr_r+2'(k)].frame.entry == u_record.entry_r[expect_seq]);
            `ENC_ORDER (u_enc.u_in.tag_r[u_enc.u_in.rd_ptr_r+2'(k)].frame.bank == u_record.bank_r[expect_seq]);
            `ENC_ORDER (32'(u_enc.u_in.tag_r[u_enc.u_in.rd_ptr_r+2'(k)].frame.info_bits) >= 1);
            `ENC_ORDER (32'((u_enc.u_in.tag_r[u_enc.u_in.rd_ptr_r+2'(k)].frame.info_bits - 1'b1) >> GROUP_SHIFT)
                    < ENC_GROUPS);
            frame_last_beat = 3'((u_enc.u_in.tag_r[u_enc.u_in.rd_ptr_r+2'(k)].frame.info_bits - 1'b1)
                                 >> (GROUP_SHIFT + 1));
            index = '0;
            expect_seq = expect_seq + 1'b1;
          end else begin
            `ENC_ORDER (beat_open);
            index = index + 1'b1;
          end
          `ENC_ORDER (index <= frame_last_beat);
          beat_open = !u_enc.u_in.tag_r[u_enc.u_in.rd_ptr_r+2'(k)].last;
        end
      end
      `ENC_ORDER (expect_seq == hdr_seq);

      // the frame still arriving
      `ENC_ORDER (beat_open == (u_enc.u_in.state_r == PORT_GOOD));
      if (u_enc.u_in.state_r == PORT_GOOD) begin
        `ENC_ORDER (3'(u_enc.u_in.last_beat_r) == frame_last_beat);
        `ENC_ORDER (3'(u_enc.u_in.beat_r) == index + 1'b1);
        `ENC_ORDER (u_enc.u_in.beat_r <= u_enc.u_in.last_beat_r);
      end
    end
  end
`endif

  // DRAIN
`ifdef FORMAL_DRAIN
  localparam int Z_SHIFT = $clog2(Z);
  localparam int BEAT_BITS = COLS_PER_WORD * Z;  // a coded beat, an information word and a group
  localparam int REM_W = ENC_POS_W + 1;
  localparam int WORDS = 32;  // information word queue
  localparam int WORK_W = 16;

  // Work weights. The output counts the cycles it needs to send what it
  // holds with TREADY high, which is one a beat plus up to two cycles in
  // which its queue is empty, and a cycle with TREADY low never raises that.
  // Every other move of a frame or group towards the output lowers the count
  // by one at least, and in a ready cycle something always moves. A frame
  // entering the output adds its beats and two empty cycles at most, and the
  // last parity stage counts one more. A group other than the last counts
  // nothing in the group stage, because with the input idle it leaves only
  // as the next group of its frame comes in.
  localparam int FRAME_BEATS = NUM_COLS * Z / BEAT_BITS;
  localparam int LOAD_WORK = FRAME_BEATS + 3;  // frame in the last parity stage
  localparam int T_WORK = LOAD_WORK + PAR_STAGES + 1;
  localparam int LAST_WORK = T_WORK + 1;  // last group in the group stage
  localparam int FRAME_WORK = LAST_WORK + 1;  // frame still to be split
  localparam int GROUP_WORK = 1;  // each group of such a frame after its next one

  typedef logic signed [REM_W-1:0] rem_t;

  function automatic logic frame_sane(enc_frame_t frame);
    return (frame.rows >= ROWS_W'(MIN_ROWS)) && (frame.rows <= ROWS_W'(MAX_ROWS))
        && (frame.info_bits != '0)
        && (32'(frame.info_bits) + (32'(frame.rows) << Z_SHIFT) <= NUM_COLS * Z);
  endfunction

  function automatic logic [ENC_GROUP_W-1:0] last_group(enc_frame_t frame);
    return ENC_GROUP_W'((frame.info_bits - 1'b1) >> GROUP_SHIFT);
  endfunction

  // information words that the output reads for the bits left
  function automatic logic [WORK_W-1:0] info_words(rem_t bits);
    logic [REM_W-1:0] count;
    count = REM_W'(bits) + REM_W'(BEAT_BITS - 1);
    return (bits > 0) ? WORK_W'(count >> GROUP_SHIFT) : '0;
  endfunction

  function automatic logic [WORK_W-1:0] frame_words(enc_frame_t frame);
    return info_words(rem_t'(REM_W'(frame.info_bits) - (frame.punct ? REM_W'(PUNCT_COLS * Z) : '0)));
  endfunction

  // Words in the queue. Frames past the row sums own every information word
  // they will read, the output frame those of its beats still to issue, and
  // the frame in the row sums those written so far. A pending flush is a
  // word owned but not yet written.
  logic [WORK_W-1:0] words_owned;
  logic [WORK_W-1:0] work;
  logic              head_split;

  assign head_split = u_enc.u_in.open_r && !u_enc.u_in.tail_r && !u_enc.u_in.close_r
                    && u_enc.u_in.half_r;

  always_comb begin
    words_owned = '0;
    if (u_enc.u_acc.x_valid_r) begin
      if (!u_enc.u_acc.x_first_r) begin
        words_owned = WORK_W'(u_enc.u_acc.x_index_r) - 1'b1;
      end
    end else if (u_enc.u_in.open_r) begin
      words_owned = WORK_W'(u_enc.u_in.group_r) - 1'b1;
    end
    if (u_enc.u_par.t_valid_r) begin
      words_owned = words_owned + frame_words(u_enc.u_par.t_frame_r);
    end
    for (int stage = 0; stage <= PAR_STAGES; stage++) begin
      if (u_enc.u_par.valid_r[stage]) begin
        words_owned = words_owned + frame_words(u_enc.u_par.stage_frame_r[stage]);
      end
    end
    if (u_enc.u_out.cur_valid_r) begin
      words_owned = words_owned + info_words(u_enc.u_out.cur_info_rem_r);
    end
  end

  // Ready cycles since the input was last busy. The input is idle between
  // frames with TVALID low, and an idle cycle is ready with TREADY high.
  // Idle cycles with TREADY low neither count nor clear the count.
  logic [$clog2(QUIET+1)-1:0] ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || in_frame || i_tvalid) begin
      ready_r <= '0;
    end else if (i_cw_tready && (32'(ready_r) < QUIET)) begin
      ready_r <= ready_r + 1'b1;
    end
  end

  // work left
  logic [WORK_W-1:0] cur_beats;
  logic [WORK_W-1:0] out_idle;  // cycles without a coded beat before the queue runs

  always_comb begin
    cur_beats = '0;
    if (u_enc.u_out.cur_valid_r) begin
      cur_beats = WORK_W'((u_enc.u_out.cur_rem_r + REM_W'(BEAT_BITS - 1)) >> GROUP_SHIFT);
    end
    out_idle = '0;
    if (u_enc.u_out.count_r == '0) begin
      if (u_enc.u_out.asm_valid_r) begin
        out_idle = WORK_W'(1);
      end else if (cur_beats != '0) begin
        out_idle = WORK_W'(2);
      end
    end else if ((u_enc.u_out.count_r == 1) && !u_enc.u_out.asm_valid_r && (cur_beats != '0)) begin
      out_idle = WORK_W'(1);
    end
  end

  always_comb begin
    work = WORK_W'(u_enc.u_out.count_r) + WORK_W'(u_enc.u_out.asm_valid_r) + cur_beats + out_idle;
    for (int stage = 0; stage <= PAR_STAGES; stage++) begin
      if (u_enc.u_par.valid_r[stage]) begin
        work = work + WORK_W'(LOAD_WORK + PAR_STAGES - stage);
      end
    end
    if (u_enc.u_par.t_valid_r) begin
      work = work + WORK_W'(T_WORK);
    end
    if (u_enc.u_acc.x_valid_r) begin
      if (u_enc.u_acc.x_last_r) begin
        work = work + WORK_W'(LAST_WORK);
      end
    end
    if (u_enc.u_in.open_r) begin
      work = work + WORK_W'(FRAME_WORK)
           + WORK_W'(GROUP_WORK) * WORK_W'(last_group(u_enc.u_in.frame_r) - u_enc.u_in.group_r);
    end
    for (int k = 0; k < IN_DEPTH; k++) begin
      if ((k < 32'(u_enc.u_in.count_r)) && u_enc.u_in.tag_r[u_enc.u_in.rd_ptr_r+2'(k)].first
          && !((k == 0) && head_split)) begin
        work = work + WORK_W'(FRAME_WORK)
             + WORK_W'(GROUP_WORK) * WORK_W'(last_group(u_enc.u_in.tag_r[u_enc.u_in.rd_ptr_r+2'(k)].frame));
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      int parity_bits;

      // frame settings as the header lookup gives them
      for (int k = 0; k < IN_DEPTH; k++) begin
        if ((k < 32'(u_enc.u_in.count_r)) && u_enc.u_in.tag_r[u_enc.u_in.rd_ptr_r+2'(k)].first) begin
          assert (frame_sane(u_enc.u_in.tag_r[u_enc.u_in.rd_ptr_r+2'(k)].frame));
        end
      end
      if (u_enc.u_in.open_r) begin
        assert (frame_sane(u_enc.u_in.frame_r));
        assert (u_enc.u_in.group_r != '0);
        assert (u_enc.u_in.group_r <= last_group(u_enc.u_in.frame_r));
      end
      if (u_enc.u_par.t_valid_r) begin
        assert (frame_sane(u_enc.u_par.t_frame_r));
      end
      for (int stage = 0; stage <= PAR_STAGES; stage++) begin
        if (u_enc.u_par.valid_r[stage]) begin
          assert (frame_sane(u_enc.u_par.stage_frame_r[stage]));
        end
      end

      // group stage against the frame being split
      if (u_enc.u_acc.x_valid_r) begin
        assert (frame_sane(u_enc.u_acc.x_frame_r));
        assert (u_enc.u_acc.x_index_r <= last_group(u_enc.u_acc.x_frame_r));
        assert (u_enc.u_acc.x_first_r == (u_enc.u_acc.x_index_r == '0));
        assert (u_enc.u_acc.x_last_r == (u_enc.u_acc.x_index_r == last_group(u_enc.u_acc.x_frame_r)));
        if (u_enc.u_acc.x_last_r) begin
          assert (!u_enc.u_in.open_r);
        end else begin
          assert (u_enc.u_in.group_r == u_enc.u_acc.x_index_r + 1'b1);
          assert (u_enc.u_in.frame_r.info_bits == u_enc.u_acc.x_frame_r.info_bits);
          assert (u_enc.u_in.frame_r.rows == u_enc.u_acc.x_frame_r.rows);
          assert (u_enc.u_in.frame_r.punct == u_enc.u_acc.x_frame_r.punct);
        end
      end
      if (u_enc.u_acc.flush_r) begin
        if (u_enc.u_acc.x_valid_r) begin
          assert (u_enc.u_acc.x_first_r);
        end else begin
          assert (!u_enc.u_in.open_r);
        end
      end

      // output frame
      parity_bits = int'(u_enc.u_out.cur_rem_r) - int'(u_enc.u_out.cur_info_rem_r);
      if (u_enc.u_out.cur_valid_r) begin
        assert (u_enc.u_out.cur_rem_r != '0);
        assert (32'(u_enc.u_out.cur_rem_r) <= NUM_COLS * Z);
        assert (parity_bits >= MIN_ROWS * Z);
        assert (parity_bits <= MAX_ROWS * Z);
      end

      // information words
      assert (32'(u_enc.word_count_r) <= WORDS);
      assert (WORK_W'(u_enc.word_count_r) + WORK_W'(u_enc.u_acc.flush_r) == words_owned);

      // every ready cycle lowers the work left, and no idle cycle raises it
      assert (32'(ready_r) + 32'(work) <= QUIET);
      assert (u_record.quiet_r <= ready_r);

      // after QUIET ready cycles every accepted frame has left, and so
      // after QUIET quiet cycles
      if (32'(ready_r) == QUIET) begin
        assert (out_seq == hdr_seq);
      end
      assert (drain_ok);
    end
  end
`endif

  // REACHABILITY
`ifdef FORMAL_COVER
  always_comb begin
    if (i_rst_n) begin
      cover (ref_dec && (out_seq == SEQ_W'(2)));
      cover (cw_tvalid && cw_tuser[TUSER_CW_W-1] && (out_seq == SEQ_W'(1)));
      cover (header && i_abort && u_record.in_frame_r);
      cover (i_abort && abort_next_r && in_frame && (hdr_seq == SEQ_W'(2)));
    end
  end
`endif

endmodule
