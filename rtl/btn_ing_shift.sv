// Two-stage funnel shifter that realigns parity LLRs by whole groups of eight.
module btn_ing_shift
  import btn_pkg::*;
#(
    parameter int Z = 64,
    localparam int WORD_GROUPS = COLS_PER_WORD * Z / 8,
    localparam int AMOUNT_W = $clog2(WORD_GROUPS),
    localparam int GROUP_W = 8 * LLR_W,
    localparam int WORD_W = WORD_GROUPS * GROUP_W
) (
    input logic i_clk,

    input logic                i_enable,
    input logic [  WORD_W-1:0] i_current,
    input logic [  WORD_W-1:0] i_previous,
    input logic [AMOUNT_W-1:0] i_amount,

    output logic [WORD_W-1:0] o_data
);

  // The output takes group g from group WORD_GROUPS + g - amount of the
  // window {current, previous}. The high amount bits are applied before the
  // register and the low bits after it.
  localparam int LOW_W = AMOUNT_W / 2;
  localparam int HIGH_W = AMOUNT_W - LOW_W;
  localparam int HIGH_STEP = 1 << LOW_W;
  localparam int KEPT_GROUPS = WORD_GROUPS + HIGH_STEP - 1;
  localparam int WINDOW_W = 2 * WORD_W;
  localparam int KEPT_W = KEPT_GROUPS * GROUP_W;

  // COARSE LEVELS
  logic [WINDOW_W-1:0] coarse;
  logic [KEPT_W-1:0] kept_r;
  logic [LOW_W-1:0] amount_low_r;

  always_comb begin
    coarse = {i_current, i_previous};
    for (int level = 0; level < HIGH_W; level++) begin
      if (i_amount[LOW_W+level]) begin
        coarse = coarse << (GROUP_W * HIGH_STEP * (1 << level));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      kept_r       <= coarse[WINDOW_W-1-:KEPT_W];
      amount_low_r <= i_amount[LOW_W-1:0];
    end
  end

  // FINE LEVELS
  logic [KEPT_W-1:0] fine;

  always_comb begin
    fine = kept_r;
    for (int level = 0; level < LOW_W; level++) begin
      if (amount_low_r[level]) begin
        fine = fine << (GROUP_W * (1 << level));
      end
    end
  end

  assign o_data = fine[KEPT_W-1-:WORD_W];

endmodule
