// Two-minimum search, sign product and offset for one check node.
module btn_cnu_check
  import btn_pkg::*;
  import btn_core_pkg::*;
(
    input logic i_clk,

    // STAGE 1 INPUTS
    input logic                            i_valid,
    input logic [LANES-1:0]                i_mask,
    input logic [LANES-1:0][MSG_MAG_W-1:0] i_mag,
    input logic [LANES-1:0]                i_sign,

    // STAGE 2
    input  logic     [OFFSET_W-1:0] i_offset,  // registered with stage 1
    output cnu_msg_t                o_msg
);

  // The simulator keeps the loops of this module rolled, because unrolled
  // copies of every instance triple the C++ of a build. The unit builds keep
  // it out of line, and the top-level builds inline it through
  // rtl/lint/btn_toptb_inline.vlt, where it compiles faster.
  /* verilator no_inline_module */

  localparam int GROUPS = LANES / 8;  // partial results between the stages

  // Selects are written as conditional operators, because if-else inside the
  // merge tree makes the synthesis front end run for many minutes.
  function automatic two_min_t merge(input two_min_t low, input two_min_t high);
    two_min_t result;
    logic     high_wins;
    high_wins = high.min1 < low.min1;
    result.min1 = high_wins ? high.min1 : low.min1;
    result.index = high_wins ? high.index : low.index;
    result.min2  = high_wins ? ((low.min1 < high.min2) ? low.min1 : high.min2)
                             : ((high.min1 < low.min2) ? high.min1 : low.min2);
    return result;
  endfunction

  function automatic logic [MSG_MAG_W-1:0] apply_offset(input logic [MSG_MAG_W-1:0] magnitude,
                                                        input logic [OFFSET_W-1:0] offset);
    return (magnitude > MSG_MAG_W'(offset)) ? magnitude - MSG_MAG_W'(offset) : '0;
  endfunction

  // STAGE 1
  // Masked lanes enter as 31 with a positive sign. Their index can win a tie at
  // 31 only when every live lane is 31 too, and then both output magnitudes are equal.
  two_min_t [GROUPS-1:0] group_min;
  logic     [ LANES-1:0] live_sign;

  always_comb begin
    two_min_t [  LANES-1:0] leaf;
    two_min_t [LANES/2-1:0] level1;
    two_min_t [LANES/4-1:0] level2;

    /* verilator unroll_disable */
    for (int lane = 0; lane < LANES; lane++) begin
      leaf[lane].min1  = i_mask[lane] ? i_mag[lane] : MSG_MAG_W'(MAG_MAX);
      leaf[lane].min2  = MSG_MAG_W'(MAG_MAX);
      leaf[lane].index = LANE_W'(lane);
    end
    /* verilator unroll_disable */
    for (int k = 0; k < LANES / 2; k++) begin
      level1[k] = merge(leaf[2*k], leaf[2*k+1]);
    end
    /* verilator unroll_disable */
    for (int k = 0; k < LANES / 4; k++) begin
      level2[k] = merge(level1[2*k], level1[2*k+1]);
    end
    for (int k = 0; k < GROUPS; k++) begin
      group_min[k] = merge(level2[2*k], level2[2*k+1]);
    end

    live_sign = i_sign & i_mask;
  end

  // STAGE REGISTER
  two_min_t [GROUPS-1:0] group_min_r;
  logic     [ LANES-1:0] live_sign_r;
  logic                  parity_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      group_min_r <= group_min;
      live_sign_r <= live_sign;
      parity_r    <= ^live_sign;
    end
  end

  // STAGE 2
  always_comb begin
    two_min_t [GROUPS/2-1:0] level4;
    two_min_t                total;

    for (int k = 0; k < GROUPS / 2; k++) begin
      level4[k] = merge(group_min_r[2*k], group_min_r[2*k+1]);
    end
    total = merge(level4[0], level4[1]);

    o_msg.min1 = apply_offset(total.min1, i_offset);
    o_msg.min2 = apply_offset(total.min2, i_offset);
    o_msg.index = total.index;
    o_msg.signs = live_sign_r ^ {LANES{parity_r}};
  end

endmodule
