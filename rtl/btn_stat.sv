// Frame and backpressure counters per stream and MCS entry, with snapshot and windowed mean.
module btn_stat
  import btn_pkg::*;
#(
    parameter int BUILD = BUILD_TRX,
    parameter bit HARQ  = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // INPUT PORTS
    input logic [NUM_STREAMS-1:0]              i_in_valid,
    input logic [NUM_STREAMS-1:0]              i_in_ready,
    input logic [NUM_STREAMS-1:0]              i_in_last,
    input logic [NUM_STREAMS-1:0][ENTRY_W-1:0] i_in_entry,
    input logic [NUM_STREAMS-1:0]              i_in_abort,

    // EGRESS AND ENCODER OUTPUT
    input logic                         i_out_valid,
    input logic                         i_out_ready,
    input logic                         i_out_last,
    input egress_status_t               i_out_status,
    input harq_status_t                 i_out_harq,
    input logic                         i_cw_done,
    input logic           [ENTRY_W-1:0] i_cw_entry,

    // SNAPSHOT AND WINDOW
    input  logic                                    i_snapshot,
    input  logic [NUM_STREAMS-1:0][ WIN_LOG2_W-1:0] i_win_log2n,
    input  logic                                    i_win_restart,
    output logic [NUM_STREAMS-1:0][ WIN_MEAN_W-1:0] o_win_mean,
    output logic [NUM_STREAMS-1:0][WIN_COUNT_W-1:0] o_win_count,
    output logic [NUM_STREAMS-1:0]                  o_win_done,

    // COUNTER READ
    input  logic                      i_rd_req,
    input  logic                      i_rd_stream,
    input  logic [       ENTRY_W-1:0] i_rd_entry,
    input  logic [STAT_COUNTER_W-1:0] i_rd_counter,
    output logic                      o_rd_ack,
    output logic [        STAT_W-1:0] o_rd_data
);

  // Every counter but BACKPRESSURE sits in one frame word per entry, in the
  // order of the register map with BACKPRESSURE left out.
  localparam int FRAME_COUNTERS = STAT_COUNTERS - 1;
  localparam int FRAME_INC_W = FLIP_W;
  localparam int FRAME_ITER_BASE = STAT_ITER_BASE - 1;
  localparam int HARQ_COUNTERS = STAT_FH_COUNTERS - STAT_COUNTERS;
  localparam int HARQ_FRAME_COUNTERS = FRAME_COUNTERS + HARQ_COUNTERS;
  localparam int WIN_FRAMES_W = WIN_LOG2_MAX + 1;
  localparam int WIN_SUM_W = WIN_LOG2_MAX + ITER_W;
  localparam int MEAN_FRACTION_W = 8;

  typedef logic [FRAME_COUNTERS-1:0][FRAME_INC_W-1:0] frame_inc_t;

  function automatic int frame_index(input int counter);
    return (counter < STAT_BACKPRESSURE) ? counter : counter - 1;
  endfunction

  // LIVE BANK
  logic live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else if (i_snapshot) begin
      live_r <= !live_r;
    end
  end

  // FRAME EVENTS
  // TRX stream 1 never reaches the egress, so its frame counters take the
  // encoder output instead.
  logic                                      out_done;
  frame_inc_t                                delivered_inc;
  frame_inc_t                                encoded_inc;
  logic       [NUM_STREAMS-1:0]              frame_event;
  logic       [NUM_STREAMS-1:0][ENTRY_W-1:0] frame_entry;
  frame_inc_t [NUM_STREAMS-1:0]              frame_inc;

  assign out_done = i_out_valid && i_out_ready && i_out_last;

  always_comb begin
    delivered_inc = '0;
    delivered_inc[frame_index(STAT_FRAMES)] = FRAME_INC_W'(1);
    delivered_inc[frame_index(STAT_PARITY_FAIL)] = FRAME_INC_W'(!i_out_status.parity_ok);
    delivered_inc[frame_index(STAT_CORRECTED)] = i_out_status.flips;
    delivered_inc[frame_index(STAT_GOV_CUT)] = FRAME_INC_W'(i_out_status.gov_cut);
    for (int iter = 1; iter <= MAX_ITER; iter++) begin
      delivered_inc[FRAME_ITER_BASE+iter-1] = FRAME_INC_W'(32'(i_out_status.iterations) == iter);
    end

    encoded_inc = '0;
    encoded_inc[frame_index(STAT_FRAMES)] = FRAME_INC_W'(1);

    for (int s = 0; s < NUM_STREAMS; s++) begin
      frame_event[s] = out_done && (i_out_status.stream == 1'(s));
      frame_entry[s] = i_out_status.entry;
      frame_inc[s]   = delivered_inc;
    end
    if (BUILD == BUILD_TRX) begin
      frame_event[1] = i_cw_done;
      frame_entry[1] = i_cw_entry;
      frame_inc[1]   = encoded_inc;
    end
  end

  logic                                      event_bank_r;
  logic       [NUM_STREAMS-1:0]              frame_valid_r;
  logic       [NUM_STREAMS-1:0][ENTRY_W-1:0] frame_entry_r;
  frame_inc_t [NUM_STREAMS-1:0]              frame_inc_r;
  logic       [     ITER_W-1:0]              out_iterations_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_valid_r <= '0;
    end else begin
      frame_valid_r <= frame_event;
    end
  end

  always_ff @(posedge i_clk) begin
    event_bank_r     <= live_r;
    frame_entry_r    <= frame_entry;
    frame_inc_r      <= frame_inc;
    out_iterations_r <= i_out_status.iterations;
  end

  // HARQ COUNTERS
  // COMBINED, COMBINED_FAIL and MISS extend stream 0's frame word, because
  // they count the same delivered frames. The update rate stays at one word a
  // cycle. A combined frame is also kept out of stream 0's window.
  logic                                 harq_combined;
  logic [HARQ_COUNTERS-1:0][STAT_W-1:0] harq_rd_data;

  if (HARQ) begin : g_harq
    logic [HARQ_COUNTERS-1:0] harq_inc_r;
    logic                     unused_harq;

    assign unused_harq = ^{i_out_harq.tx_count, i_out_harq.process};

    always_ff @(posedge i_clk) begin
      harq_inc_r[STAT_COMBINED-STAT_COUNTERS] <= i_out_harq.combined;
      harq_inc_r[STAT_COMBINED_FAIL-STAT_COUNTERS] <=
          i_out_harq.combined && !i_out_status.parity_ok;
      harq_inc_r[STAT_MISS-STAT_COUNTERS] <= i_out_harq.miss;
    end

    assign harq_combined = harq_inc_r[STAT_COMBINED-STAT_COUNTERS];
  end else begin : g_no_harq
    logic unused_harq;

    assign unused_harq   = ^i_out_harq;
    assign harq_combined = 1'b0;
    assign harq_rd_data  = '0;
  end

  // BACKPRESSURE
  // Stall cycles add up in flops while a frame is offered or in progress, and
  // the sum goes to the RAM once, when the frame ends. A frame closed by an
  // abort ends without a beat, and a stall in that cycle belongs to the next
  // frame.
  logic [NUM_STREAMS-1:0]              in_frame_r;
  logic [NUM_STREAMS-1:0][ENTRY_W-1:0] in_entry_r;
  logic [NUM_STREAMS-1:0][ STAT_W-1:0] stall_count_r;
  logic [NUM_STREAMS-1:0]              closing;
  logic [NUM_STREAMS-1:0]              stall;
  logic [NUM_STREAMS-1:0]              accept;
  logic [NUM_STREAMS-1:0]              flush;
  logic [NUM_STREAMS-1:0][ENTRY_W-1:0] flush_entry;
  logic [NUM_STREAMS-1:0]              flush_valid_r;
  logic [NUM_STREAMS-1:0][ENTRY_W-1:0] flush_entry_r;
  logic [NUM_STREAMS-1:0][ STAT_W-1:0] flush_count_r;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      closing[s]     = i_in_abort[s] && in_frame_r[s];
      stall[s]       = i_in_valid[s] && !i_in_ready[s];
      accept[s]      = i_in_valid[s] && i_in_ready[s];
      flush[s]       = closing[s] || (accept[s] && i_in_last[s]);
      flush_entry[s] = in_frame_r[s] ? in_entry_r[s] : i_in_entry[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r    <= '0;
      stall_count_r <= '0;
      flush_valid_r <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        flush_valid_r[s] <= flush[s] && (stall_count_r[s] != '0);
        if (flush[s]) begin
          stall_count_r[s] <= STAT_W'(stall[s]);
        end else begin
          stall_count_r[s] <= stall_count_r[s] + STAT_W'(stall[s]);
        end
        if (closing[s]) begin
          in_frame_r[s] <= 1'b0;
        end else if (accept[s]) begin
          in_frame_r[s] <= !i_in_last[s];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (accept[s] && !in_frame_r[s]) begin
        in_entry_r[s] <= i_in_entry[s];
      end
      if (flush[s]) begin
        flush_entry_r[s] <= flush_entry[s];
        flush_count_r[s] <= stall_count_r[s];
      end
    end
  end

  // COUNTER RAMS
  logic [NUM_STREAMS-1:0] frame_busy;
  logic [NUM_STREAMS-1:0] flush_busy;
  logic [NUM_STREAMS-1:0] frame_rd_en;
  logic [NUM_STREAMS-1:0] flush_rd_en;
  logic [NUM_STREAMS-1:0][FRAME_COUNTERS-1:0][STAT_W-1:0] frame_rd_data;
  logic [NUM_STREAMS-1:0][STAT_W-1:0] flush_rd_data;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    localparam int WORD_COUNTERS = (HARQ && (s == HARQ_STREAM)) ? HARQ_FRAME_COUNTERS
                                                                : FRAME_COUNTERS;

    logic [WORD_COUNTERS-1:0][FRAME_INC_W-1:0] word_inc;
    logic [WORD_COUNTERS-1:0][     STAT_W-1:0] word_rd_data;

    if (WORD_COUNTERS > FRAME_COUNTERS) begin : g_harq_word
      always_comb begin
        word_inc[FRAME_COUNTERS-1:0] = frame_inc_r[s];
        for (int k = 0; k < HARQ_COUNTERS; k++) begin
          word_inc[FRAME_COUNTERS+k] = FRAME_INC_W'(g_harq.harq_inc_r[k]);
        end
      end

      assign harq_rd_data = word_rd_data[WORD_COUNTERS-1:FRAME_COUNTERS];
    end else begin : g_word
      assign word_inc = frame_inc_r[s];
    end

    assign frame_rd_data[s] = word_rd_data[FRAME_COUNTERS-1:0];

    btn_stat_rmw #(
        .COUNTERS(WORD_COUNTERS),
        .INC_W(FRAME_INC_W),
        .DEPTH(MCS_ENTRIES)
    ) u_frames (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_live(live_r),
        .i_snapshot(i_snapshot),
        .i_valid(frame_valid_r[s]),
        .i_bank(event_bank_r),
        .i_addr(frame_entry_r[s]),
        .i_inc(word_inc),
        .o_rd_busy(frame_busy[s]),
        .i_rd_en(frame_rd_en[s]),
        .i_rd_addr(i_rd_entry),
        .o_rd_data(word_rd_data)
    );

    btn_stat_rmw #(
        .COUNTERS(1),
        .INC_W(STAT_W),
        .DEPTH(MCS_ENTRIES)
    ) u_backpressure (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_live(live_r),
        .i_snapshot(i_snapshot),
        .i_valid(flush_valid_r[s]),
        .i_bank(event_bank_r),
        .i_addr(flush_entry_r[s]),
        .i_inc(flush_count_r[s]),
        .o_rd_busy(flush_busy[s]),
        .i_rd_en(flush_rd_en[s]),
        .i_rd_addr(i_rd_entry),
        .o_rd_data(flush_rd_data[s])
    );
  end

  // COUNTER READ
  // A read waits until updates of the last interval have left the pipelines,
  // then reads the frozen bank and answers two cycles later.
  logic                      rd_issue;
  logic                      rd_data_r;
  logic                      rd_ack_r;
  logic                      rd_stream_r;
  logic                      rd_backpressure;
  logic                      rd_backpressure_r;
  logic                      rd_mapped;
  logic                      rd_mapped_r;
  logic [STAT_COUNTER_W-1:0] rd_index;
  logic [STAT_COUNTER_W-1:0] rd_index_r;
  logic [        STAT_W-1:0] rd_value;
  logic [        STAT_W-1:0] rd_value_r;

  assign rd_issue = i_rd_req && !rd_data_r && !rd_ack_r && !(|frame_busy) && !(|flush_busy);
  assign rd_backpressure = (i_rd_counter == STAT_COUNTER_W'(STAT_BACKPRESSURE));
  assign rd_mapped = (32'(i_rd_counter) < STAT_COUNTERS)
      || (HARQ && (i_rd_stream == 1'(HARQ_STREAM)) && (32'(i_rd_counter) < STAT_FH_COUNTERS));
  assign rd_index = (i_rd_counter < STAT_COUNTER_W'(STAT_BACKPRESSURE)) ? i_rd_counter
                                                                     : i_rd_counter - 1'b1;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      frame_rd_en[s] = rd_issue && (i_rd_stream == 1'(s)) && !rd_backpressure;
      flush_rd_en[s] = rd_issue && (i_rd_stream == 1'(s)) && rd_backpressure;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_data_r <= 1'b0;
      rd_ack_r  <= 1'b0;
    end else begin
      rd_data_r <= rd_issue;
      rd_ack_r  <= rd_data_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      rd_stream_r       <= i_rd_stream;
      rd_backpressure_r <= rd_backpressure;
      rd_mapped_r       <= rd_mapped;
      rd_index_r        <= rd_index;
    end
    if (rd_data_r) begin
      rd_value_r <= rd_value;
    end
  end

  // The HARQ counters read 0 without HARQ, where they are never mapped.
  logic [HARQ_FRAME_COUNTERS-1:0][STAT_W-1:0] rd_words;

  assign rd_words = {harq_rd_data, frame_rd_data[rd_stream_r]};

  always_comb begin
    rd_value = '0;
    if (rd_backpressure_r) begin
      rd_value = flush_rd_data[rd_stream_r];
    end else if (rd_mapped_r) begin
      for (int k = 0; k < HARQ_FRAME_COUNTERS; k++) begin
        if (rd_index_r == STAT_COUNTER_W'(k)) begin
          rd_value = rd_words[k];
        end
      end
    end
  end

  assign o_rd_ack  = rd_ack_r;
  assign o_rd_data = rd_value_r;

  // WINDOWED MEAN ITERATIONS
  // MEAN = floor(256 x sum / 2^LOG2N) is the sum with eight fraction bits
  // shifted right by LOG2N.
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_window
    if ((s == 0) || (BUILD == BUILD_RX2)) begin : g_kept
      logic                    frame;
      logic                    complete;
      logic [  WIN_LOG2_W-1:0] log2n_r;
      logic [WIN_FRAMES_W-1:0] frames_r;
      logic [   WIN_SUM_W-1:0] sum_r;
      logic [   WIN_SUM_W-1:0] sum_nxt;
      logic [WIN_FRAMES_W-1:0] window_last;
      logic [  WIN_MEAN_W-1:0] mean;
      logic [  WIN_MEAN_W-1:0] mean_r;
      logic [ WIN_COUNT_W-1:0] windows_r;

      // The window length travels with the frame event, so a frame delivered
      // in the cycle of a WIN_CFG write completes its window under the old
      // length before the restart clears the sum.
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          log2n_r <= WIN_LOG2_W'(WIN_LOG2_RESET);
        end else begin
          log2n_r <= i_win_log2n[s];
        end
      end

      assign frame       = frame_valid_r[s] && !((s == HARQ_STREAM) && harq_combined);
      assign sum_nxt     = sum_r + WIN_SUM_W'(out_iterations_r);
      assign window_last = (WIN_FRAMES_W'(1) << log2n_r) - WIN_FRAMES_W'(1);
      assign complete    = frame && (frames_r == window_last);
      assign mean        = WIN_MEAN_W'({sum_nxt, MEAN_FRACTION_W'(0)} >> log2n_r);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          frames_r  <= '0;
          sum_r     <= '0;
          mean_r    <= '0;
          windows_r <= '0;
        end else begin
          if (complete) begin
            mean_r    <= mean;
            windows_r <= windows_r + 1'b1;
          end
          if (i_win_restart || complete) begin
            frames_r <= '0;
            sum_r    <= '0;
          end else if (frame) begin
            frames_r <= frames_r + 1'b1;
            sum_r    <= sum_nxt;
          end
        end
      end

      assign o_win_mean[s]  = mean_r;
      assign o_win_count[s] = windows_r;
      assign o_win_done[s]  = complete;
    end else begin : g_absent
      assign o_win_mean[s]  = '0;
      assign o_win_count[s] = '0;
      assign o_win_done[s]  = 1'b0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (WIN_LOG2_MAX >= (1 << WIN_LOG2_W)) begin : g_window_check
    $error("btn_stat: WIN_LOG2_MAX does not fit WIN_LOG2_W");
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_checks
    a_no_beat_when_closing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) closing[s] |-> !accept[s]);
    a_window_length :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_win_log2n[s]) <= WIN_LOG2_MAX);
    a_first_beat_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !in_frame_r[s] && stall[s] && !closing[s] |=> i_in_valid[s] && $stable(
        i_in_entry[s]
    ));
  end

  a_trx_egress_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (BUILD == BUILD_TRX) && out_done |-> (i_out_status.stream == 1'b0));
  a_rd_ack_has_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_ack |-> i_rd_req);
  a_rd_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_req && !o_rd_ack |=> i_rd_req && $stable(
      {i_rd_stream, i_rd_entry, i_rd_counter}
  ));
  a_no_snapshot_in_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snapshot |-> !rd_data_r && !rd_ack_r);
`endif

endmodule
