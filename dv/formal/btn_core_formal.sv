// One decoder core with a free load bus, a free limit and a free unload start, for the completion and wait bounds.
module btn_core_formal
  import btn_pkg::*;
#(
    parameter int Z = 4,
    parameter int SLOTS = 2,
    parameter int NUM_CORES = 2,
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // FREE LOAD BUS
    input logic                                    i_load_go,
    input logic        [COLS_PER_BEAT*Z*LLR_W-1:0] i_load_llr,
    input row_t        [        ROWS_PER_BEAT-1:0] i_load_rows,
    input core_frame_t                             i_load_frame,

    // FREE LIMIT AND UNLOAD START
    input logic [NUM_STREAMS-1:0][ITER_W-1:0] i_limit,
    input logic                               i_unload_go
);

  import btn_core_pkg::*;

  localparam int COUNT_W = 10;
  localparam int BOUND_SLACK = 8;
  localparam int STOP_SLACK = 7;
  localparam int DONE_WAIT_MAX = (NUM_CORES - 1) * UNLOAD_BEATS;
  localparam int ROUND = DONE_WAIT_MAX + UNLOAD_LATENCY + UNLOAD_BEATS - 1;

  // RESET IN THE FIRST CYCLE ONLY
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // LOAD BUS
  // Three beats in a row into a free stage, with the frame settings on beat 0.
  logic       load_busy_r;
  logic [1:0] load_beat_r;
  logic       load_valid;
  logic [1:0] load_beat;
  logic       stage_free;

  always_comb begin
    load_valid = load_busy_r || (i_load_go && stage_free);
    load_beat  = load_busy_r ? load_beat_r : 2'd0;
    if (i_rst_n && !load_busy_r && i_load_go && stage_free) begin
      assume ((i_load_frame.rows >= ROWS_W'(MIN_ROWS)) && (i_load_frame.rows <= ROWS_W'(MAX_ROWS)));
      assume ((i_load_frame.max_iter != '0) && (i_load_frame.max_iter <= ITER_W'(MAX_ITER)));
      for (int layer = 0; layer < MAX_ROWS; layer++) begin
        if (layer < int'(i_load_frame.rows)) begin
          assume (i_load_frame.order[layer] < i_load_frame.rows);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_busy_r <= 1'b0;
      load_beat_r <= '0;
    end else if (load_valid) begin
      load_busy_r <= (load_beat != 2'(LOAD_BEATS - 1));
      load_beat_r <= load_beat + 2'd1;
    end
  end

  // UNLOAD START
  // The ROB starts a done core within the beats of the other cores.
  logic               done;
  logic               unload_start;
  logic [COUNT_W-1:0] done_wait_r;

  assign unload_start = i_unload_go && done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_wait_r <= '0;
    end else begin
      done_wait_r <= (done && !unload_start) ? done_wait_r + 1'b1 : '0;
    end
  end

  always_comb begin
    if (i_rst_n && done && 32'(done_wait_r) >= DONE_WAIT_MAX) begin
      assume (i_unload_go);
    end
  end

  // DEVICE UNDER PROOF
  btn_core #(
      .Z(Z),
      .SLOTS(SLOTS),
      .NUM_CORES(NUM_CORES)
  ) u_core (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load_valid(load_valid),
      .i_load_beat(load_beat),
      .i_load_llr(i_load_llr),
      .i_load_rows(i_load_rows),
      .i_load_frame(i_load_frame),
      .o_stage_free(stage_free),
      .o_slot_free(),
      .o_idle(),
      .o_slot_release(),
      .o_slot_release_stream(),
      .o_next_stop(),
      .i_limit(i_limit),
      .o_done(done),
      .i_unload_start(unload_start),
      .o_unload_valid(),
      .o_unload_beat(),
      .o_unload_data(),
      .o_unload_status()
  );

  // FRAME IN THE STAGE
  // Row count and max_iter as sent on beat 0.
  logic [ROWS_W-1:0] staged_rows_r;
  logic [ITER_W-1:0] staged_max_iter_r;
  logic              load_first;
  logic              enter;
  logic [SLOT_W-1:0] enter_slot;

  assign load_first = load_valid && (load_beat == 2'd0);
  assign enter      = u_core.enter;
  assign enter_slot = u_core.enter_slot;

  always_ff @(posedge i_clk) begin
    if (load_first) begin
      staged_rows_r     <= i_load_frame.rows;
      staged_max_iter_r <= i_load_frame.max_iter;
    end
  end

  // COMPLETION BOUND
  // Counted per slot from the cycle after the frame's entry to its stop.
  logic [SLOTS-1:0]              running_r;
  logic [SLOTS-1:0][COUNT_W-1:0] run_cycles_r;
  logic [SLOTS-1:0][COUNT_W-1:0] bound_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (enter && (enter_slot == SLOT_W'(slot))) begin
          running_r[slot] <= 1'b1;
          run_cycles_r[slot] <= COUNT_W'(1);
          bound_r[slot]      <= COUNT_W'(4 * int'(staged_rows_r) * int'(staged_max_iter_r)
                                         + BOUND_SLACK);
        end else if (running_r[slot]) begin
          if (u_core.state_r[slot] != SLOT_RUN) begin
            running_r[slot] <= 1'b0;
          end else begin
            run_cycles_r[slot] <= run_cycles_r[slot] + 1'b1;
          end
        end
      end
    end
  end

  // LAYER ISSUES SINCE ENTRY
  // A running slot issues one layer every four cycles, and each issue ends
  // an iteration only after the frame's row count of them.
  logic [SLOTS-1:0][COUNT_W-1:0] issued_r;
  logic [SLOTS-1:0][ ROWS_W-1:0] rows_r;
  logic [SLOTS-1:0][ ITER_W-1:0] max_iter_r;
  logic [SLOTS-1:0]              last_in_flight;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (enter && (enter_slot == SLOT_W'(slot))) begin
        issued_r[slot]   <= '0;
        rows_r[slot]     <= staged_rows_r;
        max_iter_r[slot] <= staged_max_iter_r;
      end else if (u_core.p0_go && (u_core.p0_slot == SLOT_W'(slot))) begin
        issued_r[slot] <= issued_r[slot] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      last_in_flight[slot] =
          (u_core.p1_valid_r && u_core.p1_last_r && (u_core.p1_slot_r == SLOT_W'(slot)))
          || (u_core.p2_valid_r && u_core.p2_last_r && (u_core.p2_slot_r == SLOT_W'(slot)))
          || (u_core.p3_valid_r && u_core.p3_last_r && (u_core.p3_slot_r == SLOT_W'(slot)))
          || (u_core.p4_valid_r && u_core.p4_last_r && (u_core.p4_slot_r == SLOT_W'(slot)));
    end
  end

  // RESULT STAGE OCCUPANCY
  // Cycles since the frame in the result stage moved in, 0 when it is empty.
  // The stage is free again within ROUND cycles of a move.
  logic               result_valid;
  logic [COUNT_W-1:0] result_age_r;
  logic [COUNT_W-1:0] result_left;  // cycles to the next possible move

  assign result_valid = u_core.u_unload.valid_r;
  assign result_left  = result_valid ? COUNT_W'(ROUND) - result_age_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_age_r <= '0;
    end else if (u_core.move) begin
      result_age_r <= COUNT_W'(1);
    end else begin
      result_age_r <= (result_valid && !u_core.u_unload.last_read) ? result_age_r + 1'b1 : '0;
    end
  end

  // RESULT-STAGE WAIT
  // A done slot waits for the frame in the result stage and for every done
  // slot ahead of it in stop order, each for at most ROUND cycles. Its
  // budget is set in its first done cycle and counts down.
  logic [SLOTS-1:0][COUNT_W-1:0] wait_r;
  logic [SLOTS-1:0][COUNT_W-1:0] budget_r;
  logic [SLOTS-1:0][COUNT_W-1:0] initial_r;
  logic [SLOTS-1:0][COUNT_W-1:0] ahead;  // done slots before this one in stop order
  logic [SLOTS-1:0]              first_done;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      first_done[slot] = u_core.stop_r && (u_core.stop_slot_r == SLOT_W'(slot));
      ahead[slot] = COUNT_W'(u_core.u_turn.count_r);
      for (int entry = SLOTS - 1; entry >= 0; entry--) begin
        if ((32'(entry) < 32'(u_core.u_turn.count_r))
            && (u_core.u_turn.queue_r[entry] == SLOT_W'(slot))) begin
          ahead[slot] = COUNT_W'(entry);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (first_done[slot]) begin
        wait_r[slot]    <= COUNT_W'(1);
        budget_r[slot]  <= result_left + ahead[slot] * COUNT_W'(ROUND) - 1'b1;
        initial_r[slot] <= result_left + ahead[slot] * COUNT_W'(ROUND);
      end else if (u_core.state_r[slot] == SLOT_DONE) begin
        wait_r[slot]   <= wait_r[slot] + 1'b1;
        budget_r[slot] <= budget_r[slot] - 1'b1;
      end
    end
  end

  // STAGE WAIT
  // The bound is taken in the stage's first full cycle, as in btn_core. Until
  // the entry the frame waits for a free slot, for the result stage behind a
  // done slot, or for the first stop of a running slot and then the result
  // stage.
  logic               stage_full;
  logic [COUNT_W-1:0] stage_wait_r;
  logic [COUNT_W-1:0] stage_bound_r;
  logic [COUNT_W-1:0] earliest_stop;
  logic [COUNT_W-1:0] entry_left;  // cycles to the entry at most
  logic               any_free;
  logic               any_done;

  assign stage_full = u_core.stage_full;

  always_comb begin
    earliest_stop = '1;
    entry_left    = '1;
    any_free      = 1'b0;
    any_done      = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (u_core.state_r[slot] == SLOT_RUN) begin
        if (COUNT_W'(u_core.u_turn.left_r[slot]) + COUNT_W'(STOP_SLACK) < earliest_stop) begin
          earliest_stop = COUNT_W'(u_core.u_turn.left_r[slot]) + COUNT_W'(STOP_SLACK);
        end
        if (bound_r[slot] - run_cycles_r[slot] + COUNT_W'(ROUND - 1) < entry_left) begin
          entry_left = bound_r[slot] - run_cycles_r[slot] + COUNT_W'(ROUND - 1);
        end
      end else begin
        earliest_stop = '0;
      end
      any_free = any_free || (u_core.state_r[slot] == SLOT_FREE);
      any_done = any_done || (u_core.state_r[slot] == SLOT_DONE);
    end
    if (any_done) entry_left = result_left;
    if (any_free) entry_left = '0;
  end

  always_ff @(posedge i_clk) begin
    stage_wait_r <= stage_full ? stage_wait_r + 1'b1 : '0;
    if (stage_full && (stage_wait_r == '0)) begin
      stage_bound_r <= earliest_stop + COUNT_W'(ROUND);
    end
  end

  // HELPER INVARIANTS
  always_comb begin
    if (i_rst_n) begin
      // load bus and stage
      assert (stage_free == !u_core.u_stage.busy_r);
      if (load_busy_r) begin
        assert (u_core.u_stage.busy_r && !u_core.u_stage.full_r);
        assert (load_beat_r != 2'd0);
      end
      if (u_core.u_stage.busy_r && !u_core.u_stage.full_r) begin
        assert (load_busy_r);
      end
      if (u_core.u_stage.busy_r) begin
        assert (u_core.stage_frame.rows == staged_rows_r);
        assert (u_core.stage_frame.max_iter == staged_max_iter_r);
        assert (staged_rows_r >= ROWS_W'(MIN_ROWS) && staged_rows_r <= ROWS_W'(MAX_ROWS));
        assert (staged_max_iter_r != '0 && staged_max_iter_r <= ITER_W'(MAX_ITER));
        assert (u_core.stage_budget == STOP_W'(4 * int'(staged_rows_r) * int'(staged_max_iter_r)));
      end

      // pipeline
      if (u_core.p1_valid_r) begin
        assert ((u_core.state_r[u_core.p1_slot_r] == SLOT_RUN)
                || (u_core.state_r[u_core.p1_slot_r] == SLOT_DONE));
      end
      if (u_core.p2_valid_r) begin
        assert (u_core.state_r[u_core.p2_slot_r] == SLOT_RUN);
      end
      if (u_core.p3_valid_r) begin
        assert (u_core.state_r[u_core.p3_slot_r] == SLOT_RUN);
      end
      if (u_core.p4_valid_r) begin
        assert (u_core.state_r[u_core.p4_slot_r] == SLOT_RUN);
      end
      if (u_core.stop_r) begin
        assert (u_core.state_r[u_core.stop_slot_r] == SLOT_DONE);
      end

      // running slots
      for (int slot = 0; slot < SLOTS; slot++) begin
        assert ((u_core.state_r[slot] == SLOT_FREE) || (u_core.state_r[slot] == SLOT_RUN)
                || (u_core.state_r[slot] == SLOT_DONE));
        if (u_core.state_r[slot] == SLOT_RUN) begin
          assert (running_r[slot]);
          assert (u_core.frame_r[slot].rows == rows_r[slot]);
          assert (u_core.frame_r[slot].max_iter == max_iter_r[slot]);
          assert (rows_r[slot] >= ROWS_W'(MIN_ROWS) && rows_r[slot] <= ROWS_W'(MAX_ROWS));
          assert (max_iter_r[slot] != '0 && max_iter_r[slot] <= ITER_W'(MAX_ITER));
          assert (bound_r[slot] == COUNT_W'(4 * int'(rows_r[slot]) * int'(max_iter_r[slot])
                                            + BOUND_SLACK));
          assert (u_core.layer_r[slot] < rows_r[slot]);
          assert (u_core.iter_r[slot] < max_iter_r[slot]);
          assert (issued_r[slot] == COUNT_W'(u_core.iter_r[slot]) * COUNT_W'(rows_r[slot])
                                    + COUNT_W'(u_core.layer_r[slot])
                                    + (last_in_flight[slot] ? COUNT_W'(rows_r[slot]) : '0));
          assert (u_core.layer_r[slot] == '0 || !last_in_flight[slot]);
          assert (run_cycles_r[slot] <= 4 * issued_r[slot] + 4);
          assert (run_cycles_r[slot] != '0);
          if (run_cycles_r[slot] <= bound_r[slot] - COUNT_W'(BOUND_SLACK - 1)) begin
            assert (COUNT_W'(u_core.u_turn.left_r[slot])
                    == bound_r[slot] - COUNT_W'(BOUND_SLACK - 1) - run_cycles_r[slot]);
          end else begin
            assert (u_core.u_turn.left_r[slot] == '0);
          end
        end
      end

      // result stage
      assert (done == (result_valid && !u_core.u_unload.started_r));
      if (!result_valid) begin
        assert (result_age_r == '0);
      end
      if (result_valid && !u_core.u_unload.started_r) begin
        assert (result_age_r == done_wait_r + 1'b1);
      end
      if (result_valid && u_core.u_unload.started_r) begin
        assert (u_core.u_unload.reading_r);
        assert (result_age_r <= COUNT_W'(DONE_WAIT_MAX + 2) + COUNT_W'(u_core.u_unload.read_beat_r));
      end
      if (u_core.u_unload.reading_r) begin
        assert (result_valid && u_core.u_unload.started_r);
        assert (u_core.u_unload.read_beat_r < 2'(UNLOAD_BEATS));
      end
      if (!done) begin
        assert (done_wait_r == '0);
      end
      assert (32'(done_wait_r) <= DONE_WAIT_MAX);

      // stop order
      assert (32'(u_core.u_turn.count_r) + (u_core.stop_r ? 1 : 0) <= SLOTS);
      for (int entry = 0; entry < SLOTS; entry++) begin
        if (32'(entry) < 32'(u_core.u_turn.count_r)) begin
          assert (u_core.state_r[u_core.u_turn.queue_r[entry]] == SLOT_DONE);
          assert (!(u_core.stop_r && (u_core.u_turn.queue_r[entry] == u_core.stop_slot_r)));
          for (int other = 0; other < entry; other++) begin
            assert (u_core.u_turn.queue_r[other] != u_core.u_turn.queue_r[entry]);
          end
        end
      end

      // done slots
      for (int slot = 0; slot < SLOTS; slot++) begin
        if ((u_core.state_r[slot] == SLOT_DONE) && !first_done[slot]) begin
          assert (ahead[slot] < COUNT_W'(u_core.u_turn.count_r));
          assert (32'(budget_r[slot]) >= 32'(result_left) + 32'(ahead[slot]) * ROUND);
          assert (budget_r[slot] <= initial_r[slot]);
          assert (32'(wait_r[slot]) + 32'(budget_r[slot]) == 32'(initial_r[slot]));
          assert (32'(initial_r[slot]) <= SLOTS * ROUND - 1);
        end
      end

      // staged frame
      if (stage_full) begin
        assert (u_core.u_stage.busy_r);
        if (stage_wait_r != '0) begin
          assert (32'(stage_bound_r) >= 32'(stage_wait_r) + 32'(entry_left));
        end else begin
          assert (32'(earliest_stop) + ROUND >= 32'(entry_left) + 1);
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (running_r[slot]) begin
          assert (run_cycles_r[slot] < bound_r[slot]);
        end
        if ((u_core.state_r[slot] == SLOT_DONE) && !first_done[slot]) begin
          assert (32'(wait_r[slot]) <= SLOTS * ROUND);
        end
      end
      if (stage_full && (stage_wait_r != '0)) begin
        assert (stage_wait_r <= stage_bound_r);
      end
    end
  end

  // REACHABILITY
`ifdef FORMAL_COVER
  always_comb begin
    if (i_rst_n) begin
      cover (running_r[0] && (u_core.iter_r[0] == ITER_W'(2)));
      cover (unload_start && (max_iter_r[0] == ITER_W'(3)));
      cover (u_core.stop_r && u_core.enter && (u_core.enter_slot == u_core.stop_slot_r));
      cover ((u_core.state_r[1] == SLOT_DONE) && !first_done[1] && stage_full);
    end
  end
`endif

endmodule
