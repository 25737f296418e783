// Layered offset min-sum decoder core with four interleaved frame slots.
module btn_core
  import btn_pkg::*;
#(
    parameter int Z = 64,
    parameter int SLOTS = 4,
    parameter int NUM_CORES = 8,  // cores sharing the unload bus, for the wait bounds
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOAD BUS
    input  logic                                    i_load_valid,
    input  logic        [                      1:0] i_load_beat,
    input  logic        [COLS_PER_BEAT*Z*LLR_W-1:0] i_load_llr,
    input  row_t        [        ROWS_PER_BEAT-1:0] i_load_rows,
    input  core_frame_t                             i_load_frame,
    output logic                                    o_stage_free,
    output logic        [                SLOTS-1:0] o_slot_free,
    output logic                                    o_idle,
    output logic                                    o_slot_release,
    output logic                                    o_slot_release_stream,
    output logic        [               STOP_W-1:0] o_next_stop,

    // ITERATION LIMIT PER STREAM
    input logic [NUM_STREAMS-1:0][ITER_W-1:0] i_limit,

    // UNLOAD BUS
    output logic                               o_done,
    input  logic                               i_unload_start,
    output logic                               o_unload_valid,
    output logic         [                1:0] o_unload_beat,
    output logic         [COLS_PER_BEAT*Z-1:0] o_unload_data,
    output core_status_t                       o_unload_status
);

  import btn_core_pkg::*;

  localparam int ZW = $clog2(Z);
  localparam int BANKS = 2;
  localparam int BANK_DEPTH = (SLOTS / BANKS) * MAX_ROWS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int MSG_BITS = $bits(cnu_msg_t) * Z;

  typedef logic [LANES-1:0][CHOICES-1:0] lane_select_t;
  typedef logic [NUM_COLS-1:0][ZW-1:0] col_shift_t;
  typedef logic [LANES-1:0][Z-1:0][APP_W-1:0] lane_app_t;
  typedef logic [LANES-1:0][Z-1:0] lane_bits_t;

  // BANK ADDRESS
  function automatic logic [BANK_ADDR_W-1:0] bank_address(input logic [SLOT_W-1:0] slot,
                                                          input logic [LAYER_W-1:0] layer);
    logic upper;
    upper = (SLOTS > BANKS) && slot[SLOT_W-1];
    return upper ? BANK_ADDR_W'(layer) + BANK_ADDR_W'(MAX_ROWS) : BANK_ADDR_W'(layer);
  endfunction

  // PHASE
  // Slot s owns the cycles with phase s at P1, so P0 and P4 of a slot share a cycle.
  logic [PHASE_W-1:0] phase_r;
  logic [PHASE_W-1:0] p0_phase;
  logic               p0_exists;
  logic [ SLOT_W-1:0] p0_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  assign p0_phase  = phase_r + 1'b1;
  assign p0_exists = int'(p0_phase) < SLOTS;
  assign p0_slot   = SLOT_W'(p0_phase);

  // SLOT STATE
  slot_state_e  [   SLOTS-1:0]                         state_r;
  slot_state_e  [   SLOTS-1:0]                         state_nxt;
  core_frame_t  [   SLOTS-1:0]                         frame_r;
  logic         [   SLOTS-1:0][LAYER_W-1:0]            layer_r;  // next layer at P0
  logic         [   SLOTS-1:0][LAYER_W-1:0]            layer_nxt;
  logic         [   SLOTS-1:0][LAYER_W-1:0]            row_r;  // its row
  logic         [   SLOTS-1:0][LAYER_W-1:0]            row_nxt;
  logic         [   SLOTS-1:0]                         first_r;  // P0 in the first iteration
  logic         [   SLOTS-1:0]                         first_nxt;
  logic         [   SLOTS-1:0][ ITER_W-1:0]            iter_r;  // iterations finished
  logic         [   SLOTS-1:0][ ITER_W-1:0]            iter_nxt;
  logic         [   SLOTS-1:0]                         fail_r;  // current iteration not clean
  logic         [   SLOTS-1:0]                         fail_nxt;
  logic         [   SLOTS-1:0]                         clean_r;
  logic         [   SLOTS-1:0]                         clean_nxt;
  logic         [   SLOTS-1:0]                         cut_r;
  logic         [   SLOTS-1:0]                         cut_nxt;

  // PIPELINE REGISTERS
  logic                                                p1_valid_r;
  logic         [  SLOT_W-1:0]                         p1_slot_r;
  logic         [ LAYER_W-1:0]                         p1_layer_r;
  logic                                                p1_first_r;
  logic                                                p1_last_r;
  lane_select_t                                        p1_select_r;
  logic         [   LANES-1:0]                         p1_lanes_r;
  logic         [   LANES-1:0][     ZW-1:0]            p1_rotate_r;
  col_mask_t                                           p1_cols_r;
  col_shift_t                                          p1_shift_r;

  logic                                                p2_valid_r;
  logic         [  SLOT_W-1:0]                         p2_slot_r;
  logic         [ LAYER_W-1:0]                         p2_layer_r;
  logic                                                p2_last_r;
  lane_select_t                                        p2_select_r;
  logic         [   LANES-1:0]                         p2_lanes_r;
  col_mask_t                                           p2_cols_r;
  col_shift_t                                          p2_shift_r;
  logic         [       Z-1:0]                         p2_fail_r;

  logic                                                p3_valid_r;
  logic         [  SLOT_W-1:0]                         p3_slot_r;
  logic         [ LAYER_W-1:0]                         p3_layer_r;
  logic                                                p3_last_r;
  lane_select_t                                        p3_select_r;
  logic         [   LANES-1:0]                         p3_lanes_r;
  col_mask_t                                           p3_cols_r;
  col_shift_t                                          p3_shift_r;
  logic                                                p3_fail_r;

  logic                                                p4_valid_r;
  logic         [  SLOT_W-1:0]                         p4_slot_r;
  logic                                                p4_last_r;
  lane_select_t                                        p4_select_r;
  logic         [   LANES-1:0]                         p4_lanes_r;
  col_mask_t                                           p4_cols_r;
  col_shift_t                                          p4_shift_r;
  logic                                                p4_fail_r;
  cnu_msg_t     [       Z-1:0]                         p4_msg_r;

  // LOAD STAGE
  logic                                                stage_empty;
  logic                                                stage_full;
  logic         [NUM_COLS-1:0][      Z-1:0][LLR_W-1:0] stage_llr;
  row_t         [MAX_ROWS-1:0]                         stage_rows;
  core_frame_t                                         stage_frame;
  logic         [  STOP_W-1:0]                         stage_budget;
  logic                                                enter;
  logic         [  SLOT_W-1:0]                         enter_slot;

  btn_core_stage #(
      .Z(Z)
  ) u_stage (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load_valid(i_load_valid),
      .i_load_beat (i_load_beat),
      .i_load_llr  (i_load_llr),
      .i_load_rows (i_load_rows),
      .i_load_frame(i_load_frame),
      .o_empty     (stage_empty),
      .o_full      (stage_full),
      .i_take      (enter),
      .o_llr       (stage_llr),
      .o_rows      (stage_rows),
      .o_frame     (stage_frame),
      .o_budget    (stage_budget)
  );

  assign o_stage_free = stage_empty;

  // The staged frame's rows and settings enter the slot with its LLRs.
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (enter && enter_slot == SLOT_W'(slot)) begin
        frame_r[slot] <= stage_frame;
      end
    end
  end

  // CODE ROWS
  logic       [NUM_COLS-1:0][MAX_ROWS-1:0]         enter_mask;
  logic       [NUM_COLS-1:0][MAX_ROWS-1:0][ZW-1:0] enter_shift;
  col_mask_t                                       p0_mask;
  col_shift_t                                      p0_shift;
  logic       [  SLOT_W-1:0]                       next_p0_slot;
  logic       [ LAYER_W-1:0]                       next_p0_row;

  // Every code module registers the slot and row of the next P0 itself, so
  // the phase and row nets drive one flop per module, not the row multiplexers.
  assign next_p0_slot = SLOT_W'(p0_phase + 1'b1);
  assign next_p0_row  = row_nxt[next_p0_slot];

  always_comb begin
    for (int col = 0; col < NUM_COLS; col++) begin
      for (int row = 0; row < MAX_ROWS; row++) begin
        enter_mask[col][row]  = stage_rows[row].mask[col];
        enter_shift[col][row] = stage_rows[row].shift[col][ZW-1:0];
      end
    end
  end

  for (genvar col = 0; col < NUM_COLS; col++) begin : g_code
    btn_core_code #(
        .Z    (Z),
        .SLOTS(SLOTS)
    ) u_code (
        .i_clk        (i_clk),
        .i_enter_en   (enter),
        .i_enter_slot (enter_slot),
        .i_enter_mask (enter_mask[col]),
        .i_enter_shift(enter_shift[col]),
        .i_next_slot  (next_p0_slot),
        .i_next_row   (next_p0_row),
        .o_mask       (p0_mask[col]),
        .o_shift      (p0_shift[col])
    );
  end

  // P0: ROW, LANE MAP AND ROTATION
  logic                             p0_go;
  logic                             p0_last;
  col_shift_t                       p0_stored_record;
  col_shift_t                       p0_record;
  lane_select_t                     p0_select;
  logic         [LANES-1:0]         p0_lanes;
  logic         [LANES-1:0][ZW-1:0] p0_rotate;

  always_comb begin
    p0_go   = p0_exists && state_r[p0_slot] == SLOT_RUN;
    p0_last = layer_r[p0_slot] == LAYER_W'(frame_r[p0_slot].rows - 1'b1);
    for (int col = 0; col < NUM_COLS; col++) begin
      // P4 of the same slot writes this record in this cycle
      p0_record[col] = (p4_valid_r && p4_cols_r[col]) ? p4_shift_r[col] : p0_stored_record[col];
    end
  end

  btn_core_map #(
      .Z(Z)
  ) u_map (
      .i_mask  (p0_mask),
      .i_shift (p0_shift),
      .i_record(p0_record),
      .o_select(p0_select),
      .o_lanes (p0_lanes),
      .o_rotate(p0_rotate)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= p0_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p0_go) begin
      p1_slot_r   <= p0_slot;
      p1_layer_r  <= layer_r[p0_slot];
      p1_first_r  <= first_r[p0_slot];
      p1_last_r   <= p0_last;
      p1_select_r <= p0_select;
      p1_lanes_r  <= p0_lanes;
      p1_rotate_r <= p0_rotate;
      p1_cols_r   <= p0_mask;
      p1_shift_r  <= p0_shift;
    end
  end

  // CHECK-MESSAGE BANKS
  // Reads at P0 and writes at P3 are three phases apart, so they always use
  // banks of opposite slot parity.
  logic     [BANKS-1:0]                  bank_read;
  logic     [BANKS-1:0]                  bank_write;
  logic     [BANKS-1:0]                  bank_en;
  logic     [BANKS-1:0][BANK_ADDR_W-1:0] bank_addr;
  logic     [BANKS-1:0][   MSG_BITS-1:0] bank_rdata;
  logic                                  cnu_valid;
  cnu_msg_t [    Z-1:0]                  cnu_msg;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_read[bank] = p0_go && !first_r[p0_slot] && p0_slot[0] == bank[0];
      bank_write[bank] = cnu_valid && p3_slot_r[0] == bank[0];
      bank_en[bank] = bank_read[bank] || bank_write[bank];
      bank_addr[bank] = bank_write[bank] ? bank_address(p3_slot_r, p3_layer_r) :
          bank_address(p0_slot, layer_r[p0_slot]);
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    btn_ram_1p #(
        .WIDTH(MSG_BITS),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (bank_en[bank]),
        .i_we   (bank_write[bank]),
        .i_addr (bank_addr[bank]),
        .i_wdata(cnu_msg),
        .o_rdata(bank_rdata[bank])
    );
  end

  // APP COLUMNS
  // Column c reads for lanes c - REACH to c and takes its write-back from the
  // lane that read it.
  logic      [   SLOT_W-1:0]                                    move_slot;
  logic      [INFO_COLS-1:0][      Z-1:0]                       move_hard;
  logic      [INFO_COLS-1:0][     ZW-1:0]                       move_record;
  logic      [INFO_COLS-1:0][      Z-1:0]                       move_channel;
  logic      [ NUM_COLS-1:0][      Z-1:0]                       col_move_hard;
  logic      [ NUM_COLS-1:0][     ZW-1:0]                       col_move_record;
  logic      [ NUM_COLS-1:0][      Z-1:0][APP_W-1:0]            col_read_app;
  logic      [ NUM_COLS-1:0][CHOICES-1:0]                       col_write_select;
  logic      [ NUM_COLS-1:0][CHOICES-1:0][    Z-1:0][APP_W-1:0] col_write_app;
  logic      [INFO_COLS-1:0][      Z-1:0]                       enter_hard;
  lane_app_t                                                    p1_app;
  lane_app_t                                                    p4_app;

  always_comb begin
    for (int col = 0; col < NUM_COLS; col++) begin
      for (int choice = 0; choice < CHOICES; choice++) begin
        if (col - choice >= 0 && col - choice < LANES) begin
          col_write_select[col][choice] = p4_select_r[col-choice][choice];
          col_write_app[col][choice]    = p4_app[col-choice];
        end else begin
          col_write_select[col][choice] = 1'b0;
          col_write_app[col][choice]    = '0;
        end
      end
    end
  end

  for (genvar col = 0; col < NUM_COLS; col++) begin : g_col
    btn_core_col #(
        .Z    (Z),
        .SLOTS(SLOTS)
    ) u_col (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_enter_en    (enter),
        .i_enter_slot  (enter_slot),
        .i_enter_llr   (stage_llr[col]),
        .i_record_slot (p0_slot),
        .o_record      (p0_stored_record[col]),
        .i_read_slot   (p1_slot_r),
        .o_read_app    (col_read_app[col]),
        .i_write_en    (p4_valid_r),
        .i_write_slot  (p4_slot_r),
        .i_write_col   (p4_cols_r[col]),
        .i_write_shift (p4_shift_r[col]),
        .i_write_select(col_write_select[col]),
        .i_write_app   (col_write_app[col]),
        .i_move_slot   (move_slot),
        .o_move_hard   (col_move_hard[col]),
        .o_move_record (col_move_record[col])
    );
  end

  assign move_hard   = col_move_hard[INFO_COLS-1:0];
  assign move_record = col_move_record[INFO_COLS-1:0];

  // CHANNEL HARD BITS
  always_comb begin
    for (int col = 0; col < INFO_COLS; col++) begin
      for (int bit_index = 0; bit_index < Z; bit_index++) begin
        enter_hard[col][bit_index] = stage_llr[col][bit_index][LLR_W-1];
      end
    end
  end

  for (genvar col = 0; col < INFO_COLS; col++) begin : g_channel
    btn_core_channel #(
        .Z    (Z),
        .SLOTS(SLOTS)
    ) u_channel (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_enter_en    (enter),
        .i_enter_slot  (enter_slot),
        .i_enter_hard  (enter_hard[col]),
        .i_move_slot   (move_slot),
        .o_move_channel(move_channel[col])
    );
  end

  // P1: LANE READ
  for (genvar lane = 0; lane < LANES; lane++) begin : g_read
    btn_core_read #(
        .Z(Z)
    ) u_read (
        .i_select(p1_select_r[lane]),
        .i_rotate(p1_rotate_r[lane]),
        .i_cols  (col_read_app[lane+CHOICES-1:lane]),
        .o_app   (p1_app[lane])
    );
  end

  // LANE UPDATE
  // The bank still holds the previous frame's messages in the first
  // iteration, so the lanes force the old message to 0 there.
  logic                                         p1_live;
  cnu_msg_t   [    Z-1:0]                       p1_old_msg;
  two_min_t   [    Z-1:0]                       p1_old_min;
  lane_bits_t                                   p1_old_signs;
  lane_bits_t                                   p1_hard;
  lane_bits_t                                   p1_zero;
  two_min_t   [    Z-1:0]                       p4_min;
  lane_bits_t                                   p4_signs;
  logic       [LANES-1:0][Z-1:0][MSG_MAG_W-1:0] lane_mag;
  lane_bits_t                                   lane_sign;
  logic       [LANES-1:0]                       lane_flip;

  always_comb begin
    p1_live    = p1_valid_r && state_r[p1_slot_r] == SLOT_RUN;
    p1_old_msg = bank_rdata[p1_slot_r[0]];
    for (int check = 0; check < Z; check++) begin
      p1_old_min[check].min1  = p1_old_msg[check].min1;
      p1_old_min[check].min2  = p1_old_msg[check].min2;
      p1_old_min[check].index = p1_old_msg[check].index;
      p4_min[check].min1      = p4_msg_r[check].min1;
      p4_min[check].min2      = p4_msg_r[check].min2;
      p4_min[check].index     = p4_msg_r[check].index;
      for (int lane = 0; lane < LANES; lane++) begin
        p1_old_signs[lane][check] = p1_old_msg[check].signs[lane];
        p4_signs[lane][check]     = p4_msg_r[check].signs[lane];
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    btn_core_lane #(
        .Z(Z)
    ) u_lane (
        .i_clk     (i_clk),
        .i_lane    (LANE_W'(lane)),
        .i_p1_live (p1_live),
        .i_p1_first(p1_first_r),
        .i_p1_app  (p1_app[lane]),
        .i_p1_msg  (p1_old_min),
        .i_p1_signs(p1_old_signs[lane]),
        .o_p1_hard (p1_hard[lane]),
        .o_p1_zero (p1_zero[lane]),
        .i_p2_valid(p2_valid_r),
        .o_p2_mag  (lane_mag[lane]),
        .o_p2_sign (lane_sign[lane]),
        .i_p3_valid(p3_valid_r),
        .i_p4_msg  (p4_min),
        .i_p4_signs(p4_signs[lane]),
        .o_p4_app  (p4_app[lane]),
        .o_p4_flip (lane_flip[lane])
    );
  end

  // P1: SYNDROME CHECK WITH ERASURES
  logic [Z-1:0] p1_fail;

  always_comb begin
    for (int check = 0; check < Z; check++) begin
      logic parity;
      logic erased;
      parity = 1'b0;
      erased = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        parity ^= p1_lanes_r[lane] && p1_hard[lane][check];
        erased |= p1_lanes_r[lane] && p1_zero[lane][check];
      end
      p1_fail[check] = parity || erased;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_live;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_live) begin
      p2_slot_r   <= p1_slot_r;
      p2_layer_r  <= p1_layer_r;
      p2_last_r   <= p1_last_r;
      p2_select_r <= p1_select_r;
      p2_lanes_r  <= p1_lanes_r;
      p2_cols_r   <= p1_cols_r;
      p2_shift_r  <= p1_shift_r;
      p2_fail_r   <= p1_fail;
    end
  end

  // P2 AND P3: CHECK NODES
  logic [Z-1:0][LANES-1:0][MSG_MAG_W-1:0] cnu_mag;
  logic [Z-1:0][LANES-1:0]                cnu_sign;

  always_comb begin
    for (int check = 0; check < Z; check++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        cnu_mag[check][lane]  = lane_mag[lane][check];
        cnu_sign[check][lane] = lane_sign[lane][check];
      end
    end
  end

  btn_cnu #(
      .Z(Z)
  ) u_cnu (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (p2_valid_r),
      .i_mask  (p2_lanes_r),
      .i_offset(frame_r[p2_slot_r].offset),
      .i_mag   (cnu_mag),
      .i_sign  (cnu_sign),
      .o_valid (cnu_valid),
      .o_msg   (cnu_msg)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_valid_r <= 1'b0;
    end else begin
      p3_valid_r <= p2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p2_valid_r) begin
      p3_slot_r   <= p2_slot_r;
      p3_layer_r  <= p2_layer_r;
      p3_last_r   <= p2_last_r;
      p3_select_r <= p2_select_r;
      p3_lanes_r  <= p2_lanes_r;
      p3_cols_r   <= p2_cols_r;
      p3_shift_r  <= p2_shift_r;
      p3_fail_r   <= |p2_fail_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p4_valid_r <= 1'b0;
    end else begin
      p4_valid_r <= p3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p3_valid_r) begin
      p4_slot_r   <= p3_slot_r;
      p4_last_r   <= p3_last_r;
      p4_select_r <= p3_select_r;
      p4_lanes_r  <= p3_lanes_r;
      p4_cols_r   <= p3_cols_r;
      p4_shift_r  <= p3_shift_r;
      p4_fail_r   <= p3_fail_r;
      p4_msg_r    <= cnu_msg;
    end
  end

  // P4: FLIPS
  logic p4_flip;

  assign p4_flip = |(p4_lanes_r & lane_flip);
  // ITERATION BOUNDARY
  // The limit is sampled in the P4 cycle of the iteration's last layer.
  logic              p4_not_clean;
  logic [ITER_W-1:0] p4_iter;
  logic [ITER_W-1:0] p4_cap;
  logic              p4_stop;

  always_comb begin
    logic [ITER_W-1:0] limit;
    logic [ITER_W-1:0] max_iter;

    max_iter = frame_r[p4_slot_r].max_iter;
    limit = i_limit[frame_r[p4_slot_r].stream];
    if (limit < ITER_W'(2)) begin
      limit = ITER_W'(2);
    end
    p4_cap = (max_iter < limit) ? max_iter : limit;
    p4_not_clean = fail_r[p4_slot_r] || p4_fail_r || p4_flip;
    p4_iter = iter_r[p4_slot_r] + 1'b1;
    p4_stop = p4_last_r && ((frame_r[p4_slot_r].early_term && !p4_not_clean) || p4_iter >= p4_cap);
  end

  // TURNOVER
  // The stop is registered, so a stopped slot moves out one cycle after its
  // last write-back, and a frame that enters in that cycle has its first P0
  // four cycles after the stop.
  logic              stop_r;
  logic [SLOT_W-1:0] stop_slot_r;
  logic              result_free;
  logic              move;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r <= 1'b0;
    end else begin
      stop_r <= p4_valid_r && p4_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    stop_slot_r <= p4_slot_r;
  end

  btn_core_turn #(
      .SLOTS(SLOTS)
  ) u_turn (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_state       (state_r),
      .i_stop        (stop_r),
      .i_stop_slot   (stop_slot_r),
      .i_stage_full  (stage_full),
      .i_stage_budget(stage_budget),
      .i_result_free (result_free),
      .o_enter       (enter),
      .o_enter_slot  (enter_slot),
      .o_move        (move),
      .o_move_slot   (move_slot),
      .o_next_stop   (o_next_stop)
  );

  // RESULT STAGE AND UNLOAD
  core_status_t move_status;
  logic         unload_busy;

  always_comb begin
    move_status.iterations = iter_r[move_slot];
    move_status.parity_ok  = clean_r[move_slot];
    move_status.flips      = '0;
    move_status.gov_cut    = cut_r[move_slot];
    move_status.tag        = frame_r[move_slot].tag;
  end

  btn_core_unload #(
      .Z(Z)
  ) u_unload (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_free         (result_free),
      .i_move         (move),
      .i_move_hard    (move_hard),
      .i_move_record  (move_record),
      .i_move_channel (move_channel),
      .i_move_rows    (frame_r[move_slot].rows),
      .i_move_shorten (frame_r[move_slot].shorten),
      .i_move_punct   (frame_r[move_slot].punct),
      .i_move_status  (move_status),
      .o_done         (o_done),
      .i_start        (i_unload_start),
      .o_busy         (unload_busy),
      .o_unload_valid (o_unload_valid),
      .o_unload_beat  (o_unload_beat),
      .o_unload_data  (o_unload_data),
      .o_unload_status(o_unload_status)
  );

  // SLOT CONTROL
  always_comb begin
    state_nxt = state_r;
    layer_nxt = layer_r;
    row_nxt   = row_r;
    first_nxt = first_r;
    iter_nxt  = iter_r;
    fail_nxt  = fail_r;
    clean_nxt = clean_r;
    cut_nxt   = cut_r;

    // result out, then frame in
    if (move) begin
      state_nxt[move_slot] = SLOT_FREE;
    end
    if (enter) begin
      state_nxt[enter_slot] = SLOT_RUN;
      layer_nxt[enter_slot] = '0;
      row_nxt[enter_slot]   = stage_frame.order[0];
      first_nxt[enter_slot] = 1'b1;
      iter_nxt[enter_slot]  = '0;
      fail_nxt[enter_slot]  = 1'b0;
    end

    // layer issue at P0
    if (p0_go) begin
      layer_nxt[p0_slot] = p0_last ? '0 : layer_r[p0_slot] + 1'b1;
      row_nxt[p0_slot]   = frame_r[p0_slot].order[layer_nxt[p0_slot]];
      first_nxt[p0_slot] = first_r[p0_slot] && !p0_last;
    end

    // layer end at P4
    if (p4_valid_r) begin
      fail_nxt[p4_slot_r] = p4_not_clean && !p4_last_r;
      if (p4_last_r) begin
        iter_nxt[p4_slot_r] = p4_iter;
      end
      if (p4_stop) begin
        state_nxt[p4_slot_r] = SLOT_DONE;
        clean_nxt[p4_slot_r] = !p4_not_clean;
        cut_nxt[p4_slot_r]   = p4_not_clean && p4_iter < frame_r[p4_slot_r].max_iter;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        state_r[slot] <= SLOT_FREE;
      end
      layer_r <= '0;
      row_r   <= '0;
      first_r <= '0;
      iter_r  <= '0;
      fail_r  <= '0;
      clean_r <= '0;
      cut_r   <= '0;
    end else begin
      state_r <= state_nxt;
      layer_r <= layer_nxt;
      row_r   <= row_nxt;
      first_r <= first_nxt;
      iter_r  <= iter_nxt;
      fail_r  <= fail_nxt;
      clean_r <= clean_nxt;
      cut_r   <= cut_nxt;
    end
  end

  // STATUS TO THE DISPATCHER
  logic release_r;
  logic release_stream_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= 1'b0;
    end else begin
      release_r <= move;
    end
  end

  always_ff @(posedge i_clk) begin
    if (move) begin
      release_stream_r <= frame_r[move_slot].stream;
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_free[slot] = state_r[slot] == SLOT_FREE;
    end
  end

  assign o_slot_release        = release_r;
  assign o_slot_release_stream = release_stream_r;
  assign o_idle                = stage_empty && &o_slot_free && result_free && !unload_busy;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (SLOTS != 2 && SLOTS != 4) begin : g_slots_check
    $error("btn_core supports SLOTS of 2 or 4");
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // load handshake
  logic load_first;

  assign load_first = i_load_valid && i_load_beat == 2'd0;

  a_load_beat_order :
  assert property ((i_load_valid && i_load_beat != 2'(LOAD_BEATS - 1)) |=>
                   (i_load_valid && i_load_beat == $past(
      i_load_beat
  ) + 2'd1));

  a_load_to_free_stage :
  assert property (load_first |-> o_stage_free);

  a_stage_free_falls :
  assert property (load_first |=> !o_stage_free);

  a_load_frame_legal :
  assert property (load_first |-> (i_load_frame.rows >= ROWS_W'(MIN_ROWS)
                                   && i_load_frame.rows <= ROWS_W'(MAX_ROWS)
                                   && i_load_frame.max_iter != '0
                                   && i_load_frame.max_iter <= ITER_W'(MAX_ITER)));

  for (genvar position = 0; position < ROWS_PER_BEAT; position++) begin : g_row_assert
    a_row_blocks :
    assert property ((i_load_valid && int'(i_load_beat) * ROWS_PER_BEAT + position
                      < (load_first ? int'(i_load_frame.rows) : int'(stage_frame.rows)))
                     |-> $countones(
        i_load_rows[position].mask
    ) <= LANES);
  end

  a_order_range :
  assert property ((p0_go) |-> (row_r[p0_slot] < LAYER_W'(frame_r[p0_slot].rows)));

  // unload handshake
  a_unload_start_done :
  assert property (i_unload_start |-> o_done);

  // pipeline spacing
  a_writeback_before_read :
  assert property (p1_live |-> ##3 (p4_valid_r && p4_slot_r == $past(p1_slot_r, 3)));

  a_no_read_at_writeback :
  assert property (p4_valid_r |-> !(p1_valid_r && p1_slot_r == p4_slot_r));

  a_record_bypass_slot :
  assert property ((p4_valid_r && p0_go) |-> p4_slot_r == p0_slot);

  a_cnu_aligned :
  assert property (cnu_valid == p3_valid_r);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_assert
    a_bank_one_access :
    assert property (!(bank_read[bank] && bank_write[bank]));
  end

  // swap timing
  a_stop_squashes_issue :
  assert property (stop_r |-> p1_valid_r && p1_slot_r == stop_slot_r && !p1_live);

  logic [LAYER_W-1:0] next_p0_row_r;

  always_ff @(posedge i_clk) begin
    next_p0_row_r <= next_p0_row;
  end

  a_code_row :
  assert property (p0_go |-> next_p0_row_r == row_r[p0_slot]);

  a_move_not_entering :
  assert property (move |-> !($past(enter) && $past(enter_slot) == move_slot));

  a_move_after_writeback :
  assert property (move |-> !(p4_valid_r && p4_slot_r == move_slot)
                   && !(p3_valid_r && p3_slot_r == move_slot)
                   && !(p2_valid_r && p2_slot_r == move_slot));

  a_enter_idle_slot :
  assert property (enter |-> !(p4_valid_r && p4_slot_r == enter_slot)
                   && !(p3_valid_r && p3_slot_r == enter_slot)
                   && !(p2_valid_r && p2_slot_r == enter_slot));

  a_slot_turn :
  assert property ((stop_r && enter && enter_slot == stop_slot_r) |->
                   ##3 (p0_go && p0_slot == $past(
      enter_slot, 3
  ) && first_r[p0_slot] && layer_r[p0_slot] == '0));

  // COMPLETION AND WAIT BOUNDS
  // U is one unload round of the shared bus: every other core's beats, then
  // this core's start-to-last-beat latency. The bounds hold while the ROB
  // starts a done core within the other cores' beats (a_unload_served).
  localparam int DONE_WAIT_MAX = (NUM_CORES - 1) * UNLOAD_BEATS;
  localparam int ROUND = DONE_WAIT_MAX + UNLOAD_LATENCY + UNLOAD_BEATS - 1;
  localparam int BOUND_SLACK = 8;
  localparam int STOP_SLACK = BOUND_SLACK - 1;  // a running slot is done by its left count plus this

  int unsigned run_cycles[SLOTS];
  int unsigned result_wait[SLOTS];
  int unsigned stage_wait;
  int unsigned stage_bound;
  int unsigned done_wait;
  int unsigned earliest_stop;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (enter && enter_slot == SLOT_W'(slot)) begin
        run_cycles[slot] <= 1;
      end else if (state_r[slot] == SLOT_RUN) begin
        run_cycles[slot] <= run_cycles[slot] + 1;
      end
      result_wait[slot] <= (state_r[slot] == SLOT_DONE) ? result_wait[slot] + 1 : 0;
    end
  end

  always_comb begin
    earliest_stop = 32'hFFFF_FFFF;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (state_r[slot] != SLOT_RUN) begin
        earliest_stop = 0;
      end else if (int'(u_turn.left_r[slot]) + STOP_SLACK < earliest_stop) begin
        earliest_stop = int'(u_turn.left_r[slot]) + STOP_SLACK;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    stage_wait <= stage_full ? stage_wait + 1 : 0;
    if (stage_full && stage_wait == 0) begin
      stage_bound <= earliest_stop + ROUND;
    end
    done_wait <= (o_done && !i_unload_start) ? done_wait + 1 : 0;
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_assert
    a_done_bound :
    assert property (state_r[slot] == SLOT_RUN |->
                     run_cycles[slot] < 4 * int'(frame_r[slot].rows)
                                        * int'(frame_r[slot].max_iter) + BOUND_SLACK);

    a_result_wait :
    assert property (state_r[slot] == SLOT_DONE |-> result_wait[slot] <= SLOTS * ROUND);
  end

  a_stage_wait :
  assert property (stage_full |->
                   stage_wait <= ((stage_wait == 0) ? earliest_stop + ROUND : stage_bound));

  a_unload_served :
  assert property (o_done |-> done_wait <= DONE_WAIT_MAX);
`endif

endmodule
