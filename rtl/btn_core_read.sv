// Column choice and rotation of one lane's APP read at P1.
module btn_core_read
  import btn_pkg::*;
  import btn_core_pkg::*;
#(
    parameter  int Z  = 64,
    localparam int ZW = $clog2(Z)
) (
    input  logic [CHOICES-1:0]                       i_select,  // [k] reads column lane + k
    input  logic [     ZW-1:0]                       i_rotate,
    input  logic [CHOICES-1:0][    Z-1:0][APP_W-1:0] i_cols,
    output logic [      Z-1:0][APP_W-1:0]            o_app
);

  // The unit builds keep this module out of line, because inlined copies of
  // every instance triple their C++. The top-level builds inline it through
  // rtl/lint/btn_toptb_inline.vlt, where it compiles faster.
  /* verilator no_inline_module */

  typedef logic [Z-1:0][APP_W-1:0] app_col_t;

  always_comb begin
    app_col_t selected;
    selected = '0;
    for (int choice = 0; choice < CHOICES; choice++) begin
      selected |= i_select[choice] ? i_cols[choice] : '0;
    end

    // rotate down: output i takes stored value (i + rotate) mod Z
    for (int level = 0; level < ZW; level++) begin
      if (i_rotate[level]) begin
        selected = (selected >> ((1 << level) * APP_W))
                 | (selected << ((Z - (1 << level)) * APP_W));
      end
    end
    o_app = selected;
  end

endmodule
