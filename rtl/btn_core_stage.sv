// One-frame load stage in front of the core's slots.
module btn_core_stage
  import btn_pkg::*;
#(
    parameter int Z = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOAD BUS
    input logic                                    i_load_valid,
    input logic        [                      1:0] i_load_beat,
    input logic        [COLS_PER_BEAT*Z*LLR_W-1:0] i_load_llr,
    input row_t        [        ROWS_PER_BEAT-1:0] i_load_rows,
    input core_frame_t                             i_load_frame,

    // STAGED FRAME
    output logic                                         o_empty,
    output logic                                         o_full,
    input  logic                                         i_take,
    output logic        [NUM_COLS-1:0][Z-1:0][LLR_W-1:0] o_llr,
    output row_t        [MAX_ROWS-1:0]                   o_rows,
    output core_frame_t                                  o_frame,
    output logic        [  STOP_W-1:0]                   o_budget  // 4 x M x max_iter
);

  // OCCUPANCY
  logic load_first;
  logic load_last;
  logic busy_r;  // beat 0 taken, frame not yet in a slot
  logic full_r;

  assign load_first = i_load_valid && i_load_beat == 2'd0;
  assign load_last  = i_load_valid && i_load_beat == 2'(LOAD_BEATS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      full_r <= 1'b0;
    end else if (i_take) begin
      busy_r <= 1'b0;
      full_r <= 1'b0;
    end else begin
      busy_r <= busy_r || load_first;
      full_r <= full_r || load_last;
    end
  end

  assign o_empty = !busy_r;
  assign o_full  = full_r;

  // FRAME SETTINGS
  logic        [STOP_W-1:0] budget_r;
  core_frame_t              frame_r;

  always_ff @(posedge i_clk) begin
    if (load_first) begin
      frame_r  <= i_load_frame;
      budget_r <= STOP_W'(4 * int'(i_load_frame.rows) * int'(i_load_frame.max_iter));
    end
  end

  assign o_frame  = frame_r;
  assign o_budget = budget_r;

  // LLRS AND ROWS
  logic [NUM_COLS-1:0][Z-1:0][LLR_W-1:0] llr_r;
  row_t [MAX_ROWS-1:0]                   rows_r;

  for (genvar col = 0; col < NUM_COLS; col++) begin : g_col
    always_ff @(posedge i_clk) begin
      if (i_load_valid && int'(i_load_beat) == col / COLS_PER_BEAT) begin
        llr_r[col] <= i_load_llr[(col%COLS_PER_BEAT)*Z*LLR_W+:Z*LLR_W];
      end
    end
  end

  for (genvar row = 0; row < MAX_ROWS; row++) begin : g_row
    always_ff @(posedge i_clk) begin
      if (i_load_valid && int'(i_load_beat) == row / ROWS_PER_BEAT) begin
        rows_r[row] <= i_load_rows[row%ROWS_PER_BEAT];
      end
    end
  end

  assign o_llr  = llr_r;
  assign o_rows = rows_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_load_into_empty :
  assert property (load_first |-> !busy_r);

  a_load_beats_follow :
  assert property ((i_load_valid && i_load_beat != 2'd0) |-> busy_r && !full_r);

  a_load_beat_range :
  assert property (i_load_valid |-> i_load_beat < 2'(LOAD_BEATS));

  a_take_full :
  assert property (i_take |-> full_r);

  // the slot columns copy the LLRs in the cycle after the take
  a_take_holds :
  assert property (i_take |-> !i_load_valid);

  a_full_busy :
  assert property (full_r |-> busy_r);
`endif

endmodule
