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

    // LOAD
    input logic                             i_load_en,
    input logic [               SLOT_W-1:0] i_load_slot,
    input logic [                      1:0] i_load_beat,
    input logic [COLS_PER_BEAT*Z*LLR_W-1:0] i_load_llr,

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

    // UNLOAD READ
    input  logic [       SLOT_W-1:0]        i_unload_slot,
    input  logic [              1:0]        i_unload_beat,
    output logic [COLS_PER_BEAT-1:0][Z-1:0] o_unload_hard,
    output logic [COLS_PER_BEAT-1:0][Z-1:0] o_unload_channel
);

  typedef logic [Z-1:0][APP_W-1:0] app_col_t;

  // STORAGE
  app_col_t [        SLOTS-1:0][ NUM_COLS-1:0]         app_r;
  logic     [        SLOTS-1:0][ NUM_COLS-1:0][ZW-1:0] record_r;
  logic     [        SLOTS-1:0][INFO_COLS-1:0][ Z-1:0] channel_r;

  // LOAD DATA
  app_col_t [COLS_PER_BEAT-1:0]                        load_app;
  logic     [COLS_PER_BEAT-1:0][        Z-1:0]         load_hard;

  always_comb begin
    for (int col = 0; col < COLS_PER_BEAT; col++) begin
      for (int bit_index = 0; bit_index < Z; bit_index++) begin
        logic [LLR_W-1:0] llr;
        llr = i_load_llr[(col*Z+bit_index)*LLR_W+:LLR_W];
        load_app[col][bit_index] = {{(APP_W - LLR_W) {llr[LLR_W-1]}}, llr};
        load_hard[col][bit_index] = llr[LLR_W-1];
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
  logic [SLOTS-1:0] loading;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      loading[slot] = i_load_en && i_load_slot == SLOT_W'(slot);
    end
  end

  // One block per slot and column keeps the synthesis front end linear in Z.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    for (genvar col = 0; col < NUM_COLS; col++) begin : g_col
      always_ff @(posedge i_clk) begin
        if (loading[slot] && col / COLS_PER_BEAT == int'(i_load_beat)) begin
          app_r[slot][col]    <= load_app[col%COLS_PER_BEAT];
          record_r[slot][col] <= '0;
        end else if (i_write_en && i_write_slot == SLOT_W'(slot) && i_write_cols[col]) begin
          app_r[slot][col]    <= return_app[col];
          record_r[slot][col] <= i_write_shift[col];
        end
      end
    end

    for (genvar col = 0; col < INFO_COLS; col++) begin : g_info_col
      always_ff @(posedge i_clk) begin
        if (loading[slot] && col / COLS_PER_BEAT == int'(i_load_beat)) begin
          channel_r[slot][col] <= load_hard[col%COLS_PER_BEAT];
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

  // UNLOAD READ
  // The slot is picked once for all columns. Indexing the slot inside the bit
  // loop gives one whole-array multiplexer per bit, which stalls synthesis at Z = 64.
  logic [SLOTS-1:0][NUM_COLS-1:0][Z-1:0] app_hard;
  logic [NUM_COLS-1:0][Z-1:0] unload_hard_cols;
  logic [NUM_COLS-1:0][ZW-1:0] unload_records;
  logic [INFO_COLS-1:0][Z-1:0] unload_channel_cols;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_hard_slot
    for (genvar col = 0; col < NUM_COLS; col++) begin : g_hard_col
      for (genvar bit_index = 0; bit_index < Z; bit_index++) begin : g_hard_bit
        assign app_hard[slot][col][bit_index] = app_r[slot][col][bit_index][APP_W-1];
      end
    end
  end

  assign unload_hard_cols = app_hard[i_unload_slot];
  assign unload_records = record_r[i_unload_slot];
  assign unload_channel_cols = channel_r[i_unload_slot];

  // Rotate up by the record to return to code-bit order.
  for (genvar col = 0; col < COLS_PER_BEAT; col++) begin : g_unload
    always_comb begin
      logic [ Z-1:0] hard;
      logic [ZW-1:0] amount;

      hard = '0;
      amount = '0;
      o_unload_channel[col] = '0;
      for (int beat = 0; beat < UNLOAD_BEATS; beat++) begin
        if (i_unload_beat == 2'(beat) && beat * COLS_PER_BEAT + col < NUM_COLS) begin
          hard   = unload_hard_cols[beat*COLS_PER_BEAT+col];
          amount = unload_records[beat*COLS_PER_BEAT+col];
        end
        if (i_unload_beat == 2'(beat) && beat * COLS_PER_BEAT + col < INFO_COLS) begin
          o_unload_channel[col] = unload_channel_cols[beat*COLS_PER_BEAT+col];
        end
      end

      for (int level = 0; level < ZW; level++) begin
        if (amount[level]) begin
          hard = (hard << (1 << level)) | (hard >> (Z - (1 << level)));
        end
      end
      o_unload_hard[col] = hard;
    end
  end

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

  a_load_beat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_load_en |-> i_load_beat < 2'(LOAD_BEATS));

  a_load_not_written_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_load_en && i_write_en) |-> i_load_slot != i_write_slot);

  a_return_matches_cols :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_en |-> (
      i_write_cols == return_cols(
      i_write_select
  )));
`endif

endmodule
