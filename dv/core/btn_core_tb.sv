class limit_trace;
  typedef struct {
    int cycle;
    int stream;
    int value;
  } change_t;

  change_t changes[$];

  function void record(int cycle, int stream, int value);
    changes.push_back('{cycle, stream, value});
  endfunction

  // Values in force on one stream from cycle first to cycle last, in time order
  function void window(int stream, int first, int last, ref int values[$]);
    int current;
    values.delete();
    current = -1;
    foreach (changes[i]) begin
      if (changes[i].stream != stream) continue;
      if (changes[i].cycle <= first) begin
        current = changes[i].value;
      end else if (changes[i].cycle <= last) begin
        if (current >= 0) values.push_back(current);
        current = changes[i].value;
      end
    end
    if (current >= 0) values.push_back(current);
  endfunction

  static function int cap(int max_iter, int limit);
    int floor_limit;
    floor_limit = (limit < 2) ? 2 : limit;
    return (max_iter < floor_limit) ? max_iter : floor_limit;
  endfunction

  // A stop after iteration n is legal when some time-ordered choice of
  // limits, one per iteration boundary, continues at every boundary before n
  // and stops at n. The earliest usable limit is taken at each boundary,
  // which keeps every later choice open.
  static function bit legal_stop(int n, int max_iter, bit early_term, bit clean[$], int values[$]);
    int position;
    if (n < 1 || n > clean.size() || values.size() == 0) return 0;
    position = 0;
    for (int j = 1; j < n; j++) begin
      if (early_term && clean[j-1]) return 0;
      while (position < values.size() && cap(max_iter, values[position]) <= j) position++;
      if (position == values.size()) return 0;
    end
    if (early_term && clean[n-1]) return 1;
    for (int k = position; k < values.size(); k++) begin
      if (cap(max_iter, values[k]) <= n) return 1;
    end
    return 0;
  endfunction
endclass

module btn_core_tb
  import btn_pkg::*;
#(
    parameter int Z = 16,
    parameter int SLOTS = 4
);
  localparam int LLR_BEAT_W = COLS_PER_BEAT * Z * LLR_W;
  localparam int BIT_BEAT_W = COLS_PER_BEAT * Z;
  localparam int ROW_W = $bits(row_t);
  localparam int NUM_TAGS = 1 << TAG_W;
  localparam int WATCHDOG = 4000;
  localparam int MAX_REPORTS = 20;
  localparam int BOUNDARY_SLACK = 12;  // cycles after 4 x M x j in which boundary j may sample

  // The core's wait bounds assume that a done core is started within the
  // beats of the other cores. Unload delays here reach 30 cycles, which is
  // the share of eleven cores.
  localparam int BENCH_CORES = 11;
  localparam int TURN_SPACING = 17;  // first P0s of the queue set, one slot phase apart
  localparam int QUEUE_HOLD = 12;  // unload delay of the queue set

  // FRAME STATES
  localparam int PENDING = 0;
  localparam int LOADED = 1;
  localparam int FINISHED = 2;

  // DUT SIGNALS
  logic                                         i_clk;
  logic                                         i_rst_n;
  logic                                         i_load_valid;
  logic         [              1:0]             i_load_beat;
  logic         [   LLR_BEAT_W-1:0]             i_load_llr;
  row_t         [ROWS_PER_BEAT-1:0]             i_load_rows;
  core_frame_t                                  i_load_frame;
  logic                                         o_stage_free;
  logic         [        SLOTS-1:0]             o_slot_free;
  logic                                         o_idle;
  logic                                         o_slot_release;
  logic                                         o_slot_release_stream;
  logic         [       STOP_W-1:0]             o_next_stop;
  logic         [  NUM_STREAMS-1:0][ITER_W-1:0] i_limit;
  logic                                         o_done;
  logic                                         i_unload_start;
  logic                                         o_unload_valid;
  logic         [              1:0]             o_unload_beat;
  logic         [   BIT_BEAT_W-1:0]             o_unload_data;
  core_status_t                                 o_unload_status;

  btn_core #(
      .Z        (Z),
      .SLOTS    (SLOTS),
      .NUM_CORES(BENCH_CORES)
  ) dut (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_load_valid         (i_load_valid),
      .i_load_beat          (i_load_beat),
      .i_load_llr           (i_load_llr),
      .i_load_rows          (i_load_rows),
      .i_load_frame         (i_load_frame),
      .o_stage_free         (o_stage_free),
      .o_slot_free          (o_slot_free),
      .o_idle               (o_idle),
      .o_slot_release       (o_slot_release),
      .o_slot_release_stream(o_slot_release_stream),
      .o_next_stop          (o_next_stop),
      .i_limit              (i_limit),
      .o_done               (o_done),
      .i_unload_start       (i_unload_start),
      .o_unload_valid       (o_unload_valid),
      .o_unload_beat        (o_unload_beat),
      .o_unload_data        (o_unload_data),
      .o_unload_status      (o_unload_status)
  );

  // SET KNOBS
  string set_name;
  int num_frames;
  int unload_delay_max;
  int load_gap_max;
  int limit_mode;
  bit junk_order;
  int reset_count;

  // FRAME STORE
  int frame_code[];
  core_frame_t frame_cfg[];
  int frame_out_bits[];
  int frame_hist_len[];
  logic [LLR_BEAT_W-1:0] frame_llr[];  // [frame * LOAD_BEATS + beat]
  row_t frame_row[];  // [frame * MAX_ROWS + row]
  bit hist_clean[];  // [frame * MAX_ITER + iteration - 1]
  int hist_flips[];
  logic [BIT_BEAT_W-1:0] hist_data[];  // [(frame * MAX_ITER + iteration - 1) * UNLOAD_BEATS + beat]

  // FRAME PROGRESS
  int frame_state[];
  int frame_tag[];
  int frame_load_first[];
  int frame_load_last[];
  int frame_enter[];  // cycle the frame moved from the stage into a slot
  int frame_move[];  // cycle its result moved out of the slot
  int frame_start[];
  int frame_exact[];  // completion from entry, -1 until measured
  int frame_lower[];  // lower bound of the completion latency
  bit frame_pass[];
  core_status_t seen_status[];
  logic [BIT_BEAT_W-1:0] seen_data[];  // [frame * UNLOAD_BEATS + beat]

  // BENCH STATE
  int now;
  bit running;
  int errors;
  int reports;
  int frames_loaded;
  int frames_unloaded;
  int idle_cycles;
  int loads_on_free;
  int load_queue[$];
  int load_frame_now;
  int load_beat_now;
  int load_gap;
  int resets_done;
  int reset_hold;
  int reset_gap;
  int unload_wait;
  int limit_dip[NUM_STREAMS];
  int frames_reloaded;
  bit first_after_reset;
  int loads_after_reset;
  int tag_frame[NUM_TAGS];
  limit_trace limits;

  // Stage, slots and result stage as seen from the ports
  int stage_frame;  // -1 when the stage is empty
  int stage_first;
  int stage_freed;
  bit stage_free_seen;
  int slot_frames[$];  // frames in slots, and those released but not yet unloaded
  int releases;
  int starts;
  int finished;
  int last_start;
  bit last_release;
  bit result_valid_last;
  bit result_valid_prev;
  int next_stop_expect;  // -1 when unknown
  bit release_exact[$];
  int release_move[$];
  bit release_stream[$];

  // Queue set: frames placed so that a group stops in consecutive owned cycles
  bit queue_mode;
  int group_base;
  int group_first_p0;
  int group_loaded;
  int group_next[$];
  int group_unloaded[$];
  int groups_checked;

  // Unload tracking
  bit unload_active;
  int unload_start_cycle;
  int unload_next_beat;
  int unload_latency;
  logic [BIT_BEAT_W-1:0] unload_words[UNLOAD_BEATS];
  core_status_t unload_status[UNLOAD_BEATS];
  int status_all_beats;
  int status_last_only;

  // Figures
  int exact_count;
  real exact_ratio_max;
  int exact_worst;
  int exact_worst_bound;
  real lower_ratio_max;
  int distinct_busy_cycles;
  int out_of_order;
  int limit_stops;
  int early_stops;
  int parity_fails;
  int gov_cuts;
  int late_cuts;
  int next_stop_checks;
  int stop_limit_changes;

  // Figures read from inside the core
  int slot_enter[SLOTS];
  int slot_stop[SLOTS];
  bit slot_swapped[SLOTS];
  int turn_count;
  int waited_swaps;
  int turn_min;
  int turn_max;
  int inner_worst;
  int inner_worst_bound;
  real inner_ratio_max;
  int result_wait_max;
  int stage_wait_max;
  int stage_full_since;
  int slot_done_since[SLOTS];

  // CLOCK AND RESET
  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = ~i_clk;
  end

  function automatic void report_error(string text);
    errors++;
    if (reports < MAX_REPORTS) $display("ERROR %0d: %s", now, text);
    reports++;
  endfunction

  function automatic int bound_of(int frame);
    return 4 * int'(frame_cfg[frame].rows) * int'(frame_cfg[frame].max_iter) + 8;
  endfunction

  function automatic logic [LLR_BEAT_W-1:0] random_llr_word();
    logic [LLR_BEAT_W-1:0] word;
    for (int i = 0; i < LLR_BEAT_W; i += 32) word[i+:32] = $urandom;
    return word;
  endfunction

  function automatic row_t random_row();
    logic [ROW_W-1:0] word;
    for (int i = 0; i < ROW_W; i += 8) word[i+:8] = 8'($urandom);
    return row_t'(word);
  endfunction

  // VECTOR FILE
  task automatic read_vectors(input string path);
    int                               fd;
    int                               count;
    string                            keyword;
    int                               index;
    int                               code_id;
    int                               stream;
    int                               rows;
    int                               offset;
    logic  [$bits(layer_order_t)-1:0] order;
    int                               max_iter;
    int                               early_term;
    int                               punct;
    int                               shorten;
    int                               out_bits;
    int                               hist_len;
    int                               iteration;
    int                               clean;
    int                               flips;
    logic  [               ROW_W-1:0] row_word;
    logic  [          LLR_BEAT_W-1:0] llr_word;
    logic  [          BIT_BEAT_W-1:0] data_word;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    count = $fscanf(
        fd,
        "%s %s %d %d %d %d %d %d",
        keyword,
        set_name,
        num_frames,
        unload_delay_max,
        load_gap_max,
        limit_mode,
        junk_order,
        reset_count
    );
    if (count != 8 || keyword != "set") $fatal(1, "%s: bad set line", path);

    frame_code = new[num_frames];
    frame_cfg = new[num_frames];
    frame_out_bits = new[num_frames];
    frame_hist_len = new[num_frames];
    frame_llr = new[num_frames * LOAD_BEATS];
    frame_row = new[num_frames * MAX_ROWS];
    hist_clean = new[num_frames * MAX_ITER];
    hist_flips = new[num_frames * MAX_ITER];
    hist_data = new[num_frames * MAX_ITER * UNLOAD_BEATS];

    for (int f = 0; f < num_frames; f++) begin
      count = $fscanf(
          fd,
          "%s %d %d %d %d %d %h %d %d %d %d %d %d",
          keyword,
          index,
          code_id,
          stream,
          rows,
          offset,
          order,
          max_iter,
          early_term,
          punct,
          shorten,
          out_bits,
          hist_len
      );
      if (count != 13 || keyword != "frame" || index != f) $fatal(1, "%s: bad frame %0d", path, f);
      if (hist_len < 1 || hist_len > MAX_ITER) $fatal(1, "%s: bad history in frame %0d", path, f);
      frame_code[f] = code_id;
      frame_out_bits[f] = out_bits;
      frame_hist_len[f] = hist_len;
      frame_cfg[f] = '0;
      frame_cfg[f].rows = ROWS_W'(rows);
      frame_cfg[f].offset = OFFSET_W'(offset);
      frame_cfg[f].order = order;
      frame_cfg[f].max_iter = ITER_W'(max_iter);
      frame_cfg[f].early_term = early_term[0];
      frame_cfg[f].punct = punct[0];
      frame_cfg[f].shorten = SHORTEN_W'(shorten);
      frame_cfg[f].stream = stream[0];

      // Unused layer entries and rows are don't-care, so fill them at random
      if (junk_order) begin
        for (int layer = rows; layer < MAX_ROWS; layer++) begin
          frame_cfg[f].order[layer] = LAYER_W'($urandom);
        end
      end
      for (int r = 0; r < MAX_ROWS; r++) begin
        if (r < rows) begin
          count = $fscanf(fd, "%s %h", keyword, row_word);
          if (count != 2 || keyword != "row") $fatal(1, "%s: bad row in frame %0d", path, f);
          frame_row[f*MAX_ROWS+r] = row_t'(row_word);
        end else begin
          frame_row[f*MAX_ROWS+r] = random_row();
        end
      end

      count = $fscanf(fd, "%s", keyword);
      if (count != 1 || keyword != "llr") $fatal(1, "%s: bad llr in frame %0d", path, f);
      for (int beat = 0; beat < LOAD_BEATS; beat++) begin
        count = $fscanf(fd, "%h", llr_word);
        if (count != 1) $fatal(1, "%s: bad llr word in frame %0d", path, f);
        frame_llr[f*LOAD_BEATS+beat] = llr_word;
      end
      begin
        logic [LLR_BEAT_W-1:0] junk;
        junk = random_llr_word();
        junk[COLS_PER_WORD*Z*LLR_W-1:0] = '0;
        frame_llr[f*LOAD_BEATS+2] |= junk;
      end

      for (int n = 1; n <= hist_len; n++) begin
        count = $fscanf(fd, "%s %d %d %d", keyword, iteration, clean, flips);
        if (count != 4 || keyword != "iter" || iteration != n) begin
          $fatal(1, "%s: bad history entry %0d in frame %0d", path, n, f);
        end
        hist_clean[f*MAX_ITER+n-1] = clean[0];
        hist_flips[f*MAX_ITER+n-1] = flips;
        for (int beat = 0; beat < UNLOAD_BEATS; beat++) begin
          count = $fscanf(fd, "%h", data_word);
          if (count != 1) $fatal(1, "%s: bad data in frame %0d", path, f);
          hist_data[(f*MAX_ITER+n-1)*UNLOAD_BEATS+beat] = data_word;
        end
      end
    end
    $fclose(fd);
  endtask

  // LOAD DRIVER
  task automatic drive_idle_load();
    logic [95:0] frame_junk;
    i_load_valid = 1'b0;
    i_load_beat  = 2'($urandom);
    i_load_llr   = random_llr_word();
    for (int r = 0; r < ROWS_PER_BEAT; r++) i_load_rows[r] = random_row();
    frame_junk   = {$urandom, $urandom, $urandom};
    i_load_frame = core_frame_t'(frame_junk[$bits(core_frame_t)-1:0]);
  endtask

  function automatic int pick_tag();
    int tag;
    do tag = $urandom_range(NUM_TAGS - 1); while (tag_frame[tag] >= 0);
    return tag;
  endfunction

  task automatic drive_beat(int frame, int beat);
    i_load_valid = 1'b1;
    i_load_beat  = 2'(beat);
    i_load_llr   = frame_llr[frame*LOAD_BEATS+beat];
    for (int r = 0; r < ROWS_PER_BEAT; r++) begin
      if (beat * ROWS_PER_BEAT + r < MAX_ROWS) begin
        i_load_rows[r] = frame_row[frame*MAX_ROWS+beat*ROWS_PER_BEAT+r];
      end else begin
        i_load_rows[r] = random_row();
      end
    end
    if (beat == 0) begin
      i_load_frame = frame_cfg[frame];
      i_load_frame.tag = TAG_W'(frame_tag[frame]);
    end else begin
      logic [95:0] frame_junk;
      frame_junk   = {$urandom, $urandom, $urandom};
      i_load_frame = core_frame_t'(frame_junk[$bits(core_frame_t)-1:0]);
    end
  endtask

  // In the queue set a group of SLOTS frames starts on an idle core, and frame
  // k of the group is loaded so that its first P0 falls TURN_SPACING x k
  // cycles after frame 0's. Frame k runs one iteration less than frame k - 1,
  // so the group stops in consecutive owned cycles.
  function automatic bit queue_ready();
    if (!queue_mode) return 1'b1;
    if (group_loaded == 0) return o_idle && group_next.size() == 0;
    if (group_first_p0 < 0) return 1'b0;
    return now == group_first_p0 + TURN_SPACING * group_loaded - 5;
  endfunction

  // One cycle of the dispatcher. Beat 0 goes to a stage seen free in the same
  // cycle, so it may follow the stage's entry into a slot directly.
  task automatic load_step();
    int frame;
    if (!i_rst_n) begin
      load_frame_now = -1;
      drive_idle_load();
      return;
    end
    if (load_frame_now >= 0) begin
      load_beat_now++;
      drive_beat(load_frame_now, load_beat_now);
      if (load_beat_now == LOAD_BEATS - 1) begin
        load_frame_now = -1;
        load_gap = (load_gap_max > 0) ? $urandom_range(load_gap_max) : 0;
      end
      return;
    end
    if (load_gap > 0 || load_queue.size() == 0) begin
      if (load_gap > 0) load_gap--;
      drive_idle_load();
      return;
    end
    if (!o_stage_free || !queue_ready()) begin
      if (queue_mode && group_loaded > 0 && group_first_p0 >= 0
          && now >= group_first_p0 + TURN_SPACING * group_loaded - 5) begin
        report_error("queue set: stage not free at the planned load");
      end
      drive_idle_load();
      return;
    end

    frame = load_queue.pop_front();
    frame_tag[frame] = pick_tag();
    tag_frame[frame_tag[frame]] = frame;
    frame_load_first[frame] = now;
    frame_load_last[frame] = now + LOAD_BEATS - 1;
    frame_state[frame] = LOADED;
    frames_loaded++;
    load_frame_now = frame;
    load_beat_now  = 0;
    if (queue_mode) begin
      group_next.push_back(frame);
      group_loaded = (group_loaded + 1) % SLOTS;
      if (group_loaded == 1) group_first_p0 = -1;
    end
    drive_beat(frame, 0);
  endtask

  // UNLOAD DRIVER
  task automatic unload_step();
    i_unload_start = 1'b0;
    if (!i_rst_n || !o_done) begin
      unload_wait = -1;
      return;
    end
    if (unload_wait < 0) begin
      if (queue_mode) unload_wait = unload_delay_max;
      else unload_wait = (unload_delay_max > 0) ? $urandom_range(unload_delay_max) : 0;
    end
    if (unload_wait == 0) begin
      i_unload_start = 1'b1;
      unload_wait = -1;
    end else begin
      unload_wait--;
    end
  endtask

  // LIMIT DRIVER
  task automatic set_limit(int stream, int value);
    i_limit[stream] = ITER_W'(value);
    limits.record(now, stream, value);
  endtask

  function automatic int random_limit();
    int pick;
    pick = $urandom_range(10);
    return (pick == 10) ? 15 : pick;
  endfunction

  task automatic limit_step();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      case (limit_mode)
        1: if ($urandom_range(40) == 0) set_limit(s, random_limit());
        2: begin
          if (limit_dip[s] > 0) begin
            limit_dip[s]--;
            if (limit_dip[s] == 0) set_limit(s, MAX_ITER);
          end else if ($urandom_range(150) == 0) begin
            limit_dip[s] = $urandom_range(20, 300);
            set_limit(s, $urandom_range(3));
          end
        end
        default: ;
      endcase
    end

    // The new value is sampled by the iteration boundary in this P4 cycle.
    if (limit_mode == 3 && i_rst_n && dut.p4_valid_r && dut.p4_last_r && $urandom_range(
            1
        ) == 1) begin
      set_limit(int'(dut.frame_r[dut.p4_slot_r].stream), $urandom_range(1, MAX_ITER));
      stop_limit_changes++;
    end
  endtask

  // RESET DRIVER
  // Resets under traffic wait for a frame in the core, and the dispatcher
  // may load in the first cycle after every reset.
  task automatic reset_step();
    if (reset_hold > 0) begin
      reset_hold--;
      i_rst_n = (reset_hold == 0);
      if (reset_hold == 0) reset_gap = $urandom_range(100, 900);
      return;
    end
    if (resets_done >= reset_count || frames_unloaded == num_frames) return;
    if (reset_gap > 0) reset_gap--;
    if (reset_gap == 0 && frames_loaded != frames_unloaded) begin
      reset_hold = $urandom_range(1, 4);
      i_rst_n = 1'b0;
      resets_done++;
    end
  endtask

  always @(negedge i_clk) begin
    if (running) begin
      reset_step();
      load_step();
      unload_step();
      limit_step();
    end
  end

  // FRAME CHECK
  function automatic logic [BIT_BEAT_W-1:0] info_mask(int frame, int beat);
    logic [BIT_BEAT_W-1:0] mask;
    int                    count;
    count = frame_out_bits[frame] - beat * BIT_BEAT_W;
    if (count <= 0) return '0;
    if (count >= BIT_BEAT_W) return '1;
    mask = '1;
    return mask >> (BIT_BEAT_W - count);
  endfunction

  function automatic int boundary_first(int frame, int iteration);
    return frame_enter[frame] + 4 * int'(frame_cfg[frame].rows) * (iteration - 1);
  endfunction

  // First boundary whose decision no limit value near it explains, or 0
  function automatic int timed_boundary_fault(int frame, int n, bit clean[$]);
    int values[$];
    int max_iter;
    bit explained;
    max_iter = int'(frame_cfg[frame].max_iter);
    for (int j = 1; j <= n; j++) begin
      if (j == n && frame_cfg[frame].early_term && clean[n-1]) return 0;
      limits.window(int'(frame_cfg[frame].stream), boundary_first(frame, j), boundary_first(
                    frame, j + 1) + BOUNDARY_SLACK, values);
      explained = 1'b0;
      foreach (values[i]) begin
        if (j < n && limit_trace::cap(max_iter, values[i]) > j) explained = 1'b1;
        if (j == n && limit_trace::cap(max_iter, values[i]) <= n) explained = 1'b1;
      end
      if (!explained) return j;
    end
    return 0;
  endfunction

  // Checked after the run. The window of limits that the frame can have seen
  // runs from its entry into a slot to the move of its result, which is no
  // earlier than its stop.
  function automatic void check_frame(int frame);
    core_status_t                  status;
    int                            boundary;
    int                            window_end;
    int                            min_cap;
    bit                            clean          [$];
    int                            values         [$];
    int                            n;
    int                            max_iter;
    bit                            early_term;
    bit                            expect_gov_cut;
    logic         [BIT_BEAT_W-1:0] diff;
    string                         text;
    bit                            pass;

    status = seen_status[frame];
    max_iter = int'(frame_cfg[frame].max_iter);
    early_term = frame_cfg[frame].early_term;
    for (int i = 0; i < frame_hist_len[frame]; i++) clean.push_back(hist_clean[frame*MAX_ITER+i]);
    window_end = frame_move[frame];
    limits.window(int'(frame_cfg[frame].stream), frame_enter[frame], window_end, values);
    n = int'(status.iterations);
    pass = 1'b1;

    if (!limit_trace::legal_stop(n, max_iter, early_term, clean, values)) begin
      text = "";
      foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
      text = $sformatf(
          "max_iter %0d, et %0d, model %0d, limits%s",
          max_iter,
          early_term,
          frame_hist_len[frame],
          text
      );
      report_error($sformatf("frame %0d: %0d iterations is no legal stop (%s)", frame, n, text));
      frame_pass[frame] = 1'b0;
      return;
    end

    // Boundary j samples the limit during iteration j or just after it. The
    // order check above alone would accept a core that ignores a limit drop
    // while an earlier, higher value stays in the window.
    boundary = timed_boundary_fault(frame, n, clean);
    if (boundary > 0) begin
      limits.window(int'(frame_cfg[frame].stream), boundary_first(frame, boundary), boundary_first(
                    frame, boundary + 1) + BOUNDARY_SLACK, values);
      text = "";
      foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
      report_error(
          $sformatf(
          "frame %0d: %0d iterations, but boundary %0d saw limits%s", frame, n, boundary, text));
      pass = 1'b0;
    end

    expect_gov_cut = (n < max_iter) && !clean[n-1];
    if (status.parity_ok != clean[n-1]) begin
      report_error($sformatf(
                   "frame %0d: parity_ok %0d, model %0d after %0d iterations",
                   frame,
                   status.parity_ok,
                   clean[n-1],
                   n
                   ));
      pass = 1'b0;
    end
    if (status.gov_cut != expect_gov_cut) begin
      report_error($sformatf(
                   "frame %0d: gov_cut %0d, expected %0d after %0d iterations",
                   frame,
                   status.gov_cut,
                   expect_gov_cut,
                   n
                   ));
      pass = 1'b0;
    end
    if (int'(status.flips) != hist_flips[frame*MAX_ITER+n-1]) begin
      report_error($sformatf(
                   "frame %0d: flips %0d, model %0d after %0d iterations",
                   frame,
                   status.flips,
                   hist_flips[frame*MAX_ITER+n-1],
                   n
                   ));
      pass = 1'b0;
    end
    for (int beat = 0; beat < UNLOAD_BEATS; beat++) begin
      diff = seen_data[frame*UNLOAD_BEATS+beat] ^ hist_data[(frame*MAX_ITER+n-1)*UNLOAD_BEATS+beat];
      diff &= info_mask(frame, beat);
      if (diff != '0) begin
        report_error($sformatf(
                     "frame %0d: beat %0d has %0d wrong bits after %0d iterations",
                     frame,
                     beat,
                     $countones(
                         diff
                     ),
                     n
                     ));
        pass = 1'b0;
      end
    end

    if (!pass) frame_pass[frame] = 1'b0;
    if (n < max_iter && !(early_term && clean[n-1])) limit_stops++;
    min_cap = MAX_ITER;
    foreach (values[i])
    if (limit_trace::cap(max_iter, values[i]) < min_cap)
      min_cap = limit_trace::cap(max_iter, values[i]);
    if (n > min_cap && !(early_term && clean[n-1])) late_cuts++;
    if (early_term && clean[n-1] && n < max_iter) early_stops++;
    if (!clean[n-1]) parity_fails++;
    if (expect_gov_cut) gov_cuts++;
  endfunction

  // MONITOR
  function automatic void remove_slot_frame(int frame);
    foreach (slot_frames[i]) begin
      if (slot_frames[i] == frame) begin
        slot_frames.delete(i);
        return;
      end
    end
    report_error($sformatf("frame %0d unloaded without entering a slot", frame));
  endfunction

  task automatic finish_unload();
    int  frame;
    int  tag;
    int  latency;
    real ratio;
    bit  exact;
    tag   = int'(unload_status[UNLOAD_BEATS-1].tag);
    frame = tag_frame[tag];
    if (frame < 0 || frame_state[frame] != LOADED) begin
      report_error($sformatf("unload carries tag %0d of no frame in the core", tag));
      return;
    end
    if (unload_status[0] == unload_status[2] && unload_status[1] == unload_status[2]) begin
      status_all_beats++;
    end else begin
      status_last_only++;
    end

    // The result stage holds one frame, so unloads follow releases in order.
    if (release_move.size() == 0) begin
      report_error($sformatf("frame %0d unloaded without a slot release", frame));
    end else begin
      frame_move[frame] = release_move.pop_front();
      exact = release_exact.pop_front();
      if (release_stream.pop_front() != frame_cfg[frame].stream) begin
        report_error($sformatf("frame %0d released with the other stream", frame));
      end
      latency = frame_move[frame] - frame_enter[frame];
      if (exact) begin
        frame_exact[frame] = latency;
        exact_count++;
        ratio = real'(latency) / real'(bound_of(frame));
        if (ratio > exact_ratio_max) begin
          exact_ratio_max = ratio;
          exact_worst = latency;
          exact_worst_bound = bound_of(frame);
        end
        if (latency > bound_of(frame)) begin
          report_error($sformatf(
                       "frame %0d done %0d cycles after its entry, bound %0d",
                       frame,
                       latency,
                       bound_of(
                           frame
                       )
                       ));
          frame_pass[frame] = 1'b0;
        end
      end
    end
    remove_slot_frame(frame);
    finished++;

    frame_start[frame] = unload_start_cycle;
    frame_state[frame] = FINISHED;
    frames_unloaded++;
    tag_frame[tag] = -1;
    for (int f = 0; f < frame; f++) begin
      if (frame_state[f] == LOADED) begin
        out_of_order++;
        break;
      end
    end
    seen_status[frame] = unload_status[UNLOAD_BEATS-1];
    for (int beat = 0; beat < UNLOAD_BEATS; beat++)
      seen_data[frame*UNLOAD_BEATS+beat] = unload_words[beat];

    // A queue group leaves in stop order, which is its load order.
    if (queue_mode) begin
      if (group_next.size() == 0 || group_next[0] != frame) begin
        report_error($sformatf("queue set: frame %0d unloaded out of stop order", frame));
      end else begin
        void'(group_next.pop_front());
      end
      group_unloaded.push_back(frame);
      if (group_unloaded.size() == SLOTS) begin
        for (int k = 1; k < SLOTS; k++) begin
          if (slot_stop[k] != slot_stop[0] + k) begin
            report_error($sformatf(
                         "queue set: slot %0d stopped %0d cycles after slot 0",
                         k,
                         slot_stop[k] - slot_stop[0]
                         ));
          end
        end
        groups_checked++;
        group_unloaded.delete();
      end
    end
  endtask

  task automatic monitor_cycle();
    int in_slots;
    int busy;
    bit result_valid_now;
    bit expect_idle;
    bit expect_done;
    int busy_codes[$];

    if (i_load_valid) idle_cycles = 0;

    // Load stage: o_stage_free rises in the cycle after the staged frame
    // enters a slot, and is low from the cycle after beat 0 until then.
    if (stage_frame >= 0) begin
      if (o_stage_free && now != stage_first) begin
        if (now - 1 <= frame_load_last[stage_frame]) begin
          report_error(
              $sformatf(
              "stage free %0d cycles after beat 0 of frame %0d", now - stage_first, stage_frame));
        end
        frame_enter[stage_frame] = now - 1;
        slot_frames.push_back(stage_frame);
        stage_frame = -1;
        stage_freed = now;
      end
    end else if (!o_stage_free) begin
      report_error("o_stage_free low with an empty stage");
    end
    if (i_load_valid && i_load_beat == 2'd0) begin
      if (stage_frame >= 0) report_error("beat 0 while the stage holds a frame");
      if (stage_freed == now) loads_on_free++;
      stage_frame = load_frame_now;
      stage_first = now;
      if (first_after_reset) loads_after_reset++;
    end
    first_after_reset = 1'b0;

    // Slot release, one cycle after the move into the result stage
    if (o_slot_release) begin
      releases++;
      release_move.push_back(now - 1);
      release_stream.push_back(o_slot_release_stream);
      release_exact.push_back(!result_valid_prev && !last_release);
    end

    // Occupied slots
    in_slots = slot_frames.size() - (releases - finished);
    busy = SLOTS - $countones(o_slot_free);
    if (busy != in_slots) begin
      report_error($sformatf("%0d slots busy, %0d frames in slots", busy, in_slots));
    end

    // Result stage and idle
    expect_done = releases > starts;
    if (o_done != expect_done) begin
      report_error($sformatf(
                   "o_done %0d, %0d releases and %0d unload starts", o_done, releases, starts));
    end
    expect_idle = stage_frame < 0 || now == stage_first;
    expect_idle = expect_idle && in_slots == 0 && releases == starts && now >= last_start + 6;
    if (o_idle != expect_idle) begin
      report_error($sformatf("o_idle %0d, expected %0d", o_idle, expect_idle));
    end

    // Next stop, exact unless a slot is done
    if (next_stop_expect >= 0) begin
      next_stop_checks++;
      if (int'(o_next_stop) != next_stop_expect && o_next_stop != '0) begin
        report_error($sformatf("o_next_stop %0d, expected %0d", o_next_stop, next_stop_expect));
      end
    end

    // Completion bound: with the result stage free and no move, no slot was
    // done in the previous cycle.
    if (!result_valid_last && releases == finished && !o_slot_release) begin
      foreach (slot_frames[i]) begin
        int f;
        f = slot_frames[i];
        if (frame_enter[f] >= now - 1) continue;
        frame_lower[f] = now - frame_enter[f];
        if (now - 1 - frame_enter[f] >= bound_of(f) && frame_pass[f]) begin
          report_error($sformatf(
                       "frame %0d not done %0d cycles after its entry, bound %0d",
                       f,
                       now - 1 - frame_enter[f],
                       bound_of(
                           f
                       )
                       ));
          frame_pass[f] = 1'b0;
        end
      end
    end

    // Unload beats, then a new start, which may meet the last beat
    if (o_unload_valid) begin
      idle_cycles = 0;
      if (!unload_active || now == unload_start_cycle) begin
        report_error("unload beat without a start");
      end else if (int'(o_unload_beat) != unload_next_beat) begin
        report_error($sformatf("unload beat %0d, expected %0d", o_unload_beat, unload_next_beat));
      end else begin
        if (unload_next_beat == 0 && now - unload_start_cycle != UNLOAD_LATENCY) begin
          report_error($sformatf("unload began %0d cycles after its start", now - unload_start_cycle
                       ));
        end
        if (unload_next_beat == 0) unload_latency = now - unload_start_cycle;
        unload_words[unload_next_beat]  = o_unload_data;
        unload_status[unload_next_beat] = o_unload_status;
        unload_next_beat++;
        if (unload_next_beat == UNLOAD_BEATS) begin
          finish_unload();
          unload_active = 1'b0;
        end
      end
    end else if (unload_active && unload_next_beat > 0) begin
      report_error("unload beats not consecutive");
      unload_active = 1'b0;
    end else if (unload_active && now - unload_start_cycle > UNLOAD_LATENCY) begin
      report_error("no unload beat at the fixed latency");
      unload_active = 1'b0;
    end
    if (i_unload_start) begin
      if (!o_done) report_error("unload started while o_done is low");
      if (unload_active) report_error("unload started during an unload");
      unload_active = 1'b1;
      unload_start_cycle = now;
      unload_next_beat = 0;
      starts++;
      last_start = now;
    end

    // State for the next cycle
    result_valid_now = releases > starts || now <= last_start + 3;
    result_valid_prev = result_valid_last;
    result_valid_last = result_valid_now;
    last_release = o_slot_release;
    next_stop_expect = -1;
    if (o_slot_free != '0) begin
      next_stop_expect = 0;
    end else if (releases == finished) begin
      next_stop_expect = 4 * 10 * MAX_ITER;
      foreach (slot_frames[i]) begin
        int f;
        int left;
        f = slot_frames[i];
        left = bound_of(f) - 8 - (now - frame_enter[f] - 1);
        if (left < 0) left = 0;
        if (left < next_stop_expect) next_stop_expect = left;
      end
    end

    // Coverage of distinct busy codes
    if (releases == finished) begin
      foreach (slot_frames[i]) begin
        bit seen;
        seen = 1'b0;
        foreach (busy_codes[j]) if (busy_codes[j] == frame_code[slot_frames[i]]) seen = 1'b1;
        if (!seen) busy_codes.push_back(frame_code[slot_frames[i]]);
      end
    end
    if (SLOTS > 1 && busy_codes.size() == SLOTS) distinct_busy_cycles++;

    if (frames_unloaded < num_frames) idle_cycles++;
  endtask

  // Figures read from inside the core: slot turn, completion from entry and
  // the stage waits. The queue set also takes its timing from here.
  task automatic monitor_inside();
    if (dut.stage_full && stage_full_since < 0) stage_full_since = now;
    if (dut.enter) begin
      if (now - stage_full_since > stage_wait_max) stage_wait_max = now - stage_full_since;
      stage_full_since = -1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (dut.stop_r && int'(dut.stop_slot_r) == s) begin
        int  latency;
        int  bound;
        real ratio;
        slot_stop[s] = now - 1;
        slot_done_since[s] = now;
        latency = now - slot_enter[s];
        bound = 4 * int'(dut.frame_r[s].rows) * int'(dut.frame_r[s].max_iter) + 8;
        ratio = real'(latency) / real'(bound);
        if (ratio > inner_ratio_max) begin
          inner_ratio_max = ratio;
          inner_worst = latency;
          inner_worst_bound = bound;
        end
      end
      if (dut.move && int'(dut.move_slot) == s) begin
        if (now - slot_done_since[s] > result_wait_max) result_wait_max = now - slot_done_since[s];
      end
      if (dut.enter && int'(dut.enter_slot) == s) begin
        slot_enter[s]   = now;
        slot_swapped[s] = dut.move && dut.move_slot == dut.enter_slot;
        if (slot_swapped[s] && now != slot_stop[s] + 1) waited_swaps++;
        if (now != slot_stop[s] + 1) slot_swapped[s] = 1'b0;
      end
      if (dut.p0_go && int'(dut.p0_slot) == s && dut.first_r[s] && dut.layer_r[s] == '0) begin
        if (slot_swapped[s]) begin
          turn_count++;
          if (now - slot_stop[s] < turn_min) turn_min = now - slot_stop[s];
          if (now - slot_stop[s] > turn_max) turn_max = now - slot_stop[s];
          slot_swapped[s] = 1'b0;
        end
        if (queue_mode && s == 0 && group_first_p0 < 0 && group_loaded == 1) begin
          group_first_p0 = now;
        end
      end
    end
  endtask

  // Frames in the core when reset is asserted are lost and loaded again later
  task automatic monitor_reset();
    for (int f = num_frames - 1; f >= 0; f--) begin
      if (frame_state[f] != LOADED) continue;
      frame_state[f] = PENDING;
      tag_frame[frame_tag[f]] = -1;
      load_queue.push_front(f);
      frames_loaded--;
      frames_reloaded++;
    end
    stage_frame = -1;
    slot_frames.delete();
    release_move.delete();
    release_exact.delete();
    release_stream.delete();
    releases = 0;
    starts = 0;
    finished = 0;
    last_start = -100;
    result_valid_last = 1'b0;
    result_valid_prev = 1'b0;
    last_release = 1'b0;
    next_stop_expect = -1;
    stage_full_since = -1;
    foreach (slot_swapped[s]) slot_swapped[s] = 1'b0;
    unload_active = 1'b0;
    idle_cycles = 0;
    first_after_reset = 1'b1;
  endtask

  always @(posedge i_clk) begin
    if (running && i_rst_n) begin
      monitor_cycle();
      monitor_inside();
    end else if (running) begin
      monitor_reset();
    end
    now++;
  end


  // MAIN
  initial begin
    string path;
    int    seed;
    int    passed;
    int    failed;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    limits = new();
    read_vectors(path);
    queue_mode = set_name == "queue";

    frame_state = new[num_frames];
    frame_tag = new[num_frames];
    frame_load_first = new[num_frames];
    frame_load_last = new[num_frames];
    frame_enter = new[num_frames];
    frame_move = new[num_frames];
    frame_start = new[num_frames];
    frame_exact = new[num_frames];
    frame_lower = new[num_frames];
    frame_pass = new[num_frames];
    seen_status = new[num_frames];
    seen_data = new[num_frames * UNLOAD_BEATS];
    foreach (frame_state[f]) begin
      frame_state[f] = PENDING;
      frame_exact[f] = -1;
      frame_lower[f] = 0;
      frame_pass[f]  = 1'b1;
    end
    foreach (tag_frame[t]) tag_frame[t] = -1;
    foreach (slot_stop[s]) begin
      slot_stop[s] = 0;
      slot_enter[s] = 0;
      slot_done_since[s] = 0;
      slot_swapped[s] = 1'b0;
    end
    stage_frame = -1;
    stage_freed = -1;
    last_start = -100;
    next_stop_expect = -1;
    stage_full_since = -1;
    group_first_p0 = -1;
    unload_latency = -1;
    turn_min = 1 << 30;
    exact_worst = 0;
    exact_worst_bound = 0;

    // Reset from random state, then traffic
    now = 0;
    i_rst_n = 1'b0;
    i_unload_start = 1'b0;
    drive_idle_load();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      limit_dip[s] = 0;
      set_limit(s, (limit_mode == 0 || limit_mode == 3) ? MAX_ITER : random_limit());
    end
    for (int f = 0; f < num_frames; f++) load_queue.push_back(f);
    load_frame_now = -1;
    unload_wait = -1;
    reset_hold = $urandom_range(2, 9);
    reset_gap = 0;
    running = 1'b1;

    while (frames_unloaded < num_frames && idle_cycles < WATCHDOG) @(negedge i_clk);
    if (idle_cycles >= WATCHDOG) begin
      report_error($sformatf(
                   "no load or unload for %0d cycles with %0d frames in the core",
                   WATCHDOG,
                   frames_loaded - frames_unloaded
                   ));
    end
    repeat (8) @(negedge i_clk);
    if (o_done) report_error("o_done high after the last unload");
    if (!o_idle || !o_stage_free || o_slot_free != {SLOTS{1'b1}}) begin
      report_error($sformatf(
                   "at the end: o_idle %0d, o_stage_free %0d, o_slot_free %b",
                   o_idle,
                   o_stage_free,
                   o_slot_free
                   ));
    end
    if (queue_mode && groups_checked != num_frames / SLOTS) begin
      report_error($sformatf(
                   "queue set: %0d of %0d groups checked", groups_checked, num_frames / SLOTS));
    end

    // Results
    passed = 0;
    failed = 0;
    foreach (frame_state[f]) begin
      if (frame_state[f] == FINISHED) check_frame(f);
      if (frame_state[f] == FINISHED && frame_pass[f]) passed++;
      else failed++;
      if (frame_bound_ratio(f) > lower_ratio_max) lower_ratio_max = frame_bound_ratio(f);
    end
    $display("core %s Z=%0d SLOTS=%0d: %0d frames in %0d cycles, %0d bench errors", set_name, Z,
             SLOTS, num_frames, now, errors);
    $display("  unload begins %0d cycles after i_unload_start", unload_latency);
    $display("  status equal on all beats in %0d of %0d unloads", status_all_beats,
             status_all_beats + status_last_only);
    $display(
        "  %0d completion times from slot entry measured exactly, worst %0d of bound %0d (%.2f)",
        exact_count, exact_worst, exact_worst_bound, exact_ratio_max);
    $display("  completion lower bounds up to %.2f of bound", lower_ratio_max);
    $display("  inside: completion from slot entry worst %0d of bound %0d (%.2f)", inner_worst,
             inner_worst_bound, inner_ratio_max);
    if (turn_count > 0) begin
      $display(
          "  inside: %0d swaps at the stop, slot turn %0d to %0d cycles from the last P4 to the next P0",
          turn_count, turn_min, turn_max);
    end else begin
      $display("  inside: no swap at the stop");
    end
    $display("  inside: %0d swaps after a wait for the result stage", waited_swaps);
    $display("  inside: longest stage wait %0d, longest result-stage wait %0d cycles",
             stage_wait_max, result_wait_max);
    $display("  %0d early stops, %0d limit stops, %0d of them after the limit fell below n",
             early_stops, limit_stops, late_cuts);
    $display("  %0d governor cuts, %0d parity failures, %0d out of order", gov_cuts, parity_fails,
             out_of_order);
    $display("  %0d cycles with %0d distinct codes busy", distinct_busy_cycles, SLOTS);
    $display("  %0d loads in the cycle the stage became free, %0d next-stop checks", loads_on_free,
             next_stop_checks);
    if (limit_mode == 3)
      $display("  %0d limit changes in the P4 cycle of a last layer", stop_limit_changes);
    if (queue_mode) begin
      $display("  %0d groups stopped in consecutive owned cycles and left in stop order",
               groups_checked);
    end
    if (reset_count > 0) begin
      $display("  %0d resets under traffic, %0d frames loaded again", resets_done, frames_reloaded);
      $display("  %0d loads in the first cycle after reset", loads_after_reset);
    end
    $display("  %0d passed, %0d failed", passed, failed);
    if (errors == 0 && failed == 0) $display("RESULT PASS");
    else $display("RESULT FAIL");
    $finish;
  end

  function automatic real frame_bound_ratio(int frame);
    return real'(frame_lower[frame]) / real'(bound_of(frame));
  endfunction

  // ASSERTIONS
  property p_load_beats;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_load_valid && i_load_beat == 2'd0 |=>
        i_load_valid && i_load_beat == 2'd1 ##1 i_load_valid && i_load_beat == 2'd2;
  endproperty
  a_load_beats :
  assert property (p_load_beats)
  else report_error("load beats not consecutive");

  a_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid && i_load_beat == 2'd0 |-> o_stage_free)
  else report_error("load into a busy stage");

  a_start_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_unload_start |-> o_done)
  else report_error("i_unload_start without o_done");

  property p_unload_beats;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_unload_valid && o_unload_beat == 2'd0 |=>
        o_unload_valid && o_unload_beat == 2'd1 ##1
        o_unload_valid && o_unload_beat == 2'd2 ##1
        !o_unload_valid;
  endproperty
  a_unload_beats :
  assert property (p_unload_beats)
  else report_error("unload not three consecutive beats");

endmodule
