// One decoder core with a free load bus, a free limit and a free unload start, for the completion bound.
module btn_core_formal
  import btn_pkg::*;
#(
    parameter int Z = 4,
    parameter int SLOTS = 2,
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // FREE LOAD BUS
    input logic                                    i_load_go,
    input logic        [               SLOT_W-1:0] i_load_slot,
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

  // RESET IN THE FIRST CYCLE ONLY
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // LOAD BUS
  // Three beats in a row to a free slot, with the frame settings held.
  logic                     load_busy_r;
  logic        [       1:0] load_beat_r;
  logic        [SLOT_W-1:0] load_slot_r;
  core_frame_t              load_frame_r;
  logic                     load_valid;
  logic        [       1:0] load_beat;
  logic        [SLOT_W-1:0] load_slot;
  core_frame_t              load_frame;
  logic        [ SLOTS-1:0] slot_free;

  always_comb begin
    load_valid = load_busy_r || i_load_go;
    load_beat  = load_busy_r ? load_beat_r : 2'd0;
    load_slot  = load_busy_r ? load_slot_r : i_load_slot;
    load_frame = load_busy_r ? load_frame_r : i_load_frame;
    if (i_rst_n && !load_busy_r && i_load_go) begin
      assume (32'(i_load_slot) < SLOTS);
      assume (slot_free[i_load_slot]);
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
    if (load_valid) begin
      load_slot_r  <= load_slot;
      load_frame_r <= load_frame;
    end
  end

  // UNLOAD START
  // The ROB starts a core that shows done, and not again before its last beat.
  logic       done;
  logic       unload_start;
  logic       unload_busy_r;
  logic       unload_valid;
  logic [1:0] unload_beat;

  assign unload_start = i_unload_go && done && !unload_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unload_busy_r <= 1'b0;
    end else if (unload_start) begin
      unload_busy_r <= 1'b1;
    end else if (unload_valid && (unload_beat == 2'(UNLOAD_BEATS - 1))) begin
      unload_busy_r <= 1'b0;
    end
  end

  // DEVICE UNDER PROOF
  btn_core #(
      .Z(Z),
      .SLOTS(SLOTS)
  ) u_core (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load_valid(load_valid),
      .i_load_slot(load_slot),
      .i_load_beat(load_beat),
      .i_load_llr(i_load_llr),
      .i_load_rows(i_load_rows),
      .i_load_frame(load_frame),
      .o_slot_free(slot_free),
      .i_limit(i_limit),
      .o_done(done),
      .i_unload_start(unload_start),
      .o_unload_valid(unload_valid),
      .o_unload_beat(unload_beat),
      .o_unload_data(),
      .o_unload_status()
  );

  // COMPLETION BOUND
  // Counted per slot from the cycle after the last load beat to done, against
  // the frame's own row count and max_iter as sent on the load bus.
  logic [SLOTS-1:0]              running_r;
  logic [SLOTS-1:0][COUNT_W-1:0] run_cycles_r;
  logic [SLOTS-1:0][COUNT_W-1:0] bound_r;
  logic                          load_last;

  assign load_last = load_valid && (load_beat == 2'(LOAD_BEATS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (load_last && (load_slot == SLOT_W'(slot))) begin
          running_r[slot] <= 1'b1;
          run_cycles_r[slot] <= COUNT_W'(1);
          bound_r[slot]      <= COUNT_W'(4 * int'(load_frame.rows) * int'(load_frame.max_iter)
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

  // LAYER ISSUES SINCE LOAD END
  // A running slot issues one layer every four cycles, and each issue ends
  // an iteration only after the frame's row count of them.
  logic [SLOTS-1:0][COUNT_W-1:0] issued_r;
  logic [SLOTS-1:0][ ROWS_W-1:0] rows_r;
  logic [SLOTS-1:0][ ITER_W-1:0] max_iter_r;
  logic [SLOTS-1:0]              last_in_flight;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (load_last && (load_slot == SLOT_W'(slot))) begin
        issued_r[slot]   <= '0;
        rows_r[slot]     <= load_frame.rows;
        max_iter_r[slot] <= load_frame.max_iter;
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

  always_comb begin
    if (i_rst_n) begin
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
      assert (unload_busy_r == u_core.unload_busy);
      if (u_core.unload_busy) begin
        assert (u_core.state_r[u_core.unload_slot] == SLOT_UNLOAD);
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (u_core.state_r[slot] == SLOT_RUN) begin
          assert (running_r[slot]);
        end
        if (u_core.state_r[slot] == SLOT_UNLOAD) begin
          assert (u_core.unload_busy && (u_core.unload_slot == SLOT_W'(slot)));
        end
        if (running_r[slot] && (u_core.state_r[slot] == SLOT_RUN)) begin
          assert (u_core.frame_r[slot].rows == rows_r[slot]);
          assert (u_core.frame_r[slot].max_iter == max_iter_r[slot]);
          assert (bound_r[slot] == COUNT_W'(4 * int'(rows_r[slot]) * int'(max_iter_r[slot])
                                            + BOUND_SLACK));
          assert (u_core.layer_r[slot] < rows_r[slot]);
          assert (u_core.iter_r[slot] < max_iter_r[slot]);
          assert (issued_r[slot] == COUNT_W'(u_core.iter_r[slot]) * COUNT_W'(rows_r[slot])
                                    + COUNT_W'(u_core.layer_r[slot])
                                    + (last_in_flight[slot] ? COUNT_W'(rows_r[slot]) : '0));
          assert (u_core.layer_r[slot] == '0 || !last_in_flight[slot]);
          assert (run_cycles_r[slot] <= 4 * issued_r[slot] + 4);
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (running_r[slot]) begin
          assert (run_cycles_r[slot] < bound_r[slot]);
        end
      end
    end
  end

  // REACHABILITY
`ifdef FORMAL_COVER
  always_comb begin
    if (i_rst_n) begin
      cover (running_r[0] && (u_core.iter_r[0] == ITER_W'(2)));
      cover (unload_start && (max_iter_r[0] == ITER_W'(3)));
    end
  end
`endif

endmodule
