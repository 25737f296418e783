// Sizes and types private to the decoder core.
package btn_core_pkg;

  import btn_pkg::*;

  // LANES AND PHASES
  localparam int LANES = MAX_ROW_BLOCKS;
  localparam int LANE_W = $clog2(LANES);
  localparam int REACH = NUM_COLS - LANES;  // lane L serves columns L to L + REACH
  localparam int CHOICES = REACH + 1;
  localparam int GAP_W = $clog2(REACH + 1);
  localparam int PHASE_W = 2;
  localparam int INFO_COLS = NUM_COLS - MIN_ROWS;

  // SLOT STATES
  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_RUN,
    SLOT_DONE   // waiting for the result stage
  } slot_state_e;

  // COMPRESSED CHECK MESSAGE
  typedef struct packed {
    logic [MSG_MAG_W-1:0] min1;   // offset applied
    logic [MSG_MAG_W-1:0] min2;   // offset applied
    logic [LANE_W-1:0]    index;  // lane of min1
    logic [LANES-1:0]     signs;  // per lane
  } cnu_msg_t;

  // PARTIAL TWO-MINIMUM RESULT
  typedef struct packed {
    logic [MSG_MAG_W-1:0] min1;
    logic [MSG_MAG_W-1:0] min2;
    logic [LANE_W-1:0]    index;
  } two_min_t;

endpackage
