// Check-node unit: two-minimum search, sign product and offset for Z checks.
module btn_cnu
  import btn_pkg::*;
  import btn_core_pkg::*;
#(
    parameter int Z = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // STAGE 1 INPUTS
    input logic                                          i_valid,
    input logic [   LANES-1:0]                           i_mask,
    input logic [OFFSET_W-1:0]                           i_offset,
    input logic [       Z-1:0][LANES-1:0][MSG_MAG_W-1:0] i_mag,
    input logic [       Z-1:0][LANES-1:0]                i_sign,

    // STAGE 2 OUTPUTS
    output logic             o_valid,
    output cnu_msg_t [Z-1:0] o_msg
);

  localparam int GROUPS = LANES / 8;  // partial results between the stages

  // Selects are written as conditional operators, because if-else inside the
  // loops over Z checks makes the synthesis front end run for many minutes.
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
  two_min_t [Z-1:0][GROUPS-1:0] group_min;
  logic     [Z-1:0][ LANES-1:0] live_sign;
  logic     [Z-1:0]             parity;

  always_comb begin
    for (int check = 0; check < Z; check++) begin
      two_min_t [  LANES-1:0] leaf;
      two_min_t [LANES/2-1:0] level1;
      two_min_t [LANES/4-1:0] level2;

      for (int lane = 0; lane < LANES; lane++) begin
        leaf[lane].min1  = i_mask[lane] ? i_mag[check][lane] : MSG_MAG_W'(MAG_MAX);
        leaf[lane].min2  = MSG_MAG_W'(MAG_MAX);
        leaf[lane].index = LANE_W'(lane);
      end
      for (int k = 0; k < LANES / 2; k++) begin
        level1[k] = merge(leaf[2*k], leaf[2*k+1]);
      end
      for (int k = 0; k < LANES / 4; k++) begin
        level2[k] = merge(level1[2*k], level1[2*k+1]);
      end
      for (int k = 0; k < GROUPS; k++) begin
        group_min[check][k] = merge(level2[2*k], level2[2*k+1]);
      end

      live_sign[check] = i_sign[check] & i_mask;
      parity[check] = ^live_sign[check];
    end
  end

  // STAGE REGISTER
  logic                                valid_r;
  logic     [OFFSET_W-1:0]             offset_r;
  two_min_t [       Z-1:0][GROUPS-1:0] group_min_r;
  logic     [       Z-1:0][ LANES-1:0] live_sign_r;
  logic     [       Z-1:0]             parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      offset_r    <= i_offset;
      group_min_r <= group_min;
      live_sign_r <= live_sign;
      parity_r    <= parity;
    end
  end

  // STAGE 2
  always_comb begin
    for (int check = 0; check < Z; check++) begin
      two_min_t [GROUPS/2-1:0] level4;
      two_min_t                total;

      for (int k = 0; k < GROUPS / 2; k++) begin
        level4[k] = merge(group_min_r[check][2*k], group_min_r[check][2*k+1]);
      end
      total = merge(level4[0], level4[1]);

      o_msg[check].min1 = apply_offset(total.min1, offset_r);
      o_msg[check].min2 = apply_offset(total.min2, offset_r);
      o_msg[check].index = total.index;
      o_msg[check].signs = live_sign_r[check] ^ {LANES{parity_r[check]}};
    end
  end

  assign o_valid = valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_mask_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_mask));

  for (genvar check = 0; check < Z; check++) begin : g_check_assert
    a_min_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_valid |-> o_msg[check].min1 <= o_msg[check].min2);
  end
`endif

endmodule
