// Whole statistics unit with a free environment, for the event capture proof.
module btn_stat_capture_formal
  import btn_pkg::*;
  import btn_stat_tap_pkg::*;
#(
    parameter int BUILD  = BUILD_TRX,
    parameter bit HARQ   = 1'b0,
    parameter int STREAM = 0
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

    // REGISTER BLOCK
    input logic                                      i_snapshot,
    input logic [   NUM_STREAMS-1:0][WIN_LOG2_W-1:0] i_win_log2n,
    input logic                                      i_win_restart,
    input logic                                      i_rd_req,
    input logic                                      i_rd_stream,
    input logic [       ENTRY_W-1:0]                 i_rd_entry,
    input logic [STAT_COUNTER_W-1:0]                 i_rd_counter,

    // WATCHED ENTRY
    input logic [ENTRY_W-1:0] i_watch_entry
);

  localparam bit HARQ_WATCHED = HARQ && (STREAM == HARQ_STREAM);
  localparam int FRAME_COUNTERS = (HARQ_WATCHED ? STAT_FH_COUNTERS : STAT_COUNTERS) - 1;
  localparam int MACRO_WIDTH = 64;  // fakeregfile_64x64 tiles of the frame RAM
  localparam int FRAME_COLUMNS = (FRAME_COUNTERS * STAT_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int WIN_FRAMES_W = WIN_LOG2_MAX + 1;
  localparam int WIN_SUM_W = WIN_LOG2_MAX + ITER_W;
  localparam int MEAN_SHIFT = 8;  // MEAN has eight fraction bits

  typedef logic [STAT_W-1:0] count_t;
  typedef tap_word_t word_t;

  function automatic int frame_index(input int counter);
    return (counter < STAT_BACKPRESSURE) ? counter : counter - 1;
  endfunction

  function automatic word_t add(input word_t left, input word_t right);
    word_t sum;
    for (int k = 0; k < TAP_COUNTERS; k++) begin
      sum[k] = left[k] + right[k];
    end
    return sum;
  endfunction

  // RESET IN THE FIRST CYCLE ONLY
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // WATCHED ENTRY
  logic               watch_stream;
  logic [ENTRY_W-1:0] watch_entry_r;

  assign watch_stream = 1'(STREAM);

  always_ff @(posedge i_clk) begin
    watch_entry_r <= i_watch_entry;
  end

  always_comb begin
    if (started_r) begin
      assume (i_watch_entry == watch_entry_r);
    end
  end

  // DEVICE UNDER PROOF
  logic [NUM_STREAMS-1:0][ WIN_MEAN_W-1:0] win_mean;
  logic [NUM_STREAMS-1:0][WIN_COUNT_W-1:0] win_count;
  logic [NUM_STREAMS-1:0]                  win_done;
  logic                                    rd_ack;
  logic [     STAT_W-1:0]                  rd_data;

  btn_stat #(
      .BUILD(BUILD),
      .HARQ (HARQ)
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
      .i_out_harq(i_out_harq),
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

  assign in_valid = i_in_valid[watch_stream];
  assign in_ready = i_in_ready[watch_stream];
  assign in_last  = i_in_last[watch_stream];
  assign in_entry = i_in_entry[watch_stream];
  assign in_abort = i_in_abort[watch_stream];

  // FRAMES ON THE WATCHED PORT
  // A stall is charged to the frame in progress, or to the frame whose first
  // beat is offered. The frame's stalls are counted when it ends.
  logic                 frame_open_r;
  logic   [ENTRY_W-1:0] frame_entry_r;
  logic                 offer_held_r;
  logic   [ENTRY_W-1:0] offer_entry_r;
  count_t               stalls_r;
  count_t               watched_stalls_r;
  logic                 closing;
  logic                 stall;
  logic                 accept;
  logic                 frame_end;
  logic   [ENTRY_W-1:0] stall_entry;
  logic                 stall_watched;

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

  // EVENTS OF THE WATCHED ENTRY
  logic   delivered;
  logic   encoded;
  word_t  frame_inc;
  count_t flush_inc;

  assign delivered = i_out_valid && i_out_ready && i_out_last
      && (i_out_status.stream == watch_stream) && (i_out_status.entry == watch_entry_r)
      && !((BUILD == BUILD_TRX) && watch_stream);
  assign encoded = (BUILD == BUILD_TRX) && watch_stream && i_cw_done
      && (i_cw_entry == watch_entry_r);
  assign flush_inc = frame_end ? watched_stalls_r : '0;

  always_comb begin
    frame_inc = '0;
    if (delivered) begin
      frame_inc[frame_index(STAT_FRAMES)] = 1;
      frame_inc[frame_index(STAT_PARITY_FAIL)] = count_t'(!i_out_status.parity_ok);
      frame_inc[frame_index(STAT_CORRECTED)] = count_t'(i_out_status.flips);
      frame_inc[frame_index(STAT_GOV_CUT)] = count_t'(i_out_status.gov_cut);
      for (int iter = 1; iter <= MAX_ITER; iter++) begin
        frame_inc[frame_index(STAT_ITER_BASE+iter-1)] =
            count_t'(32'(i_out_status.iterations) == iter);
      end
      if (HARQ_WATCHED) begin
        frame_inc[frame_index(STAT_COMBINED)] = count_t'(i_out_harq.combined);
        frame_inc[frame_index(STAT_COMBINED_FAIL)] =
            count_t'(i_out_harq.combined && !i_out_status.parity_ok);
        frame_inc[frame_index(STAT_MISS)] = count_t'(i_out_harq.miss);
      end
    end
    if (encoded) begin
      frame_inc[frame_index(STAT_FRAMES)] = 1;
    end
  end

  // INTERVAL COUNTS
  // An event in the cycle of a snapshot belongs to the interval it ends.
  word_t  frame_current_r;
  word_t  frame_completed_r;
  count_t flush_current_r;
  count_t flush_completed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_current_r   <= '0;
      frame_completed_r <= '0;
      flush_current_r   <= '0;
      flush_completed_r <= '0;
    end else if (i_snapshot) begin
      frame_current_r   <= '0;
      frame_completed_r <= add(frame_current_r, frame_inc);
      flush_current_r   <= '0;
      flush_completed_r <= flush_current_r + flush_inc;
    end else begin
      frame_current_r <= add(frame_current_r, frame_inc);
      flush_current_r <= flush_current_r + flush_inc;
    end
  end

  // REGISTER BLOCK RECORD
  logic                                      snapshot_r;
  logic                                      rd_wait_r;
  logic                                      rd_stream_r;
  logic [       ENTRY_W-1:0]                 rd_entry_r;
  logic [STAT_COUNTER_W-1:0]                 rd_counter_r;
  logic                                      reset_done_r;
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
    // WIN_CFG holds its reset value in reset, as the unit's own copy does
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        assume (32'(i_win_log2n[s]) == WIN_LOG2_RESET);
      end
    end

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

      // WIN_CFG rejects a length over 2^12, and a new length comes with the restart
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

  // UPDATE UNITS OF THE WATCHED STREAM
  // The helper invariants follow the watched entry through both update units,
  // so they name the units' pipeline registers and RAM words. A tap bound into
  // every unit packs its registers, with the backpressure count as counter 0.
  bind btn_stat_rmw btn_stat_tap #(
      .COUNTERS(COUNTERS),
      .INC_W(INC_W)
  ) u_tap (.o_unit());

  localparam int FRAMES = 0;
  localparam int BACKPRESSURE = 1;
  localparam int UNITS = 2;

  logic                                 live;
  logic                                 event_bank;
  tap_unit_t [UNITS-1:0]                unit;
  word_t     [UNITS-1:0][TAP_BANKS-1:0] stored;

  assign live = u_stat.g_stream[0].u_frames.i_live;
  assign event_bank = u_stat.g_stream[0].u_frames.i_bank;
  assign unit[FRAMES] = u_stat.g_stream[STREAM].u_frames.u_tap.o_unit;
  assign unit[BACKPRESSURE] = u_stat.g_stream[STREAM].u_backpressure.u_tap.o_unit;

  for (genvar b = 0; b < TAP_BANKS; b++) begin : g_bank
    logic [FRAME_COLUMNS*MACRO_WIDTH-1:0] frame_word;

    for (genvar c = 0; c < FRAME_COLUMNS; c++) begin : g_column
      assign frame_word[c*MACRO_WIDTH+:MACRO_WIDTH] = u_stat.g_stream[STREAM].u_frames.g_bank[b]
          .u_ram.g_macro.g_row[0].g_col[c].g_64x64.u_macro.u_model.mem_r[watch_entry_r];
    end

    assign stored[FRAMES][b] = word_t'(frame_word[FRAME_COUNTERS*STAT_W-1:0]);
    assign stored[BACKPRESSURE][b] = word_t'(u_stat.g_stream[STREAM].u_backpressure.g_bank[b]
        .u_ram.g_flops.mem_r[watch_entry_r]);
  end

  // WATCHED STREAM FLOPS
  logic                 unit_in_frame;
  logic   [ENTRY_W-1:0] unit_in_entry;
  count_t               unit_stalls;

  assign unit_in_frame = u_stat.in_frame_r[watch_stream];
  assign unit_in_entry = u_stat.in_entry_r[watch_stream];
  assign unit_stalls   = u_stat.stall_count_r[watch_stream];

  // WATCHED ENTRY IN FLIGHT AND STORED, PER BANK
  word_t [  UNITS-1:0]                current;
  word_t [  UNITS-1:0]                completed;
  logic  [  UNITS-1:0][TAP_BANKS-1:0] watched_b;
  logic  [  UNITS-1:0][TAP_BANKS-1:0] watched_d;
  logic  [  UNITS-1:0][TAP_BANKS-1:0] stale;
  word_t [  UNITS-1:0][TAP_BANKS-1:0] settled;
  word_t [  UNITS-1:0][TAP_BANKS-1:0] expected;
  word_t [  UNITS-1:0][TAP_BANKS-1:0] interval;
  logic  [ENTRY_W-1:0]                pending_entry;

  assign current[FRAMES] = frame_current_r;
  assign current[BACKPRESSURE] = word_t'(flush_current_r);
  assign completed[FRAMES] = frame_completed_r;
  assign completed[BACKPRESSURE] = word_t'(flush_completed_r);

  function automatic logic watched(input tap_stage_t stage, input int bank,
                                   input logic [ENTRY_W-1:0] entry);
    return stage.valid && (stage.bank == 1'(bank)) && (stage.addr == entry);
  endfunction

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      for (int b = 0; b < TAP_BANKS; b++) begin
        watched_b[u][b] = watched(unit[u].b, b, watch_entry_r);
        watched_d[u][b] = watched(unit[u].d, b, watch_entry_r);
        stale[u][b] = unit[u].stale[b][watch_entry_r];
        settled[u][b] = stale[u][b] ? '0 : stored[u][b];
        if (watched(unit[u].c, b, watch_entry_r)) begin
          settled[u][b] = unit[u].c.word;
        end
        expected[u][b] = settled[u][b];
        if (watched_b[u][b]) begin
          expected[u][b] = add(expected[u][b], unit[u].b.word);
        end
        if (watched(unit[u].a, b, watch_entry_r)) begin
          expected[u][b] = add(expected[u][b], unit[u].a.word);
        end
        interval[u][b] = (live == 1'(b)) ? current[u] : completed[u];
      end
    end
    pending_entry = frame_open_r ? frame_entry_r : offer_entry_r;
  end

  // WINDOWED MEAN
  // The window of the watched stream is followed from its frame deliveries on
  // the egress port. In btn_fh a combined frame of stream 0 stays out of it.
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_window
    if ((s == 0) || (BUILD == BUILD_RX2)) begin : g_kept
      logic                      frame;
      logic   [      ITER_W-1:0] iterations_r;
      logic   [WIN_FRAMES_W-1:0] frames_r;
      count_t                    sum_r;
      logic   [WIN_FRAMES_W-1:0] frames_nxt;
      count_t                    sum_nxt;
      logic                      complete;
      logic                      complete_r;
      count_t                    mean;
      count_t                    mean_r;
      count_t                    mean_d_r;
      logic   [ WIN_COUNT_W-1:0] windows_r;
      logic   [ WIN_COUNT_W-1:0] windows_d_r;
      logic                      unit_frame;
      logic   [WIN_FRAMES_W-1:0] unit_frames;
      logic   [   WIN_SUM_W-1:0] unit_sum;
      logic   [  WIN_LOG2_W-1:0] unit_log2n;
      logic   [      ITER_W-1:0] unit_iterations;

      assign frame = i_out_valid && i_out_ready && i_out_last && (i_out_status.stream == 1'(s))
          && !(HARQ && (s == HARQ_STREAM) && i_out_harq.combined);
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

      assign unit_frame  = u_stat.g_window[s].g_kept.frame;
      assign unit_frames = u_stat.g_window[s].g_kept.frames_r;
      assign unit_sum    = u_stat.g_window[s].g_kept.sum_r;
      assign unit_log2n  = u_stat.g_window[s].g_kept.log2n_r;
      assign unit_iterations = u_stat.out_iterations_r;

      always_comb begin
        if (i_rst_n && (s == STREAM)) begin
          // the mean, the window count and the completion pulse
          assert (win_done[s] == complete_r);
          assert (count_t'(win_mean[s]) == mean_d_r);
          assert (win_count[s] == windows_d_r);

          // helper invariants of the sum and frame count
          assert (unit_log2n == win_log2n_r[s]);
          assert (unit_iterations == iterations_r);
          assert (windows_r == windows_d_r + WIN_COUNT_W'(complete_r));
          if (complete_r) begin
            assert (unit_frame);
            assert (32'(unit_frames) + 1 == (32'd1 << unit_log2n));
            assert (mean_r == ((count_t'(unit_sum) + count_t'(unit_iterations)) << MEAN_SHIFT)
                >> unit_log2n);
          end else begin
            assert (mean_r == mean_d_r);
          end
          if (reset_done_r) begin
            assert (32'(win_log2n_r[s]) <= WIN_LOG2_MAX);
          end else begin
            assert (frames_r == '0);
            assert (unit_frames == '0);
          end
          assert (32'(frames_r) < (32'd1 << win_log2n_r[s]));
          assert (32'(unit_frames) < (32'd1 << win_log2n_r[s]));
          assert (sum_r <= (32'(frames_r) << ITER_W) - 32'(frames_r));
          assert (32'(unit_sum) <= (32'(unit_frames) << ITER_W) - 32'(unit_frames));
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
        if (i_rst_n && (s == STREAM)) begin
          assert (win_done[s] == 1'b0);
          assert (win_mean[s] == '0);
          assert (win_count[s] == '0);
        end
      end
    end
  end

  // READ IN FLIGHT
  logic                        unit_rd_data;
  logic                        unit_rd_stream;
  logic                        unit_rd_backpressure;
  logic                        unit_rd_mapped;
  logic   [STAT_COUNTER_W-1:0] unit_rd_index;
  word_t                       unit_frame_rd_data;
  count_t                      unit_flush_rd_data;

  assign unit_rd_data = u_stat.rd_data_r;
  assign unit_rd_stream = u_stat.rd_stream_r;
  assign unit_rd_backpressure = u_stat.rd_backpressure_r;
  assign unit_rd_mapped = u_stat.rd_mapped_r;
  assign unit_rd_index = u_stat.rd_index_r;
  assign unit_frame_rd_data = word_t'(u_stat.g_stream[STREAM].u_frames.o_rd_data);
  assign unit_flush_rd_data = u_stat.g_stream[STREAM].u_backpressure.o_rd_data;

  // PROPERTIES
  logic   rd_watched;
  logic   rd_mapped;
  count_t rd_expected;

  assign rd_watched = (i_rd_stream == watch_stream) && (i_rd_entry == watch_entry_r);
  assign rd_mapped = (32'(i_rd_counter) < STAT_COUNTERS)
      || (HARQ && (i_rd_stream == 1'(HARQ_STREAM)));

  always_comb begin
    rd_expected = '0;
    if (32'(i_rd_counter) == STAT_BACKPRESSURE) begin
      rd_expected = flush_completed_r;
    end else if (rd_mapped) begin
      rd_expected = frame_completed_r[frame_index(32'(i_rd_counter))];
    end
  end

  always_comb begin
    if (i_rst_n) begin
      // a read of the watched entry returns the count of the last completed interval
      if (rd_ack && rd_watched) begin
        assert (rd_data == rd_expected);
      end

      // a read of an unmapped counter returns 0
      if (rd_ack && !rd_mapped) begin
        assert (rd_data == '0);
      end

      // helper invariants of the read in flight
      assert (!(unit_rd_data && rd_ack));
      if (unit_rd_data || rd_ack) begin
        assert (rd_wait_r);
      end
      if (unit_rd_data) begin
        assert (unit_rd_stream == i_rd_stream);
        assert (unit_rd_backpressure == (32'(i_rd_counter) == STAT_BACKPRESSURE));
        assert (unit_rd_mapped == rd_mapped);
        if (32'(i_rd_counter) < STAT_BACKPRESSURE) begin
          assert (unit_rd_index == i_rd_counter);
        end
        if (32'(i_rd_counter) > STAT_BACKPRESSURE) begin
          assert (unit_rd_index == i_rd_counter - 1'b1);
        end
        if (rd_watched && (32'(i_rd_counter) == STAT_BACKPRESSURE)) begin
          assert (unit_flush_rd_data == flush_completed_r);
        end
        if (rd_watched && (32'(i_rd_counter) != STAT_BACKPRESSURE)) begin
          assert (unit_frame_rd_data == frame_completed_r);
        end
      end

      // helper invariants of the update units, per bank
      if (unit[FRAMES].a.valid || unit[BACKPRESSURE].a.valid) begin
        assert ((event_bank != live) == snapshot_r);
      end
      for (int u = 0; u < UNITS; u++) begin
        for (int b = 0; b < TAP_BANKS; b++) begin
          assert (expected[u][b] == interval[u][b]);
          if (watched_b[u][b]) begin
            assert (unit[u].b_old == settled[u][b]);
          end
          if (watched_d[u][b]) begin
            assert (!stale[u][b]);
            assert (stored[u][b] == unit[u].d.word);
          end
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
      cover (rd_ack && rd_watched && (rd_data != '0) && (32'(i_rd_counter) == STAT_BACKPRESSURE));
      cover (rd_ack && rd_watched && (rd_data != '0) && (32'(i_rd_counter) == STAT_CORRECTED));
      cover (closing && stall);
    end
  end

  // The cover run of RX2 reaches the window of stream 1, and btn_fh its HARQ counters
  if (!HARQ) begin : g_window_cover
    always_comb begin
      if (i_rst_n) begin
        cover (win_done[NUM_STREAMS-1]);
      end
    end
  end

  if (HARQ_WATCHED) begin : g_harq_cover
    always_comb begin
      if (i_rst_n) begin
        cover (rd_ack && rd_watched && (rd_data != '0) && (32'(i_rd_counter) == STAT_COMBINED_FAIL));
        cover (rd_ack && rd_watched && (rd_data != '0) && (32'(i_rd_counter) == STAT_MISS));
        cover (u_stat.g_stream[HARQ_STREAM].u_frames.i_valid
               && !u_stat.g_window[HARQ_STREAM].g_kept.frame);
      end
    end
  end
`endif

endmodule
