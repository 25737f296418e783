module btn_harq_tb
  import btn_pkg::*;
#(
    parameter int Z = 16,
    parameter int SCALE = 1  // frames of every phase are multiplied by this
);

  localparam int LBUF_SLOTS = 16;
  localparam int LBUF_SLOT_W = $clog2(LBUF_SLOTS);
  localparam int WORD_LLRS = COLS_PER_WORD * Z;
  localparam int WORD_W = WORD_LLRS * LLR_W;
  localparam int TX_COUNT_MAX = 3;
  localparam int AHEAD = 2;  // frames decided before their first word goes in
  localparam int LATENCY_MAX = 3;
  localparam int MAX_CYCLES = 2_000_000 * SCALE;
  localparam int IDLE_LIMIT = 5000;  // cycles without a transfer while words are due
  localparam int ERROR_PRINTS = 20;
  localparam int PHASES = 11;

  typedef struct packed {
    logic [LBUF_SLOT_W-1:0] slot;
    logic [2:0]             word;
    logic [WORD_W-1:0]      data;
    logic                   last;
    frame_desc_t            desc;
  } word_t;

  typedef struct packed {
    harq_hdr_t                              hdr;
    logic [LBUF_SLOT_W-1:0]                 slot;
    frame_desc_t                            desc;
    logic [WORDS_PER_FRAME-1:0][WORD_W-1:0] data;
  } frame_t;

  // STIMULUS MODES
  typedef enum int {
    PROC_ALL,
    PROC_FEW,
    PROC_ONE
  } proc_mode_t;

  typedef enum int {
    DATA_RANDOM,
    DATA_EXTREME
  } data_mode_t;

  typedef enum int {
    FLOW_ALWAYS,
    FLOW_RANDOM,
    FLOW_ALTERNATE,
    FLOW_SWEEP,
    FLOW_LONG,
    FLOW_SPARSE
  } flow_mode_t;

  typedef struct {
    int         frames;
    proc_mode_t procs;
    int         retx_pct;
    int         same_id_pct;
    data_mode_t data;
    flow_mode_t in_flow;
    flow_mode_t out_flow;
    int         event_permille;  // flush, drop or bank open in any cycle
    int         same_cycle_pct;  // of decisions, with an event aimed at the decided process
    int         reset_pct;       // of frames, a reset in the middle of the frame
  } phase_t;

  string phase_names[PHASES] = '{
      "fill",
      "interleaved",
      "back to back",
      "alternate",
      "sweep",
      "long stalls",
      "input gaps",
      "saturation",
      "invalidation",
      "reset",
      "sparse ready"
  };

  function automatic phase_t phase_setup(input int index);
    phase_t p;
    p = '{0, PROC_ALL, 0, 0, DATA_RANDOM, FLOW_ALWAYS, FLOW_ALWAYS, 0, 0, 0};
    case (index)
      0: p = '{40, PROC_ALL, 0, 0, DATA_RANDOM, FLOW_ALWAYS, FLOW_ALWAYS, 0, 0, 0};
      1: p = '{600, PROC_ALL, 75, 85, DATA_RANDOM, FLOW_RANDOM, FLOW_RANDOM, 10, 15, 0};
      2: p = '{200, PROC_ONE, 95, 100, DATA_RANDOM, FLOW_ALWAYS, FLOW_ALWAYS, 0, 0, 0};
      3: p = '{150, PROC_ONE, 95, 100, DATA_RANDOM, FLOW_ALWAYS, FLOW_ALTERNATE, 0, 0, 0};
      4: p = '{150, PROC_FEW, 90, 95, DATA_RANDOM, FLOW_ALWAYS, FLOW_SWEEP, 0, 0, 0};
      5: p = '{150, PROC_ALL, 80, 90, DATA_RANDOM, FLOW_RANDOM, FLOW_LONG, 5, 10, 0};
      6: p = '{150, PROC_ONE, 90, 100, DATA_RANDOM, FLOW_ALTERNATE, FLOW_RANDOM, 0, 0, 0};
      7: p = '{200, PROC_FEW, 90, 100, DATA_EXTREME, FLOW_ALWAYS, FLOW_RANDOM, 0, 0, 0};
      8: p = '{400, PROC_FEW, 80, 90, DATA_RANDOM, FLOW_RANDOM, FLOW_RANDOM, 40, 60, 0};
      9: p = '{300, PROC_FEW, 80, 90, DATA_RANDOM, FLOW_RANDOM, FLOW_RANDOM, 10, 10, 4};
      10: p = '{100, PROC_ONE, 95, 100, DATA_EXTREME, FLOW_SPARSE, FLOW_SPARSE, 0, 0, 0};
      default: ;
    endcase
    p.frames = p.frames * SCALE;
    return p;
  endfunction

  // DUT
  logic                           i_clk = 1'b0;
  logic                           i_rst_n = 1'b0;
  logic                           i_hdr_valid = 1'b0;
  harq_hdr_t                      i_hdr = '0;
  harq_status_t                   o_hdr_status;
  logic                           o_miss;
  logic                           i_drop = 1'b0;
  logic         [     PROC_W-1:0] i_drop_process = '0;
  logic         [ HARQ_PROCS-1:0] i_flush = '0;
  logic                           i_bank_open = 1'b0;
  logic                           i_bank_open_bank = 1'b0;
  logic         [ HARQ_PROCS-1:0] o_valid;
  logic                           i_wr_valid = 1'b0;
  logic                           o_wr_ready;
  logic         [LBUF_SLOT_W-1:0] i_wr_slot = '0;
  logic         [            2:0] i_wr_word = '0;
  logic         [     WORD_W-1:0] i_wr_data = '0;
  logic                           i_wr_last = 1'b0;
  frame_desc_t                    i_wr_desc = '0;
  logic                           o_wr_valid;
  logic                           i_wr_ready = 1'b0;
  logic         [LBUF_SLOT_W-1:0] o_wr_slot;
  logic         [            2:0] o_wr_word;
  logic         [     WORD_W-1:0] o_wr_data;
  logic                           o_wr_last;
  frame_desc_t                    o_wr_desc;

  always #1 i_clk = ~i_clk;

  btn_harq #(
      .Z(Z),
      .LBUF_SLOTS(LBUF_SLOTS)
  ) u_harq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_hdr_valid     (i_hdr_valid),
      .i_hdr           (i_hdr),
      .o_hdr_status    (o_hdr_status),
      .o_miss          (o_miss),
      .i_drop          (i_drop),
      .i_drop_process  (i_drop_process),
      .i_flush         (i_flush),
      .i_bank_open     (i_bank_open),
      .i_bank_open_bank(i_bank_open_bank),
      .o_valid         (o_valid),
      .i_wr_valid      (i_wr_valid),
      .o_wr_ready      (o_wr_ready),
      .i_wr_slot       (i_wr_slot),
      .i_wr_word       (i_wr_word),
      .i_wr_data       (i_wr_data),
      .i_wr_last       (i_wr_last),
      .i_wr_desc       (i_wr_desc),
      .o_wr_valid      (o_wr_valid),
      .i_wr_ready      (i_wr_ready),
      .o_wr_slot       (o_wr_slot),
      .o_wr_word       (o_wr_word),
      .o_wr_data       (o_wr_data),
      .o_wr_last       (o_wr_last),
      .o_wr_desc       (o_wr_desc)
  );

  // REFERENCE MODEL
  logic [HARQ_PROCS-1:0]                model_valid;
  logic [HARQ_PROCS-1:0]                model_bank;
  logic [HARQ_PROCS-1:0][   CODE_W-1:0] model_code;
  logic [HARQ_PROCS-1:0][SHORTEN_W-1:0] model_shorten;
  int                                   model_count               [HARQ_PROCS];
  logic [    WORD_W-1:0]                model_stored              [HARQ_PROCS] [WORDS_PER_FRAME];

  int                                   errors = 0;

  // Scenario counts, each of which must be reached
  int                                   fresh = 0;
  int                                   combined = 0;
  int                                   miss_invalid = 0;
  int                                   miss_bank = 0;
  int                                   miss_code = 0;
  int                                   miss_shorten = 0;
  int                                   count_held = 0;
  int                                   saturated_high = 0;
  int                                   saturated_low = 0;
  int                                   same_flush = 0;
  int                                   same_drop = 0;
  int                                   same_open_hit = 0;
  int                                   same_open_moved = 0;
  int                                   combined_then_cleared = 0;
  int                                   mid_resets = 0;
  int                                   long_stalls = 0;
  int                                   adjacent_combined = 0;
  int                                   stalled_combined = 0;

  function automatic void fail(input string message);
    errors = errors + 1;
    if (errors <= ERROR_PRINTS) begin
      $display("ERROR: %s", message);
    end
  endfunction

  function automatic void reached(input string name, input int count);
    if (count == 0) begin
      fail({"scenario never reached: ", name});
    end
  endfunction

  function automatic logic [LLR_W-1:0] llr_bits(input int value);
    return LLR_W'(value);
  endfunction

  function automatic int llr_value(input logic [LLR_W-1:0] bits);
    return int'($signed(bits));
  endfunction

  function automatic logic [WORD_W-1:0] combine(input logic [WORD_W-1:0] stored,
                                                input logic [WORD_W-1:0] fresh_word);
    logic [WORD_W-1:0] result;
    for (int n = 0; n < WORD_LLRS; n++) begin
      int sum;
      sum = llr_value(stored[n*LLR_W+:LLR_W]) + llr_value(fresh_word[n*LLR_W+:LLR_W]);
      if (sum > LLR_MAX) begin
        sum = LLR_MAX;
        saturated_high = saturated_high + 1;
      end else if (sum < -LLR_MAX) begin
        sum = -LLR_MAX;
        saturated_low = saturated_low + 1;
      end
      result[n*LLR_W+:LLR_W] = llr_bits(sum);
    end
    return result;
  endfunction

  function automatic void model_reset();
    model_valid = '0;
    for (int p = 0; p < HARQ_PROCS; p++) begin
      model_count[p] = 0;
    end
  endfunction

  // Decision table, followed by the stored words the frame leaves behind
  function automatic harq_status_t model_decide(input frame_t frame,
                                                output logic [WORDS_PER_FRAME-1:0][WORD_W-1:0] out);
    harq_status_t status;
    int p;
    logic same;
    p = int'(frame.hdr.process);
    same = model_valid[p] && model_bank[p] == frame.hdr.bank && model_code[p] == frame.hdr.code
        && model_shorten[p] == frame.hdr.shorten;
    status = '0;
    status.process = frame.hdr.process;
    if (frame.hdr.retx && same) begin
      status.combined = 1'b1;
      if (model_count[p] == TX_COUNT_MAX) begin
        count_held = count_held + 1;
      end
      model_count[p] = (model_count[p] < TX_COUNT_MAX) ? model_count[p] + 1 : TX_COUNT_MAX;
      for (int w = 0; w < WORDS_PER_FRAME; w++) begin
        out[w] = combine(model_stored[p][w], frame.data[w]);
      end
      combined = combined + 1;
    end else begin
      if (frame.hdr.retx) begin
        status.miss = 1'b1;
        if (!model_valid[p]) begin
          miss_invalid = miss_invalid + 1;
        end else if (model_bank[p] != frame.hdr.bank) begin
          miss_bank = miss_bank + 1;
        end else if (model_code[p] != frame.hdr.code) begin
          miss_code = miss_code + 1;
        end else begin
          miss_shorten = miss_shorten + 1;
        end
      end else begin
        fresh = fresh + 1;
      end
      model_count[p] = 1;
      out = frame.data;
    end
    status.tx_count = TX_COUNT_W'(model_count[p]);
    model_valid[p] = 1'b1;
    model_bank[p] = frame.hdr.bank;
    model_code[p] = frame.hdr.code;
    model_shorten[p] = frame.hdr.shorten;
    for (int w = 0; w < WORDS_PER_FRAME; w++) begin
      model_stored[p][w] = out[w];
    end
    return status;
  endfunction

  // STIMULUS GENERATORS
  localparam int SHORTEN_CHOICES = 4;
  localparam logic [SHORTEN_CHOICES-1:0][SHORTEN_W-1:0] SHORTEN_VALUES = '{
      SHORTEN_W'(0),
      SHORTEN_W'(8),
      SHORTEN_W'(8 * Z),
      SHORTEN_W'(16 * Z)
  };

  function automatic logic [SHORTEN_W-1:0] random_shorten();
    return SHORTEN_VALUES[$urandom_range(SHORTEN_CHOICES-1)];
  endfunction

  function automatic logic [WORD_W-1:0] random_word(input data_mode_t mode, input int pattern);
    logic [WORD_W-1:0] word;
    for (int n = 0; n < WORD_LLRS; n++) begin
      int value;
      if (mode == DATA_RANDOM) begin
        value = int'($urandom_range(2 * LLR_MAX)) - LLR_MAX;
      end else begin
        case (pattern)
          0: value = LLR_MAX;
          1: value = -LLR_MAX;
          2: value = ($urandom_range(1) == 1) ? LLR_MAX : -LLR_MAX;
          default: begin
            value = int'($urandom_range(LLR_MAX, 12));
            value = ($urandom_range(1) == 1) ? value : -value;
          end
        endcase
      end
      word[n*LLR_W+:LLR_W] = llr_bits(value);
    end
    return word;
  endfunction

  function automatic frame_t random_frame(input phase_t phase, input int process);
    frame_t frame;
    logic   keep;
    int     field;
    int     pattern;
    frame.hdr.process = PROC_W'(process);
    frame.hdr.retx = ($urandom_range(99) < phase.retx_pct);
    frame.hdr.bank = 1'($urandom_range(1));
    frame.hdr.code = CODE_W'($urandom_range(MAX_CODES - 1));
    frame.hdr.shorten = random_shorten();
    // Frames on a valid process mostly keep its identity, and some
    // retransmissions change one field of it.
    keep = $urandom_range(99) < phase.same_id_pct;
    if (model_valid[process] && (frame.hdr.retx || keep)) begin
      frame.hdr.bank = model_bank[process];
      frame.hdr.code = model_code[process];
      frame.hdr.shorten = model_shorten[process];
      if (frame.hdr.retx && !keep) begin
        field = int'($urandom_range(2));
        case (field)
          0: frame.hdr.bank = !model_bank[process];
          1: frame.hdr.code = model_code[process] + CODE_W'($urandom_range(MAX_CODES - 1, 1));
          default: frame.hdr.shorten = model_shorten[process] ^ SHORTEN_W'(8);
        endcase
      end
    end
    frame.slot = LBUF_SLOT_W'($urandom_range(LBUF_SLOTS - 1));
    frame.desc = '0;
    frame.desc.entry = ENTRY_W'($urandom_range(MCS_ENTRIES - 1));
    frame.desc.bank = frame.hdr.bank;
    frame.desc.code = frame.hdr.code;
    frame.desc.shorten = frame.hdr.shorten;
    frame.desc.punct = 1'($urandom_range(1));
    frame.desc.max_iter = ITER_W'($urandom_range(MAX_ITER, 1));
    frame.desc.early_term = 1'($urandom_range(1));
    frame.desc.len_err = ($urandom_range(19) == 0);
    pattern = int'($urandom_range(3));
    for (int w = 0; w < WORDS_PER_FRAME; w++) begin
      frame.data[w] = random_word(phase.data, pattern);
    end
    return frame;
  endfunction

  // Flow control of one side for the next cycle
  int in_long_left = 0;
  int out_long_left = 0;

  function automatic logic flow_next(input flow_mode_t mode, input int cycle_now,
                                     inout int long_left, input logic is_output);
    case (mode)
      FLOW_ALWAYS: return 1'b1;
      FLOW_RANDOM: return $urandom_range(99) < 60;
      FLOW_ALTERNATE: return cycle_now % 2 == 0;
      FLOW_SWEEP: return (cycle_now % 6) != 0 && (cycle_now % 29) != 3;
      FLOW_SPARSE: return cycle_now % 4 == 1;
      FLOW_LONG: begin
        if (long_left > 0) begin
          long_left = long_left - 1;
          return 1'b0;
        end
        if ($urandom_range(99) < 3) begin
          long_left = int'($urandom_range(200, 20));
          if (is_output) begin
            long_stalls = long_stalls + 1;
          end
          return 1'b0;
        end
        return $urandom_range(99) < 85;
      end
      default: return 1'b1;
    endcase
  endfunction

  // BENCH STATE
  frame_t frame_q                  [$];  // decided, words not all sent
  word_t  expect_q                 [$];
  int     accept_q                 [$];  // input cycle of each expected word
  frame_t next_frame;
  int     in_word = 0;
  int     cycle = 0;
  int     idle_cycles = 0;
  int     phase_index = 0;
  phase_t phase;
  int     decided = 0;
  int     reset_left = 0;
  int     out_seen_cycle = -1;
  int     latency_min = 1 << 30;
  int     latency_max = 0;
  int     latency_bound_misses = 0;
  int     words_out = 0;
  int     refused_free_flow = 0;
  int     frame_end_cycle = -10;
  int     frame_end_process = -1;
  logic   done = 1'b0;

  function automatic int pick_process();
    case (phase.procs)
      PROC_ONE: return (decided / 40 + phase_index) % HARQ_PROCS;
      PROC_FEW: return (phase_index + 5 * int'($urandom_range(3))) % HARQ_PROCS;
      default:  return int'($urandom_range(HARQ_PROCS - 1));
    endcase
  endfunction

  function automatic int frames_waiting();
    return frame_q.size() - ((in_word > 0) ? 1 : 0);
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) begin
      seed = 0;
    end
    $display("btn_harq_tb Z=%0d seed %0d", Z, seed);
    phase = phase_setup(0);
    model_reset();
    reset_left = 4;
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      fail("watchdog");
      done <= 1'b1;
    end

    if (!i_rst_n) begin
      // RESET CYCLE
      model_reset();
      frame_q.delete();
      expect_q.delete();
      accept_q.delete();
      in_word = 0;
      out_seen_cycle = -1;
      reset_left = reset_left - 1;
      if (reset_left <= 0) begin
        i_rst_n <= 1'b1;
      end
      i_hdr_valid <= 1'b0;
      i_wr_valid  <= 1'b0;
      i_drop      <= 1'b0;
      i_flush     <= '0;
      i_bank_open <= 1'b0;
      i_wr_ready  <= 1'b0;
    end else begin
      logic                   transfer_in;
      logic                   transfer_out;
      logic  [HARQ_PROCS-1:0] before_events;
      logic                   same_process;
      int                     chance;
      string                  message;

      transfer_in  = i_wr_valid && o_wr_ready;
      transfer_out = o_wr_valid && i_wr_ready;

      // VALID FLAGS
      if (o_valid !== model_valid) begin
        fail($sformatf("cycle %0d: valid %h, expected %h", cycle, o_valid, model_valid));
      end

      // OUTPUT WORDS
      if (o_wr_valid && out_seen_cycle < 0) begin
        out_seen_cycle = cycle;
      end
      if (o_wr_valid && !i_wr_ready && o_wr_desc.harq.combined) begin
        stalled_combined = stalled_combined + 1;
      end
      if (transfer_out) begin
        word_t got;
        got = '{o_wr_slot, o_wr_word, o_wr_data, o_wr_last, o_wr_desc};
        if (expect_q.size() == 0) begin
          fail($sformatf("cycle %0d: unexpected word %0d", cycle, o_wr_word));
        end else begin
          word_t want;
          int latency;
          want = expect_q.pop_front();
          latency = out_seen_cycle - accept_q.pop_front();
          latency_min = (latency < latency_min) ? latency : latency_min;
          latency_max = (latency > latency_max) ? latency : latency_max;
          if (phase.out_flow == FLOW_ALWAYS && latency > LATENCY_MAX) begin
            latency_bound_misses = latency_bound_misses + 1;
          end
          if (got !== want) begin
            message = $sformatf(
                "cycle %0d: word %0d of process %0d is %h, expected %h",
                cycle,
                want.word,
                want.desc.harq.process,
                got,
                want
            );
            fail(message);
          end
        end
        words_out = words_out + 1;
        out_seen_cycle = -1;
      end

      // INPUT WORDS
      if (i_wr_valid && !o_wr_ready && phase.in_flow == FLOW_ALWAYS
          && phase.out_flow == FLOW_ALWAYS) begin
        refused_free_flow = refused_free_flow + 1;
      end
      if (transfer_in) begin
        accept_q.push_back(cycle);
        if (in_word == 0 && i_wr_desc.harq.combined
            && int'(i_wr_desc.harq.process) == frame_end_process
            && frame_end_cycle == cycle - 1) begin
          adjacent_combined = adjacent_combined + 1;
        end
        if (in_word == WORDS_PER_FRAME - 1) begin
          frame_end_cycle   = cycle;
          frame_end_process = int'(i_wr_desc.harq.process);
          void'(frame_q.pop_front());
          in_word = 0;
        end else begin
          in_word = in_word + 1;
        end
      end

      // DECISION
      if (i_hdr_valid) begin
        harq_status_t                                   want;
        logic         [WORDS_PER_FRAME-1:0][WORD_W-1:0] out;
        frame_t                                         frame;
        int                                             p;
        logic                                           old_bank;
        frame = next_frame;
        p = int'(frame.hdr.process);
        same_process = 1'b0;
        before_events = model_valid;
        old_bank = model_bank[p];
        want = model_decide(frame, out);
        if (o_hdr_status !== want || o_miss !== want.miss) begin
          message = $sformatf(
              "cycle %0d: process %0d status %h miss %0d, expected %h",
              cycle,
              p,
              o_hdr_status,
              o_miss,
              want
          );
          fail(message);
        end
        if (i_flush[p]) begin
          same_flush   = same_flush + 1;
          same_process = 1'b1;
        end
        if (i_drop && int'(i_drop_process) == p) begin
          same_drop = same_drop + 1;
          same_process = 1'b1;
        end
        if (i_bank_open && i_bank_open_bank == model_bank[p]) begin
          same_open_hit = same_open_hit + 1;
          same_process  = 1'b1;
        end else if (i_bank_open && before_events[p] && i_bank_open_bank == old_bank) begin
          same_open_moved = same_open_moved + 1;
        end
        if (same_process && want.combined) begin
          combined_then_cleared = combined_then_cleared + 1;
        end

        // The words carry the status the unit gave, as the ingress stores it.
        frame.desc.harq = o_hdr_status;
        frame_q.push_back(frame);
        for (int w = 0; w < WORDS_PER_FRAME; w++) begin
          word_t word;
          word = '{frame.slot, 3'(w), out[w], w == WORDS_PER_FRAME - 1, frame.desc};
          expect_q.push_back(word);
        end
        decided = decided + 1;
      end else if (o_miss !== 1'b0) begin
        fail($sformatf("cycle %0d: miss without a header", cycle));
      end

      // INVALIDATION
      model_valid = model_valid & ~i_flush;
      if (i_drop) begin
        model_valid[i_drop_process] = 1'b0;
      end
      if (i_bank_open) begin
        for (int p = 0; p < HARQ_PROCS; p++) begin
          if (model_bank[p] == i_bank_open_bank) begin
            model_valid[p] = 1'b0;
          end
        end
      end

      // PROGRESS
      if (transfer_in || transfer_out || expect_q.size() == 0) begin
        idle_cycles = 0;
      end else begin
        idle_cycles = idle_cycles + 1;
        if (idle_cycles == IDLE_LIMIT) begin
          fail($sformatf("cycle %0d: no progress for %0d cycles", cycle, IDLE_LIMIT));
          done <= 1'b1;
        end
      end

      // NEXT PHASE
      if (phase_index < PHASES && decided >= phase.frames && frame_q.size() == 0
          && expect_q.size() == 0) begin
        phase_index = phase_index + 1;
        decided = 0;
        if (phase_index == PHASES) begin
          done <= 1'b1;
        end else begin
          phase = phase_setup(phase_index);
          $display("phase %0d %s at cycle %0d", phase_index, phase_names[phase_index], cycle);
        end
      end

      // NEXT CYCLE
      i_hdr_valid <= 1'b0;
      i_drop      <= 1'b0;
      i_flush     <= '0;
      i_bank_open <= 1'b0;
      i_hdr       <= harq_hdr_t'({$urandom, $urandom});

      chance = int'($urandom_range(99));
      if (phase.reset_pct > 0 && in_word > 0 && model_valid != '0 && i_wr_valid
          && chance < phase.reset_pct) begin
        // RESET IN MID-FRAME
        mid_resets = mid_resets + 1;
        reset_left = int'($urandom_range(4, 1));
        i_rst_n <= 1'b0;
        i_wr_valid <= 1'b0;
      end else begin
        logic decide;
        logic aimed;
        int   choice;
        int   process;
        chance = int'($urandom_range(99));
        decide = !done && phase_index < PHASES && decided < phase.frames && frames_waiting() < AHEAD
            && (phase.in_flow == FLOW_ALWAYS || chance < 40);
        if (decide) begin
          next_frame = random_frame(phase, pick_process());
          i_hdr_valid <= 1'b1;
          i_hdr <= next_frame.hdr;
        end

        // Events aimed at the decided process
        chance  = int'($urandom_range(99));
        choice  = int'($urandom_range(3));
        process = int'(next_frame.hdr.process);
        aimed   = decide && chance < phase.same_cycle_pct;
        if (aimed) begin
          case (choice)
            0: i_flush <= (HARQ_PROCS'(1) << process) | HARQ_PROCS'($urandom & 1);
            1: begin
              i_drop <= 1'b1;
              i_drop_process <= PROC_W'(process);
            end
            2: begin
              i_bank_open <= 1'b1;
              i_bank_open_bank <= next_frame.hdr.bank;
            end
            default: begin
              // The decided frame moves its process to the other bank, which
              // is the one opened, so the process stays valid.
              if (model_valid[process]) begin
                next_frame.hdr.bank  = !model_bank[process];
                next_frame.desc.bank = next_frame.hdr.bank;
                i_hdr <= next_frame.hdr;
                i_bank_open <= 1'b1;
                i_bank_open_bank <= model_bank[process];
              end
            end
          endcase
        end

        // Events at random
        chance  = int'($urandom_range(999));
        choice  = int'($urandom_range(3));
        process = int'($urandom_range(HARQ_PROCS - 1));
        if (frame_q.size() > 0 && choice == 3) begin
          process = int'(frame_q[frame_q.size()-1].hdr.process);
        end
        if (!aimed && chance < phase.event_permille) begin
          case (choice)
            0: i_flush <= HARQ_PROCS'(1) << process;
            1: begin
              i_bank_open <= 1'b1;
              i_bank_open_bank <= 1'(process);
            end
            default: begin
              i_drop <= 1'b1;
              i_drop_process <= PROC_W'(process);
            end
          endcase
        end

        // Input word, held while refused
        if (!(i_wr_valid && !o_wr_ready)) begin
          if (frame_q.size() > 0 && flow_next(phase.in_flow, cycle, in_long_left, 1'b0)) begin
            frame_t frame;
            frame = frame_q[0];
            i_wr_valid <= 1'b1;
            i_wr_slot  <= frame.slot;
            i_wr_word  <= 3'(in_word);
            i_wr_data  <= frame.data[in_word];
            i_wr_last  <= in_word == WORDS_PER_FRAME - 1;
            i_wr_desc  <= frame.desc;
          end else begin
            i_wr_valid <= 1'b0;
            i_wr_data  <= WORD_W'({(WORD_W / 32 + 1) {$urandom}});
          end
        end
        i_wr_ready <= flow_next(phase.out_flow, cycle, out_long_left, 1'b1);
      end
    end
  end

  // RESULT
  initial begin
    string message;
    wait (done);
    repeat (2) @(posedge i_clk);
    $display("words %0d, latency %0d to %0d cycles, cycles %0d", words_out, latency_min,
             latency_max, cycle);
    $display("fresh %0d, combined %0d, count held at 3 %0d", fresh, combined, count_held);
    $display("miss on invalid %0d, bank %0d, code %0d, shorten %0d", miss_invalid, miss_bank,
             miss_code, miss_shorten);
    $display("saturated high %0d, low %0d", saturated_high, saturated_low);
    $display("same cycle flush %0d, drop %0d, open %0d, open after move %0d", same_flush,
             same_drop, same_open_hit, same_open_moved);
    $display("combined then cleared %0d, resets in mid-frame %0d", combined_then_cleared,
             mid_resets);
    $display("long stalls %0d, stalled combined words %0d, adjacent combined frames %0d",
             long_stalls, stalled_combined, adjacent_combined);

    if (phase_index != PHASES) begin
      fail("stopped before the last phase");
    end
    if (latency_bound_misses != 0) begin
      message = $sformatf("%0d words late with the output always ready", latency_bound_misses);
      fail(message);
    end
    if (refused_free_flow != 0) begin
      message = $sformatf("%0d input stalls with the output always ready", refused_free_flow);
      fail(message);
    end

    // SCENARIOS
    reached("fresh", fresh);
    reached("combined", combined);
    reached("count held at 3", count_held);
    reached("miss on invalid", miss_invalid);
    reached("miss on bank", miss_bank);
    reached("miss on code", miss_code);
    reached("miss on shorten", miss_shorten);
    reached("saturated high", saturated_high);
    reached("saturated low", saturated_low);
    reached("same cycle flush", same_flush);
    reached("same cycle drop", same_drop);
    reached("same cycle open", same_open_hit);
    reached("same cycle open after move", same_open_moved);
    reached("combined then cleared", combined_then_cleared);
    reached("reset in mid-frame", mid_resets);
    reached("long stall", long_stalls);
    reached("stalled combined word", stalled_combined);
    reached("adjacent combined frames", adjacent_combined);

    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL, %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
