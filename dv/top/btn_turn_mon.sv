// Per-frame slot turnover of one core: slot held beyond its iterations, stage wait and result-stage wait.
module btn_turn_mon
  import btn_pkg::*;
#(
    parameter  int SLOTS  = 4,
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_stage_full,
    input logic                                 i_enter,
    input logic        [SLOT_W-1:0]             i_enter_slot,
    input logic                                 i_stop,        // first cycle of a slot in DONE
    input logic        [SLOT_W-1:0]             i_stop_slot,
    input logic                                 i_move,
    input logic        [SLOT_W-1:0]             i_move_slot,
    input core_frame_t [ SLOTS-1:0]             i_frame,
    input logic        [ SLOTS-1:0][ITER_W-1:0] i_iterations
);

  int full_since;
  int enter_cycle[SLOTS];
  int stop_cycle [SLOTS];
  int now;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_since = -1;
      foreach (enter_cycle[slot]) begin
        enter_cycle[slot] = -1;
        stop_cycle[slot]  = -1;
      end
    end else begin
      if (i_stage_full && full_since < 0) full_since = now;

      // a slot that stops and moves out in the same cycle
      if (i_stop) stop_cycle[i_stop_slot] = now;
      if (i_move && enter_cycle[i_move_slot] >= 0 && stop_cycle[i_move_slot] >= 0) begin
        int held;
        held = now - enter_cycle[i_move_slot]
             - 4 * int'(i_frame[i_move_slot].rows) * int'(i_iterations[i_move_slot]);
        btn_turn_pkg::add_frame(held, now - stop_cycle[i_move_slot]);
        enter_cycle[i_move_slot] = -1;
        stop_cycle[i_move_slot]  = -1;
      end

      if (i_enter) begin
        if (full_since >= 0) btn_turn_pkg::add_stage(now - full_since);
        full_since = -1;
        enter_cycle[i_enter_slot] = now;
        stop_cycle[i_enter_slot] = -1;
      end
    end
    now++;
  end

  final btn_turn_pkg::report();

endmodule
