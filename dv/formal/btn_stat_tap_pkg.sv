// Pipeline view of a statistics update unit, as the capture proof reads it.
package btn_stat_tap_pkg;
  import btn_pkg::*;

  localparam int TAP_COUNTERS = STAT_FH_COUNTERS - 1;  // counters of the widest unit (btn_fh)
  localparam int TAP_BANKS = 2;

  typedef logic [TAP_COUNTERS-1:0][STAT_W-1:0] tap_word_t;

  typedef struct packed {
    logic               valid;
    logic               bank;
    logic [ENTRY_W-1:0] addr;
    tap_word_t          word;   // increment in stages a and b, count in stages c and d
  } tap_stage_t;

  typedef struct packed {
    tap_stage_t                            a;
    tap_stage_t                            b;
    tap_word_t                             b_old;
    tap_stage_t                            c;
    tap_stage_t                            d;
    logic [TAP_BANKS-1:0][MCS_ENTRIES-1:0] stale;
  } tap_unit_t;

endpackage
