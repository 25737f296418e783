// Completion bound of each core slot, bound in for simulation.
module btn_core_sva
  import btn_pkg::*;
  import btn_core_pkg::*;
#(
    parameter  int SLOTS  = 4,
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_load_valid,
    input logic        [SLOT_W-1:0] i_load_slot,
    input logic        [       1:0] i_load_beat,
    input core_frame_t              i_load_frame,
    input slot_state_e [ SLOTS-1:0] i_state
);

  localparam int BOUND_SLACK = 8;

  // CYCLES FROM LOAD END
  logic                    load_last;
  logic        [SLOTS-1:0] running_r;
  int unsigned             run_cycles_r[SLOTS];
  int unsigned             bound_r     [SLOTS];

  assign load_last = i_load_valid && (i_load_beat == 2'(LOAD_BEATS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (load_last && (i_load_slot == SLOT_W'(slot))) begin
          running_r[slot] <= 1'b1;
          run_cycles_r[slot] <= 1;
          bound_r[slot] <= 4 * int'(i_load_frame.rows) * int'(i_load_frame.max_iter) + BOUND_SLACK;
        end else if (running_r[slot]) begin
          running_r[slot]    <= (i_state[slot] == SLOT_RUN);
          run_cycles_r[slot] <= run_cycles_r[slot] + 1;
        end
      end
    end
  end

  // ASSERTIONS
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_completion_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      running_r[slot] && (i_state[slot] == SLOT_RUN) |-> run_cycles_r[slot] < bound_r[slot]);
  end

endmodule
