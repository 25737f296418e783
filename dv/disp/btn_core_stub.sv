// Behavioural stand-in for a decoder core's load stage, slots and result stage.
module btn_core_stub
  import btn_pkg::*;
#(
    parameter int Z = 4,
    parameter int SLOTS = 4,
    parameter int ITER_BASE = 2,  // iterations drawn from ITER_BASE + [0, ITER_SPAN)
    parameter int ITER_SPAN = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOAD BUS
    input  logic                                    i_load_valid,
    input  logic        [                      1:0] i_load_beat,
    input  logic        [COLS_PER_BEAT*Z*LLR_W-1:0] i_load_llr,
    input  row_t        [        ROWS_PER_BEAT-1:0] i_load_rows,
    input  core_frame_t                             i_load_frame,
    output logic                                    o_stage_free,
    output logic        [                SLOTS-1:0] o_slot_free,
    output logic                                    o_idle,
    output logic                                    o_slot_release,
    output logic                                    o_slot_release_stream,
    output logic        [               STOP_W-1:0] o_next_stop,

    // ITERATION LIMIT PER STREAM
    input logic [NUM_STREAMS-1:0][ITER_W-1:0] i_limit,

    // UNLOAD BUS
    output logic                               o_done,
    input  logic                               i_unload_start,
    output logic                               o_unload_valid,
    output logic         [                1:0] o_unload_beat,
    output logic         [COLS_PER_BEAT*Z-1:0] o_unload_data,
    output core_status_t                       o_unload_status
);

  localparam int BEAT_W = COLS_PER_BEAT * Z;
  localparam int LAST_STEP = UNLOAD_LATENCY + UNLOAD_BEATS - 1;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_RUN,
    SLOT_DONE
  } slot_state_t;

  // STATE
  logic        [               1:0] phase_r;
  int unsigned                      cycle_r;
  logic                             stage_full_r;
  logic        [               1:0] stage_beats_r;
  core_frame_t                      stage_frame_r;
  slot_state_t [         SLOTS-1:0] slot_state_r;
  logic        [         SLOTS-1:0][31:0] slot_left_r;
  logic        [         SLOTS-1:0][31:0] slot_bound_r;
  logic        [         SLOTS-1:0][31:0] slot_stop_r;
  core_frame_t [         SLOTS-1:0] slot_frame_r;
  logic        [         SLOTS-1:0][ITER_W-1:0] slot_iter_r;
  logic        [         SLOTS-1:0] slot_cut_r;
  logic                             result_full_r;
  logic                             result_started_r;
  logic        [               2:0] unload_step_r;
  core_frame_t                      result_frame_r;
  logic        [        ITER_W-1:0] result_iter_r;
  logic                             result_cut_r;
  logic                             release_r;
  logic                             release_stream_r;
  logic        [        STOP_W-1:0] next_stop_r;

  // SLOT CHOICE FOR THE RESULT STAGE
  // Done slots take the result stage in stop order, each in its own phase.
  function automatic logic oldest_done(input int slot);
    for (int other = 0; other < SLOTS; other++) begin
      if ((other != slot) && (slot_state_r[other] == SLOT_DONE)
          && (slot_stop_r[other] < slot_stop_r[slot])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r          <= '0;
      cycle_r          <= 0;
      stage_full_r     <= 1'b0;
      stage_beats_r    <= '0;
      slot_state_r     <= '{default: SLOT_FREE};
      result_full_r    <= 1'b0;
      result_started_r <= 1'b0;
      unload_step_r    <= '0;
      release_r        <= 1'b0;
      next_stop_r      <= '0;
    end else begin
      logic        result_busy;
      logic        stage_ready;
      int unsigned bound;

      phase_r     <= phase_r + 1'b1;
      cycle_r     <= cycle_r + 1;
      release_r   <= 1'b0;
      result_busy = result_full_r;
      stage_ready = stage_full_r && (stage_beats_r == 2'(LOAD_BEATS));

      // LOAD STAGE
      if (i_load_valid) begin
        if (i_load_beat == 2'd0) begin
          stage_full_r  <= 1'b1;
          stage_beats_r <= 2'd1;
          stage_frame_r <= i_load_frame;
        end else begin
          stage_beats_r <= stage_beats_r + 1'b1;
        end
      end

      // SLOTS
      for (int s = 0; s < SLOTS; s++) begin
        logic owned;
        logic emptied;
        owned   = (phase_r == 2'(s));
        emptied = (slot_state_r[s] == SLOT_FREE);
        if (slot_state_r[s] == SLOT_RUN) begin
          slot_left_r[s]  <= slot_left_r[s] - 1;
          slot_bound_r[s] <= (slot_bound_r[s] > 0) ? slot_bound_r[s] - 1 : 0;
          if (slot_left_r[s] == 1) begin
            slot_state_r[s] <= SLOT_DONE;
            slot_stop_r[s]  <= cycle_r;
          end
        end
        if (owned && (slot_state_r[s] == SLOT_DONE) && !result_busy && oldest_done(s)) begin
          result_busy      = 1'b1;
          emptied          = 1'b1;
          result_full_r    <= 1'b1;
          result_frame_r   <= slot_frame_r[s];
          result_iter_r    <= slot_iter_r[s];
          result_cut_r     <= slot_cut_r[s];
          release_r        <= 1'b1;
          release_stream_r <= slot_frame_r[s].stream;
          slot_state_r[s]  <= SLOT_FREE;
        end
        if (owned && emptied && stage_ready) begin
          logic [ITER_W-1:0] limit;
          logic [ITER_W-1:0] cap;
          int                draw;
          limit = i_limit[stage_frame_r.stream];
          cap   = (limit < ITER_W'(2)) ? ITER_W'(2) : limit;
          if (cap > stage_frame_r.max_iter) begin
            cap = stage_frame_r.max_iter;
          end
          draw = ITER_BASE + int'($urandom % ITER_SPAN);
          stage_ready      = 1'b0;
          stage_full_r     <= 1'b0;
          slot_state_r[s]  <= SLOT_RUN;
          slot_frame_r[s]  <= stage_frame_r;
          slot_iter_r[s]   <= (draw > int'(cap)) ? cap : ITER_W'(draw);
          slot_cut_r[s]    <= (draw > int'(cap)) && (cap < stage_frame_r.max_iter);
          slot_left_r[s]   <= 4 * int'(stage_frame_r.rows) * ((draw > int'(cap)) ? int'(cap) : draw);
          slot_bound_r[s]  <= 4 * int'(stage_frame_r.rows) * int'(cap);
        end
      end

      // RESULT STAGE
      if (i_unload_start) begin
        result_started_r <= 1'b1;
        unload_step_r    <= 3'd1;
      end else if (unload_step_r == 3'(LAST_STEP)) begin
        unload_step_r    <= '0;
        result_full_r    <= 1'b0;
        result_started_r <= 1'b0;
      end else if (unload_step_r != '0) begin
        unload_step_r <= unload_step_r + 1'b1;
      end

      // NEXT STOP
      bound = (1 << STOP_W) - 1;
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_state_r[s] != SLOT_RUN) begin
          bound = 0;
        end else if (slot_bound_r[s] < bound) begin
          bound = slot_bound_r[s];
        end
      end
      next_stop_r <= STOP_W'(bound);
    end
  end

  // OUTPUTS
  always_comb begin
    o_stage_free = !stage_full_r;
    o_idle       = !stage_full_r && !result_full_r;
    for (int s = 0; s < SLOTS; s++) begin
      o_slot_free[s] = (slot_state_r[s] == SLOT_FREE);
      if (slot_state_r[s] != SLOT_FREE) begin
        o_idle = 1'b0;
      end
    end
  end

  assign o_slot_release        = release_r;
  assign o_slot_release_stream = release_stream_r;
  assign o_next_stop           = next_stop_r;
  assign o_done                = result_full_r && !result_started_r;

  // Every beat carries the ROB entry, so the testbench can follow the data.
  always_comb begin
    o_unload_valid             = unload_step_r >= 3'(UNLOAD_LATENCY);
    o_unload_beat              = 2'(unload_step_r - 3'(UNLOAD_LATENCY));
    o_unload_data              = {(BEAT_W / 16) {result_frame_r.tag, 7'h55, o_unload_beat}};
    o_unload_status            = '0;
    o_unload_status.iterations = result_iter_r;
    o_unload_status.parity_ok  = 1'b1;
    o_unload_status.gov_cut    = result_cut_r;
    o_unload_status.tag        = result_frame_r.tag;
  end

  // ASSERTIONS
  logic prev_stage_free_r;

  always_ff @(posedge i_clk) begin
    prev_stage_free_r <= o_stage_free;
  end

  a_load_into_free_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_valid && (i_load_beat == 2'd0) |-> prev_stage_free_r);
  a_load_beats_follow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_valid && (i_load_beat != 2'd0) |-> stage_full_r && (stage_beats_r == i_load_beat));
  a_start_while_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_unload_start |-> o_done);

endmodule
