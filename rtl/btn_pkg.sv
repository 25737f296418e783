// Shared constants, field layouts and register map of the LDPC codec.
package btn_pkg;

  // BUILDS
  localparam int BUILD_TRX = 0;
  localparam int BUILD_RX2 = 1;
  localparam int BUILD_FH = 2;  // ID value of the TRX build with HARQ combining

  // CODE GEOMETRY
  localparam int NUM_COLS = 40;
  localparam int MIN_ROWS = 4;
  localparam int MAX_ROWS = 10;
  localparam int MAX_ROW_BLOCKS = 32;
  localparam int COLS_PER_WORD = 8;  // one lbuf word is 8Z LLRs
  localparam int WORDS_PER_FRAME = 5;
  localparam int COLS_PER_BEAT = 16;  // load and unload beats carry 16Z
  localparam int LOAD_BEATS = 3;
  localparam int UNLOAD_BEATS = 3;
  localparam int UNLOAD_LATENCY = 3;  // unload start to first beat
  localparam int ROWS_PER_BEAT = 4;
  localparam int PUNCT_COLS = 2;
  localparam int SHIFT_W = 6;
  localparam logic [6:0] SHIFT_NONE = 7'h7F;
  localparam int ROWS_W = 4;
  localparam int LAYER_W = 4;

  // STREAMS AND CODE TABLE
  localparam int NUM_STREAMS = 2;
  localparam int MCS_ENTRIES = 16;
  localparam int ENTRY_W = 4;
  localparam int NUM_BANKS = 2;
  localparam int MAX_CODES = 8;
  localparam int CODE_W = 3;
  localparam int REF_W = 8;  // per-bank frames in flight

  // NUMBER FORMATS
  localparam int LLR_W = 5;
  localparam int APP_W = 8;
  localparam int MSG_MAG_W = 5;
  localparam int MSG_W = MSG_MAG_W + 1;
  localparam int LLR_MAX = 15;
  localparam int APP_MAX = 127;
  localparam int MAG_MAX = 31;
  localparam int OFFSET_W = 2;
  localparam int ITER_W = 4;
  localparam int MAX_ITER = 8;
  localparam int SHORTEN_W = 11;
  localparam int FLIP_W = 12;
  localparam int TAG_W = 7;  // ROB entry number
  localparam int STOP_W = 9;  // cycles to a slot's next stop, up to 4 x 10 x 8
  localparam int TUSER_IN_W = 1 + ENTRY_W;  // {stream, MCS entry}
  localparam int TUSER_CW_W = TUSER_IN_W + 1;  // {len_err, stream, MCS entry}

  // HARQ COMBINING (btn_fh)
  localparam int HARQ_STREAM = 0;
  localparam int HARQ_PROCS = 16;
  localparam int PROC_W = 4;
  localparam int TX_COUNT_W = 2;
  localparam int TUSER_PROC_LSB = TUSER_IN_W;
  localparam int TUSER_RETX_BIT = TUSER_IN_W + PROC_W;
  localparam int TUSER_FH_IN_W = TUSER_IN_W + PROC_W + 1;  // {retx, process, stream, MCS entry}

  // Decision on a receive frame, carried from its header to the egress
  typedef struct packed {
    logic [TX_COUNT_W-1:0] tx_count;  // saturates at 3
    logic                  miss;
    logic                  combined;
    logic [PROC_W-1:0]     process;
  } harq_status_t;

  localparam int HARQ_STATUS_W = $bits(harq_status_t);

  // Header of a good receive frame, handed over at header acceptance
  typedef struct packed {
    logic                 retx;
    logic [PROC_W-1:0]    process;
    logic                 bank;
    logic [CODE_W-1:0]    code;
    logic [SHORTEN_W-1:0] shorten;
  } harq_hdr_t;

  // BUFFERS, GOVERNOR AND DISPATCH POLICY
  localparam int BUF_SLOTS = 16;  // LLR buffer frame slots
  localparam int BUF_OCC_W = 5;
  localparam int GOV_STEPS = 4;
  localparam int HYST_W = 4;
  localparam int WEIGHT_W = 4;
  localparam int RSV_CORE_W = 6;
  localparam int RSV_ROB_W = 7;

  // WIDTHS THAT SCALE WITH Z
  function automatic int max_shorten(input int z);
    return 16 * z;
  endfunction

  function automatic int info_bits(input int z, input int rows);
    return (NUM_COLS - rows) * z;
  endfunction

  // CODE TABLE TYPES
  typedef logic [NUM_COLS-1:0] col_mask_t;
  typedef logic [NUM_COLS-1:0][SHIFT_W-1:0] row_shift_t;
  typedef logic [MAX_ROWS-1:0][LAYER_W-1:0] layer_order_t;  // [layer] = row

  typedef struct packed {
    col_mask_t  mask;
    row_shift_t shift;
  } row_t;

  typedef struct packed {
    logic                valid;
    logic [ROWS_W-1:0]   rows;
    logic [OFFSET_W-1:0] offset;
    layer_order_t        order;
  } code_cfg_t;

  // MCS ENTRY (register layout of MCS_SHADOW and MCS_ACTIVE)
  typedef struct packed {
    logic [SHORTEN_W-1:0] shorten;   // in bits, multiple of 8
    logic [ITER_W-1:0]    max_iter;
    logic                 punct;
    logic [CODE_W-1:0]    code;
    logic                 bank;
    logic                 valid;
  } mcs_entry_t;

  typedef mcs_entry_t [MCS_ENTRIES-1:0] mcs_map_t;

  // FRAME DESCRIPTOR: ingress to lbuf to dispatch
  typedef struct packed {
    logic                 stream;
    logic [ENTRY_W-1:0]   entry;
    logic                 bank;
    logic [CODE_W-1:0]    code;
    logic [SHORTEN_W-1:0] shorten;
    logic                 punct;
    logic [ITER_W-1:0]    max_iter;
    logic                 early_term;
    logic                 len_err;
    harq_status_t         harq;  // 0 outside btn_fh
  } frame_desc_t;

  // FRAME SETTINGS ON THE LOAD BUS
  typedef struct packed {
    logic [ROWS_W-1:0]    rows;
    logic [OFFSET_W-1:0]  offset;
    layer_order_t         order;
    logic [ITER_W-1:0]    max_iter;
    logic                 early_term;
    logic                 punct;
    logic [SHORTEN_W-1:0] shorten;
    logic                 stream;
    logic [TAG_W-1:0]     tag;
  } core_frame_t;

  // CORE STATUS ON THE UNLOAD BUS
  typedef struct packed {
    logic [ITER_W-1:0] iterations;
    logic              parity_ok;
    logic [FLIP_W-1:0] flips;
    logic              gov_cut;
    logic [TAG_W-1:0]  tag;
  } core_status_t;

  // EGRESS STATUS ON TUSER
  typedef struct packed {
    logic               len_err;
    logic               gov_cut;
    logic               parity_ok;
    logic [ITER_W-1:0]  iterations;
    logic [FLIP_W-1:0]  flips;
    logic [ENTRY_W-1:0] entry;
    logic               stream;
  } egress_status_t;

  localparam int TUSER_OUT_W = $bits(egress_status_t);
  localparam int TUSER_FH_OUT_W = TUSER_OUT_W + HARQ_STATUS_W;  // {harq_status_t, egress_status_t}

  // GOVERNOR SETTINGS OF ONE STREAM
  typedef struct packed {
    logic [HYST_W-1:0]                   hyst;
    logic [GOV_STEPS-1:0][BUF_OCC_W-1:0] threshold;  // 0 disables the step
    logic [GOV_STEPS-1:0][ITER_W-1:0]    limit;
  } gov_cfg_t;

  // DISPATCH POLICY SETTINGS (RX2)
  typedef struct packed {
    logic [NUM_STREAMS-1:0][WEIGHT_W-1:0]   weight;
    logic [NUM_STREAMS-1:0][BUF_OCC_W-1:0]  rsv_lbuf;
    logic [NUM_STREAMS-1:0][RSV_CORE_W-1:0] rsv_core;
    logic [NUM_STREAMS-1:0][RSV_ROB_W-1:0]  rsv_rob;
  } disp_cfg_t;

  // Reset values of the governor and dispatch policy registers
  localparam gov_cfg_t GOV_CFG_RESET = '{
      hyst: HYST_W'(2),
      threshold: {BUF_OCC_W'(15), BUF_OCC_W'(13), BUF_OCC_W'(11), BUF_OCC_W'(9)},
      limit: {ITER_W'(2), ITER_W'(3), ITER_W'(4), ITER_W'(6)}
  };
  localparam disp_cfg_t DISP_CFG_RESET = '{
      weight: {WEIGHT_W'(1), WEIGHT_W'(1)},
      rsv_lbuf: {BUF_OCC_W'(4), BUF_OCC_W'(4)},
      rsv_core: {RSV_CORE_W'(8), RSV_CORE_W'(8)},
      rsv_rob: {RSV_ROB_W'(16), RSV_ROB_W'(16)}
  };

  // STATISTICS
  localparam int STAT_W = 32;
  localparam int STAT_FRAMES = 0;
  localparam int STAT_PARITY_FAIL = 1;
  localparam int STAT_CORRECTED = 2;
  localparam int STAT_GOV_CUT = 3;
  localparam int STAT_BACKPRESSURE = 4;
  localparam int STAT_ITER_BASE = 5;  // bins for 1 to 8 iterations
  localparam int STAT_COUNTERS = STAT_ITER_BASE + MAX_ITER;
  localparam int STAT_COMBINED = 13;  // btn_fh, stream 0 only
  localparam int STAT_COMBINED_FAIL = 14;
  localparam int STAT_MISS = 15;
  localparam int STAT_FH_COUNTERS = STAT_MISS + 1;
  localparam int STAT_COUNTER_W = 4;
  localparam int WIN_LOG2_W = 4;
  localparam int WIN_LOG2_MAX = 12;
  localparam int WIN_LOG2_RESET = 6;
  localparam int WIN_MEAN_W = 12;  // iterations, 8 fraction bits
  localparam int WIN_COUNT_W = 16;

  // ROB ALLOCATION AT DISPATCH
  typedef struct packed {
    logic               stream;
    logic [ENTRY_W-1:0] entry;
    logic               bank;
    logic               len_err;
    logic [FLIP_W-1:0]  out_bits;  // K - S information bits delivered
    harq_status_t       harq;
  } rob_alloc_t;

  // REGISTER MAP (byte addresses)
  localparam int APB_ADDR_W = 16;
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CTRL = 16'h0004;
  localparam logic [15:0] REG_CT_WSEL = 16'h0008;
  localparam logic [15:0] REG_COMMIT = 16'h000C;
  localparam logic [15:0] REG_COMMIT_STS = 16'h0010;
  localparam logic [15:0] REG_ING_ABORT = 16'h0014;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0018;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h001C;
  localparam logic [15:0] REG_HDR_DROP0 = 16'h0020;
  localparam logic [15:0] REG_HDR_DROP1 = 16'h0024;
  localparam logic [15:0] REG_LEN_ERR0 = 16'h0028;
  localparam logic [15:0] REG_LEN_ERR1 = 16'h002C;
  localparam logic [15:0] REG_CORE_PARK = 16'h0030;
  localparam logic [15:0] REG_CORE_STS = 16'h0034;
  localparam logic [15:0] REG_LBUF_OCC = 16'h0038;
  localparam logic [15:0] REG_ROB_OCC = 16'h003C;
  localparam logic [15:0] REG_GOV_THR0 = 16'h0040;
  localparam logic [15:0] REG_GOV_THR1 = 16'h0044;
  localparam logic [15:0] REG_GOV_LIM0 = 16'h0048;
  localparam logic [15:0] REG_GOV_LIM1 = 16'h004C;
  localparam logic [15:0] REG_GOV_STS = 16'h0050;
  localparam logic [15:0] REG_DISP_WEIGHT = 16'h0054;
  localparam logic [15:0] REG_RSV_LBUF = 16'h0058;
  localparam logic [15:0] REG_RSV_CORE = 16'h005C;
  localparam logic [15:0] REG_RSV_ROB = 16'h0060;
  localparam logic [15:0] REG_STAT_SNAP = 16'h0064;
  localparam logic [15:0] REG_WIN_CFG = 16'h0068;
  localparam logic [15:0] REG_WIN_MEAN0 = 16'h006C;
  localparam logic [15:0] REG_WIN_MEAN1 = 16'h0070;
  localparam logic [15:0] REG_VERSION = 16'h0074;
  localparam logic [15:0] REG_HARQ_FLUSH = 16'h0080;  // btn_fh only
  localparam logic [15:0] REG_HARQ_VALID = 16'h0084;  // btn_fh only
  localparam logic [15:0] REG_STAT_BASE = 16'h1000;
  localparam logic [15:0] REG_CODE_BASE = 16'h0200;
  localparam logic [15:0] REG_CODE_CFG = 16'h0000;  // offsets in a code's block
  localparam logic [15:0] REG_CODE_ORDER_LO = 16'h0004;
  localparam logic [15:0] REG_CODE_ORDER_HI = 16'h0008;
  localparam logic [15:0] REG_MCS_SHADOW_BASE = 16'h0400;
  localparam logic [15:0] REG_MCS_ACTIVE_BASE = 16'h0500;
  localparam logic [15:0] REG_CT_DATA_BASE = 16'h8000;

  // Array strides in bytes
  localparam int REG_CODE_STRIDE = 16;
  localparam int REG_MCS_STREAM_STRIDE = 64;  // MCS_SHADOW and MCS_ACTIVE
  localparam int REG_MCS_ENTRY_STRIDE = 4;
  localparam int REG_STAT_STREAM_STRIDE = 1024;
  localparam int REG_STAT_ENTRY_STRIDE = 64;
  localparam int REG_STAT_COUNTER_STRIDE = 4;
  localparam int REG_CT_DATA_CODE_STRIDE = 4096;
  localparam int REG_CT_DATA_ROW_STRIDE = 256;
  localparam int REG_CT_DATA_COL_STRIDE = 4;

  // CT_WSEL values
  localparam logic [1:0] WSEL_BANK0 = 2'd0;
  localparam logic [1:0] WSEL_BANK1 = 2'd1;
  localparam logic [1:0] WSEL_NONE = 2'd2;

  // IRQ cause bits
  localparam int IRQ_HDR_ERR0 = 0;
  localparam int IRQ_HDR_ERR1 = 1;
  localparam int IRQ_LEN_ERR0 = 2;
  localparam int IRQ_LEN_ERR1 = 3;
  localparam int IRQ_COMMIT0 = 4;
  localparam int IRQ_COMMIT1 = 5;
  localparam int IRQ_WIN0 = 6;
  localparam int IRQ_WIN1 = 7;
  localparam int IRQ_W = 8;
  localparam int IRQ_HARQ_MISS = 8;  // btn_fh only
  localparam int IRQ_FH_W = 9;

  localparam logic [7:0] ID_MAGIC = 8'hB7;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;

  // Register fields
  localparam int BYTE_LANE_W = 8;  // per-stream and status fields
  localparam int ID_MAGIC_LSB = 0;
  localparam int ID_BUILD_LSB = 8;
  localparam int ID_BUILD_W = 4;
  localparam int ID_Z_LSB = 12;
  localparam int ID_Z_W = 8;
  localparam int ID_CORES_LSB = 20;
  localparam int ID_CORES_W = 8;
  localparam int ID_SLOTS_LSB = 28;
  localparam int ID_SLOTS_W = 4;
  localparam int VERSION_MINOR_LSB = 0;
  localparam int VERSION_MAJOR_LSB = 8;
  localparam int CTRL_ET_EN_BIT = 0;
  localparam int ERROR_COUNT_W = 32;  // HDR_DROP and LEN_ERR
  localparam int CORE_PARK_LSB = 0;  // one bit per core, up to a byte lane
  localparam int CORE_STS_PARKED_LSB = 0;
  localparam int CORE_STS_BUSY_LSB = 16;
  localparam int LBUF_OCC_PEAK_LSB = 16;
  localparam int ROB_OCC_USED_LSB = 0;
  localparam int ROB_OCC_PEAK_LSB = 16;
  localparam int GOV_LIM_LANE_W = 4;
  localparam int GOV_LIM_HYST_LSB = 16;
  localparam int STAT_SNAP_TAKE_BIT = 0;
  localparam int WIN_MEAN_LSB = 0;
  localparam int WIN_MEAN_WINDOWS_LSB = 16;
  localparam int CODE_CFG_VALID_BIT = 31;

endpackage
