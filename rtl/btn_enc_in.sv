// Encoder input: header lookup, length checks, beat queue and split into 8Z-bit groups.
module btn_enc_in
  import btn_pkg::*;
  import btn_enc_pkg::*;
#(
    parameter int Z = 64,
    localparam int BEAT_W = COLS_PER_BEAT * Z,
    localparam int KEEP_W = BEAT_W / 8,
    localparam int GROUP_W = COLS_PER_WORD * Z
) (
    input logic i_clk,
    input logic i_rst_n,

    // INFORMATION STREAM
    input  logic                  i_tvalid,
    output logic                  o_tready,
    input  logic [    BEAT_W-1:0] i_tdata,
    input  logic [    KEEP_W-1:0] i_tkeep,
    input  logic                  i_tlast,
    input  logic [TUSER_IN_W-1:0] i_tuser,

    // HEADER LOOKUP AND ABORT
    input mcs_map_t                                 i_map,
    input code_cfg_t [NUM_BANKS-1:0][MAX_CODES-1:0] i_code_cfg,
    input logic                                     i_abort,
    input logic                                     i_abort_next,

    // FRAME EVENTS
    output logic o_in_frame,
    output logic o_frame_end,
    output logic o_ref_inc,
    output logic o_ref_bank,
    output logic o_hdr_err,
    output logic o_len_err,

    // GROUPS TO THE ACCUMULATOR
    output logic                         o_grp_valid,
    input  logic                         i_grp_ready,
    output logic       [    GROUP_W-1:0] o_grp_data,
    output logic       [ENC_GROUP_W-1:0] o_grp_index,
    output logic                         o_grp_first,
    output logic                         o_grp_last,
    output enc_frame_t                   o_grp_frame
);

  localparam int DEPTH = 4;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int BEAT_SHIFT = $clog2(BEAT_W);
  localparam int GROUP_SHIFT = $clog2(GROUP_W);
  localparam int BEAT_NUM_W = 2;  // at most three beats a frame
  localparam int BYTE_CNT_W = $clog2(KEEP_W + 1);
  localparam int Z_SHIFT = $clog2(Z);

  localparam logic [1:0] PORT_IDLE = 2'd0;
  localparam logic [1:0] PORT_GOOD = 2'd1;  // good frame, beats are queued
  localparam logic [1:0] PORT_OVER = 2'd2;  // good frame past its last beat, no TLAST yet
  localparam logic [1:0] PORT_DROP = 2'd3;  // bad header, discarding to TLAST

  // PORT STATE
  logic [1:0] state_r;
  logic [1:0] state_now;
  logic [1:0] state_nxt;
  logic       tready_r;
  logic       closing;
  logic       accept;
  logic       hdr_accept;

  // An abort closes the frame before the beat of its cycle, so that beat, if
  // TREADY was high, starts the next frame.
  assign closing    = i_abort && (state_r != PORT_IDLE);
  assign state_now  = closing ? PORT_IDLE : state_r;
  assign o_tready   = tready_r && i_rst_n;
  assign accept     = i_tvalid && o_tready;
  assign hdr_accept = accept && (state_now == PORT_IDLE);

  // HEADER LOOKUP
  logic       [   ENTRY_W-1:0] hdr_index;
  mcs_entry_t                  hdr_entry;
  logic       [    ROWS_W-1:0] hdr_rows;
  logic                        hdr_ok;
  logic                        good_start;
  logic       [ ENC_POS_W-1:0] hdr_info_bits;
  logic       [ ENC_POS_W-1:0] hdr_last_pos;
  logic       [BEAT_NUM_W-1:0] hdr_last_beat;
  logic       [BYTE_CNT_W-1:0] hdr_last_bytes;
  enc_frame_t                  hdr_frame;

  btn_mcs_lookup #(
      .STREAM(1)
  ) u_lookup (
      .i_tuser   (i_tuser),
      .i_accept  (hdr_accept),
      .i_map     (i_map),
      .i_code_cfg(i_code_cfg),
      .o_entry   (hdr_entry),
      .o_rows    (hdr_rows),
      .o_ok      (hdr_ok),
      .o_start   (good_start),
      .o_hdr_err (o_hdr_err)
  );

  assign hdr_index = i_tuser[ENTRY_W-1:0];
  assign hdr_info_bits = (ENC_POS_W'(NUM_COLS - 32'(hdr_rows)) << Z_SHIFT)
                       - ENC_POS_W'(hdr_entry.shorten);
  assign hdr_last_pos = hdr_info_bits - 1'b1;
  assign hdr_last_beat = BEAT_NUM_W'(hdr_last_pos >> BEAT_SHIFT);
  assign hdr_last_bytes = BYTE_CNT_W'(hdr_last_pos[BEAT_SHIFT-1:3]) + 1'b1;

  always_comb begin
    hdr_frame           = '0;
    hdr_frame.entry     = hdr_index;
    hdr_frame.bank      = hdr_entry.bank;
    hdr_frame.code      = hdr_entry.code;
    hdr_frame.rows      = hdr_rows;
    hdr_frame.punct     = hdr_entry.punct;
    hdr_frame.info_bits = hdr_info_bits;
  end

  // Length checks
  logic [BEAT_NUM_W-1:0] beat_r;
  logic [BEAT_NUM_W-1:0] last_beat_r;
  logic [BYTE_CNT_W-1:0] last_bytes_r;
  logic                  err_r;
  logic                  push;
  logic [BEAT_NUM_W-1:0] beat_now;
  logic [BEAT_NUM_W-1:0] last_beat_now;
  logic [BYTE_CNT_W-1:0] last_bytes_now;
  logic                  at_last_beat;
  logic [    KEEP_W-1:0] keep_expected;
  logic                  beat_err;
  logic                  beat_end;
  logic [    BEAT_W-1:0] beat_data;

  assign push           = good_start || (accept && (state_now == PORT_GOOD));
  assign beat_now       = good_start ? '0 : beat_r;
  assign last_beat_now  = good_start ? hdr_last_beat : last_beat_r;
  assign last_bytes_now = good_start ? hdr_last_bytes : last_bytes_r;
  assign at_last_beat   = (beat_now == last_beat_now);

  always_comb begin
    for (int byte_index = 0; byte_index < KEEP_W; byte_index++) begin
      keep_expected[byte_index] = !at_last_beat || (BYTE_CNT_W'(byte_index) < last_bytes_now);
    end
  end

  assign beat_err = (i_tkeep != keep_expected) || (i_tlast != at_last_beat);
  assign beat_end = i_tlast || at_last_beat;

  // Bytes not kept and bytes past K - S enter as zeros. At Z = 4 the frame
  // can end in the middle of a byte, so the upper half of that byte is
  // cleared as well.
  logic [BEAT_W-1:0] bit_expected;

  if (Z < 8) begin : g_half_byte
    logic [BEAT_SHIFT-1:0] last_pos_r;  // bit K - S - 1 within its beat
    logic [BEAT_SHIFT-1:0] last_pos_now;

    always_ff @(posedge i_clk) begin
      if (good_start) begin
        last_pos_r <= hdr_last_pos[BEAT_SHIFT-1:0];
      end
    end

    assign last_pos_now = good_start ? hdr_last_pos[BEAT_SHIFT-1:0] : last_pos_r;

    always_comb begin
      for (int bit_index = 0; bit_index < BEAT_W; bit_index++) begin
        bit_expected[bit_index] = !at_last_beat || (BEAT_SHIFT'(bit_index) <= last_pos_now);
      end
    end
  end else begin : g_whole_bytes
    assign bit_expected = '1;
  end

  always_comb begin
    for (int bit_index = 0; bit_index < BEAT_W; bit_index++) begin
      beat_data[bit_index] = i_tdata[bit_index] && i_tkeep[bit_index/8]
                          && keep_expected[bit_index/8] && bit_expected[bit_index];
    end
  end

  always_comb begin
    state_nxt = state_now;
    if (accept) begin
      case (state_now)
        PORT_IDLE: begin
          if (i_tlast) begin
            state_nxt = PORT_IDLE;
          end else if (!hdr_ok) begin
            state_nxt = PORT_DROP;
          end else begin
            state_nxt = at_last_beat ? PORT_OVER : PORT_GOOD;
          end
        end
        PORT_GOOD: begin
          if (i_tlast) begin
            state_nxt = PORT_IDLE;
          end else if (at_last_beat) begin
            state_nxt = PORT_OVER;
          end
        end
        default: begin
          if (i_tlast) begin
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
      err_r   <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (hdr_accept) begin
        beat_r <= BEAT_NUM_W'(1);
        err_r  <= beat_err;
      end else if (accept && (state_now == PORT_GOOD)) begin
        beat_r <= beat_r + 1'b1;
        err_r  <= err_r || beat_err;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (good_start) begin
      last_beat_r  <= hdr_last_beat;
      last_bytes_r <= hdr_last_bytes;
    end
  end

  // FRAME EVENTS
  logic closing_good;

  assign closing_good = closing && (state_r == PORT_GOOD);
  assign o_in_frame   = (state_r != PORT_IDLE) || i_tvalid;
  assign o_frame_end  = (accept && i_tlast) || closing;
  assign o_ref_inc    = good_start;
  assign o_ref_bank   = hdr_entry.bank;

  // A frame's own length error is reported a cycle late, because without the
  // abort warning the beat of an abort cycle can end a new frame with one.
  logic len_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      len_err_r <= 1'b0;
    end else begin
      len_err_r <= push && beat_end && (beat_err || (!good_start && err_r));
    end
  end

  assign o_len_err = len_err_r || closing_good;

  // BEAT QUEUE
  typedef struct packed {
    logic       first;
    logic       last;   // no more beats of this frame
    logic       err;
    enc_frame_t frame;
  } beat_tag_t;

  logic      [ BEAT_W-1:0] data_r    [DEPTH];
  beat_tag_t               tag_r     [DEPTH];
  logic      [  PTR_W-1:0] wr_ptr_r;
  logic      [  PTR_W-1:0] rd_ptr_r;
  logic      [COUNT_W-1:0] count_r;
  logic      [COUNT_W-1:0] count_nxt;
  logic                    pop;
  logic                    mark_tail;
  logic      [  PTR_W-1:0] tail_ptr;
  logic                    close_r;

  // An abort marks the frame's newest queued beat as its last one. When that
  // beat has already left the queue, the group side is told directly.
  assign tail_ptr  = wr_ptr_r - 1'b1;
  assign mark_tail = closing_good && (count_r != COUNT_W'(pop));
  assign count_nxt = count_r + COUNT_W'(push) - COUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      tready_r <= 1'b1;
      close_r  <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(push);
      rd_ptr_r <= rd_ptr_r + PTR_W'(pop);
      count_r  <= count_nxt;
      tready_r <= (count_nxt < COUNT_W'(DEPTH)) && !(i_abort_next && (state_nxt != PORT_IDLE));
      if (closing_good && !mark_tail) begin
        close_r <= 1'b1;
      end else if (close_r && o_grp_valid && i_grp_ready) begin
        close_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      data_r[wr_ptr_r]      <= beat_data;
      tag_r[wr_ptr_r].first <= good_start;
      tag_r[wr_ptr_r].last  <= beat_end;
      tag_r[wr_ptr_r].err   <= beat_err;
      tag_r[wr_ptr_r].frame <= hdr_frame;
    end
    if (mark_tail) begin
      tag_r[tail_ptr].last <= 1'b1;
      tag_r[tail_ptr].err  <= 1'b1;
    end
  end

  // GROUP SPLIT
  // Every frame gives ceil((K - S) / 8Z) groups. Groups after an early end
  // or an abort are zeros.
  logic                         open_r;
  logic                         tail_r;
  logic                         half_r;
  logic       [ENC_GROUP_W-1:0] group_r;
  logic                         frame_err_r;
  enc_frame_t                   frame_r;
  beat_tag_t                    head_tag;
  logic       [     BEAT_W-1:0] head_data;
  logic                         head_valid;
  logic                         from_tail;
  logic                         from_beat;
  logic                         starting;
  enc_frame_t                   frame_now;
  logic       [ENC_GROUP_W-1:0] group_now;
  logic       [ENC_GROUP_W-1:0] last_group;
  logic                         half_now;
  logic                         group_last;
  logic                         group_take;
  logic                         err_now;

  assign head_valid = (count_r != '0);
  assign head_tag   = tag_r[rd_ptr_r];
  assign head_data  = data_r[rd_ptr_r];
  assign from_tail  = open_r && (tail_r || close_r);
  assign from_beat  = !from_tail && head_valid;
  assign starting   = from_beat && !open_r;
  assign frame_now  = starting ? head_tag.frame : frame_r;
  assign group_now  = starting ? '0 : group_r;
  assign half_now   = !starting && half_r;
  assign last_group = ENC_GROUP_W'((frame_now.info_bits - 1'b1) >> GROUP_SHIFT);
  assign group_last = (group_now == last_group);
  assign group_take = o_grp_valid && i_grp_ready;
  assign pop        = group_take && from_beat && (half_now || group_last);
  assign err_now    = (!starting && frame_err_r) || (from_beat && head_tag.err) || from_tail;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      tail_r <= 1'b0;
    end else if (group_take) begin
      open_r <= !group_last;
      tail_r <= !group_last && (from_tail || (pop && head_tag.last));
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_take) begin
      frame_r     <= frame_now;
      group_r     <= group_now + 1'b1;
      half_r      <= !half_now;
      frame_err_r <= err_now;
    end
  end

  assign o_grp_valid = from_tail || from_beat;
  assign o_grp_data  = from_tail ? '0 : (half_now ? head_data[BEAT_W-1:GROUP_W] : head_data[GROUP_W-1:0]);
  assign o_grp_index = group_now;
  assign o_grp_first = starting;
  assign o_grp_last = group_last;

  always_comb begin
    o_grp_frame         = frame_now;
    o_grp_frame.len_err = err_now;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tready);
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (count_r != COUNT_W'(DEPTH)) || pop);
  a_beat_of_open_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      from_beat && open_r && head_tag.first |-> (group_r == ENC_GROUP_W'(1)));
  a_new_frame_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) starting |-> head_tag.first);
  a_last_group_ends_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group_take && from_beat && group_last |-> head_tag.last);
  a_close_while_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_r |-> open_r || $past(
      closing_good
  ));
  a_group_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grp_valid |-> 32'(o_grp_index) < ENC_GROUPS);
  a_len_err_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(len_err_r && closing_good));
  a_ref_with_good_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ref_inc |-> !o_hdr_err);
`endif

endmodule
