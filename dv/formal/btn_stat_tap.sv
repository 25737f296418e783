// Pipeline registers of one statistics update unit, packed for the capture proof.
module btn_stat_tap
  import btn_pkg::*;
  import btn_stat_tap_pkg::*;
#(
    parameter int COUNTERS = TAP_COUNTERS,
    parameter int INC_W = STAT_W
) (
    output tap_unit_t o_unit
);

  // Increments widen counter by counter. A count word keeps its counters in
  // place when it widens, and the counters a unit does not have read as 0.
  function automatic tap_word_t widen(input logic [COUNTERS-1:0][INC_W-1:0] inc);
    tap_word_t word = '0;
    for (int k = 0; k < COUNTERS; k++) begin
      word[k] = STAT_W'(inc[k]);
    end
    return word;
  endfunction

  // The tap is bound into the unit and reads its registers by upward name.
  assign o_unit.a.valid = btn_stat_rmw.i_valid;
  assign o_unit.a.bank  = btn_stat_rmw.i_bank;
  assign o_unit.a.addr  = btn_stat_rmw.i_addr;
  assign o_unit.a.word  = widen(btn_stat_rmw.i_inc);
  assign o_unit.b.valid = btn_stat_rmw.b_valid_r;
  assign o_unit.b.bank  = btn_stat_rmw.b_bank_r;
  assign o_unit.b.addr  = btn_stat_rmw.b_addr_r;
  assign o_unit.b.word  = widen(btn_stat_rmw.b_inc_r);
  assign o_unit.b_old   = tap_word_t'(btn_stat_rmw.b_old);
  assign o_unit.c.valid = btn_stat_rmw.c_valid_r;
  assign o_unit.c.bank  = btn_stat_rmw.c_bank_r;
  assign o_unit.c.addr  = btn_stat_rmw.c_addr_r;
  assign o_unit.c.word  = tap_word_t'(btn_stat_rmw.c_word_r);
  assign o_unit.d.valid = btn_stat_rmw.d_valid_r;
  assign o_unit.d.bank  = btn_stat_rmw.d_bank_r;
  assign o_unit.d.addr  = btn_stat_rmw.d_addr_r;
  assign o_unit.d.word  = tap_word_t'(btn_stat_rmw.d_word_r);
  assign o_unit.stale   = btn_stat_rmw.stale_r;

endmodule
