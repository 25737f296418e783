// Per-slot APP registers in the shifted domain, with lane read and write-back.
module btn_core_app
  import btn_pkg::*;
  import btn_core_pkg::*;
#(
    parameter int Z = 64,
    parameter int SLOTS = 4,
    localparam int ZW = $clog2(Z),
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // FRAME ENTRY FROM THE LOAD STAGE
    input logic                                  i_enter_en,
    input logic [  SLOT_W-1:0]                   i_enter_slot,
    input logic [NUM_COLS-1:0][Z-1:0][LLR_W-1:0] i_enter_llr,

    // ROTATION RECORDS AT P0
    input  logic [  SLOT_W-1:0]         i_record_slot,
    output logic [NUM_COLS-1:0][ZW-1:0] o_record,

    // LANE READ AT P1
    input  logic [SLOT_W-1:0]                         i_read_slot,
    input  logic [ LANES-1:0][CHOICES-1:0]            i_read_select,
    input  logic [ LANES-1:0][     ZW-1:0]            i_read_rotate,
    output logic [ LANES-1:0][      Z-1:0][APP_W-1:0] o_read_app,

    // WRITE-BACK AT P4
    input logic                                             i_write_en,
    input logic      [  SLOT_W-1:0]                         i_write_slot,
    input logic      [   LANES-1:0][CHOICES-1:0]            i_write_select,
    input col_mask_t                                        i_write_cols,
    input logic      [NUM_COLS-1:0][     ZW-1:0]            i_write_shift,
    input logic      [   LANES-1:0][      Z-1:0][APP_W-1:0] i_write_app,

    // RESULT OF A STOPPED SLOT
    input  logic [   SLOT_W-1:0]         i_move_slot,
    output logic [INFO_COLS-1:0][ Z-1:0] o_move_hard,
    output logic [INFO_COLS-1:0][ZW-1:0] o_move_record,
    output logic [INFO_COLS-1:0][ Z-1:0] o_move_channel
);

  typedef logic [Z-1:0][APP_W-1:0] app_col_t;

  // STORAGE
  app_col_t [    SLOTS-1:0][ NUM_COLS-1:0]         app_r;
  logic     [    SLOTS-1:0][ NUM_COLS-1:0][ZW-1:0] record_r;
  logic     [    SLOTS-1:0][INFO_COLS-1:0][ Z-1:0] channel_r;

  // ENTRY DATA
  app_col_t [ NUM_COLS-1:0]                        enter_app;
  logic     [INFO_COLS-1:0][        Z-1:0]         enter_hard;

  always_comb begin
    for (int col = 0; col < NUM_COLS; col++) begin
      for (int bit_index = 0; bit_index < Z; bit_index++) begin
        logic [LLR_W-1:0] llr;
        llr = i_enter_llr[col][bit_index];
        enter_app[col][bit_index] = {{(APP_W - LLR_W) {llr[LLR_W-1]}}, llr};
      end
    end
    for (int col = 0; col < INFO_COLS; col++) begin
      for (int bit_index = 0; bit_index < Z; bit_index++) begin
        enter_hard[col][bit_index] = i_enter_llr[col][bit_index][LLR_W-1];
      end
    end
  end

  // WRITE-BACK RETURN PATH
  // Column c returns from lane c - choice, the lane that read it.
  app_col_t [NUM_COLS-1:0] return_app;

  always_comb begin
    for (int col = 0; col < NUM_COLS; col++) begin
      return_app[col] = '0;
      for (int choice = 0; choice < CHOICES; choice++) begin
        if (col - choice >= 0 && col - choice < LANES) begin
          return_app[col] |= i_write_select[col-choice][choice] ? i_write_app[col-choice] : '0;
        end
      end
    end
  end

  // REGISTER UPDATE
  logic [SLOTS-1:0] entering;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      entering[slot] = i_enter_en && i_enter_slot == SLOT_W'(slot);
    end
  end

  // One block per slot and column keeps the synthesis front end linear in Z.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    for (genvar col = 0; col < NUM_COLS; col++) begin : g_col
      always_ff @(posedge i_clk) begin
        if (entering[slot]) begin
          app_r[slot][col]    <= enter_app[col];
          record_r[slot][col] <= '0;
        end else if (i_write_en && i_write_slot == SLOT_W'(slot) && i_write_cols[col]) begin
          app_r[slot][col]    <= return_app[col];
          record_r[slot][col] <= i_write_shift[col];
        end
      end
    end

    for (genvar col = 0; col < INFO_COLS; col++) begin : g_info_col
      always_ff @(posedge i_clk) begin
        if (entering[slot]) begin
          channel_r[slot][col] <= enter_hard[col];
        end
      end
    end
  end

  // RECORD READ
  assign o_record = record_r[i_record_slot];

  // LANE READ
  app_col_t [NUM_COLS-1:0] read_cols;

  assign read_cols = app_r[i_read_slot];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    always_comb begin
      app_col_t selected;
      selected = '0;
      for (int choice = 0; choice < CHOICES; choice++) begin
        selected |= i_read_select[lane][choice] ? read_cols[lane+choice] : '0;
      end

      // rotate down: output i takes stored value (i + rotate) mod Z
      for (int level = 0; level < ZW; level++) begin
        if (i_read_rotate[lane][level]) begin
          selected = (selected >> ((1 << level) * APP_W))
                   | (selected << ((Z - (1 << level)) * APP_W));
        end
      end
      o_read_app[lane] = selected;
    end
  end

  // RESULT READ
  // The slot is picked once for all columns. Indexing the slot inside the bit
  // loop gives one whole-array multiplexer per bit, which stalls synthesis at Z = 64.
  logic [SLOTS-1:0][INFO_COLS-1:0][ Z-1:0] app_hard;
  logic [SLOTS-1:0][INFO_COLS-1:0][ZW-1:0] info_records;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_hard_slot
    for (genvar col = 0; col < INFO_COLS; col++) begin : g_hard_col
      assign info_records[slot][col] = record_r[slot][col];
      for (genvar bit_index = 0; bit_index < Z; bit_index++) begin : g_hard_bit
        assign app_hard[slot][col][bit_index] = app_r[slot][col][bit_index][APP_W-1];
      end
    end
  end

  assign o_move_hard    = app_hard[i_move_slot];
  assign o_move_record  = info_records[i_move_slot];
  assign o_move_channel = channel_r[i_move_slot];

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic col_mask_t return_cols(input logic [LANES-1:0][CHOICES-1:0] select);
    col_mask_t cols;
    cols = '0;
    for (int source_lane = 0; source_lane < LANES; source_lane++) begin
      for (int choice = 0; choice < CHOICES; choice++) begin
        cols[source_lane+choice] |= select[source_lane][choice];
      end
    end
    return cols;
  endfunction

  a_enter_not_written_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_enter_en && i_write_en) |-> i_enter_slot != i_write_slot);

  a_return_matches_cols :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_en |-> (
      i_write_cols == return_cols(
      i_write_select
  )));
`endif

endmodule
