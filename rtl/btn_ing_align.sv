// Ingress word builder: lane masking, insertion and realignment into five 8Z-LLR words.
module btn_ing_align
  import btn_pkg::*;
#(
    parameter int Z = 64,
    parameter int LANES = 8 * Z,
    parameter int LBUF_SLOTS = 16,
    localparam int LBUF_SLOT_W = $clog2(LBUF_SLOTS),
    localparam int KEEP_W = LANES * LLR_W / 8,
    localparam int BEAT_W = LANES * LLR_W,
    localparam int WORD_W = COLS_PER_WORD * Z * LLR_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // BEATS OF GOOD FRAMES
    input  logic              i_beat_valid,
    output logic              o_beat_ready,
    input  logic [BEAT_W-1:0] i_beat_data,
    input  logic [KEEP_W-1:0] i_beat_keep,
    input  logic              i_beat_first,
    input  logic              i_beat_end,    // no more beats of this frame
    input  logic              i_beat_err,
    input  logic              i_close,       // abort, remaining LLRs 0

    // FRAME SETTINGS WITH THE FIRST BEAT
    input logic        [LBUF_SLOT_W-1:0] i_frame_slot,
    input frame_desc_t                   i_frame_desc,
    input logic        [     ROWS_W-1:0] i_frame_rows,

    // LBUF WORD WRITE
    output logic                          o_wr_valid,
    input  logic                          i_wr_ready,
    output logic        [LBUF_SLOT_W-1:0] o_wr_slot,
    output logic        [            2:0] o_wr_word,
    output logic        [     WORD_W-1:0] o_wr_data,
    output logic                          o_wr_last,
    output frame_desc_t                   o_wr_desc
);

  localparam int WORD_LLRS = COLS_PER_WORD * Z;
  localparam int BEATS_PER_WORD = WORD_LLRS / LANES;
  localparam int PUNCT_W = PUNCT_COLS * Z * LLR_W;
  localparam int WORD_SHIFT = $clog2(WORD_LLRS);
  localparam int AMOUNT_W = $clog2(WORD_LLRS / 8);
  localparam int UNIT_LLRS = (Z < 8) ? Z : 8;  // region boundaries fall on these
  localparam int UNIT_SHIFT = $clog2(UNIT_LLRS);
  localparam int UNIT_W = UNIT_LLRS * LLR_W;
  localparam int WORD_UNITS = WORD_LLRS / UNIT_LLRS;
  localparam int WORD_UNIT_SHIFT = $clog2(WORD_UNITS);
  localparam int COL_UNIT_SHIFT = $clog2(Z / UNIT_LLRS);
  localparam int UNIT_POS_W = $clog2(NUM_COLS * Z / UNIT_LLRS + 1);
  localparam int STEP_W = 3;
  localparam int SKIP_W = 2;  // whole words of shortening, 0 to 2
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(WORDS_PER_FRAME - 1);
  localparam logic [LLR_W-1:0] LLR_NEG_EDGE = LLR_W'(-(LLR_MAX + 1));
  localparam logic [LLR_W-1:0] LLR_NEG_MAX = LLR_W'(-LLR_MAX);
  localparam logic [LLR_W-1:0] LLR_SHORT = LLR_W'(LLR_MAX);

  // Each stage moves when the next one is empty or moving, so a lost write
  // arbitration is absorbed by a bubble instead of stalling the port.
  logic out_valid_r;
  logic s_valid_r;
  logic c_valid_r;
  logic out_ready;
  logic s_ready;
  logic c_ready;

  assign out_ready = !out_valid_r || i_wr_ready;
  assign s_ready   = !s_valid_r || out_ready;
  assign c_ready   = !c_valid_r || s_ready;

  // INPUT STAGE
  logic                          in_valid_r;
  logic                          in_has_data_r;
  logic                          in_first_r;
  logic                          in_end_r;
  logic                          in_err_r;
  logic        [     BEAT_W-1:0] in_data_r;
  logic        [     KEEP_W-1:0] in_keep_r;
  logic        [LBUF_SLOT_W-1:0] in_slot_r;
  frame_desc_t                   in_desc_r;
  logic        [     ROWS_W-1:0] in_rows_r;
  logic                          in_take;
  logic                          beat_accept;

  assign o_beat_ready = !in_valid_r || in_take;
  assign beat_accept  = i_beat_valid && o_beat_ready;

  // An abort with no beat waiting leaves an empty beat that ends the frame.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r    <= 1'b0;
      in_has_data_r <= 1'b0;
      in_first_r    <= 1'b0;
      in_end_r      <= 1'b0;
      in_err_r      <= 1'b0;
    end else if (beat_accept) begin
      in_valid_r    <= 1'b1;
      in_has_data_r <= 1'b1;
      in_first_r    <= i_beat_first;
      in_end_r      <= i_beat_end;
      in_err_r      <= i_beat_err;
    end else if (i_close) begin
      in_valid_r <= 1'b1;
      in_end_r   <= 1'b1;
      in_err_r   <= 1'b1;
      if (!in_valid_r || in_take) begin
        in_has_data_r <= 1'b0;
        in_first_r    <= 1'b0;
      end
    end else if (in_take) begin
      in_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_accept) begin
      in_data_r <= i_beat_data;
      in_keep_r <= i_beat_keep;
    end
    if (beat_accept && i_beat_first) begin
      in_slot_r <= i_frame_slot;
      in_desc_r <= i_frame_desc;
      in_rows_r <= i_frame_rows;
    end
  end

  // LANE MASK AND SATURATION
  logic [BEAT_W-1:0] beat_llrs;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [LLR_W-1:0] llr;
      logic             kept;
      llr  = in_data_r[lane*LLR_W+:LLR_W];
      kept = in_has_data_r && in_keep_r[(lane*LLR_W)/8] && in_keep_r[(lane*LLR_W+LLR_W-1)/8];
      if (llr == LLR_NEG_EDGE) begin
        llr = LLR_NEG_MAX;
      end
      beat_llrs[lane*LLR_W+:LLR_W] = kept ? llr : '0;
    end
  end

  // FRAME SETTINGS FROM THE FIRST BEAT
  logic [SKIP_W-1:0] first_skip;
  logic [AMOUNT_W-1:0] first_amount;
  logic [UNIT_POS_W-1:0] first_parity_start;
  logic [UNIT_POS_W-1:0] first_info_end;

  assign first_skip = SKIP_W'(in_desc_r.shorten >> WORD_SHIFT);
  assign first_amount = AMOUNT_W'(in_desc_r.shorten[WORD_SHIFT-1:0] >> 3);
  assign first_parity_start = UNIT_POS_W'(NUM_COLS - 32'(in_rows_r)) << COL_UNIT_SHIFT;
  assign first_info_end = first_parity_start - UNIT_POS_W'(in_desc_r.shorten >> UNIT_SHIFT);

  // STEP ENGINE
  // Step k builds word k of the frame from beat chunk k, or from zeros once
  // the frame's input has ended, so every frame gives exactly five steps.
  logic                          eng_active_r;
  logic                          eng_in_done_r;
  logic        [     STEP_W-1:0] eng_step_r;
  logic                          eng_err_r;
  logic        [    PUNCT_W-1:0] eng_tail_r;
  logic        [LBUF_SLOT_W-1:0] eng_slot_r;
  frame_desc_t                   eng_desc_r;
  logic        [     SKIP_W-1:0] eng_skip_r;
  logic        [   AMOUNT_W-1:0] eng_amount_r;
  logic        [ UNIT_POS_W-1:0] eng_parity_start_r;
  logic        [ UNIT_POS_W-1:0] eng_info_end_r;

  logic                          tail_mode;
  logic                          stores_half;
  logic                          new_frame;
  logic                          fire;
  logic        [     WORD_W-1:0] chunk;
  logic        [     STEP_W-1:0] step_now;
  logic                          err_now;
  logic        [    PUNCT_W-1:0] tail_now;
  logic        [     WORD_W-1:0] shaped;

  assign tail_mode = eng_active_r && eng_in_done_r;
  assign in_take   = in_valid_r && !tail_mode && (c_ready || stores_half);
  assign new_frame = in_take && in_first_r;
  assign step_now  = new_frame ? '0 : eng_step_r;
  assign err_now   = (!new_frame && eng_err_r) || (in_take && in_err_r);

  if (BEATS_PER_WORD == 1) begin : g_full_beat
    assign stores_half = 1'b0;
    assign fire = in_take || (c_ready && tail_mode);
    assign chunk = in_take ? beat_llrs : '0;
  end else begin : g_half_beat
    // Two beats make one chunk. An even beat waits in the half register
    // unless it ends the frame, in which case the chunk's top half is 0.
    logic              half_valid_r;
    logic [BEAT_W-1:0] half_r;
    logic              take_fires;

    assign stores_half = !half_valid_r && !in_end_r;
    assign take_fires = in_take && !stores_half;
    assign fire = take_fires || (c_ready && tail_mode);
    assign chunk = !in_take ? '0 : half_valid_r ? {beat_llrs, half_r} : {{BEAT_W{1'b0}}, beat_llrs};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        half_valid_r <= 1'b0;
      end else if (in_take) begin
        half_valid_r <= !take_fires;
      end
    end

    always_ff @(posedge i_clk) begin
      if (in_take && !take_fires) begin
        half_r <= beat_llrs;
      end
    end
  end

  // Settings of the step
  logic        [LBUF_SLOT_W-1:0] slot_now;
  frame_desc_t                   desc_now;
  logic        [     SKIP_W-1:0] skip_now;
  logic        [   AMOUNT_W-1:0] amount_now;
  logic        [ UNIT_POS_W-1:0] parity_start_now;
  logic        [ UNIT_POS_W-1:0] info_end_now;

  always_comb begin
    if (new_frame) begin
      slot_now         = in_slot_r;
      desc_now         = in_desc_r;
      skip_now         = first_skip;
      amount_now       = first_amount;
      parity_start_now = first_parity_start;
      info_end_now     = first_info_end;
    end else begin
      slot_now         = eng_slot_r;
      desc_now         = eng_desc_r;
      skip_now         = eng_skip_r;
      amount_now       = eng_amount_r;
      parity_start_now = eng_parity_start_r;
      info_end_now     = eng_info_end_r;
    end
    desc_now.len_err = err_now;
  end

  // Puncturing moves every LLR up by 2Z, so the top 2Z LLRs of one chunk
  // open the next word.
  assign tail_now = (step_now == '0) ? '0 : eng_tail_r;
  assign shaped   = desc_now.punct ? {chunk[WORD_W-PUNCT_W-1:0], tail_now} : chunk;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_active_r  <= 1'b0;
      eng_in_done_r <= 1'b0;
      eng_step_r    <= '0;
      eng_err_r     <= 1'b0;
    end else begin
      if (in_take) begin
        eng_err_r <= err_now;
        if (new_frame) begin
          eng_active_r  <= 1'b1;
          eng_in_done_r <= in_end_r;
          eng_step_r    <= '0;
        end else if (in_end_r) begin
          eng_in_done_r <= 1'b1;
        end
      end
      if (fire) begin
        eng_step_r <= step_now + 1'b1;
        if (step_now == LAST_STEP) begin
          eng_active_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_frame) begin
      eng_slot_r         <= in_slot_r;
      eng_desc_r         <= in_desc_r;
      eng_skip_r         <= first_skip;
      eng_amount_r       <= first_amount;
      eng_parity_start_r <= first_parity_start;
      eng_info_end_r     <= first_info_end;
    end
    if (fire) begin
      eng_tail_r <= chunk[WORD_W-1-:PUNCT_W];
    end
  end

  // CHUNK STAGE
  logic        [     WORD_W-1:0] c_current_r;
  logic        [     STEP_W-1:0] c_step_r;
  logic        [LBUF_SLOT_W-1:0] c_slot_r;
  frame_desc_t                   c_desc_r;
  logic        [     SKIP_W-1:0] c_skip_r;
  logic        [   AMOUNT_W-1:0] c_amount_r;
  logic        [ UNIT_POS_W-1:0] c_parity_start_r;
  logic        [ UNIT_POS_W-1:0] c_info_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else if (c_ready) begin
      c_valid_r <= fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire) begin
      c_current_r      <= shaped;
      c_step_r         <= step_now;
      c_slot_r         <= slot_now;
      c_desc_r         <= desc_now;
      c_skip_r         <= skip_now;
      c_amount_r       <= amount_now;
      c_parity_start_r <= parity_start_now;
      c_info_end_r     <= info_end_now;
    end
  end

  // SHIFT STAGE
  logic                          s_load;
  logic        [     WORD_W-1:0] s_info_r;
  logic        [ WORD_UNITS-1:0] s_info_mask_r;
  logic        [ WORD_UNITS-1:0] s_parity_mask_r;
  logic        [     STEP_W-1:0] s_step_r;
  logic        [LBUF_SLOT_W-1:0] s_slot_r;
  frame_desc_t                   s_desc_r;
  logic        [     SKIP_W-1:0] s_skip_r;
  logic        [     WORD_W-1:0] shifted;
  logic        [ WORD_UNITS-1:0] info_mask;
  logic        [ WORD_UNITS-1:0] parity_mask;

  assign s_load = s_ready && c_valid_r;

  // Every chunk passes the shift stage once and in order, so when the shifter
  // loads, s_info_r holds the chunk before c_current_r. It serves as the
  // window's previous chunk, which saves a word register.
  btn_ing_shift #(
      .Z(Z)
  ) u_shift (
      .i_clk     (i_clk),
      .i_enable  (s_load),
      .i_current (c_current_r),
      .i_previous(s_info_r),
      .i_amount  (c_amount_r),
      .o_data    (shifted)
  );

  always_comb begin
    logic [UNIT_POS_W-1:0] word_base;
    word_base = UNIT_POS_W'(c_step_r) << WORD_UNIT_SHIFT;
    for (int unit = 0; unit < WORD_UNITS; unit++) begin
      info_mask[unit]   = (word_base + UNIT_POS_W'(unit)) < c_info_end_r;
      parity_mask[unit] = (word_base + UNIT_POS_W'(unit)) >= c_parity_start_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid_r <= 1'b0;
    end else if (s_ready) begin
      s_valid_r <= c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s_load) begin
      s_info_r        <= c_current_r;
      s_info_mask_r   <= info_mask;
      s_parity_mask_r <= parity_mask;
      s_step_r        <= c_step_r;
      s_slot_r        <= c_slot_r;
      s_desc_r        <= c_desc_r;
      s_skip_r        <= c_skip_r;
    end
  end

  // MERGE STAGE
  // Parity LLRs of word k come from the shifted word of step k minus the
  // whole words of shortening, so the last two shifted words are kept.
  logic                          out_load;
  logic        [     WORD_W-1:0] delay1_r;
  logic        [     WORD_W-1:0] delay2_r;
  logic        [     WORD_W-1:0] parity_word;
  logic        [     WORD_W-1:0] merged;
  logic        [     WORD_W-1:0] out_data_r;
  logic        [     STEP_W-1:0] out_step_r;
  logic        [LBUF_SLOT_W-1:0] out_slot_r;
  frame_desc_t                   out_desc_r;

  assign out_load = out_ready && s_valid_r;

  always_comb begin
    case (s_skip_r)
      2'd0:    parity_word = shifted;
      2'd1:    parity_word = delay1_r;
      default: parity_word = delay2_r;
    endcase
    for (int unit = 0; unit < WORD_UNITS; unit++) begin
      if (s_info_mask_r[unit]) begin
        merged[unit*UNIT_W+:UNIT_W] = s_info_r[unit*UNIT_W+:UNIT_W];
      end else if (s_parity_mask_r[unit]) begin
        merged[unit*UNIT_W+:UNIT_W] = parity_word[unit*UNIT_W+:UNIT_W];
      end else begin
        merged[unit*UNIT_W+:UNIT_W] = {UNIT_LLRS{LLR_SHORT}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_ready) begin
      out_valid_r <= s_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      delay1_r   <= shifted;
      delay2_r   <= delay1_r;
      out_data_r <= merged;
      out_step_r <= s_step_r;
      out_slot_r <= s_slot_r;
      out_desc_r <= s_desc_r;
    end
  end

  assign o_wr_valid = out_valid_r;
  assign o_wr_slot  = out_slot_r;
  assign o_wr_word  = out_step_r;
  assign o_wr_data  = out_data_r;
  assign o_wr_last  = out_step_r == LAST_STEP;
  assign o_wr_desc  = out_desc_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [STEP_W-1:0] check_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_word_r <= '0;
    end else if (o_wr_valid && i_wr_ready) begin
      check_word_r <= o_wr_last ? '0 : check_word_r + 1'b1;
    end
  end

  a_close_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_close && i_beat_valid && o_beat_ready));
  a_close_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_close |-> (eng_active_r && !eng_in_done_r) || (in_valid_r && in_first_r));
  a_close_not_ended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close && in_valid_r |-> !in_end_r);
  a_first_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_valid_r && !eng_active_r |-> in_first_r && in_has_data_r);
  a_first_after_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r && in_first_r |-> !in_take || !eng_active_r);
  if (BEATS_PER_WORD > 1) begin : g_half_checks
    a_no_half_in_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_mode |-> !g_half_beat.half_valid_r);
  end

  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> step_now <= LAST_STEP);
  a_fire_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> eng_active_r || new_frame);
  a_shorten_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      new_frame |-> 32'(in_desc_r.shorten) <= 16 * Z && in_desc_r.shorten[2:0] == '0);
  a_rows_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      new_frame |-> in_rows_r >= ROWS_W'(MIN_ROWS) && in_rows_r <= ROWS_W'(MAX_ROWS));
  a_word_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> o_wr_word == check_word_r);
  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !i_wr_ready |=> o_wr_valid);
  a_wr_hold_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid && !i_wr_ready |=> $stable(
      o_wr_slot
  ));
  a_wr_hold_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid && !i_wr_ready |=> $stable(
      o_wr_word
  ));
  a_wr_hold_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid && !i_wr_ready |=> $stable(
      o_wr_data
  ));
  a_wr_hold_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid && !i_wr_ready |=> $stable(
      o_wr_desc
  ));
`endif

endmodule
