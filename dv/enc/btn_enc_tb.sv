module btn_enc_tb
  import btn_pkg::*;
#(
    parameter int Z = 16
);
  localparam int IN_W = COLS_PER_BEAT * Z;
  localparam int IN_KEEP_W = IN_W / 8;
  localparam int OUT_W = COLS_PER_WORD * Z;
  localparam int OUT_KEEP_W = OUT_W / 8;
  localparam int NUM_CODES = 8;
  localparam int WATCHDOG = 4000;
  localparam int MAX_REPORTS = 20;
  localparam int RESET_CYCLES = 3;
  localparam int NO_BLOCK = 127;
  localparam int PACE_GAIN = 3;  // paced source: three beats every five cycles
  localparam int PACE_COST = 5;

  // FRAME KINDS
  localparam int NORMAL = 0;
  localparam int ABORT = 1;
  localparam int ABORT_NO_WARN = 2;
  localparam int RESET_MID = 3;
  localparam int RESET_BEFORE = 4;

  // DUT SIGNALS
  logic                                                       i_clk;
  logic                                                       i_rst_n;
  logic                                                       i_enc_tvalid;
  logic                                                       o_enc_tready;
  logic      [      IN_W-1:0]                                 i_enc_tdata;
  logic      [ IN_KEEP_W-1:0]                                 i_enc_tkeep;
  logic                                                       i_enc_tlast;
  logic      [TUSER_IN_W-1:0]                                 i_enc_tuser;
  logic                                                       o_cw_tvalid;
  logic                                                       i_cw_tready;
  logic      [     OUT_W-1:0]                                 o_cw_tdata;
  logic      [OUT_KEEP_W-1:0]                                 o_cw_tkeep;
  logic                                                       o_cw_tlast;
  logic      [TUSER_CW_W-1:0]                                 o_cw_tuser;
  mcs_map_t                                                   i_map;
  code_cfg_t [ NUM_BANKS-1:0][    MAX_CODES-1:0]              i_code_cfg;
  logic                                                       i_abort;
  logic                                                       i_abort_next;
  logic                                                       o_in_frame;
  logic                                                       o_frame_end;
  logic                                                       o_ref_inc;
  logic                                                       o_ref_bank;
  logic                                                       o_hdr_err;
  logic                                                       o_len_err;
  logic                                                       o_ref_dec;
  logic                                                       o_ref_dec_bank;
  logic                                                       o_frame_sent;
  logic      [   ENTRY_W-1:0]                                 o_frame_entry;
  logic                                                       o_enc_rd_en;
  logic                                                       o_enc_rd_bank;
  logic      [    CODE_W-1:0]                                 o_enc_rd_code;
  logic      [           2:0]                                 o_enc_rd_group;
  logic      [  MAX_ROWS-1:0][COLS_PER_WORD-1:0]              i_enc_rd_mask;
  logic      [  MAX_ROWS-1:0][COLS_PER_WORD-1:0][SHIFT_W-1:0] i_enc_rd_shift;
  logic      [  MAX_ROWS-1:0][      SHIFT_W-1:0]              i_enc_rd_diag;
  logic      [  MAX_ROWS-1:0][      SHIFT_W-1:0]              i_enc_rd_sub;

  btn_enc #(
      .Z        (Z),
      .NUM_CODES(NUM_CODES)
  ) dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enc_tvalid  (i_enc_tvalid),
      .o_enc_tready  (o_enc_tready),
      .i_enc_tdata   (i_enc_tdata),
      .i_enc_tkeep   (i_enc_tkeep),
      .i_enc_tlast   (i_enc_tlast),
      .i_enc_tuser   (i_enc_tuser),
      .o_cw_tvalid   (o_cw_tvalid),
      .i_cw_tready   (i_cw_tready),
      .o_cw_tdata    (o_cw_tdata),
      .o_cw_tkeep    (o_cw_tkeep),
      .o_cw_tlast    (o_cw_tlast),
      .o_cw_tuser    (o_cw_tuser),
      .i_map         (i_map),
      .i_code_cfg    (i_code_cfg),
      .i_abort       (i_abort),
      .i_abort_next  (i_abort_next),
      .o_in_frame    (o_in_frame),
      .o_frame_end   (o_frame_end),
      .o_ref_inc     (o_ref_inc),
      .o_ref_bank    (o_ref_bank),
      .o_hdr_err     (o_hdr_err),
      .o_len_err     (o_len_err),
      .o_ref_dec     (o_ref_dec),
      .o_ref_dec_bank(o_ref_dec_bank),
      .o_frame_sent  (o_frame_sent),
      .o_frame_entry (o_frame_entry),
      .o_enc_rd_en   (o_enc_rd_en),
      .o_enc_rd_bank (o_enc_rd_bank),
      .o_enc_rd_code (o_enc_rd_code),
      .o_enc_rd_group(o_enc_rd_group),
      .i_enc_rd_mask (i_enc_rd_mask),
      .i_enc_rd_shift(i_enc_rd_shift),
      .i_enc_rd_diag (i_enc_rd_diag),
      .i_enc_rd_sub  (i_enc_rd_sub)
  );

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  // CODE TABLE MODEL
  // One cycle of read latency and the word held until the next read, as in
  // the code table. Absent blocks and rows past M read junk shifts.
  int tab_shift[NUM_BANKS][MAX_CODES] [MAX_ROWS][NUM_COLS];
  int tab_rows [NUM_BANKS][MAX_CODES];

  function automatic int junk_or(int value);
    return (value == NO_BLOCK) ? int'($urandom_range(63)) : value;
  endfunction

  always @(posedge i_clk) begin
    if (o_enc_rd_en) begin
      int bank;
      int code;
      int rows;
      bank = int'(o_enc_rd_bank);
      code = int'(o_enc_rd_code);
      rows = tab_rows[bank][code];
      for (int r = 0; r < MAX_ROWS; r++) begin
        for (int lane = 0; lane < COLS_PER_WORD; lane++) begin
          int value;
          value = tab_shift[bank][code][r][int'(o_enc_rd_group)*COLS_PER_WORD+lane];
          i_enc_rd_mask[r][lane]  <= (value != NO_BLOCK);
          i_enc_rd_shift[r][lane] <= SHIFT_W'(junk_or(value));
        end
        i_enc_rd_diag[r] <= SHIFT_W'($urandom_range(63));
        i_enc_rd_sub[r]  <= SHIFT_W'($urandom_range(63));
        if (r < rows) begin
          i_enc_rd_diag[r] <= SHIFT_W'(junk_or(tab_shift[bank][code][r][NUM_COLS-rows+r]));
          if (r > 0) begin
            i_enc_rd_sub[r] <= SHIFT_W'(junk_or(tab_shift[bank][code][r][NUM_COLS-rows+r-1]));
          end
        end
      end
    end
  end

  // VECTORS
  typedef struct {
    int tuser;
    int kind;
    int arg;
    int count;
    bit good;
    bit len_err;
    int out_beats;
    int bank;
    int in_first;
    int cw_first;
  } frame_t;

  string                   set_name;
  int                      num_frames;
  int                      gap_pct;
  int                      stall_pct;
  int                      stall_len;
  bit                      paced;
  bit                      strict;
  frame_t                  frames     [$];
  logic   [ IN_KEEP_W-1:0] in_keep    [$];
  bit                      in_last    [$];
  logic   [      IN_W-1:0] in_data    [$];
  logic   [OUT_KEEP_W-1:0] cw_keep    [$];
  bit                      cw_last    [$];
  logic   [     OUT_W-1:0] cw_data    [$];

  task automatic read_vectors(string path);
    int fd;
    string token;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    i_map = '0;
    i_code_cfg = '0;
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token == "set") begin
        int pace_flag;
        int strict_flag;
        void'($fscanf(
            fd,
            "%s %d %d %d %d %d %d",
            set_name,
            num_frames,
            gap_pct,
            stall_pct,
            stall_len,
            pace_flag,
            strict_flag
        ));
        paced  = (pace_flag != 0);
        strict = (strict_flag != 0);
      end else if (token == "tab") begin
        int bank;
        int code;
        int valid;
        int rows;
        void'($fscanf(fd, "%d %d %d %d", bank, code, valid, rows));
        tab_rows[bank][code] = rows;
        i_code_cfg[bank][code].valid = valid[0];
        i_code_cfg[bank][code].rows = ROWS_W'(rows);
        for (int r = 0; r < MAX_ROWS; r++) begin
          for (int c = 0; c < NUM_COLS; c++) begin
            void'($fscanf(fd, "%d", tab_shift[bank][code][r][c]));
          end
        end
      end else if (token == "map") begin
        int entry;
        int valid;
        int bank;
        int code;
        int punct;
        int shorten;
        void'($fscanf(fd, "%d %d %d %d %d %d", entry, valid, bank, code, punct, shorten));
        i_map[entry].valid    = valid[0];
        i_map[entry].bank     = bank[0];
        i_map[entry].code     = CODE_W'(code);
        i_map[entry].punct    = punct[0];
        i_map[entry].max_iter = ITER_W'(MAX_ITER);
        i_map[entry].shorten  = SHORTEN_W'(shorten);
      end else if (token == "frame") begin
        frame_t frame;
        int index;
        int good;
        int len_err;
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d",
            index,
            frame.tuser,
            frame.kind,
            frame.arg,
            frame.count,
            good,
            len_err,
            frame.out_beats,
            frame.bank
        ));
        frame.good = (good != 0);
        frame.len_err = (len_err != 0);
        frame.in_first = in_data.size();
        frame.cw_first = cw_data.size();
        frames.push_back(frame);
      end else if (token == "in") begin
        logic [IN_KEEP_W-1:0] keep;
        int last;
        logic [IN_W-1:0] data;
        void'($fscanf(fd, "%h %d %h", keep, last, data));
        in_keep.push_back(keep);
        in_last.push_back(last != 0);
        in_data.push_back(data);
      end else if (token == "cw") begin
        logic [OUT_KEEP_W-1:0] keep;
        int last;
        logic [OUT_W-1:0] data;
        void'($fscanf(fd, "%h %d %h", keep, last, data));
        cw_keep.push_back(keep);
        cw_last.push_back(last != 0);
        cw_data.push_back(data);
      end else if (token == "end") begin
        break;
      end
    end
    $fclose(fd);
  endtask

  // SCOREBOARD AND TALLIES
  int errors;
  int cycle;
  int last_progress;
  int expected[$];  // frames whose coded beats are awaited
  int out_beat;  // next beat of expected[0]
  int bank_sent[$];  // banks of frames whose last beat left, awaiting their release
  int frames_out;
  int hdr_seen;
  int end_seen;  // frame boundaries reported for commit landing
  int end_expected;
  int hdr_expected;
  int len_seen;
  int len_expected;
  int ref_inc_seen;
  int ref_dec_seen;
  int ref_expected;

  // Throughput figures
  bit rst_seen;  // reset released at this check
  bit rst_seen_r;  // and at the previous one
  bit warned;  // the abort of this cycle had its warning
  int tready_low;
  int out_gaps;
  int first_beat_cycle;
  int first_last_cycle;
  int last_last_cycle;
  int frames_timed;

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("  ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check_epoch(string where);
    if (hdr_seen != hdr_expected)
      report($sformatf("%s: %0d header drops, expected %0d", where, hdr_seen, hdr_expected));
    if (end_seen != end_expected)
      report($sformatf("%s: %0d frame ends, expected %0d", where, end_seen, end_expected));
    if (len_seen != len_expected)
      report($sformatf("%s: %0d length errors, expected %0d", where, len_seen, len_expected));
    if (ref_inc_seen != ref_expected)
      report($sformatf("%s: %0d references taken, expected %0d", where, ref_inc_seen, ref_expected
             ));
  endfunction

  function automatic void clear_epoch();
    expected.delete();
    bank_sent.delete();
    out_beat = 0;
    hdr_seen = 0;
    hdr_expected = 0;
    end_seen = 0;
    end_expected = 0;
    len_seen = 0;
    len_expected = 0;
    ref_inc_seen = 0;
    ref_dec_seen = 0;
    ref_expected = 0;
  endfunction

  // Checks of one cycle, on values that the next edge will act on
  task automatic check_cycle();
    rst_seen_r = rst_seen;
    rst_seen   = i_rst_n;
    if (!i_rst_n) begin
      if (o_enc_tready || o_cw_tvalid) report("TREADY or TVALID high in reset");
      return;
    end

    if (!rst_seen_r && !o_enc_tready) report("TREADY low in the first cycle after reset");
    if (i_abort && warned && o_enc_tready) report("TREADY high in the cycle of a warned abort");
    if (i_enc_tvalid && !o_enc_tready && frames_timed > 0) tready_low++;
    if (o_hdr_err) hdr_seen++;
    if (o_frame_end) end_seen++;
    if (i_abort || (i_enc_tvalid && o_enc_tready && i_enc_tlast)) end_expected++;
    if ((i_enc_tvalid || beat > 0) && !o_in_frame) report("frame in progress not reported");
    if (o_len_err) len_seen++;
    if (o_ref_inc) ref_inc_seen++;

    if (o_ref_dec) begin
      ref_dec_seen++;
      if (bank_sent.size() == 0) begin
        report("bank released with no frame sent");
      end else begin
        int bank;
        bank = bank_sent.pop_front();
        if (int'(o_ref_dec_bank) != bank)
          report($sformatf("bank %0d released, expected %0d", o_ref_dec_bank, bank));
      end
    end

    if (first_beat_cycle >= 0 && !o_cw_tvalid && expected.size() != 0 && strict) out_gaps++;

    if (o_cw_tvalid && i_cw_tready) begin
      last_progress = cycle;
      if (first_beat_cycle < 0) first_beat_cycle = cycle;
      if (expected.size() == 0) begin
        report("coded beat with no frame expected");
      end else begin
        frame_t frame;
        int index;
        logic [OUT_W-1:0] keep_bits;
        logic [TUSER_CW_W-1:0] user;
        frame = frames[expected[0]];
        index = frame.cw_first + out_beat;
        for (int i = 0; i < OUT_W; i++) keep_bits[i] = cw_keep[index][i/8];
        user = {frame.len_err, 1'b1, ENTRY_W'(frame.tuser)};
        if (o_cw_tkeep != cw_keep[index] || o_cw_tlast != cw_last[index]
            || ((o_cw_tdata ^ cw_data[index]) & keep_bits) != '0 || o_cw_tuser != user) begin
          report($sformatf(
                 "frame %0d beat %0d: keep %h last %0d user %h, expected %h %0d %h%s",
                 expected[0],
                 out_beat,
                 o_cw_tkeep,
                 o_cw_tlast,
                 o_cw_tuser,
                 cw_keep[index],
                 cw_last[index],
                 user,
                 (((o_cw_tdata ^ cw_data[index]) & keep_bits) != '0) ? ", data differs" : ""
                 ));
        end
        if (o_frame_sent != o_cw_tlast) report("frame sent pulse not on the last beat");
        if (o_cw_tlast) begin
          if (o_frame_entry != ENTRY_W'(frame.tuser)) report("entry of the sent frame differs");
          bank_sent.push_back(frame.bank);
          frames_out++;
          if (first_last_cycle < 0) first_last_cycle = cycle;
          last_last_cycle = cycle;
          frames_timed++;
          void'(expected.pop_front());
          out_beat = 0;
        end else begin
          out_beat++;
        end
      end
    end else if (o_frame_sent) begin
      report("frame sent pulse without a beat");
    end
  endtask

  // SOURCE
  int frame_index;
  int beat;  // beats of the current frame accepted
  int tokens;
  int stall_left;  // output stall cycles still to come
  int reset_left;
  bit reset_done;
  bit abort_step;  // 1: warning cycle given, abort next

  task automatic next_frame();
    frame_index++;
    beat = 0;
    reset_done = 0;
    abort_step = 0;
  endtask

  function automatic bit source_may_offer();
    if (paced && tokens < PACE_COST) return 0;
    if (gap_pct > 0 && int'($urandom_range(99)) < gap_pct) return 0;
    return 1;
  endfunction

  // Drive the values of the next cycle after the edge that took this cycle's beat.
  task automatic drive(bit beat_taken, bit out_taken);
    frame_t frame;
    bit hold;

    hold = i_enc_tvalid && !beat_taken;
    i_abort = 1'b0;
    i_abort_next = 1'b0;
    warned = 1'b0;
    if (stall_left > 0) begin
      stall_left--;
      i_cw_tready = 1'b0;
    end else if (!strict && int'($urandom_range(99)) < stall_pct) begin
      stall_left  = int'($urandom_range(stall_len - 1));
      i_cw_tready = 1'b0;
    end else begin
      i_cw_tready = 1'b1;
    end
    if (paced) tokens = (tokens + PACE_GAIN > 3 * PACE_COST) ? 3 * PACE_COST : tokens + PACE_GAIN;

    if (reset_left > 0) begin
      reset_left--;
      i_rst_n = (reset_left == 0);
      i_enc_tvalid = 1'b0;
      if (reset_left == 0 && frame_index < frames.size()) begin
        // A beat is offered in the first cycle after reset.
        frame = frames[frame_index];
        i_enc_tvalid = 1'b1;
        i_enc_tdata = in_data[frame.in_first];
        i_enc_tkeep = in_keep[frame.in_first];
        i_enc_tlast = in_last[frame.in_first];
        i_enc_tuser = TUSER_IN_W'(frame.tuser);
      end
      return;
    end

    if (hold || frame_index >= frames.size()) begin
      if (!hold) i_enc_tvalid = 1'b0;
      return;
    end

    frame = frames[frame_index];

    if (frame.kind == RESET_BEFORE && !reset_done) begin
      reset_done = 1;
      i_rst_n = 1'b0;
      i_enc_tvalid = 1'b0;
      reset_left = RESET_CYCLES;
      return;
    end

    if (frame.kind == RESET_MID && beat == frame.arg) begin
      i_rst_n = 1'b0;
      i_enc_tvalid = 1'b0;
      reset_left = RESET_CYCLES;
      next_frame();
      return;
    end

    if ((frame.kind == ABORT || frame.kind == ABORT_NO_WARN) && beat == frame.arg) begin
      i_enc_tvalid = 1'b0;
      if (!abort_step) begin
        abort_step   = 1;
        i_abort_next = (frame.kind == ABORT);
        return;
      end
      i_abort = 1'b1;
      warned  = (frame.kind == ABORT);
      len_expected++;
      next_frame();
      if (frame_index >= frames.size()) return;
      frame = frames[frame_index];
      if (frame.kind != NORMAL) return;
    end

    if (beat < frame.count && source_may_offer()) begin
      i_enc_tvalid = 1'b1;
      i_enc_tdata  = in_data[frame.in_first+beat];
      i_enc_tkeep  = in_keep[frame.in_first+beat];
      i_enc_tlast  = in_last[frame.in_first+beat];
      i_enc_tuser  = TUSER_IN_W'(frame.tuser);
    end else begin
      i_enc_tvalid = 1'b0;
    end
  endtask

  // Bookkeeping of an accepted input beat
  task automatic take_beat();
    frame_t frame;
    frame = frames[frame_index];
    last_progress = cycle;
    if (paced) tokens -= PACE_COST;
    if (beat == 0) begin
      if (frame.good && frame.kind != RESET_MID) begin
        expected.push_back(frame_index);
        ref_expected++;
      end else if (frame.kind == RESET_MID) begin
        ref_expected++;
      end else begin
        hdr_expected++;
      end
    end
    beat++;
    if (beat == frame.count && !(frame.kind inside {ABORT, ABORT_NO_WARN, RESET_MID})) begin
      if (frame.len_err) len_expected++;
      next_frame();
    end
  endtask

  // MAIN LOOP
  string path;
  int seed;
  int drain;

  initial begin
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_vectors(path);
    $display("enc Z=%0d set %s: %0d frames", Z, set_name, frames.size());

    errors = 0;
    cycle = 0;
    frames_out = 0;
    tready_low = 0;
    out_gaps = 0;
    first_beat_cycle = -1;
    first_last_cycle = -1;
    last_last_cycle = -1;
    frames_timed = 0;
    frame_index = 0;
    tokens = 3 * PACE_COST;
    reset_left = 0;
    stall_left = 0;
    drain = 0;
    rst_seen = 1'b0;
    clear_epoch();
    next_frame();
    frame_index = 0;

    i_rst_n = 1'b0;
    i_enc_tvalid = 1'b0;
    i_enc_tdata = '0;
    i_enc_tkeep = '0;
    i_enc_tlast = 1'b0;
    i_enc_tuser = '0;
    i_cw_tready = 1'b0;
    i_abort = 1'b0;
    i_abort_next = 1'b0;
    repeat (4) @(posedge i_clk);
    #1;
    reset_left = 1;
    drive(1'b0, 1'b0);
    last_progress = 0;

    forever begin
      bit beat_taken;
      bit out_taken;
      bit in_reset;
      @(negedge i_clk);
      cycle++;
      in_reset   = !i_rst_n;
      beat_taken = i_rst_n && i_enc_tvalid && o_enc_tready;
      out_taken  = i_rst_n && o_cw_tvalid && i_cw_tready;
      check_cycle();
      if (beat_taken) take_beat();
      @(posedge i_clk);
      #1;
      drive(beat_taken, out_taken);
      if (!i_rst_n && !in_reset) begin
        check_epoch("before reset");
        clear_epoch();
      end
      if (frame_index >= frames.size() && reset_left == 0 && expected.size() == 0
          && !i_enc_tvalid) begin
        drain++;
        if (drain > 8) break;
      end
      if (cycle - last_progress > WATCHDOG) begin
        report($sformatf(
               "no progress, frame %0d of %0d, %0d frames awaited",
               frame_index,
               frames.size(),
               expected.size()
               ));
        break;
      end
    end

    check_epoch("end");
    if (ref_dec_seen != ref_inc_seen)
      report($sformatf("%0d references taken, %0d released", ref_inc_seen, ref_dec_seen));

    if (frames_timed > 1) begin
      $display("  frames out %0d, first to last TLAST %0d cycles, %0.2f cycles a frame",
               frames_out, last_last_cycle - first_last_cycle,
               real'(last_last_cycle - first_last_cycle) / real'(frames_timed - 1));
    end
    if (strict) begin
      $display("  TREADY low with TVALID high after the first frame: %0d cycles", tready_low);
      $display("  output idle cycles with frames awaited: %0d", out_gaps);
      if (paced && tready_low != 0) report("paced source saw TREADY low");
      if (out_gaps != 0) report("output idled with frames awaited");
    end
    $display("RESULT %s (%0d errors)", (errors == 0) ? "PASS" : "FAIL", errors);
    $finish;
  end

endmodule
