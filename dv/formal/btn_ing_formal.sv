// Ingress port between a free LLR source and a free LLR buffer, for the header, take and write proofs.
module btn_ing_formal
  import btn_pkg::*;
#(
    parameter  int BUILD       = BUILD_TRX,
    parameter  int PORT_STREAM = 0,
    parameter  int Z           = 4,
    parameter  int SLOTS       = 4,
    parameter  int QUIET       = 96,
    parameter  bit HARQ        = 1'b0,
    localparam int LANES       = (BUILD == BUILD_RX2) ? 4 * Z : 8 * Z,
    localparam int KEEP_W      = LANES * LLR_W / 8,
    localparam int SLOT_W      = $clog2(SLOTS),
    localparam int TUSER_W     = HARQ ? TUSER_FH_IN_W : TUSER_IN_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // FREE LLR SOURCE AND REGISTER BLOCK
    input logic                                     i_tvalid,
    input logic      [   KEEP_W-1:0]                i_tkeep,
    input logic                                     i_tlast,
    input logic      [  TUSER_W-1:0]                i_tuser,
    input mcs_map_t                                 i_map,
    input code_cfg_t [NUM_BANKS-1:0][MAX_CODES-1:0] i_code_cfg,
    input logic                                     i_early_term,
    input logic                                     i_abort,
    input logic                                     i_abort_next,

    // FREE HARQ DECISION
    input harq_status_t i_harq_status,

    // FREE LLR BUFFER
    input logic              i_alloc_valid,
    input logic [SLOT_W-1:0] i_alloc_slot,
    input logic              i_wr_ready,
    input logic              i_free,
    input logic [SLOT_W-1:0] i_free_slot
);

  localparam int SEQ_W = 4;
  localparam int POS_W = SEQ_W + 3;  // frame number and word
  localparam int BEATS_PER_WORD = COLS_PER_WORD * Z / LANES;
  localparam int FRAME_BEATS = WORDS_PER_FRAME * BEATS_PER_WORD;
  localparam logic [1:0] PORT_IDLE = 2'd0;  // the port's own state encoding
  localparam logic [1:0] PORT_GOOD = 2'd1;
  localparam logic [1:0] PORT_OVER = 2'd2;

  // RESET IN THE FIRST CYCLE ONLY
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // DEVICE UNDER PROOF
  logic                     tready;
  logic                     ref_inc;
  logic                     ref_bank;
  logic                     hdr_err;
  logic                     alloc_take;
  logic                     wr_valid;
  logic        [SLOT_W-1:0] wr_slot;
  logic        [       2:0] wr_word;
  logic                     wr_last;
  frame_desc_t              wr_desc;
  logic                     harq_drop;
  logic        [PROC_W-1:0] harq_drop_process;

  btn_ing #(
      .Z(Z),
      .LANES(LANES),
      .PORT_STREAM(PORT_STREAM),
      .LBUF_SLOTS(SLOTS),
      .HARQ(HARQ)
  ) u_ing (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_llr_tvalid(i_tvalid),
      .o_llr_tready(tready),
      .i_llr_tdata('0),
      .i_llr_tkeep(i_tkeep),
      .i_llr_tlast(i_tlast),
      .i_llr_tuser(i_tuser),
      .i_map(i_map),
      .i_code_cfg(i_code_cfg),
      .i_early_term(i_early_term),
      .i_abort(i_abort),
      .i_abort_next(i_abort_next),
      .o_in_frame(),
      .o_frame_end(),
      .o_ref_inc(ref_inc),
      .o_ref_bank(ref_bank),
      .o_hdr_err(hdr_err),
      .o_len_err(),
      .o_harq_hdr_valid(),
      .o_harq_hdr(),
      .i_harq_status(i_harq_status),
      .o_harq_drop(harq_drop),
      .o_harq_drop_process(harq_drop_process),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc_slot(i_alloc_slot),
      .o_alloc_take(alloc_take),
      .o_wr_valid(wr_valid),
      .i_wr_ready(i_wr_ready),
      .o_wr_slot(wr_slot),
      .o_wr_word(wr_word),
      .o_wr_data(),
      .o_wr_last(wr_last),
      .o_wr_desc(wr_desc)
  );

  // HARQ FIELDS
  // Without HARQ the port must ignore the decision and write a status of 0.
  logic         [PROC_W-1:0] hdr_process;
  harq_status_t              harq_status;

  if (HARQ) begin : g_harq
    assign hdr_process = i_tuser[TUSER_PROC_LSB+:PROC_W];
    assign harq_status = i_harq_status;
  end else begin : g_no_harq
    assign hdr_process = '0;
    assign harq_status = '0;
  end

  // RECORDS OF THE PORT AND OF THE BUFFER SLOTS
  logic             port_in_frame;
  logic             header;
  logic             good;
  logic             closing;
  logic [SEQ_W-1:0] hdr_seq;
  logic [SEQ_W-1:0] take_seq;
  logic [SEQ_W-1:0] done_seq;
  logic             ref_ok;
  logic             err_ok;
  logic             take_ok;
  logic             open_ok;
  logic             desc_ok;
  logic             drain_ok;
  logic             drop_ok;
  logic             drop_err_ok;

  btn_ing_record #(
      .PORT_STREAM(PORT_STREAM),
      .SEQ_W(SEQ_W),
      .QUIET(QUIET),
      .HARQ(HARQ)
  ) u_record (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tvalid(i_tvalid),
      .i_tready(tready),
      .i_tlast(i_tlast),
      .i_tuser(i_tuser[TUSER_IN_W-1:0]),
      .i_process(hdr_process),
      .i_abort(i_abort),
      .i_map(i_map),
      .i_code_cfg(i_code_cfg),
      .i_ref_inc(ref_inc),
      .i_ref_bank(ref_bank),
      .i_hdr_err(hdr_err),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc_take(alloc_take),
      .i_wr_valid(wr_valid),
      .i_wr_ready(i_wr_ready),
      .i_wr_last(wr_last),
      .i_wr_desc(wr_desc),
      .i_harq_status(harq_status),
      .i_harq_drop(harq_drop),
      .i_harq_drop_process(harq_drop_process),
      .o_in_frame(port_in_frame),
      .o_header(header),
      .o_good(good),
      .o_closing(closing),
      .o_hdr_seq(hdr_seq),
      .o_take_seq(take_seq),
      .o_done_seq(done_seq),
      .o_drained(),
      .o_ref_ok(ref_ok),
      .o_err_ok(err_ok),
      .o_take_ok(take_ok),
      .o_open_ok(open_ok),
      .o_desc_ok(desc_ok),
      .o_drain_ok(drain_ok),
      .o_drop_ok(drop_ok),
      .o_drop_err_ok(drop_err_ok)
  );

  logic [SLOTS-1:0] slot_taken;
  logic [SLOTS-1:0] slot_queued;
  logic [SLOTS-1:0][SEQ_W-1:0] slot_seq;
  logic [SLOTS-1:0][2:0] slot_next_word;
  logic [NUM_STREAMS-1:0][SEQ_W-1:0] slot_take_seq;
  logic [NUM_STREAMS-1:0][SEQ_W-1:0] slot_done_seq;
  logic [NUM_STREAMS-1:0][$clog2(SLOTS + 1)-1:0] held_taken;
  logic offer_free;
  logic write_oldest;
  logic [SLOTS-1:0] slot_owner;

  btn_lbuf_record #(
      .NUM_PORTS(1),
      .SLOTS(SLOTS),
      .SEQ_W(SEQ_W)
  ) u_slots (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc_take(alloc_take),
      .i_alloc_slot(i_alloc_slot),
      .i_alloc_stream(1'(PORT_STREAM)),
      .i_wr_granted(wr_valid && i_wr_ready),
      .i_wr_slot(wr_slot),
      .i_wr_word(wr_word),
      .i_wr_last(wr_last),
      .i_wr_desc(wr_desc),
      .i_head_pop('0),
      .i_head_slot('0),
      .i_head_desc('0),
      .i_free(i_free),
      .i_free_slot(i_free_slot),
      .o_free(),
      .o_taken(slot_taken),
      .o_queued(slot_queued),
      .o_popped(),
      .o_owner(slot_owner),
      .o_seq(slot_seq),
      .o_next_word(slot_next_word),
      .o_desc(),
      .o_take_seq(slot_take_seq),
      .o_done_seq(slot_done_seq),
      .o_pop_seq(),
      .o_held(),
      .o_held_taken(held_taken),
      .o_held_queued(),
      .o_offer_free(offer_free),
      .o_write_oldest(write_oldest),
      .o_waiting(),
      .o_head_oldest(),
      .o_free_popped()
  );

  // REGISTER BLOCK RULES
  // An abort follows its look-ahead by one cycle. A valid MCS entry has a
  // shortening of whole bytes up to 16Z, and a valid code four to ten rows.
  // The look-ahead copy has no reset, because an ING_ABORT write set up in
  // the last reset cycle aborts in the first cycle after it.
  logic abort_next_r;

  always_ff @(posedge i_clk) begin
    abort_next_r <= i_abort_next;
  end

  always_comb begin
    if (i_rst_n) begin
      if (i_abort) begin
        assume (abort_next_r);
      end
      for (int e = 0; e < MCS_ENTRIES; e++) begin
        if (i_map[e].valid) begin
          assume (i_map[e].shorten[2:0] == '0);
          assume (32'(i_map[e].shorten) <= max_shorten(Z));
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int n = 0; n < MAX_CODES; n++) begin
          if (i_code_cfg[b][n].valid) begin
            assume (i_code_cfg[b][n].rows >= ROWS_W'(MIN_ROWS));
            assume (i_code_cfg[b][n].rows <= ROWS_W'(MAX_ROWS));
          end
        end
      end
    end
  end

  // LLR BUFFER RULES
  // The buffer offers only a slot that no frame holds, and a slot is freed
  // only after its frame is complete.
  always_comb begin
    if (i_rst_n) begin
      if (i_alloc_valid) begin
        assume (offer_free);
      end
      if (i_free) begin
        assume (slot_queued[i_free_slot]);
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (i_rst_n) begin
      // a good header takes one reference to the bank of its valid active
      // entry, and a bad header takes none
      assert (ref_ok);
      assert (err_ok);

      // one slot take per good header, only of the offered slot
      assert (take_ok);

      // the five words of a frame in take order, with its header's settings
      if (wr_valid) begin
        assert (write_oldest);
        assert (32'(wr_word) < WORDS_PER_FRAME);
      end
      assert (desc_ok);
      assert (open_ok);

      // every closed good frame is written, aborted or not
      assert (drain_ok);

      // a HARQ drop for exactly the good frames with a length error or an
      // abort, with the frame's own process
      assert (drop_ok);
      assert (drop_err_ok);

      // TREADY low in the cycle of an abort that closes a frame
      if (closing) begin
        assert (!tready);
      end
    end
  end

  // HELPER INVARIANTS
`ifndef FORMAL_NO_HELPERS
  // Slot record, port state and abort look-ahead
  always_comb begin
    if (i_rst_n) begin
      assert (port_in_frame == (u_ing.state_r != PORT_IDLE));
      assert (slot_take_seq[PORT_STREAM] == take_seq);
      assert (slot_done_seq[PORT_STREAM] == done_seq);
      assert (32'(SEQ_W'(take_seq - done_seq)) == 32'(held_taken[PORT_STREAM]));
      if (abort_next_r && (u_ing.state_r != PORT_IDLE)) begin
        assert (!u_ing.tready_r);
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_taken[slot]) begin
          assert (slot_owner[slot] == 1'(PORT_STREAM));
          assert (SEQ_W'(slot_seq[slot] - done_seq) < SEQ_W'(take_seq - done_seq));
          assert (32'(slot_next_word[slot]) < WORDS_PER_FRAME);
          if (slot_seq[slot] != done_seq) begin
            assert (slot_next_word[slot] == '0);
          end
        end
        for (int other = 0; other < SLOTS; other++) begin
          if ((other != slot) && slot_taken[slot] && slot_taken[other]) begin
            assert (slot_seq[slot] != slot_seq[other]);
          end
        end
      end
    end
  end

  // Beats between the port and the step engine, oldest first: the input
  // stage of the word builder, then the FIFO head and the entry behind it.

  logic        [2:0] beat_valid;
  logic        [2:0] beat_first;
  logic        [2:0] beat_end;
  frame_desc_t [2:0] beat_desc;
  logic              half_valid;
  logic        [3:0] consumed;  // beats of the engine's frame taken in
  logic        [3:0] lead;  // beats of the engine's frame still queued
  logic        [3:0] trail;  // beats from the newest first beat on
  logic        [1:0] fifo_firsts;
  logic              any_first;

  if (BEATS_PER_WORD > 1) begin : g_half
    assign half_valid = u_ing.u_align.g_half_beat.half_valid_r;
  end else begin : g_full
    assign half_valid = 1'b0;
  end

  always_comb begin
    logic head;
    head = u_ing.fifo_rd_r;
    beat_valid[0] = u_ing.u_align.in_valid_r;
    beat_first[0] = u_ing.u_align.in_first_r;
    beat_end[0] = u_ing.u_align.in_end_r;
    beat_desc[0] = u_ing.u_align.in_desc_r;
    beat_valid[1] = u_ing.fifo_valid_r[head];
    beat_first[1] = u_ing.fifo_first_r[head];
    beat_end[1] = u_ing.fifo_end_r[head];
    beat_desc[1] = u_ing.fifo_desc_r[head];
    beat_valid[2] = u_ing.fifo_valid_r[!head];
    beat_first[2] = u_ing.fifo_first_r[!head];
    beat_end[2] = u_ing.fifo_end_r[!head];
    beat_desc[2] = u_ing.fifo_desc_r[!head];

    consumed = 4'(u_ing.u_align.eng_step_r) * 4'(BEATS_PER_WORD) + 4'(half_valid);
    lead = '0;
    trail = '0;
    any_first = 1'b0;
    fifo_firsts = '0;
    for (int k = 0; k < 3; k++) begin
      if (beat_valid[k]) begin
        if (beat_first[k]) begin
          any_first = 1'b1;
          trail = '0;
          if (k > 0) begin
            fifo_firsts = fifo_firsts + 1'b1;
          end
        end
        if (!any_first) begin
          lead = lead + 1'b1;
        end
        trail = trail + 1'b1;
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      logic open;

      // the FIFO fills from its read side
      if (!beat_valid[1]) begin
        assert (!beat_valid[2]);
      end
      assert (u_ing.fifo_wr_r == (u_ing.fifo_rd_r ^ (beat_valid[1] && !beat_valid[2])));

      // a beat continues the frame before it exactly when that frame is open
      open = u_ing.u_align.eng_active_r && !u_ing.u_align.eng_in_done_r;
      for (int k = 0; k < 3; k++) begin
        if (beat_valid[k]) begin
          assert (beat_first[k] == !open);
          open = !beat_end[k];
        end
      end
      assert (open == (u_ing.state_r == PORT_GOOD));
      if (beat_valid[0] && beat_first[0]) begin
        assert (u_ing.u_align.in_has_data_r);
      end
      if (half_valid) begin
        assert (u_ing.u_align.eng_active_r && !u_ing.u_align.eng_in_done_r);
      end

      // first beats not yet given a slot follow the good headers
      assert (SEQ_W'(hdr_seq - take_seq) == SEQ_W'(fifo_firsts));
      for (int k = 1; k < 3; k++) begin
        if (beat_valid[k] && beat_first[k]) begin
          assert (beat_desc[k].stream == 1'(PORT_STREAM));
          assert (beat_desc[k].entry == u_record.entry_r[take_seq]);
          assert (beat_desc[k].bank == u_record.bank_r[take_seq]);
          assert (beat_desc[k].harq == u_record.harq_r[take_seq]);
        end
      end

      // TREADY leaves room in the FIFO, and for a header no first beat waits
      if (u_ing.tready_r && (u_ing.state_r == PORT_GOOD)) begin
        assert (!beat_valid[2]);
      end
      if (u_ing.tready_r && (u_ing.state_r == PORT_IDLE)) begin
        assert (!beat_valid[2]);
        assert (fifo_firsts == '0);
      end

      // no frame gives more beats than its words take
      if (u_ing.u_align.eng_active_r) begin
        assert (32'(u_ing.u_align.eng_step_r) < WORDS_PER_FRAME);
        if (!u_ing.u_align.eng_in_done_r) begin
          assert (32'(consumed) + 32'(lead) <= FRAME_BEATS);
        end
      end
      if (u_ing.state_r == PORT_GOOD) begin
        assert (u_ing.beat_r <= u_ing.last_beat_r);
        if (any_first) begin
          assert (32'(trail) == 32'(u_ing.beat_r));
        end else begin
          assert (32'(consumed) + 32'(lead) == 32'(u_ing.beat_r));
        end
      end
      if ((u_ing.state_r == PORT_GOOD) || (u_ing.state_r == PORT_OVER)) begin
        assert (32'(u_ing.last_beat_r) < FRAME_BEATS);
      end
    end
  end

  // Words in the builder stages, oldest first, then the engine's next step
  // and the first beat in the input stage, are consecutive words of the
  // taken frames from the oldest open one on.
  function automatic logic [POS_W-1:0] next_pos(input logic [POS_W-1:0] pos);
    if (pos[2:0] == 3'(WORDS_PER_FRAME - 1)) begin
      return {pos[POS_W-1:3] + 1'b1, 3'd0};
    end
    return pos + 1'b1;
  endfunction

  logic        [2:0]             stage_valid;
  logic        [2:0][       2:0] stage_step;
  logic        [2:0][SLOT_W-1:0] stage_slot;
  frame_desc_t [2:0]             stage_desc;
  logic        [2:0]             oldest_word;

  always_comb begin
    stage_valid[0] = u_ing.u_align.out_valid_r;
    stage_step[0] = u_ing.u_align.out_step_r;
    stage_slot[0] = u_ing.u_align.out_slot_r;
    stage_desc[0] = u_ing.u_align.out_desc_r;
    stage_valid[1] = u_ing.u_align.s_valid_r;
    stage_step[1] = u_ing.u_align.s_step_r;
    stage_slot[1] = u_ing.u_align.s_slot_r;
    stage_desc[1] = u_ing.u_align.s_desc_r;
    stage_valid[2] = u_ing.u_align.c_valid_r;
    stage_step[2] = u_ing.u_align.c_step_r;
    stage_slot[2] = u_ing.u_align.c_slot_r;
    stage_desc[2] = u_ing.u_align.c_desc_r;
    oldest_word = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_taken[slot] && (slot_seq[slot] == done_seq)) begin
        oldest_word = slot_next_word[slot];
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      logic [ POS_W-1:0] expect_pos;
      logic [SLOT_W-1:0] slot;
      expect_pos = {done_seq, oldest_word};
      for (int k = 0; k < 3; k++) begin
        if (stage_valid[k]) begin
          slot = stage_slot[k];
          assert (slot_taken[slot]);
          assert ({slot_seq[slot], stage_step[k]} == expect_pos);
          assert (stage_desc[k].stream == 1'(PORT_STREAM));
          assert (stage_desc[k].entry == u_record.entry_r[slot_seq[slot]]);
          assert (stage_desc[k].bank == u_record.bank_r[slot_seq[slot]]);
          assert (stage_desc[k].harq == u_record.harq_r[slot_seq[slot]]);
          expect_pos = next_pos(expect_pos);
        end
      end
      if (u_ing.u_align.eng_active_r) begin
        slot = u_ing.u_align.eng_slot_r;
        assert (slot_taken[slot]);
        assert ({slot_seq[slot], u_ing.u_align.eng_step_r} == expect_pos);
        assert (u_ing.u_align.eng_desc_r.stream == 1'(PORT_STREAM));
        assert (u_ing.u_align.eng_desc_r.entry == u_record.entry_r[slot_seq[slot]]);
        assert (u_ing.u_align.eng_desc_r.bank == u_record.bank_r[slot_seq[slot]]);
        assert (u_ing.u_align.eng_desc_r.harq == u_record.harq_r[slot_seq[slot]]);
        expect_pos = {slot_seq[slot] + 1'b1, 3'd0};
      end else begin
        assert (expect_pos[2:0] == '0);
      end
      if (beat_valid[0] && beat_first[0]) begin
        slot = u_ing.u_align.in_slot_r;
        assert (slot_taken[slot]);
        assert ({slot_seq[slot], 3'd0} == expect_pos);
        assert (beat_desc[0].stream == 1'(PORT_STREAM));
        assert (beat_desc[0].entry == u_record.entry_r[slot_seq[slot]]);
        assert (beat_desc[0].bank == u_record.bank_r[slot_seq[slot]]);
        assert (beat_desc[0].harq == u_record.harq_r[slot_seq[slot]]);
        expect_pos = {slot_seq[slot] + 1'b1, 3'd0};
      end
      assert (expect_pos == {take_seq, 3'd0});
    end
  end

  // HARQ drops. The good-frame flag and the process of the record follow the
  // port. A frame is dropped exactly when its newest item still in the port
  // carries an error: a queued beat, the step engine, or its last word.
  if (HARQ) begin : g_drop_helpers
    logic [      2:0]            queued_err;
    logic [      2:0][SEQ_W-1:0] queued_frame;
    logic [SEQ_W-1:0]            engine_frame;

    always_comb begin
      logic [SEQ_W-1:0] frame;
      logic [SEQ_W-1:0] next_take;
      queued_err[0] = u_ing.u_align.in_err_r;
      queued_err[1] = u_ing.fifo_err_r[u_ing.fifo_rd_r];
      queued_err[2] = u_ing.fifo_err_r[!u_ing.fifo_rd_r];
      engine_frame = slot_seq[u_ing.u_align.eng_slot_r];
      frame = engine_frame;
      next_take = take_seq;
      for (int k = 0; k < 3; k++) begin
        if (beat_valid[k] && beat_first[k]) begin
          if (k == 0) begin
            frame = slot_seq[u_ing.u_align.in_slot_r];
          end else begin
            frame = next_take;
            next_take = next_take + 1'b1;
          end
        end
        queued_frame[k] = frame;
      end
    end

    always_comb begin
      if (i_rst_n) begin
        assert (u_record.good_frame_r ==
                ((u_ing.state_r == PORT_GOOD) || (u_ing.state_r == PORT_OVER)));
        if (u_record.good_frame_r) begin
          assert (u_record.process_r == u_ing.g_harq.process_r);
        end
        if (u_ing.state_r == PORT_OVER) begin
          assert (u_record.dropped_r[SEQ_W'(hdr_seq-1'b1)]);
        end

        // every error carried is of a dropped frame
        for (int k = 0; k < 3; k++) begin
          if (beat_valid[k] && queued_err[k]) begin
            assert (u_record.dropped_r[queued_frame[k]]);
          end
          if (stage_valid[k] && stage_desc[k].len_err) begin
            assert (u_record.dropped_r[slot_seq[stage_slot[k]]]);
          end
        end
        if (u_ing.u_align.eng_active_r && u_ing.u_align.eng_err_r) begin
          assert (u_record.dropped_r[engine_frame]);
        end

        // and every dropped frame not yet written carries one
        for (int f = 0; f < (1 << SEQ_W); f++) begin
          if ((SEQ_W'(SEQ_W'(f) - done_seq) < SEQ_W'(hdr_seq - done_seq))
              && u_record.dropped_r[f]) begin
            logic carried;
            carried = u_ing.u_align.eng_active_r && u_ing.u_align.eng_err_r
                      && (engine_frame == SEQ_W'(f));
            for (int k = 0; k < 3; k++) begin
              if (beat_valid[k] && queued_err[k] && (queued_frame[k] == SEQ_W'(f))) begin
                carried = 1'b1;
              end
              if (stage_valid[k] && stage_desc[k].len_err
                  && (stage_step[k] == 3'(WORDS_PER_FRAME - 1))
                  && (slot_seq[stage_slot[k]] == SEQ_W'(f))) begin
                carried = 1'b1;
              end
            end
            assert (carried);
          end
        end
      end
    end
  end

  // Work left, weighted so that every quiet cycle removes some: a queued
  // beat 2, a beat in the input stage 1, a word in the stages 3, 2 and 1,
  // and 4 for every step the engine has still to fire. A quiet stretch of
  // QUIET cycles therefore leaves no work behind.
  localparam int STEP_WORK = 4;
  localparam int FRAME_WORK = STEP_WORK * WORDS_PER_FRAME;
  localparam int WORK_W = 8;

  logic [WORK_W-1:0] work;

  always_comb begin
    work = WORK_W'(u_ing.u_align.out_valid_r) + WORK_W'(2 * u_ing.u_align.s_valid_r)
         + WORK_W'(3 * u_ing.u_align.c_valid_r);
    if (u_ing.u_align.eng_active_r) begin
      work = work + WORK_W'(STEP_WORK * (WORDS_PER_FRAME - 32'(u_ing.u_align.eng_step_r)));
    end
    for (int k = 0; k < 3; k++) begin
      if (beat_valid[k]) begin
        work = work + ((k == 0) ? WORK_W'(1) : WORK_W'(2));
        if (beat_first[k]) begin
          work = work + WORK_W'(FRAME_WORK);
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      assert (32'(u_record.quiet_r) + 32'(work) <= QUIET);
    end
  end
`endif

  // REACHABILITY
`ifdef FORMAL_COVER
  always_comb begin
    if (i_rst_n) begin
      cover (wr_valid && i_wr_ready && wr_last && wr_desc.len_err && (done_seq == SEQ_W'(1)));
      cover (closing && (u_ing.fifo_count != '0));
      cover (header && !good && !i_tlast);
      cover (alloc_take && (take_seq == SEQ_W'(SLOTS)));
    end
  end

  // drops at a first beat, at a later beat and at an abort
  if (HARQ) begin : g_harq_covers
    always_comb begin
      if (i_rst_n) begin
        cover (harq_drop && header && (hdr_process == PROC_W'(5)));
        cover (harq_drop && !header && !closing && (u_ing.state_r == PORT_GOOD));
        cover (harq_drop && closing && (u_ing.state_r == PORT_OVER));
      end
    end
  end
`endif

endmodule
