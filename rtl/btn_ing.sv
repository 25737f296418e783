// LLR ingress: header lookup, length checks, insertion and realignment into lbuf words.
module btn_ing
  import btn_pkg::*;
#(
    parameter int Z = 64,
    parameter int LANES = 8 * Z,
    parameter int PORT_STREAM = 0,
    parameter int LBUF_SLOTS = 16,
    parameter bit HARQ = 1'b0,
    localparam int LBUF_SLOT_W = $clog2(LBUF_SLOTS),
    localparam int KEEP_W = LANES * LLR_W / 8,
    localparam int TUSER_W = HARQ ? TUSER_FH_IN_W : TUSER_IN_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // LLR STREAM
    input  logic                   i_llr_tvalid,
    output logic                   o_llr_tready,
    input  logic [LANES*LLR_W-1:0] i_llr_tdata,
    input  logic [     KEEP_W-1:0] i_llr_tkeep,
    input  logic                   i_llr_tlast,
    input  logic [    TUSER_W-1:0] i_llr_tuser,

    // HEADER LOOKUP
    input mcs_map_t                                 i_map,
    input code_cfg_t [NUM_BANKS-1:0][MAX_CODES-1:0] i_code_cfg,
    input logic                                     i_early_term,
    input logic                                     i_abort,
    input logic                                     i_abort_next,

    // FRAME BOUNDARY AND BANK REFERENCE
    output logic o_in_frame,
    output logic o_frame_end,
    output logic o_ref_inc,
    output logic o_ref_bank,

    // ERROR EVENTS
    output logic o_hdr_err,
    output logic o_len_err,

    // HARQ DECISION AND INVALIDATION
    output logic                      o_harq_hdr_valid,
    output harq_hdr_t                 o_harq_hdr,
    input  harq_status_t              i_harq_status,
    output logic                      o_harq_drop,
    output logic         [PROC_W-1:0] o_harq_drop_process,

    // LBUF SLOT ALLOCATION
    input  logic                   i_alloc_valid,
    input  logic [LBUF_SLOT_W-1:0] i_alloc_slot,
    output logic                   o_alloc_take,

    // LBUF WORD WRITE
    output logic                                    o_wr_valid,
    input  logic                                    i_wr_ready,
    output logic        [          LBUF_SLOT_W-1:0] o_wr_slot,
    output logic        [                      2:0] o_wr_word,
    output logic        [COLS_PER_WORD*Z*LLR_W-1:0] o_wr_data,
    output logic                                    o_wr_last,
    output frame_desc_t                             o_wr_desc
);

  localparam int FRAME_LLRS = NUM_COLS * Z;
  localparam int POS_W = $clog2(FRAME_LLRS + 1);
  localparam int LANE_SHIFT = $clog2(LANES);
  localparam int BEAT_W = $clog2(WORDS_PER_FRAME * COLS_PER_WORD * Z / LANES + 1);
  localparam int GROUP_BYTES = 8 * LLR_W / 8;  // TKEEP moves in groups of 8 LLRs
  localparam int BEAT_GROUPS = LANES / 8;
  localparam int GROUP_CNT_W = $clog2(BEAT_GROUPS + 1);

  localparam logic [1:0] PORT_IDLE = 2'd0;
  localparam logic [1:0] PORT_GOOD = 2'd1;  // good frame, beats go to the word builder
  localparam logic [1:0] PORT_OVER = 2'd2;  // good frame past its last beat, no TLAST yet
  localparam logic [1:0] PORT_DROP = 2'd3;  // bad header, discarding to TLAST

  // PORT STATE
  logic [1:0] state_r;
  logic [1:0] state_nxt;
  logic       closing;
  logic       accept;
  logic       hdr_accept;
  logic       tready_r;
  logic       tready_nxt;

  assign closing      = i_abort && (state_r != PORT_IDLE);
  assign o_llr_tready = tready_r && i_rst_n;
  assign accept       = i_llr_tvalid && o_llr_tready;
  assign hdr_accept   = accept && (state_r == PORT_IDLE);

  // HEADER LOOKUP
  mcs_entry_t              hdr_entry;
  logic       [ROWS_W-1:0] hdr_rows;
  logic                    hdr_ok;
  logic                    good_start;

  btn_mcs_lookup #(
      .STREAM(PORT_STREAM)
  ) u_lookup (
      .i_tuser   (i_llr_tuser[TUSER_IN_W-1:0]),
      .i_accept  (hdr_accept),
      .i_map     (i_map),
      .i_code_cfg(i_code_cfg),
      .o_entry   (hdr_entry),
      .o_rows    (hdr_rows),
      .o_ok      (hdr_ok),
      .o_start   (good_start),
      .o_hdr_err (o_hdr_err)
  );

  // Frame geometry
  logic [      POS_W-1:0] hdr_punct_llrs;
  logic [      POS_W-1:0] hdr_last_pos;
  logic [     BEAT_W-1:0] hdr_last_beat;
  logic [GROUP_CNT_W-1:0] hdr_last_groups;

  assign hdr_punct_llrs  = hdr_entry.punct ? POS_W'(PUNCT_COLS * Z) : '0;
  assign hdr_last_pos    = POS_W'(FRAME_LLRS - 1) - POS_W'(hdr_entry.shorten) - hdr_punct_llrs;
  assign hdr_last_beat   = BEAT_W'(hdr_last_pos >> LANE_SHIFT);
  assign hdr_last_groups = GROUP_CNT_W'(hdr_last_pos[LANE_SHIFT-1:3]) + 1'b1;

  frame_desc_t  hdr_desc;
  harq_status_t hdr_harq;  // decision of this header, 0 without HARQ

  always_comb begin
    hdr_desc            = '0;
    hdr_desc.stream     = 1'(PORT_STREAM);
    hdr_desc.entry      = i_llr_tuser[ENTRY_W-1:0];
    hdr_desc.bank       = hdr_entry.bank;
    hdr_desc.code       = hdr_entry.code;
    hdr_desc.shorten    = hdr_entry.shorten;
    hdr_desc.punct      = hdr_entry.punct;
    hdr_desc.max_iter   = hdr_entry.max_iter;
    hdr_desc.early_term = i_early_term;
    hdr_desc.harq       = hdr_harq;
  end

  // Length checks
  logic [     BEAT_W-1:0] beat_r;
  logic [     BEAT_W-1:0] last_beat_r;
  logic [GROUP_CNT_W-1:0] last_groups_r;
  logic                   at_last_beat;
  logic [     KEEP_W-1:0] keep_expected;
  logic                   beat_valid;
  logic                   beat_end;
  logic                   beat_err;

  assign at_last_beat = (state_r == PORT_GOOD) && (beat_r == last_beat_r);

  always_comb begin
    for (int byte_index = 0; byte_index < KEEP_W; byte_index++) begin
      keep_expected[byte_index] = !at_last_beat ||
          (GROUP_CNT_W'(byte_index / GROUP_BYTES) < last_groups_r);
    end
  end

  assign beat_valid = accept && (good_start || (state_r == PORT_GOOD));
  assign beat_end   = i_llr_tlast || at_last_beat;
  assign beat_err   = (i_llr_tkeep != keep_expected) || (i_llr_tlast != at_last_beat);

  always_comb begin
    state_nxt = state_r;
    if (closing) begin
      state_nxt = PORT_IDLE;
    end else if (accept) begin
      case (state_r)
        PORT_IDLE: begin
          if (!i_llr_tlast) begin
            state_nxt = hdr_ok ? PORT_GOOD : PORT_DROP;
          end
        end
        PORT_GOOD: begin
          if (i_llr_tlast) begin
            state_nxt = PORT_IDLE;
          end else if (at_last_beat) begin
            state_nxt = PORT_OVER;
          end
        end
        default: begin
          if (i_llr_tlast) begin
            state_nxt = PORT_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= PORT_IDLE;
      beat_r  <= '0;
    end else begin
      state_r <= state_nxt;
      if (accept && !closing) begin
        beat_r <= (state_r == PORT_IDLE) ? BEAT_W'(1) : beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (good_start) begin
      last_beat_r   <= hdr_last_beat;
      last_groups_r <= hdr_last_groups;
    end
  end

  // HARQ HEADER AND DROP
  // A frame is dropped in the cycle its length error shows or an abort closes
  // it. An abort past the last beat drops the frame a second time, which
  // does no harm.
  if (HARQ) begin : g_harq
    logic [PROC_W-1:0] hdr_process;
    logic [PROC_W-1:0] process_r;
    logic              good_frame;

    assign hdr_process = i_llr_tuser[TUSER_PROC_LSB+:PROC_W];
    assign good_frame  = (state_r == PORT_GOOD) || (state_r == PORT_OVER);

    always_ff @(posedge i_clk) begin
      if (good_start) begin
        process_r <= hdr_process;
      end
    end

    assign hdr_harq            = i_harq_status;
    assign o_harq_hdr_valid    = good_start;
    assign o_harq_hdr.retx     = i_llr_tuser[TUSER_RETX_BIT];
    assign o_harq_hdr.process  = hdr_process;
    assign o_harq_hdr.bank     = hdr_entry.bank;
    assign o_harq_hdr.code     = hdr_entry.code;
    assign o_harq_hdr.shorten  = hdr_entry.shorten;
    assign o_harq_drop         = (beat_valid && beat_err) || (closing && good_frame);
    assign o_harq_drop_process = good_start ? hdr_process : process_r;
  end else begin : g_no_harq
    harq_status_t unused_status;

    assign unused_status       = i_harq_status;
    assign hdr_harq            = '0;
    assign o_harq_hdr_valid    = 1'b0;
    assign o_harq_hdr          = '0;
    assign o_harq_drop         = 1'b0;
    assign o_harq_drop_process = '0;
  end

  // BEAT FIFO
  // Two entries, so a beat accepted on last cycle's TREADY always has room.
  // A first beat leaves only with a buffer slot, which it takes as it leaves.
  localparam int FIFO_DEPTH = 2;

  logic        [FIFO_DEPTH-1:0]                  fifo_valid_r;
  logic        [FIFO_DEPTH-1:0][LANES*LLR_W-1:0] fifo_data_r;
  logic        [FIFO_DEPTH-1:0][     KEEP_W-1:0] fifo_keep_r;
  logic        [FIFO_DEPTH-1:0]                  fifo_first_r;
  logic        [FIFO_DEPTH-1:0]                  fifo_end_r;
  logic        [FIFO_DEPTH-1:0]                  fifo_err_r;
  frame_desc_t [FIFO_DEPTH-1:0]                  fifo_desc_r;
  logic        [FIFO_DEPTH-1:0][     ROWS_W-1:0] fifo_rows_r;
  logic                                          fifo_rd_r;
  logic                                          fifo_wr_r;
  logic                                          fifo_tail;
  logic                                          push;
  logic                                          pop;
  logic                                          head_ready;
  logic                                          close_tail;
  logic                                          close_align;
  logic        [           1:0]                  fifo_count;
  logic        [           1:0]                  fifo_count_nxt;
  logic                                          first_left;

  assign fifo_tail   = ~fifo_wr_r;
  assign fifo_count  = 2'(fifo_valid_r[0]) + 2'(fifo_valid_r[1]);
  assign push        = beat_valid;
  assign head_ready  = fifo_valid_r[fifo_rd_r] && (!fifo_first_r[fifo_rd_r] || i_alloc_valid);

  // An abort ends the frame at its newest beat, which is either still queued
  // here or already in the word builder.
  assign close_tail  = closing && (state_r == PORT_GOOD) && (fifo_count != '0);
  assign close_align = closing && (state_r == PORT_GOOD) && (fifo_count == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_valid_r <= '0;
      fifo_rd_r    <= 1'b0;
      fifo_wr_r    <= 1'b0;
    end else begin
      if (pop) begin
        fifo_valid_r[fifo_rd_r] <= 1'b0;
        fifo_rd_r               <= ~fifo_rd_r;
      end
      if (push) begin
        fifo_valid_r[fifo_wr_r] <= 1'b1;
        fifo_wr_r               <= ~fifo_wr_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      fifo_data_r[fifo_wr_r]  <= i_llr_tdata;
      fifo_keep_r[fifo_wr_r]  <= i_llr_tkeep;
      fifo_first_r[fifo_wr_r] <= good_start;
      fifo_end_r[fifo_wr_r]   <= beat_end;
      fifo_err_r[fifo_wr_r]   <= beat_err;
      fifo_desc_r[fifo_wr_r]  <= hdr_desc;
      fifo_rows_r[fifo_wr_r]  <= hdr_rows;
    end
    if (close_tail) begin
      fifo_end_r[fifo_tail] <= 1'b1;
      fifo_err_r[fifo_tail] <= 1'b1;
    end
  end

  // A queued first beat that has no slot yet keeps the next first beat out.
  always_comb begin
    fifo_count_nxt = fifo_count + 2'(push) - 2'(pop);
    first_left = push && good_start;
    for (int entry = 0; entry < FIFO_DEPTH; entry++) begin
      if (fifo_valid_r[entry] && fifo_first_r[entry] && !(pop && (entry == int'(fifo_rd_r)))) begin
        first_left = 1'b1;
      end
    end
  end

  // REGISTERED TREADY
  // A first beat next cycle needs a slot offered now and not taken now. The
  // cycle of an abort write holds TREADY low while a frame is in progress.
  logic slot_next;

  assign slot_next = i_alloc_valid && !o_alloc_take && !first_left;

  always_comb begin
    case (state_nxt)
      PORT_IDLE: tready_nxt = (fifo_count_nxt < 2'(FIFO_DEPTH)) && slot_next;
      PORT_GOOD: tready_nxt = fifo_count_nxt < 2'(FIFO_DEPTH);
      default:   tready_nxt = 1'b1;
    endcase
    if (i_abort_next && (state_nxt != PORT_IDLE)) begin
      tready_nxt = 1'b0;
    end
  end

  // The reset value lets the first cycle after reset take a beat, when every
  // slot is free and the FIFO is empty.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tready_r <= 1'b1;
    end else begin
      tready_r <= tready_nxt;
    end
  end

  // FRAME EVENTS
  assign o_in_frame   = (state_r != PORT_IDLE) || i_llr_tvalid;
  assign o_frame_end  = (accept && i_llr_tlast) || closing;
  assign o_alloc_take = pop && fifo_first_r[fifo_rd_r];
  assign o_ref_inc    = good_start;
  assign o_ref_bank   = hdr_entry.bank;
  assign o_len_err    = o_wr_valid && i_wr_ready && o_wr_last && o_wr_desc.len_err;

  // WORD BUILDER
  logic beat_ready;
  logic head_last_close;

  assign pop             = head_ready && beat_ready;
  assign head_last_close = close_tail && (fifo_count == 2'd1);

  btn_ing_align #(
      .Z         (Z),
      .LANES     (LANES),
      .LBUF_SLOTS(LBUF_SLOTS)
  ) u_align (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(head_ready),
      .o_beat_ready(beat_ready),
      .i_beat_data (fifo_data_r[fifo_rd_r]),
      .i_beat_keep (fifo_keep_r[fifo_rd_r]),
      .i_beat_first(fifo_first_r[fifo_rd_r]),
      .i_beat_end  (fifo_end_r[fifo_rd_r] || head_last_close),
      .i_beat_err  (fifo_err_r[fifo_rd_r] || head_last_close),
      .i_close     (close_align),
      .i_frame_slot(i_alloc_slot),
      .i_frame_desc(fifo_desc_r[fifo_rd_r]),
      .i_frame_rows(fifo_rows_r[fifo_rd_r]),
      .o_wr_valid  (o_wr_valid),
      .i_wr_ready  (i_wr_ready),
      .o_wr_slot   (o_wr_slot),
      .o_wr_word   (o_wr_word),
      .o_wr_data   (o_wr_data),
      .o_wr_last   (o_wr_last),
      .o_wr_desc   (o_wr_desc)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [2:0] frames_open_r;  // good headers whose last word is not yet written
  logic [1:0] takes_behind_r;  // good headers whose slot is not yet taken
  logic       first_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_open_r   <= '0;
      takes_behind_r  <= '0;
      first_pending_r <= 1'b0;
    end else begin
      frames_open_r   <= frames_open_r + 3'(good_start) - 3'(o_wr_valid && i_wr_ready && o_wr_last);
      takes_behind_r  <= takes_behind_r + 2'(good_start) - 2'(o_alloc_take);
      first_pending_r <= first_left;
    end
  end

  a_tready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_llr_tready);
  a_take_needs_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_take |-> i_alloc_valid);
  a_no_beat_on_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) closing |-> !accept);
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> fifo_count < 2'(FIFO_DEPTH));
  a_first_with_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hdr_accept |-> fifo_count < 2'(FIFO_DEPTH) && !first_pending_r);
  a_close_open_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_tail |-> !fifo_end_r[fifo_tail]);
  a_last_beat_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) good_start |-> hdr_last_beat >= BEAT_W'(2));
  a_frames_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frames_open_r <= 3'd4);
  a_takes_follow_headers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) takes_behind_r <= 2'd1);
  a_write_of_open_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> frames_open_r != '0);

  if (HARQ) begin : g_harq_checks
    a_harq_drop_good_frame :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_harq_drop |-> good_start || g_harq.good_frame);
  end
`endif

endmodule
