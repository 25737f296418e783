// Encoder output: transmitted order, 8Z coded bits a beat, and the output queue.
module btn_enc_out
  import btn_pkg::*;
  import btn_enc_pkg::*;
#(
    parameter int Z = 64,
    localparam int BEAT_W = COLS_PER_WORD * Z,
    localparam int KEEP_W = BEAT_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // PARITY COLUMNS
    input  logic                             i_par_valid,
    output logic                             o_par_ready,
    input  logic       [MAX_ROWS-1:0][Z-1:0] i_parity,
    input  enc_frame_t                       i_par_frame,

    // TRANSMITTED INFORMATION WORDS, one cycle after the read
    output logic              o_word_rd_en,
    input  logic [BEAT_W-1:0] i_word_rd_data,

    // CODED STREAM
    output logic                  o_tvalid,
    input  logic                  i_tready,
    output logic [    BEAT_W-1:0] o_tdata,
    output logic [    KEEP_W-1:0] o_tkeep,
    output logic                  o_tlast,
    output logic [TUSER_CW_W-1:0] o_tuser,

    // FRAME DONE
    output logic               o_ref_dec,
    output logic               o_ref_dec_bank,
    output logic               o_frame_sent,
    output logic [ENTRY_W-1:0] o_frame_entry
);

  localparam int DEPTH = 4;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int UNIT_BITS = (Z < 8) ? Z : 8;
  localparam int UNIT_SHIFT = $clog2(UNIT_BITS);
  localparam int PAR_W = MAX_ROWS * Z;
  localparam int WIDE_W = PAR_W + BEAT_W;
  localparam int UNITS_W = $clog2(WIDE_W / UNIT_BITS + 1);
  localparam int REM_W = ENC_POS_W + 1;  // signed
  localparam int Z_SHIFT = $clog2(Z);
  localparam int BYTE_CNT_W = $clog2(KEEP_W + 1);

  // CURRENT FRAME
  logic                                cur_valid_r;
  logic        [  MAX_ROWS-1:0][Z-1:0] cur_par_r;
  logic signed [     REM_W-1:0]        cur_info_rem_r;  // information bits left from this beat on
  logic        [     REM_W-1:0]        cur_rem_r;  // coded bits left from this beat on
  logic        [TUSER_CW_W-1:0]        cur_user_r;
  logic                                cur_bank_r;
  logic signed [     REM_W-1:0]        take_info_bits;
  logic        [     REM_W-1:0]        take_bits;
  logic                                issue;
  logic                                issue_last;
  logic                                space;
  logic        [   COUNT_W-1:0]        count_r;
  logic                                asm_valid_r;

  assign space = (count_r + COUNT_W'(asm_valid_r)) < COUNT_W'(DEPTH);
  assign issue = cur_valid_r && space;
  assign issue_last = (cur_rem_r <= REM_W'(BEAT_W));
  assign o_par_ready = !cur_valid_r || (issue && issue_last);

  assign take_info_bits = REM_W'(i_par_frame.info_bits)
                        - (i_par_frame.punct ? REM_W'(PUNCT_COLS * Z) : '0);
  assign take_bits = REM_W'(take_info_bits) + (REM_W'(i_par_frame.rows) << Z_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
    end else if (o_par_ready) begin
      cur_valid_r <= i_par_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_par_ready && i_par_valid) begin
      cur_par_r      <= i_parity;
      cur_info_rem_r <= take_info_bits;
      cur_rem_r      <= take_bits;
      cur_user_r     <= {i_par_frame.len_err, 1'b1, i_par_frame.entry};
      cur_bank_r     <= i_par_frame.bank;
    end else if (issue) begin
      cur_info_rem_r <= cur_info_rem_r - REM_W'(BEAT_W);
      cur_rem_r      <= cur_rem_r - REM_W'(BEAT_W);
    end
  end

  // BEAT ISSUE
  // Parity bit 0 sits at sequence position K - S - P, so a beat takes the
  // parity vector shifted by 8Z minus the information bits it still holds.
  logic                  has_info;
  logic                  has_parity;
  logic [     REM_W-1:0] parity_offset;
  logic [   UNITS_W-1:0] parity_units;
  logic [    WIDE_W-1:0] wide;
  logic [    BEAT_W-1:0] beat_parity;
  logic [BYTE_CNT_W-1:0] keep_bytes;
  logic [    KEEP_W-1:0] beat_keep;

  assign has_info      = (cur_info_rem_r > 0);
  assign has_parity    = (cur_info_rem_r < REM_W'(BEAT_W));
  assign parity_offset = REM_W'(BEAT_W) - REM_W'(cur_info_rem_r);
  assign parity_units  = UNITS_W'(parity_offset >> UNIT_SHIFT);
  assign wide          = {cur_par_r, BEAT_W'(0)};
  assign beat_parity   = has_parity ? BEAT_W'(wide >> {parity_units, UNIT_SHIFT'(0)}) : '0;
  assign keep_bytes    = BYTE_CNT_W'((cur_rem_r + REM_W'(7)) >> 3);

  always_comb begin
    for (int byte_index = 0; byte_index < KEEP_W; byte_index++) begin
      beat_keep[byte_index] = !issue_last || (BYTE_CNT_W'(byte_index) < keep_bytes);
    end
  end

  assign o_word_rd_en = issue && has_info;

  // ASSEMBLY
  logic [    BEAT_W-1:0] asm_parity_r;
  logic                  asm_info_r;
  logic [    KEEP_W-1:0] asm_keep_r;
  logic                  asm_last_r;
  logic [TUSER_CW_W-1:0] asm_user_r;
  logic                  asm_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asm_valid_r <= 1'b0;
    end else begin
      asm_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      asm_parity_r <= beat_parity;
      asm_info_r   <= has_info;
      asm_keep_r   <= beat_keep;
      asm_last_r   <= issue_last;
      asm_user_r   <= cur_user_r;
      asm_bank_r   <= cur_bank_r;
    end
  end

  // OUTPUT QUEUE
  typedef struct packed {
    logic [BEAT_W-1:0]     data;
    logic [KEEP_W-1:0]     keep;
    logic                  last;
    logic [TUSER_CW_W-1:0] user;
    logic                  bank;
  } out_beat_t;

  out_beat_t             queue_r   [DEPTH];
  out_beat_t             push_beat;
  out_beat_t             head;
  logic      [PTR_W-1:0] wr_ptr_r;
  logic      [PTR_W-1:0] rd_ptr_r;
  logic                  pop;

  assign push_beat.data = (asm_info_r ? i_word_rd_data : '0) | asm_parity_r;
  assign push_beat.keep = asm_keep_r;
  assign push_beat.last = asm_last_r;
  assign push_beat.user = asm_user_r;
  assign push_beat.bank = asm_bank_r;

  assign head = queue_r[rd_ptr_r];
  assign o_tvalid = (count_r != '0) && i_rst_n;
  assign o_tdata = head.data;
  assign o_tkeep = head.keep;
  assign o_tlast = head.last;
  assign o_tuser = head.user;
  assign pop = o_tvalid && i_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(asm_valid_r);
      rd_ptr_r <= rd_ptr_r + PTR_W'(pop);
      count_r  <= count_r + COUNT_W'(asm_valid_r) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (asm_valid_r) begin
      queue_r[wr_ptr_r] <= push_beat;
    end
  end

  // FRAME DONE
  // The bank is released in the cycle after the last coded beat is accepted.
  logic ref_dec_r;
  logic ref_dec_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_dec_r <= 1'b0;
    end else begin
      ref_dec_r <= pop && head.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop && head.last) begin
      ref_dec_bank_r <= head.bank;
    end
  end

  assign o_ref_dec      = ref_dec_r;
  assign o_ref_dec_bank = ref_dec_bank_r;
  assign o_frame_sent   = pop && head.last;
  assign o_frame_entry  = head.user[ENTRY_W-1:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      asm_valid_r |-> (count_r != COUNT_W'(DEPTH)) || pop);
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && $stable(
      head
  ));
  a_tvalid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tvalid);
  a_frame_has_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> (cur_rem_r != '0) && (cur_rem_r <= REM_W'(NUM_COLS * Z)));
`endif

endmodule
