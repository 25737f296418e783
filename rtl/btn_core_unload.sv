// Unload sequencer: decoded information columns, flipped-bit count and status.
module btn_core_unload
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

    // START, with the finished slot and its frame
    input logic                         i_start,
    input logic         [   SLOT_W-1:0] i_start_slot,
    input logic         [   ROWS_W-1:0] i_start_rows,
    input logic         [SHORTEN_W-1:0] i_start_shorten,
    input logic                         i_start_punct,
    input core_status_t                 i_start_status,

    // APP READ
    output logic [       SLOT_W-1:0]        o_read_slot,
    output logic [              1:0]        o_read_beat,
    input  logic [COLS_PER_BEAT-1:0][Z-1:0] i_hard,
    input  logic [COLS_PER_BEAT-1:0][Z-1:0] i_channel,

    // UNLOAD BUS
    output logic                               o_busy,
    output logic                               o_release,
    output logic                               o_unload_valid,
    output logic         [                1:0] o_unload_beat,
    output logic         [COLS_PER_BEAT*Z-1:0] o_unload_data,
    output core_status_t                       o_unload_status
);

  localparam int COUNT_W = ZW + 1;

  function automatic logic [COUNT_W-1:0] count_column(input logic [Z-1:0] bits);
    logic [Z-1:0][COUNT_W-1:0] part;
    for (int k = 0; k < Z; k++) begin
      part[k] = COUNT_W'(bits[k]);
    end
    for (int width = Z / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) begin
        part[k] = part[2*k] + part[2*k+1];
      end
    end
    return part[0];
  endfunction

  function automatic logic [FLIP_W-1:0] sum_columns(
      input logic [COLS_PER_BEAT-1:0][COUNT_W-1:0] counts);
    logic [COLS_PER_BEAT-1:0][FLIP_W-1:0] part;
    for (int k = 0; k < COLS_PER_BEAT; k++) begin
      part[k] = FLIP_W'(counts[k]);
    end
    for (int width = COLS_PER_BEAT / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) begin
        part[k] = part[2*k] + part[2*k+1];
      end
    end
    return part[0];
  endfunction

  // SEQUENCE
  logic                      reading_r;
  logic         [       1:0] read_beat_r;
  logic         [SLOT_W-1:0] slot_r;
  logic                      punct_r;
  logic         [FLIP_W-1:0] info_end_r;  // K - S
  core_status_t              status_r;
  logic         [FLIP_W-1:0] flips_r;

  logic                      last_read;

  assign last_read = reading_r && read_beat_r == 2'(UNLOAD_BEATS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r   <= 1'b0;
      read_beat_r <= '0;
    end else if (i_start) begin
      reading_r   <= 1'b1;
      read_beat_r <= '0;
    end else if (reading_r) begin
      reading_r   <= !last_read;
      read_beat_r <= last_read ? '0 : read_beat_r + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      slot_r     <= i_start_slot;
      punct_r    <= i_start_punct;
      info_end_r <= FLIP_W'((NUM_COLS - int'(i_start_rows)) * Z) - FLIP_W'(i_start_shorten);
      status_r   <= i_start_status;
    end
  end

  assign o_read_slot = slot_r;
  assign o_read_beat = read_beat_r;

  // RECEIVED INFORMATION POSITIONS
  // Columns below the end column count whole, the end column up to the end bit.
  localparam int COL_W = FLIP_W - ZW;

  logic [        COL_W-1:0]        end_col;
  logic [            Z-1:0]        end_bits;
  logic [COLS_PER_BEAT-1:0][Z-1:0] counted;

  always_comb begin
    end_col = info_end_r[FLIP_W-1:ZW];
    for (int bit_index = 0; bit_index < Z; bit_index++) begin
      end_bits[bit_index] = ZW'(bit_index) < info_end_r[ZW-1:0];
    end
    for (int col = 0; col < COLS_PER_BEAT; col++) begin
      logic [COL_W-1:0] col_index;
      logic             received;
      col_index = COL_W'(int'(read_beat_r) * COLS_PER_BEAT + col);
      received  = !(punct_r && col_index < COL_W'(PUNCT_COLS));
      if (!received || col_index > end_col) begin
        counted[col] = '0;
      end else if (col_index == end_col) begin
        counted[col] = end_bits;
      end else begin
        counted[col] = '1;
      end
    end
  end

  // COUNT STAGE
  // The flipped-bit sum is finished one cycle after the read, so the data
  // takes one extra register stage to keep the count aligned with beat 2.
  logic [  COLS_PER_BEAT-1:0][COUNT_W-1:0] col_flips;
  logic [  COLS_PER_BEAT-1:0][COUNT_W-1:0] col_flips_r;
  logic                                    count_valid_r;
  logic [                1:0]              count_beat_r;
  logic [COLS_PER_BEAT*Z-1:0]              count_data_r;

  always_comb begin
    for (int col = 0; col < COLS_PER_BEAT; col++) begin
      col_flips[col] = count_column((i_hard[col] ^ i_channel[col]) & counted[col]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_valid_r <= 1'b0;
      count_beat_r  <= '0;
    end else begin
      count_valid_r <= reading_r;
      count_beat_r  <= read_beat_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reading_r) begin
      col_flips_r  <= col_flips;
      count_data_r <= i_hard;
    end
  end

  // SUM STAGE
  logic [FLIP_W-1:0] flips_nxt;

  assign flips_nxt = ((count_beat_r == '0) ? '0 : flips_r) + sum_columns(col_flips_r);

  always_ff @(posedge i_clk) begin
    if (count_valid_r) begin
      flips_r <= flips_nxt;
    end
  end

  // OUTPUT REGISTERS
  logic                               valid_r;
  logic         [                1:0] beat_r;
  logic         [COLS_PER_BEAT*Z-1:0] data_r;
  core_status_t                       out_status_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      beat_r  <= '0;
    end else begin
      valid_r <= count_valid_r;
      beat_r  <= count_beat_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (count_valid_r) begin
      data_r             <= count_data_r;
      out_status_r       <= status_r;
      out_status_r.flips <= flips_nxt;
    end
  end

  assign o_unload_valid  = valid_r;
  assign o_unload_beat   = beat_r;
  assign o_unload_data   = data_r;
  assign o_unload_status = out_status_r;
  assign o_release       = valid_r && beat_r == 2'(UNLOAD_BEATS - 1);
  assign o_busy          = reading_r || count_valid_r || valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_beats_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_unload_valid && o_unload_beat != 2'(UNLOAD_BEATS - 1)) |=>
                   (o_unload_valid && o_unload_beat == $past(
      o_unload_beat
  ) + 2'd1));

  a_first_beat_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |-> ##3 (o_unload_valid && o_unload_beat == '0));
`endif

endmodule
