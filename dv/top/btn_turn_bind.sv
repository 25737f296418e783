bind btn_core btn_turn_mon #(
    .SLOTS(SLOTS)
) u_turn_mon (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_stage_full(stage_full),
    .i_enter     (enter),
    .i_enter_slot(enter_slot),
    .i_stop      (stop_r),
    .i_stop_slot (stop_slot_r),
    .i_move      (move),
    .i_move_slot (move_slot),
    .i_frame     (frame_r),
    .i_iterations(iter_r)
);
