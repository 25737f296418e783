// Order-preserving lane selection and rotation amounts for one row.
module btn_core_map
  import btn_pkg::*;
  import btn_core_pkg::*;
#(
    parameter  int Z  = 64,
    localparam int ZW = $clog2(Z)
) (
    input  col_mask_t                             i_mask,
    input  logic      [NUM_COLS-1:0][     ZW-1:0] i_shift,
    input  logic      [NUM_COLS-1:0][     ZW-1:0] i_record,
    output logic      [   LANES-1:0][CHOICES-1:0] o_select,
    output logic      [   LANES-1:0]              o_lanes,
    output logic      [   LANES-1:0][     ZW-1:0] o_rotate
);

  localparam int SCAN_LEVELS = $clog2(NUM_COLS);

  // Coverage points in this function stop Verilator from unrolling the scan
  // loops, which then read as a combinational cycle, so it stays uncovered.
  // verilator coverage_off
  function automatic logic [GAP_W-1:0] add_saturate(input logic [GAP_W-1:0] a,
                                                    input logic [GAP_W-1:0] b);
    logic [GAP_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > (GAP_W + 1)'(REACH)) ? GAP_W'(REACH) : sum[GAP_W-1:0];
  endfunction
  // verilator coverage_on

  // EMPTY COLUMNS BEFORE EACH COLUMN
  // The count saturates at REACH, so column c sits on lane c - gap[c], which
  // equals max(k, c - REACH) for the row's k-th block.
  logic [SCAN_LEVELS:0][NUM_COLS-1:0][GAP_W-1:0] scan;
  logic [ NUM_COLS-1:0][   GAP_W-1:0]            gap;

  always_comb begin
    for (int col = 0; col < NUM_COLS; col++) begin
      scan[0][col] = GAP_W'(!i_mask[col]);
    end
  end

  for (genvar level = 0; level < SCAN_LEVELS; level++) begin : g_scan
    always_comb begin
      for (int col = 0; col < NUM_COLS; col++) begin
        if (col >= (1 << level)) begin
          scan[level+1][col] = add_saturate(scan[level][col], scan[level][col-(1<<level)]);
        end else begin
          scan[level+1][col] = scan[level][col];
        end
      end
    end
  end

  always_comb begin
    gap[0] = '0;
    for (int col = 1; col < NUM_COLS; col++) begin
      gap[col] = scan[SCAN_LEVELS][col-1];
    end
  end

  // ROTATION PER COLUMN
  logic [NUM_COLS-1:0][ZW-1:0] col_rotate;

  always_comb begin
    for (int col = 0; col < NUM_COLS; col++) begin
      col_rotate[col] = i_shift[col] - i_record[col];
    end
  end

  // LANE SELECTS
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_rotate[lane] = '0;
      for (int choice = 0; choice < CHOICES; choice++) begin
        o_select[lane][choice] = i_mask[lane+choice] && (gap[lane+choice] == GAP_W'(choice));
        o_rotate[lane] |= o_select[lane][choice] ? col_rotate[lane+choice] : '0;
      end
      o_lanes[lane] = |o_select[lane];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      a_select_onehot : assert ($isunknown(o_select[lane]) || $onehot0(o_select[lane]));
    end
  end
`endif

endmodule
