package btn_tb_pkg;

  // Widths are sized for Z = 64 and sliced by the bench
  localparam int MAX_Z = 64;
  localparam int MAX_IN_W = 40 * MAX_Z;
  localparam int MAX_KEEP_W = MAX_IN_W / 8;
  localparam int MAX_OUT_W = 16 * MAX_Z;
  localparam int MAX_FRAME_OUT_W = 3 * MAX_OUT_W;
  localparam int STATUS_W = 32;  // egress TUSER of btn_fh, zero-extended from 24 bits elsewhere
  localparam int MAX_USER_W = 10;  // LLR TUSER of btn_fh

  // SOURCE FRAMES
  class tb_beat;
    logic [MAX_IN_W-1:0]   data;
    logic [MAX_KEEP_W-1:0] keep;
    logic                  last;
    logic [MAX_USER_W-1:0] user;
    int                    gap;  // idle cycles before the beat
  endclass

  class tb_frame;
    int     index;
    int     phase;
    int     token;  // held until the sequencer releases this token
    int     stream;
    bit     expect_out;
    tb_beat beats[$];
  endclass

  // EXPECTED EGRESS FRAMES
  class tb_history;
    int                         iteration;
    bit                         clean;
    int                         flips;
    logic [MAX_FRAME_OUT_W-1:0] data;
  endclass

  class tb_expect;
    int                         index;
    int                         phase;
    logic [STATUS_W-1:0]        status;
    int                         beats;
    logic [MAX_OUT_W/8-1:0]     last_keep;
    logic [MAX_FRAME_OUT_W-1:0] data;
    tb_history                  history[$];
  endclass

  // EGRESS BEATS
  class tb_out_beat;
    logic [MAX_OUT_W-1:0]   data;
    logic [MAX_OUT_W/8-1:0] keep;
    logic                   last;
    logic [STATUS_W-1:0]    user;
    longint                 cycle;
  endclass

  // EXPECTED CODED FRAMES
  class tb_cw_expect;
    int                  index;
    int                  phase;
    logic [5:0]          user;
    int                  bits;
    logic [MAX_IN_W-1:0] data;  // transmitted bits, first bit in bit 0
  endclass

  // Deterministic xorshift generator, so runs do not depend on the simulator
  class tb_rng;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int range(int low, int high);
      return low + int'(next() % unsigned'(high - low + 1));
    endfunction
  endclass

endpackage
