// Frame settings carried through the encoder pipeline.
package btn_enc_pkg;
  import btn_pkg::*;

  localparam int ENC_POS_W = 12;  // bit counts up to 40Z at Z = 64
  localparam int ENC_GROUPS = NUM_COLS / COLS_PER_WORD;
  localparam int ENC_GROUP_W = 3;

  typedef struct packed {
    logic                 len_err;    // valid with the frame's last group
    logic [ENTRY_W-1:0]   entry;
    logic                 bank;
    logic [CODE_W-1:0]    code;
    logic [ROWS_W-1:0]    rows;
    logic                 punct;
    logic [ENC_POS_W-1:0] info_bits;  // K - S
  } enc_frame_t;

  // ENCODER COPY OF THE CODE TABLE
  typedef logic [MAX_ROWS-1:0][COLS_PER_WORD-1:0] enc_mask_t;
  typedef logic [MAX_ROWS-1:0][COLS_PER_WORD-1:0][SHIFT_W-1:0] enc_shift_t;
  typedef logic [MAX_ROWS-1:0][SHIFT_W-1:0] enc_stair_t;  // one shift per row

endpackage
