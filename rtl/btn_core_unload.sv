// Result stage and unload sequencer: information columns, flipped-bit count and status.
module btn_core_unload
  import btn_pkg::*;
  import btn_core_pkg::*;
#(
    parameter  int Z  = 64,
    localparam int ZW = $clog2(Z)
) (
    input logic i_clk,
    input logic i_rst_n,

    // MOVE FROM A STOPPED SLOT
    output logic                                 o_free,
    input  logic                                 i_move,
    input  logic         [INFO_COLS-1:0][ Z-1:0] i_move_hard,     // one cycle after i_move
    input  logic         [INFO_COLS-1:0][ZW-1:0] i_move_record,   // one cycle after i_move
    input  logic         [INFO_COLS-1:0][ Z-1:0] i_move_channel,  // one cycle after i_move
    input  logic         [   ROWS_W-1:0]         i_move_rows,
    input  logic         [SHORTEN_W-1:0]         i_move_shorten,
    input  logic                                 i_move_punct,
    input  core_status_t                         i_move_status,

    // UNLOAD BUS
    output logic                               o_done,
    input  logic                               i_start,
    output logic                               o_busy,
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

  // RESULT STAGE
  // The stage is free again after its last read, so a move can land while
  // the count and output registers still carry the earlier frame. The
  // columns give their bits one cycle after the move, which is still ahead
  // of the first beat read.
  logic                                 valid_r;
  logic                                 move_r;
  logic                                 started_r;
  logic         [INFO_COLS-1:0][ Z-1:0] hard_r;
  logic         [INFO_COLS-1:0][ZW-1:0] record_r;
  logic         [INFO_COLS-1:0][ Z-1:0] channel_r;
  logic         [   ROWS_W-1:0]         rows_r;
  logic         [SHORTEN_W-1:0]         shorten_r;
  logic                                 result_punct_r;
  core_status_t                         result_status_r;

  logic                                 reading_r;
  logic         [          1:0]         read_beat_r;
  logic                                 last_read;

  assign last_read = reading_r && read_beat_r == 2'(UNLOAD_BEATS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_r <= 1'b0;
    end else begin
      move_r <= i_move;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= 1'b0;
      started_r <= 1'b0;
    end else if (i_move) begin
      valid_r   <= 1'b1;
      started_r <= 1'b0;
    end else begin
      valid_r   <= valid_r && !last_read;
      started_r <= started_r || i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (move_r) begin
      hard_r    <= i_move_hard;
      record_r  <= i_move_record;
      channel_r <= i_move_channel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_move) begin
      rows_r          <= i_move_rows;
      shorten_r       <= i_move_shorten;
      result_punct_r  <= i_move_punct;
      result_status_r <= i_move_status;
    end
  end

  assign o_free = !valid_r;
  assign o_done = valid_r && !started_r;

  // SEQUENCE
  logic                      punct_r;
  logic         [FLIP_W-1:0] info_end_r;  // K - S
  core_status_t              status_r;
  logic         [FLIP_W-1:0] flips_r;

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
      punct_r    <= result_punct_r;
      info_end_r <= FLIP_W'((NUM_COLS - int'(rows_r)) * Z) - FLIP_W'(shorten_r);
      status_r   <= result_status_r;
    end
  end

  // BEAT READ
  // Rotate up by the record to return to code-bit order. Columns past the
  // information part read as 0.
  logic [COLS_PER_BEAT-1:0][Z-1:0] read_hard;
  logic [COLS_PER_BEAT-1:0][Z-1:0] read_channel;

  for (genvar col = 0; col < COLS_PER_BEAT; col++) begin : g_read
    always_comb begin
      logic [ Z-1:0] hard;
      logic [ZW-1:0] amount;

      hard = '0;
      amount = '0;
      read_channel[col] = '0;
      for (int beat = 0; beat < UNLOAD_BEATS; beat++) begin
        if (read_beat_r == 2'(beat) && beat * COLS_PER_BEAT + col < INFO_COLS) begin
          hard = hard_r[beat*COLS_PER_BEAT+col];
          amount = record_r[beat*COLS_PER_BEAT+col];
          read_channel[col] = channel_r[beat*COLS_PER_BEAT+col];
        end
      end

      for (int level = 0; level < ZW; level++) begin
        if (amount[level]) begin
          hard = (hard << (1 << level)) | (hard >> (Z - (1 << level)));
        end
      end
      read_hard[col] = hard;
    end
  end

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
      col_flips[col] = count_column((read_hard[col] ^ read_channel[col]) & counted[col]);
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
      count_data_r <= read_hard;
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
  logic                               out_valid_r;
  logic         [                1:0] out_beat_r;
  logic         [COLS_PER_BEAT*Z-1:0] out_data_r;
  core_status_t                       out_status_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_beat_r  <= '0;
    end else begin
      out_valid_r <= count_valid_r;
      out_beat_r  <= count_beat_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (count_valid_r) begin
      out_data_r         <= count_data_r;
      out_status_r       <= status_r;
      out_status_r.flips <= flips_nxt;
    end
  end

  assign o_unload_valid  = out_valid_r;
  assign o_unload_beat   = out_beat_r;
  assign o_unload_data   = out_data_r;
  assign o_unload_status = out_status_r;
  assign o_busy          = reading_r || count_valid_r || out_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_start_done :
  assert property (i_start |-> o_done && !reading_r);

  a_done_falls :
  assert property (i_start |=> !o_done);

  a_move_free :
  assert property (i_move |-> o_free);

  a_bits_before_read :
  assert property (move_r |-> !reading_r);

  a_read_valid :
  assert property (reading_r |-> valid_r && started_r);

  a_beats_consecutive :
  assert property ((o_unload_valid && o_unload_beat != 2'(UNLOAD_BEATS - 1)) |=>
                   (o_unload_valid && o_unload_beat == $past(
      o_unload_beat
  ) + 2'd1));

  a_first_beat_fixed :
  assert property (i_start |-> ##UNLOAD_LATENCY(o_unload_valid && o_unload_beat == '0));
`endif

endmodule
