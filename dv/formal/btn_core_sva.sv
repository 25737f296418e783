// Completion and wait bounds of each core slot, bound in for simulation.
module btn_core_sva
  import btn_pkg::*;
  import btn_core_pkg::*;
#(
    parameter  int SLOTS     = 4,
    parameter  int NUM_CORES = 8,
    localparam int SLOT_W    = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_stage_full,
    input core_frame_t                          i_stage_frame,
    input logic                                 i_enter,
    input logic        [SLOT_W-1:0]             i_enter_slot,
    input slot_state_e [ SLOTS-1:0]             i_state,
    input logic        [ SLOTS-1:0][STOP_W-1:0] i_left,
    input logic                                 i_done,
    input logic                                 i_unload_start
);

  localparam int BOUND_SLACK = 8;
  localparam int STOP_SLACK = BOUND_SLACK - 1;
  localparam int DONE_WAIT_MAX = (NUM_CORES - 1) * UNLOAD_BEATS;
  localparam int ROUND = DONE_WAIT_MAX + UNLOAD_LATENCY + UNLOAD_BEATS - 1;

  // CYCLES FROM SLOT ENTRY
  logic        [SLOTS-1:0] running_r;
  int unsigned             run_cycles_r[SLOTS];
  int unsigned             bound_r     [SLOTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_enter && (i_enter_slot == SLOT_W'(slot))) begin
          running_r[slot] <= 1'b1;
          run_cycles_r[slot] <= 1;
          bound_r[slot] <= 4 * int'(i_stage_frame.rows) * int'(i_stage_frame.max_iter)
              + BOUND_SLACK;
        end else if (running_r[slot]) begin
          running_r[slot]    <= (i_state[slot] == SLOT_RUN);
          run_cycles_r[slot] <= run_cycles_r[slot] + 1;
        end
      end
    end
  end

  // WAITS
  int unsigned result_wait_r [SLOTS];
  int unsigned stage_wait_r;
  int unsigned stage_bound_r;
  int unsigned done_wait_r;
  int unsigned earliest_stop;

  always_comb begin
    earliest_stop = 32'hFFFF_FFFF;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_state[slot] != SLOT_RUN) begin
        earliest_stop = 0;
      end else if (int'(i_left[slot]) + STOP_SLACK < earliest_stop) begin
        earliest_stop = int'(i_left[slot]) + STOP_SLACK;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      result_wait_r[slot] <= (i_state[slot] == SLOT_DONE) ? result_wait_r[slot] + 1 : 0;
    end
    stage_wait_r <= i_stage_full ? stage_wait_r + 1 : 0;
    if (i_stage_full && (stage_wait_r == 0)) begin
      stage_bound_r <= earliest_stop + ROUND;
    end
    done_wait_r <= (i_done && !i_unload_start) ? done_wait_r + 1 : 0;
  end

  // ASSERTIONS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_completion_bound :
    assert property (running_r[slot] && (i_state[slot] == SLOT_RUN)
                     |-> run_cycles_r[slot] < bound_r[slot]);

    a_result_wait :
    assert property ((i_state[slot] == SLOT_DONE) |-> result_wait_r[slot] <= SLOTS * ROUND);
  end

  a_stage_wait :
  assert property (i_stage_full && (stage_wait_r != 0) |-> stage_wait_r <= stage_bound_r);

  a_unload_served :
  assert property (i_done |-> done_wait_r <= DONE_WAIT_MAX);

endmodule
