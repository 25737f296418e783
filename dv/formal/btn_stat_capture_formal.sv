// Whole statistics unit with a free environment, for the event capture proof.
module btn_stat_capture_formal
  import btn_pkg::*;
#(
    parameter int BUILD = BUILD_TRX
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
    input logic                         i_cw_done,
    input logic           [ENTRY_W-1:0] i_cw_entry,

    // REGISTER BLOCK
    input logic                                   i_snapshot,
    input logic [NUM_STREAMS-1:0][WIN_LOG2_W-1:0] i_win_log2n,
    input logic                                   i_win_restart,
    input logic                                   i_rd_req,
    input logic                                   i_rd_stream,
    input logic [    ENTRY_W-1:0]                 i_rd_entry,
    input logic [STAT_COUNTER_W-1:0]              i_rd_counter,

    // WATCHED WORD
    input logic                      i_watch_stream,
    input logic [       ENTRY_W-1:0] i_watch_entry,
    input logic [STAT_COUNTER_W-1:0] i_watch_counter
);

  localparam int BANKS = 2;
  localparam int FRAME_COUNTERS = STAT_COUNTERS - 1;
  localparam int MACRO_WIDTH = 64;
  localparam int FRAME_COLUMNS = (FRAME_COUNTERS * STAT_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int WIN_FRAMES_W = WIN_LOG2_MAX + 1;
  localparam int WIN_SUM_W = WIN_LOG2_MAX + ITER_W;
  localparam int MEAN_SHIFT = 8;  // MEAN has eight fraction bits
  localparam int ITER_MAX = (1 << ITER_W) - 1;

  typedef logic [STAT_W-1:0] count_t;

  // Pipeline of the unit that holds the watched word, reduced to that word
  typedef struct packed {
    logic                         live;
    logic                         a_valid;
    logic                         a_bank;
    logic [ENTRY_W-1:0]           a_addr;
    count_t                       a_inc;
    logic                         b_valid;
    logic                         b_bank;
    logic [ENTRY_W-1:0]           b_addr;
    count_t                       b_inc;
    count_t                       b_old;
    logic                         c_valid;
    logic                         c_bank;
    logic [ENTRY_W-1:0]           c_addr;
    count_t                       c_word;
    logic                         d_valid;
    logic                         d_bank;
    logic [ENTRY_W-1:0]           d_addr;
    count_t                       d_word;
    logic [BANKS-1:0]             stale;
    logic [BANKS-1:0][STAT_W-1:0] stored;
  } unit_view_t;

  // RESET IN THE FIRST CYCLE ONLY
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // WATCHED WORD
  logic                      watch_stream_r;
  logic [       ENTRY_W-1:0] watch_entry_r;
  logic [STAT_COUNTER_W-1:0] watch_counter_r;
  logic                      watch_backpressure;
  int                        watch_frame_index;

  always_ff @(posedge i_clk) begin
    watch_stream_r  <= i_watch_stream;
    watch_entry_r   <= i_watch_entry;
    watch_counter_r <= i_watch_counter;
  end

  always_comb begin
    assume (32'(i_watch_counter) < STAT_COUNTERS);
    if (started_r) begin
      assume (i_watch_stream == watch_stream_r);
      assume (i_watch_entry == watch_entry_r);
      assume (i_watch_counter == watch_counter_r);
    end
  end

  assign watch_backpressure = (32'(watch_counter_r) == STAT_BACKPRESSURE);
  assign watch_frame_index = (32'(watch_counter_r) < STAT_BACKPRESSURE) ? 32'(watch_counter_r)
                                                                          : 32'(watch_counter_r) - 1;

  // DEVICE UNDER PROOF
  logic [NUM_STREAMS-1:0][ WIN_MEAN_W-1:0] win_mean;
  logic [NUM_STREAMS-1:0][WIN_COUNT_W-1:0] win_count;
  logic [NUM_STREAMS-1:0]                  win_done;
  logic                                    rd_ack;
  logic [     STAT_W-1:0]                  rd_data;

  btn_stat #(
      .BUILD(BUILD)
  ) u_stat (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(i_in_valid),
      .i_in_ready(i_in_ready),
      .i_in_last(i_in_last),
      .i_in_entry(i_in_entry),
      .i_in_abort(i_in_abort),
      .i_out_valid(i_out_valid),
      .i_out_ready(i_out_ready),
      .i_out_last(i_out_last),
      .i_out_status(i_out_status),
      .i_cw_done(i_cw_done),
      .i_cw_entry(i_cw_entry),
      .i_snapshot(i_snapshot),
      .i_win_log2n(i_win_log2n),
      .i_win_restart(i_win_restart),
      .o_win_mean(win_mean),
      .o_win_count(win_count),
      .o_win_done(win_done),
      .i_rd_req(i_rd_req),
      .i_rd_stream(i_rd_stream),
      .i_rd_entry(i_rd_entry),
      .i_rd_counter(i_rd_counter),
      .o_rd_ack(rd_ack),
      .o_rd_data(rd_data)
  );

  // WATCHED INPUT PORT
  logic               in_valid;
  logic               in_ready;
  logic               in_last;
  logic [ENTRY_W-1:0] in_entry;
  logic               in_abort;

  assign in_valid = i_in_valid[watch_stream_r];
  assign in_ready = i_in_ready[watch_stream_r];
  assign in_last  = i_in_last[watch_stream_r];
  assign in_entry = i_in_entry[watch_stream_r];
  assign in_abort = i_in_abort[watch_stream_r];

  // FRAMES ON THE WATCHED PORT
  // A stall is charged to the frame in progress, or to the frame whose first
  // beat is offered. The frame's stalls are counted when it ends.
  logic               frame_open_r;
  logic [ENTRY_W-1:0] frame_entry_r;
  logic               offer_held_r;
  logic [ENTRY_W-1:0] offer_entry_r;
  count_t             stalls_r;
  count_t             watched_stalls_r;
  logic               closing;
  logic               stall;
  logic               accept;
  logic               frame_end;
  logic [ENTRY_W-1:0] stall_entry;
  logic               stall_watched;

  assign closing       = in_abort && frame_open_r;
  assign stall         = in_valid && !in_ready;
  assign accept        = in_valid && in_ready;
  assign frame_end     = closing || (accept && in_last);
  assign stall_entry   = (frame_open_r && !closing) ? frame_entry_r : in_entry;
  assign stall_watched = stall && (stall_entry == watch_entry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_open_r     <= 1'b0;
      offer_held_r     <= 1'b0;
      stalls_r         <= '0;
      watched_stalls_r <= '0;
    end else begin
      offer_held_r <= stall && (!frame_open_r || closing);
      if (closing) begin
        frame_open_r <= 1'b0;
      end else if (accept) begin
        frame_open_r <= !in_last;
      end
      if (frame_end) begin
        stalls_r         <= count_t'(stall);
        watched_stalls_r <= count_t'(stall_watched);
      end else begin
        stalls_r         <= stalls_r + count_t'(stall);
        watched_stalls_r <= watched_stalls_r + count_t'(stall_watched);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && !frame_open_r) begin
      frame_entry_r <= in_entry;
    end
    offer_entry_r <= in_entry;
  end

  // EVENTS OF THE WATCHED WORD
  logic   delivered;
  logic   encoded;
  count_t delivered_inc;
  count_t event_inc;

  assign delivered = i_out_valid && i_out_ready && i_out_last
      && (i_out_status.stream == watch_stream_r) && (i_out_status.entry == watch_entry_r)
      && !((BUILD == BUILD_TRX) && watch_stream_r);
  assign encoded = (BUILD == BUILD_TRX) && watch_stream_r && i_cw_done
      && (i_cw_entry == watch_entry_r);

  always_comb begin
    case (32'(watch_counter_r))
      STAT_FRAMES:      delivered_inc = 1;
      STAT_PARITY_FAIL: delivered_inc = count_t'(!i_out_status.parity_ok);
      STAT_CORRECTED:   delivered_inc = count_t'(i_out_status.flips);
      STAT_GOV_CUT:     delivered_inc = count_t'(i_out_status.gov_cut);
      default: begin
        delivered_inc = count_t'(32'(i_out_status.iterations) + STAT_ITER_BASE - 1
                                 == 32'(watch_counter_r));
      end
    endcase

    event_inc = '0;
    if (watch_backpressure) begin
      if (frame_end) begin
        event_inc = watched_stalls_r;
      end
    end else if (delivered) begin
      event_inc = delivered_inc;
    end else if (encoded && (32'(watch_counter_r) == STAT_FRAMES)) begin
      event_inc = 1;
    end
  end

  // INTERVAL COUNTS
  // An event in the cycle of a snapshot belongs to the interval it ends.
  count_t current_r;
  count_t completed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r   <= '0;
      completed_r <= '0;
    end else if (i_snapshot) begin
      current_r   <= '0;
      completed_r <= current_r + event_inc;
    end else begin
      current_r <= current_r + event_inc;
    end
  end

  // REGISTER BLOCK RECORD
  logic                      snapshot_r;
  logic                      rd_wait_r;
  logic                      rd_stream_r;
  logic [       ENTRY_W-1:0] rd_entry_r;
  logic [STAT_COUNTER_W-1:0] rd_counter_r;
  logic                      reset_done_r;
  logic [   NUM_STREAMS-1:0][WIN_LOG2_W-1:0] win_log2n_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snapshot_r   <= 1'b0;
      rd_wait_r    <= 1'b0;
      reset_done_r <= 1'b0;
    end else begin
      snapshot_r   <= i_snapshot;
      rd_wait_r    <= i_rd_req && !rd_ack;
      reset_done_r <= 1'b1;
    end
    rd_stream_r  <= i_rd_stream;
    rd_entry_r   <= i_rd_entry;
    rd_counter_r <= i_rd_counter;
    win_log2n_r  <= i_win_log2n;
  end

  // PORT CONTRACT
  always_comb begin
    if (i_rst_n) begin
      // STAT_SNAP is a register write, and two writes are at least two cycles apart
      assume (!(i_snapshot && snapshot_r));

      // a STAT read is an APB transfer of its own, so no STAT_SNAP write meets it
      assume (!(i_snapshot && i_rd_req));

      // the register block holds a STAT read and its address until the acknowledge
      if (rd_wait_r) begin
        assume (i_rd_req);
        assume ({i_rd_stream, i_rd_entry, i_rd_counter} == {rd_stream_r, rd_entry_r, rd_counter_r});
      end

      // the TRX egress carries decoded frames, all of stream 0
      if ((BUILD == BUILD_TRX) && i_out_valid && i_out_ready && i_out_last) begin
        assume (!i_out_status.stream);
      end

      // WIN_CFG rejects a length over 2^12, and its write restarts the windows a cycle later
      for (int s = 0; s < NUM_STREAMS; s++) begin
        assume (32'(i_win_log2n[s]) <= WIN_LOG2_MAX);
      end
      if (reset_done_r && (i_win_log2n != win_log2n_r)) begin
        assume (i_win_restart);
      end

      // the ingress holds TREADY low in the cycle in which an abort closes its frame
      if (closing) begin
        assume (!in_ready);
      end

      // AXI stream: a stalled first beat stays offered with its TUSER
      if (offer_held_r) begin
        assume (in_valid);
        assume (in_entry == offer_entry_r);
      end
    end
  end

  // WATCHED UNIT
  // The helper invariants follow the watched word through the update unit,
  // so they name the unit's pipeline registers and RAM words.
  unit_view_t [NUM_STREAMS-1:0] frame_view;
  unit_view_t [NUM_STREAMS-1:0] flush_view;
  unit_view_t                   view;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_view
    logic [BANKS-1:0][FRAME_COLUMNS*MACRO_WIDTH-1:0] frame_word;
    logic [BANKS-1:0][FRAME_COUNTERS-1:0][STAT_W-1:0] frame_counts;

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar c = 0; c < FRAME_COLUMNS; c++) begin : g_column
        assign frame_word[b][c*MACRO_WIDTH+:MACRO_WIDTH] = u_stat.g_stream[s].u_frames.g_bank[b]
            .u_ram.g_macro.g_row[0].g_col[c].g_64x64.u_macro.u_model.mem_r[watch_entry_r];
      end
      assign frame_counts[b] = frame_word[b][FRAME_COUNTERS*STAT_W-1:0];
      assign frame_view[s].stale[b] = u_stat.g_stream[s].u_frames.stale_r[b][watch_entry_r];
      assign frame_view[s].stored[b] = frame_counts[b][watch_frame_index];
      assign flush_view[s].stale[b] = u_stat.g_stream[s].u_backpressure.stale_r[b][watch_entry_r];
      assign flush_view[s].stored[b] =
          u_stat.g_stream[s].u_backpressure.g_bank[b].u_ram.g_flops.mem_r[watch_entry_r];
    end

    assign frame_view[s].live    = u_stat.g_stream[s].u_frames.i_live;
    assign frame_view[s].a_valid = u_stat.g_stream[s].u_frames.i_valid;
    assign frame_view[s].a_bank  = u_stat.g_stream[s].u_frames.i_bank;
    assign frame_view[s].a_addr  = u_stat.g_stream[s].u_frames.i_addr;
    assign frame_view[s].a_inc   = count_t'(u_stat.g_stream[s].u_frames.i_inc[watch_frame_index]);
    assign frame_view[s].b_valid = u_stat.g_stream[s].u_frames.b_valid_r;
    assign frame_view[s].b_bank  = u_stat.g_stream[s].u_frames.b_bank_r;
    assign frame_view[s].b_addr  = u_stat.g_stream[s].u_frames.b_addr_r;
    assign frame_view[s].b_inc   = count_t'(u_stat.g_stream[s].u_frames.b_inc_r[watch_frame_index]);
    assign frame_view[s].b_old   = u_stat.g_stream[s].u_frames.b_old[watch_frame_index];
    assign frame_view[s].c_valid = u_stat.g_stream[s].u_frames.c_valid_r;
    assign frame_view[s].c_bank  = u_stat.g_stream[s].u_frames.c_bank_r;
    assign frame_view[s].c_addr  = u_stat.g_stream[s].u_frames.c_addr_r;
    assign frame_view[s].c_word  = u_stat.g_stream[s].u_frames.c_word_r[watch_frame_index];
    assign frame_view[s].d_valid = u_stat.g_stream[s].u_frames.d_valid_r;
    assign frame_view[s].d_bank  = u_stat.g_stream[s].u_frames.d_bank_r;
    assign frame_view[s].d_addr  = u_stat.g_stream[s].u_frames.d_addr_r;
    assign frame_view[s].d_word  = u_stat.g_stream[s].u_frames.d_word_r[watch_frame_index];

    assign flush_view[s].live    = u_stat.g_stream[s].u_backpressure.i_live;
    assign flush_view[s].a_valid = u_stat.g_stream[s].u_backpressure.i_valid;
    assign flush_view[s].a_bank  = u_stat.g_stream[s].u_backpressure.i_bank;
    assign flush_view[s].a_addr  = u_stat.g_stream[s].u_backpressure.i_addr;
    assign flush_view[s].a_inc   = u_stat.g_stream[s].u_backpressure.i_inc[0];
    assign flush_view[s].b_valid = u_stat.g_stream[s].u_backpressure.b_valid_r;
    assign flush_view[s].b_bank  = u_stat.g_stream[s].u_backpressure.b_bank_r;
    assign flush_view[s].b_addr  = u_stat.g_stream[s].u_backpressure.b_addr_r;
    assign flush_view[s].b_inc   = u_stat.g_stream[s].u_backpressure.b_inc_r[0];
    assign flush_view[s].b_old   = u_stat.g_stream[s].u_backpressure.b_old[0];
    assign flush_view[s].c_valid = u_stat.g_stream[s].u_backpressure.c_valid_r;
    assign flush_view[s].c_bank  = u_stat.g_stream[s].u_backpressure.c_bank_r;
    assign flush_view[s].c_addr  = u_stat.g_stream[s].u_backpressure.c_addr_r;
    assign flush_view[s].c_word  = u_stat.g_stream[s].u_backpressure.c_word_r[0];
    assign flush_view[s].d_valid = u_stat.g_stream[s].u_backpressure.d_valid_r;
    assign flush_view[s].d_bank  = u_stat.g_stream[s].u_backpressure.d_bank_r;
    assign flush_view[s].d_addr  = u_stat.g_stream[s].u_backpressure.d_addr_r;
    assign flush_view[s].d_word  = u_stat.g_stream[s].u_backpressure.d_word_r[0];
  end

  assign view = watch_backpressure ? flush_view[watch_stream_r] : frame_view[watch_stream_r];

  // WATCHED STREAM FLOPS
  logic               unit_in_frame;
  logic [ENTRY_W-1:0] unit_in_entry;
  count_t             unit_stalls;

  assign unit_in_frame = u_stat.in_frame_r[watch_stream_r];
  assign unit_in_entry = u_stat.in_entry_r[watch_stream_r];
  assign unit_stalls   = u_stat.stall_count_r[watch_stream_r];

  // WORD IN FLIGHT AND STORED, PER BANK
  logic   [BANKS-1:0] pend_a;
  logic   [BANKS-1:0] pend_b;
  logic   [BANKS-1:0] pend_c;
  logic   [BANKS-1:0] pend_d;
  count_t [BANKS-1:0] value;
  count_t [BANKS-1:0] settled;
  count_t [BANKS-1:0] expected;
  count_t [BANKS-1:0] interval;
  logic   [ENTRY_W-1:0] pending_entry;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      pend_a[b] = view.a_valid && (view.a_bank == 1'(b)) && (view.a_addr == watch_entry_r);
      pend_b[b] = view.b_valid && (view.b_bank == 1'(b)) && (view.b_addr == watch_entry_r);
      pend_c[b] = view.c_valid && (view.c_bank == 1'(b)) && (view.c_addr == watch_entry_r);
      pend_d[b] = view.d_valid && (view.d_bank == 1'(b)) && (view.d_addr == watch_entry_r);
      value[b] = view.stale[b] ? '0 : view.stored[b];
      settled[b] = pend_c[b] ? view.c_word : value[b];
      expected[b] = settled[b] + (pend_b[b] ? view.b_inc : '0) + (pend_a[b] ? view.a_inc : '0);
      interval[b] = (view.live == 1'(b)) ? current_r : completed_r;
    end
    pending_entry = frame_open_r ? frame_entry_r : offer_entry_r;
  end

  // WINDOWED MEAN
  // Each window of a stream with an egress is followed from its frame
  // deliveries on the egress port.
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_window
    if ((s == 0) || (BUILD == BUILD_RX2)) begin : g_kept
      logic                    frame;
      logic [   ITER_W-1:0]    iterations_r;
      logic [WIN_FRAMES_W-1:0] frames_r;
      count_t                  sum_r;
      logic [WIN_FRAMES_W-1:0] frames_nxt;
      count_t                  sum_nxt;
      logic                    complete;
      logic                    complete_r;
      count_t                  mean;
      count_t                  mean_r;
      count_t                  mean_d_r;
      logic [ WIN_COUNT_W-1:0] windows_r;
      logic [ WIN_COUNT_W-1:0] windows_d_r;
      logic                    unit_frame;
      logic [WIN_FRAMES_W-1:0] unit_frames;
      logic [   WIN_SUM_W-1:0] unit_sum;

      assign frame = i_out_valid && i_out_ready && i_out_last && (i_out_status.stream == 1'(s));
      assign frames_nxt = (i_win_restart ? '0 : frames_r) + 1'b1;
      assign sum_nxt = (i_win_restart ? '0 : sum_r) + count_t'(i_out_status.iterations);
      assign complete = frame && (32'(frames_nxt) == (32'd1 << i_win_log2n[s]));
      assign mean = (sum_nxt << MEAN_SHIFT) >> i_win_log2n[s];

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          frames_r    <= '0;
          sum_r       <= '0;
          complete_r  <= 1'b0;
          mean_r      <= '0;
          mean_d_r    <= '0;
          windows_r   <= '0;
          windows_d_r <= '0;
        end else begin
          complete_r  <= complete;
          mean_d_r    <= mean_r;
          windows_d_r <= windows_r;
          if (complete) begin
            frames_r  <= '0;
            sum_r     <= '0;
            mean_r    <= mean;
            windows_r <= windows_r + 1'b1;
          end else if (frame) begin
            frames_r <= frames_nxt;
            sum_r    <= sum_nxt;
          end else if (i_win_restart) begin
            frames_r <= '0;
            sum_r    <= '0;
          end
        end
        iterations_r <= i_out_status.iterations;
      end

      assign unit_frame  = u_stat.g_stream[s].u_frames.i_valid;
      assign unit_frames = u_stat.g_window[s].g_kept.frames_r;
      assign unit_sum    = u_stat.g_window[s].g_kept.sum_r;

      always_comb begin
        if (i_rst_n) begin
          // the mean, the window count and the completion pulse
          assert (win_done[s] == complete_r);
          assert (count_t'(win_mean[s]) == mean_d_r);
          assert (win_count[s] == windows_d_r);

          // helper invariants of the sum and frame count
          assert (32'(frames_r) < (32'd1 << win_log2n_r[s]));
          assert (32'(unit_frames) < (32'd1 << win_log2n_r[s]));
          assert (sum_r <= 32'(frames_r) * ITER_MAX);
          if (!unit_frame) begin
            assert (frames_r == unit_frames);
            assert (sum_r == count_t'(unit_sum));
          end else if (!win_done[s]) begin
            assert (frames_r == unit_frames + 1'b1);
            assert (sum_r == count_t'(unit_sum) + count_t'(iterations_r));
          end else begin
            assert (frames_r == '0);
            assert (sum_r == '0);
          end
        end
      end
    end else begin : g_absent
      always_comb begin
        if (i_rst_n) begin
          assert (win_done[s] == 1'b0);
          assert (win_mean[s] == '0);
          assert (win_count[s] == '0);
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (i_rst_n) begin
      // a read of the watched word returns the count of the last completed interval
      if (rd_ack && (i_rd_stream == watch_stream_r) && (i_rd_entry == watch_entry_r)
          && (i_rd_counter == watch_counter_r)) begin
        assert (rd_data == completed_r);
      end

      // a read of an unmapped counter returns 0
      if (rd_ack && (32'(i_rd_counter) >= STAT_COUNTERS)) begin
        assert (rd_data == '0);
      end

      // helper invariants of the update unit, per bank
      for (int b = 0; b < BANKS; b++) begin
        assert (expected[b] == interval[b]);
        if (pend_b[b]) begin
          assert (view.b_old == settled[b]);
        end
        if (pend_d[b]) begin
          assert (!view.stale[b]);
          assert (view.stored[b] == view.d_word);
        end
      end

      // helper invariants of the backpressure flops
      assert (unit_in_frame == frame_open_r);
      if (frame_open_r) begin
        assert (unit_in_entry == frame_entry_r);
      end
      assert (unit_stalls == stalls_r);
      assert (watched_stalls_r == ((pending_entry == watch_entry_r) ? stalls_r : '0));
      if (!frame_open_r && (stalls_r != '0)) begin
        assert (offer_held_r);
      end
    end
  end

  // REACHABILITY
`ifdef FORMAL_COVER
  always_comb begin
    if (i_rst_n) begin
      cover (rd_ack && (rd_data != '0) && (i_rd_counter == watch_counter_r) && watch_backpressure);
      cover (rd_ack && (rd_data != '0) && (i_rd_counter == watch_counter_r) && !watch_backpressure);
      cover (win_done[0]);
    end
  end
`endif

endmodule
