// Dispatch of buffered frames to the load stages of the cores over the load bus.
module btn_disp
  import btn_pkg::*;
#(
    parameter int Z = 64,
    parameter int BUILD = BUILD_TRX,
    parameter int NUM_CORES = 8,
    parameter int SLOTS = 4,
    parameter int LBUF_SLOTS = 16,
    parameter int ROB_DEPTH = 72,
    localparam int ROB_OCC_W = $clog2(ROB_DEPTH + 1),
    localparam int LBUF_SLOT_W = $clog2(LBUF_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // LBUF ARRIVAL FIFO HEADS AND READ PORT, reads a cycle ahead
    input  logic        [          NUM_STREAMS-1:0]                  i_head_valid,
    input  logic        [          NUM_STREAMS-1:0][LBUF_SLOT_W-1:0] i_head_slot,
    input  frame_desc_t [          NUM_STREAMS-1:0]                  i_head_desc,
    output logic        [          NUM_STREAMS-1:0]                  o_head_pop,
    output logic                                                     o_lbuf_rd_en,
    output logic        [          LBUF_SLOT_W-1:0]                  o_lbuf_rd_slot,
    output logic        [                      1:0]                  o_lbuf_rd_pair,
    input  logic        [COLS_PER_BEAT*Z*LLR_W-1:0]                  i_lbuf_rd_data,
    output logic                                                     o_lbuf_free,
    output logic        [          LBUF_SLOT_W-1:0]                  o_lbuf_free_slot,

    // CODE TABLE ROWS, one cycle after the read
    output logic                                         o_row_rd_en,
    output logic                                         o_row_rd_bank,
    output logic      [       CODE_W-1:0]                o_row_rd_code,
    output logic      [              1:0]                o_row_rd_group,
    input  row_t      [ROWS_PER_BEAT-1:0]                i_row_rd_rows,
    input  code_cfg_t [    NUM_BANKS-1:0][MAX_CODES-1:0] i_code_cfg,

    // ROB ALLOCATION
    input  logic                                        i_rob_alloc_ready,
    input  logic       [      TAG_W-1:0]                i_rob_alloc_tag,
    output logic                                        o_rob_alloc,
    output rob_alloc_t                                  o_rob_alloc_info,
    input  logic       [NUM_STREAMS-1:0][ROB_OCC_W-1:0] i_rob_held,

    // POLICY
    input  disp_cfg_t                   i_cfg,
    output logic      [NUM_STREAMS-1:0] o_core_wait,

    // CORES
    input  logic        [            NUM_CORES-1:0]             i_core_park,
    input  logic        [            NUM_CORES-1:0]             i_stage_free,
    input  logic        [            NUM_CORES-1:0][ SLOTS-1:0] i_slot_free,
    input  logic        [            NUM_CORES-1:0]             i_slot_release,
    input  logic        [            NUM_CORES-1:0]             i_slot_release_stream,
    input  logic        [            NUM_CORES-1:0][STOP_W-1:0] i_next_stop,
    output logic        [            NUM_CORES-1:0]             o_load_valid,
    output logic        [                      1:0]             o_load_beat,
    output logic        [COLS_PER_BEAT*Z*LLR_W-1:0]             o_load_llr,
    output row_t        [        ROWS_PER_BEAT-1:0]             o_load_rows,
    output core_frame_t                                         o_load_frame,
    output logic        [            NUM_CORES-1:0]             o_core_loading
);

  localparam int CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int Z_SHIFT = $clog2(Z);
  localparam int LOAD_W = COLS_PER_BEAT * Z * LLR_W;
  localparam logic [1:0] LAST_BEAT = 2'(LOAD_BEATS - 1);
  localparam int CORE_UNITS = NUM_CORES * (SLOTS + 1);
  localparam int CORE_CNT_W = $clog2(CORE_UNITS + 1);
  localparam int ROB_FREE_W = ROB_OCC_W + 1;
  localparam logic [1:0] LOAD_GAP = 2'(LOAD_BEATS - 1);

  // STREAM HEADS
  // Each stream keeps its oldest buffered frame in a head register of its own,
  // so the choice between streams never waits on the arrival FIFO read.
  logic        [NUM_STREAMS-1:0]                  fifo_valid;
  logic        [NUM_STREAMS-1:0]                  head_valid_r;
  logic        [NUM_STREAMS-1:0]                  head_take;
  logic        [NUM_STREAMS-1:0][LBUF_SLOT_W-1:0] head_lbuf_slot_r;
  logic        [NUM_STREAMS-1:0]                  head_bank_r;
  logic        [NUM_STREAMS-1:0][     CODE_W-1:0] head_code_r;
  core_frame_t [NUM_STREAMS-1:0]                  head_frame_r;
  rob_alloc_t  [NUM_STREAMS-1:0]                  head_alloc_r;
  frame_desc_t [NUM_STREAMS-1:0]                  take_desc;
  code_cfg_t   [NUM_STREAMS-1:0]                  take_cfg;
  core_frame_t [NUM_STREAMS-1:0]                  take_frame;
  rob_alloc_t  [NUM_STREAMS-1:0]                  take_alloc;
  logic                                           decide;
  logic                                           pick_stream;

  always_comb begin
    fifo_valid = i_head_valid;
    if (BUILD != BUILD_RX2) begin
      fifo_valid[1] = 1'b0;
    end
    head_take = fifo_valid & ~head_valid_r;
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      take_desc[s]             = i_head_desc[s];
      take_cfg[s]              = i_code_cfg[take_desc[s].bank][take_desc[s].code];

      take_frame[s]            = '0;
      take_frame[s].rows       = take_cfg[s].rows;
      take_frame[s].offset     = take_cfg[s].offset;
      take_frame[s].order      = take_cfg[s].order;
      take_frame[s].max_iter   = take_desc[s].max_iter;
      take_frame[s].early_term = take_desc[s].early_term;
      take_frame[s].punct      = take_desc[s].punct;
      take_frame[s].shorten    = take_desc[s].shorten;
      take_frame[s].stream     = take_desc[s].stream;

      take_alloc[s]            = '0;
      take_alloc[s].stream     = take_desc[s].stream;
      take_alloc[s].entry      = take_desc[s].entry;
      take_alloc[s].bank       = take_desc[s].bank;
      take_alloc[s].len_err    = take_desc[s].len_err;
      take_alloc[s].harq       = take_desc[s].harq;
      take_alloc[s].out_bits   = (FLIP_W'(NUM_COLS) - FLIP_W'(take_cfg[s].rows)) << Z_SHIFT;
      take_alloc[s].out_bits   = take_alloc[s].out_bits - FLIP_W'(take_desc[s].shorten);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (head_take[s]) begin
          head_valid_r[s] <= 1'b1;
        end else if (decide && (pick_stream == 1'(s))) begin
          head_valid_r[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (head_take[s]) begin
        head_lbuf_slot_r[s] <= i_head_slot[s];
        head_bank_r[s]      <= take_desc[s].bank;
        head_code_r[s]      <= take_desc[s].code;
        head_frame_r[s]     <= take_frame[s];
        head_alloc_r[s]     <= take_alloc[s];
      end
    end
  end

  assign o_head_pop = head_take;

  // CORE KEYS
  // A core is a candidate while it is unparked, its load stage is free and no
  // load of ours is on its way there. The key ranks a core with a free slot
  // first, then by its next stop, then by its distance from the rotation
  // point, so every key is distinct and the smallest key is the choice.
  localparam int LEAVES = 1 << $clog2(NUM_CORES);
  localparam int KEY_W = 1 + STOP_W + CORE_W;

  logic [NUM_CORES-1:0]             held_r;  // decided, stage not yet taken
  logic [NUM_CORES-1:0]             core_open;
  logic [NUM_CORES-1:0][CORE_W-1:0] core_order;
  logic [NUM_CORES-1:0]             key_valid_r;
  logic [NUM_CORES-1:0][ KEY_W-1:0] key_r;
  logic [   CORE_W-1:0]             rotate_r;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core_open[c] = i_stage_free[c] & ~held_r[c] & ~i_core_park[c];
      if (c >= int'(rotate_r)) begin
        core_order[c] = CORE_W'(c - int'(rotate_r));
      end else begin
        core_order[c] = CORE_W'(c + NUM_CORES - int'(rotate_r));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_valid_r <= '0;
    end else begin
      key_valid_r <= core_open;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      key_r[c] <= {~|i_slot_free[c], i_next_stop[c], core_order[c]};
    end
  end

  // CORE CHOICE
  // A minimum tree over the registered keys, registered again, so the
  // candidate is two cycles old at the decision. Decisions are three cycles
  // apart, which lets the hold of the previous choice reach the keys, and the
  // decision checks the candidate's stage, hold and park bit once more in its
  // own cycle.
  logic [2*LEAVES-1:0]             node_valid;
  logic [2*LEAVES-1:0][ KEY_W-1:0] node_key;
  logic [2*LEAVES-1:0][CORE_W-1:0] node_core;
  logic                            cand_valid_r;
  logic [  CORE_W-1:0]             cand_core_r;

  always_comb begin
    node_valid = '0;
    node_key   = '0;
    node_core  = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      node_valid[LEAVES+c] = key_valid_r[c];
      node_key[LEAVES+c]   = key_r[c];
      node_core[LEAVES+c]  = CORE_W'(c);
    end
    for (int n = LEAVES - 1; n >= 1; n--) begin
      if (node_valid[2*n] && (!node_valid[2*n+1] || (node_key[2*n] < node_key[2*n+1]))) begin
        node_valid[n] = 1'b1;
        node_key[n]   = node_key[2*n];
        node_core[n]  = node_core[2*n];
      end else begin
        node_valid[n] = node_valid[2*n+1];
        node_key[n]   = node_key[2*n+1];
        node_core[n]  = node_core[2*n+1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_core_r  <= '0;
    end else begin
      cand_valid_r <= node_valid[1];
      cand_core_r  <= node_core[1];
    end
  end

  // LOADS ON THEIR WAY
  // A core stays out of the choice from the decision until its o_stage_free
  // falls, which also covers any pipeline registers on the load bus.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r   <= '0;
      rotate_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (decide && (cand_core_r == CORE_W'(c))) begin
          held_r[c] <= 1'b1;
        end else if (!i_stage_free[c]) begin
          held_r[c] <= 1'b0;
        end
      end
      if (decide) begin
        rotate_r <= (32'(cand_core_r) == NUM_CORES - 1) ? '0 : cand_core_r + 1'b1;
      end
    end
  end

  // CORE UNITS
  // The load stage and the slots of a core are its units. A stream holds a
  // unit from the decision until the core reports that its frame has left a
  // slot. Units are counted per core first, so the sums over the cores stay
  // short adder chains.
  localparam int UNIT_W = $clog2(SLOTS + 3);
  localparam int CORE_SIZE = SLOTS + 1;

  logic [  NUM_CORES-1:0][NUM_STREAMS-1:0][UNIT_W-1:0] units_r;
  logic [  NUM_CORES-1:0][     UNIT_W-1:0]             units_held;
  logic [  NUM_CORES-1:0][     UNIT_W-1:0]             units_open;
  logic [NUM_STREAMS-1:0][ CORE_CNT_W-1:0]             core_used;
  logic [ CORE_CNT_W-1:0]                              core_free;
  logic [ CORE_CNT_W-1:0]                              core_slots;
  logic [NUM_STREAMS-1:0][ CORE_CNT_W-1:0]             core_used_r;
  logic [ CORE_CNT_W-1:0]                              core_free_r;
  logic [ CORE_CNT_W-1:0]                              core_half_r;
  logic [  NUM_CORES-1:0][NUM_STREAMS-1:0]             unit_take;
  logic [  NUM_CORES-1:0][NUM_STREAMS-1:0]             unit_give;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        unit_take[c][s] = decide && (cand_core_r == CORE_W'(c)) && (pick_stream == 1'(s));
        unit_give[c][s] = i_slot_release[c] && (i_slot_release_stream[c] == 1'(s));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      units_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (unit_take[c][s] && !unit_give[c][s]) begin
            units_r[c][s] <= units_r[c][s] + 1'b1;
          end else if (unit_give[c][s] && !unit_take[c][s] && (units_r[c][s] != '0)) begin
            units_r[c][s] <= units_r[c][s] - 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    core_used  = '0;
    core_free  = '0;
    core_slots = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      units_held[c] = units_r[c][0] + units_r[c][1];
      units_open[c] = (32'(units_held[c]) >= CORE_SIZE) ? '0 : UNIT_W'(CORE_SIZE) - units_held[c];
      for (int s = 0; s < NUM_STREAMS; s++) begin
        core_used[s] = core_used[s] + CORE_CNT_W'(units_r[c][s]);
      end
      if (!i_core_park[c]) begin
        core_free  = core_free + CORE_CNT_W'(units_open[c]);
        core_slots = core_slots + CORE_CNT_W'(SLOTS);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_used_r <= '0;
      core_free_r <= '0;
      core_half_r <= '0;
    end else begin
      core_used_r <= core_used;
      core_free_r <= core_free;
      core_half_r <= core_slots >> 1;
    end
  end

  // RESERVES
  // A stream may take a unit while the free units exceed the other stream's
  // unmet reserve. The results are registered and one cycle old at the
  // decision, which the three-cycle spacing of decisions allows.
  logic [NUM_STREAMS-1:0]                 waiting;
  logic [NUM_STREAMS-1:0][CORE_CNT_W-1:0] core_rsv;
  logic [NUM_STREAMS-1:0][CORE_CNT_W-1:0] core_unmet;
  logic [NUM_STREAMS-1:0][ ROB_OCC_W-1:0] rob_unmet;
  logic [ ROB_FREE_W-1:0]                 rob_held_sum;
  logic [ ROB_FREE_W-1:0]                 rob_free;
  logic [NUM_STREAMS-1:0]                 allow_core_r;
  logic [NUM_STREAMS-1:0]                 allow_rob_r;

  assign waiting = head_valid_r | fifo_valid;

  always_comb begin
    rob_held_sum = ROB_FREE_W'(i_rob_held[0]) + ROB_FREE_W'(i_rob_held[1]);
    rob_free = (32'(rob_held_sum) >= ROB_DEPTH) ? '0 : ROB_FREE_W'(ROB_DEPTH) - rob_held_sum;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      core_rsv[s] = CORE_CNT_W'(i_cfg.rsv_core[s]);
      if (core_rsv[s] > core_half_r) begin
        core_rsv[s] = core_half_r;
      end
      core_unmet[s] = '0;
      if (waiting[s] && (core_rsv[s] > core_used_r[s])) begin
        core_unmet[s] = core_rsv[s] - core_used_r[s];
      end
      rob_unmet[s] = '0;
      if (waiting[s] && (ROB_OCC_W'(i_cfg.rsv_rob[s]) > i_rob_held[s])) begin
        rob_unmet[s] = ROB_OCC_W'(i_cfg.rsv_rob[s]) - i_rob_held[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allow_core_r <= '0;
      allow_rob_r  <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (BUILD == BUILD_RX2) begin
          allow_core_r[s] <= core_free_r > core_unmet[1-s];
          allow_rob_r[s]  <= i_rob_alloc_ready && (rob_free > ROB_FREE_W'(rob_unmet[1-s]));
        end else begin
          allow_core_r[s] <= 1'b1;
          allow_rob_r[s]  <= i_rob_alloc_ready;
        end
      end
    end
  end

  // WEIGHTED ROUND ROBIN
  logic [NUM_STREAMS-1:0] eligible;
  logic                   core_ok;
  logic                   turn_r;
  logic [   WEIGHT_W-1:0] taken_r;
  logic [   WEIGHT_W-1:0] taken_nxt;
  logic [            1:0] gap_r;

  assign eligible = head_valid_r & allow_core_r & allow_rob_r;
  assign core_ok = cand_valid_r & i_stage_free[cand_core_r] & ~held_r[cand_core_r]
      & ~i_core_park[cand_core_r];
  assign pick_stream = eligible[turn_r] ? turn_r : ~turn_r;
  assign decide = (gap_r == '0) & core_ok & (|eligible);

  // A stream passed over loses its turn, and the dispatch counts as the
  // first of the other stream's turn.
  always_comb begin
    taken_nxt = (pick_stream == turn_r) ? taken_r + 1'b1 : WEIGHT_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r  <= 1'b0;
      taken_r <= '0;
      gap_r   <= '0;
    end else begin
      if (decide) begin
        gap_r <= LOAD_GAP;
        if (taken_nxt >= i_cfg.weight[pick_stream]) begin
          turn_r  <= ~pick_stream;
          taken_r <= '0;
        end else begin
          turn_r  <= pick_stream;
          taken_r <= taken_nxt;
        end
      end else if (gap_r != '0) begin
        gap_r <= gap_r - 1'b1;
      end
    end
  end

  // ISSUE
  // The decision is registered before it allocates the ROB entry and starts
  // the reads, so park bits, stage flags and ROB state never reach the ROB in
  // one cycle.
  logic                          issue_valid_r;
  logic        [LBUF_SLOT_W-1:0] issue_lbuf_slot_r;
  logic                          issue_bank_r;
  logic        [     CODE_W-1:0] issue_code_r;
  logic        [     CORE_W-1:0] issue_core_r;
  core_frame_t                   issue_frame_r;
  rob_alloc_t                    issue_alloc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
    end else begin
      issue_valid_r <= decide;
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide) begin
      issue_lbuf_slot_r <= head_lbuf_slot_r[pick_stream];
      issue_bank_r      <= head_bank_r[pick_stream];
      issue_code_r      <= head_code_r[pick_stream];
      issue_core_r      <= cand_core_r;
      issue_frame_r     <= head_frame_r[pick_stream];
      issue_alloc_r     <= head_alloc_r[pick_stream];
    end
  end

  assign o_rob_alloc = issue_valid_r;
  assign o_rob_alloc_info = issue_alloc_r;

  // READ ISSUE
  logic                          rd_valid_r;
  logic                          rd_valid_nxt;
  logic        [            1:0] rd_beat_r;
  logic        [            1:0] rd_beat_nxt;
  logic        [LBUF_SLOT_W-1:0] rd_lbuf_slot_r;
  logic        [LBUF_SLOT_W-1:0] rd_lbuf_slot_nxt;
  logic                          rd_bank_r;
  logic        [     CODE_W-1:0] rd_code_r;
  logic        [     CORE_W-1:0] rd_core_r;
  core_frame_t                   rd_frame_r;

  always_comb begin
    rd_valid_nxt     = rd_valid_r;
    rd_beat_nxt      = rd_beat_r;
    rd_lbuf_slot_nxt = rd_lbuf_slot_r;
    if (issue_valid_r) begin
      rd_valid_nxt     = 1'b1;
      rd_beat_nxt      = '0;
      rd_lbuf_slot_nxt = issue_lbuf_slot_r;
    end else if (rd_valid_r) begin
      rd_valid_nxt = (rd_beat_r != LAST_BEAT);
      rd_beat_nxt  = rd_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_beat_r  <= '0;
    end else begin
      rd_valid_r <= rd_valid_nxt;
      rd_beat_r  <= rd_beat_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_lbuf_slot_r <= rd_lbuf_slot_nxt;
    if (issue_valid_r) begin
      rd_bank_r      <= issue_bank_r;
      rd_code_r      <= issue_code_r;
      rd_core_r      <= issue_core_r;
      rd_frame_r     <= issue_frame_r;
      rd_frame_r.tag <= i_rob_alloc_tag;
    end
  end

  // The LLR buffer registers its read addresses beside its RAM tiles, so it
  // gets each read one cycle ahead.
  assign o_lbuf_rd_en     = rd_valid_nxt;
  assign o_lbuf_rd_slot   = rd_lbuf_slot_nxt;
  assign o_lbuf_rd_pair   = rd_beat_nxt;
  assign o_lbuf_free      = rd_valid_r & (rd_beat_r == LAST_BEAT);
  assign o_lbuf_free_slot = rd_lbuf_slot_r;

  assign o_row_rd_en      = rd_valid_r;
  assign o_row_rd_bank    = rd_bank_r;
  assign o_row_rd_code    = rd_code_r;
  assign o_row_rd_group   = rd_beat_r;

  // READ RETURN
  logic                     ret_valid_r;
  logic        [       1:0] ret_beat_r;
  logic        [CORE_W-1:0] ret_core_r;
  core_frame_t              ret_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      ret_beat_r  <= rd_beat_r;
      ret_core_r  <= rd_core_r;
      ret_frame_r <= rd_frame_r;
    end
  end

  // LOAD BUS REGISTERS
  logic        [    NUM_CORES-1:0] load_valid_r;
  logic        [              1:0] load_beat_r;
  logic        [       LOAD_W-1:0] load_llr_r;
  row_t        [ROWS_PER_BEAT-1:0] load_rows_r;
  core_frame_t                     load_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        load_valid_r[c] <= ret_valid_r && (ret_core_r == CORE_W'(c));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ret_valid_r) begin
      load_beat_r  <= ret_beat_r;
      load_llr_r   <= i_lbuf_rd_data;
      load_rows_r  <= i_row_rd_rows;
      load_frame_r <= ret_frame_r;
    end
  end

  assign o_load_valid = load_valid_r;
  assign o_load_beat = load_beat_r;
  assign o_load_llr = load_llr_r;
  assign o_load_rows = load_rows_r;
  assign o_load_frame = load_frame_r;

  // A core with a load on its way counts as busy for CORE_STS
  assign o_core_loading = held_r;

  // GOVERNOR WAIT
  // A stream waits for the cores when its head frame would get a ROB entry,
  // no load is on its way, and no unparked core that it may load has an empty
  // stage or a free slot. A stream held back by the other stream's core
  // reserve may load no core.
  logic [  NUM_CORES-1:0] core_room;
  logic                   load_moving;
  logic [NUM_STREAMS-1:0] core_wait_r;

  assign load_moving = decide | issue_valid_r | rd_valid_r | ret_valid_r | (|load_valid_r)
      | (|held_r);

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core_room[c] = ~i_core_park[c] & (i_stage_free[c] | (|i_slot_free[c]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_wait_r <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        core_wait_r[s] <= head_valid_r[s] && allow_rob_r[s] && !load_moving
            && (!allow_core_r[s] || (core_room == '0));
      end
    end
  end

  assign o_core_wait = core_wait_r;

  // ASSERTIONS
  if ((1 << Z_SHIFT) != Z) begin : g_z_check
    $error("Z must be a power of two");
  end

`ifndef SYNTHESIS
  logic                          load_any;
  logic                          prev_read_r;
  logic        [            1:0] prev_pair_r;
  logic        [LBUF_SLOT_W-1:0] prev_slot_r;
  logic                          prev_load_any_r;
  logic        [  NUM_CORES-1:0] prev_valid_r;
  logic        [            1:0] prev_beat_r;
  core_frame_t                   prev_frame_r;
  logic        [  NUM_CORES-1:0] prev_stage_free_r;
  logic        [NUM_STREAMS-1:0] prev_no_room_r;
  logic        [  NUM_CORES-1:0] units_over;

  assign load_any = |o_load_valid;

  // The flags that start a check are cleared in reset, so that a reset of
  // one cycle does not carry a read or load of the reset cycle into the next.
  always_ff @(posedge i_clk) begin
    prev_read_r       <= i_rst_n && o_lbuf_rd_en;
    prev_pair_r       <= o_lbuf_rd_pair;
    prev_slot_r       <= o_lbuf_rd_slot;
    prev_load_any_r   <= i_rst_n && load_any;
    prev_valid_r      <= o_load_valid;
    prev_beat_r       <= o_load_beat;
    prev_frame_r      <= o_load_frame;
    prev_stage_free_r <= i_stage_free;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      prev_no_room_r[s] <= !load_moving && (!allow_core_r[s] || (core_room == '0));
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      units_over[c] = 32'(units_held[c]) > CORE_SIZE;
    end
  end

  a_pop_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_head_pop & ~i_head_valid) == '0);
  a_trx_stream0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (BUILD != BUILD_RX2) |-> !o_head_pop[1]);
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_checks
    a_head_stream :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_take[s] |-> (i_head_desc[s].stream == 1'(s)));
    a_code_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) head_take[s] |-> take_cfg[s].valid);
    a_head_stream_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r[s] |-> (head_frame_r[s].stream == 1'(s)));
    a_wait_no_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_core_wait[s] |-> prev_no_room_r[s] && (BUILD == BUILD_RX2 || s == 0));
  end
  a_alloc_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rob_alloc |-> i_rob_alloc_ready);
  a_decide_stage_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide |-> i_stage_free[cand_core_r] && !held_r[cand_core_r]);
  a_decide_unparked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |-> !i_core_park[cand_core_r]);
  a_decide_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |=> !decide ##1 !decide);
  a_decide_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |-> eligible[pick_stream]);
  a_turn_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide && eligible[turn_r] |-> (pick_stream == turn_r));
  a_issue_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_valid_r |-> !rd_valid_r || (rd_beat_r == LAST_BEAT));
  a_core_units :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) units_over == '0);
  a_read_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prev_read_r && (prev_pair_r != LAST_BEAT) |->
      o_lbuf_rd_en && (o_lbuf_rd_pair == prev_pair_r + 2'd1) && (o_lbuf_rd_slot == prev_slot_r));
  a_read_pair_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lbuf_rd_en |-> (o_lbuf_rd_pair <= LAST_BEAT));
  a_load_one_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_load_valid));
  a_load_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prev_load_any_r && (prev_beat_r != LAST_BEAT) |->
      (o_load_valid == prev_valid_r) && (o_load_beat == prev_beat_r + 2'd1) &&
      (o_load_frame == prev_frame_r));
  a_load_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_any && !prev_load_any_r |-> (o_load_beat == 2'd0));
  a_load_to_free_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_any && (o_load_beat == 2'd0) |-> ((o_load_valid & ~(held_r & prev_stage_free_r)) == '0));
`endif

endmodule
