// TRX encoder: information frames in, systematic codewords out in transmitted order.
module btn_enc
  import btn_pkg::*;
  import btn_enc_pkg::*;
#(
    parameter int Z = 64,
    parameter int NUM_CODES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // INFORMATION STREAM
    input  logic                         i_enc_tvalid,
    output logic                         o_enc_tready,
    input  logic [  COLS_PER_BEAT*Z-1:0] i_enc_tdata,
    input  logic [COLS_PER_BEAT*Z/8-1:0] i_enc_tkeep,
    input  logic                         i_enc_tlast,
    input  logic [       TUSER_IN_W-1:0] i_enc_tuser,

    // CODED STREAM
    output logic                       o_cw_tvalid,
    input  logic                       i_cw_tready,
    output logic [COLS_PER_WORD*Z-1:0] o_cw_tdata,
    output logic [              Z-1:0] o_cw_tkeep,
    output logic                       o_cw_tlast,
    output logic [     TUSER_CW_W-1:0] o_cw_tuser,

    // MAP, CODES AND ABORT OF STREAM 1
    input mcs_map_t                                 i_map,
    input code_cfg_t [NUM_BANKS-1:0][MAX_CODES-1:0] i_code_cfg,
    input logic                                     i_abort,
    input logic                                     i_abort_next,

    // FRAME EVENTS
    output logic               o_in_frame,
    output logic               o_frame_end,
    output logic               o_ref_inc,
    output logic               o_ref_bank,
    output logic               o_hdr_err,
    output logic               o_len_err,
    output logic               o_ref_dec,
    output logic               o_ref_dec_bank,
    output logic               o_frame_sent,
    output logic [ENTRY_W-1:0] o_frame_entry,

    // CODE TABLE, encoder copy
    output logic                                                o_enc_rd_en,
    output logic                                                o_enc_rd_bank,
    output logic [  CODE_W-1:0]                                 o_enc_rd_code,
    output logic [         2:0]                                 o_enc_rd_group,
    input  logic [MAX_ROWS-1:0][COLS_PER_WORD-1:0]              i_enc_rd_mask,
    input  logic [MAX_ROWS-1:0][COLS_PER_WORD-1:0][SHIFT_W-1:0] i_enc_rd_shift,
    input  logic [MAX_ROWS-1:0][      SHIFT_W-1:0]              i_enc_rd_diag,
    input  logic [MAX_ROWS-1:0][      SHIFT_W-1:0]              i_enc_rd_sub
);

  localparam int GROUP_W = COLS_PER_WORD * Z;
  localparam int WORDS = 32;  // information words between the row sums and the output
  localparam int WORD_PTR_W = $clog2(WORDS);
  localparam int WORD_COUNT_W = $clog2(WORDS + 1);

  // INPUT
  logic                         grp_valid;
  logic                         grp_ready;
  logic       [    GROUP_W-1:0] grp_data;
  logic       [ENC_GROUP_W-1:0] grp_index;
  logic                         grp_first;
  logic                         grp_last;
  enc_frame_t                   grp_frame;

  btn_enc_in #(
      .Z(Z)
  ) u_in (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tvalid    (i_enc_tvalid),
      .o_tready    (o_enc_tready),
      .i_tdata     (i_enc_tdata),
      .i_tkeep     (i_enc_tkeep),
      .i_tlast     (i_enc_tlast),
      .i_tuser     (i_enc_tuser),
      .i_map       (i_map),
      .i_code_cfg  (i_code_cfg),
      .i_abort     (i_abort),
      .i_abort_next(i_abort_next),
      .o_in_frame  (o_in_frame),
      .o_frame_end (o_frame_end),
      .o_ref_inc   (o_ref_inc),
      .o_ref_bank  (o_ref_bank),
      .o_hdr_err   (o_hdr_err),
      .o_len_err   (o_len_err),
      .o_grp_valid (grp_valid),
      .i_grp_ready (grp_ready),
      .o_grp_data  (grp_data),
      .o_grp_index (grp_index),
      .o_grp_first (grp_first),
      .o_grp_last  (grp_last),
      .o_grp_frame (grp_frame)
  );

  // ROW SUMS
  logic                             sum_valid;
  logic                             sum_ready;
  logic       [MAX_ROWS-1:0][Z-1:0] sum;
  enc_frame_t                       sum_frame;
  logic                             word_wr_en;
  logic       [ GROUP_W-1:0]        word_wr_data;
  logic                             word_space;

  btn_enc_acc #(
      .Z(Z)
  ) u_acc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_grp_valid   (grp_valid),
      .o_grp_ready   (grp_ready),
      .i_grp_data    (grp_data),
      .i_grp_index   (grp_index),
      .i_grp_first   (grp_first),
      .i_grp_last    (grp_last),
      .i_grp_frame   (grp_frame),
      .o_rd_en       (o_enc_rd_en),
      .o_rd_bank     (o_enc_rd_bank),
      .o_rd_code     (o_enc_rd_code),
      .o_rd_group    (o_enc_rd_group),
      .i_rd_mask     (i_enc_rd_mask),
      .i_rd_shift    (i_enc_rd_shift),
      .o_sum_valid   (sum_valid),
      .i_sum_ready   (sum_ready),
      .o_sum         (sum),
      .o_sum_frame   (sum_frame),
      .o_word_wr_en  (word_wr_en),
      .o_word_wr_data(word_wr_data),
      .i_word_space  (word_space)
  );

  // BACK-SUBSTITUTION
  logic                             par_valid;
  logic                             par_ready;
  logic       [MAX_ROWS-1:0][Z-1:0] parity;
  enc_frame_t                       par_frame;

  btn_enc_par #(
      .Z(Z)
  ) u_par (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_sum_valid(sum_valid),
      .o_sum_ready(sum_ready),
      .i_sum      (sum),
      .i_sum_frame(sum_frame),
      .i_diag     (i_enc_rd_diag),
      .i_sub      (i_enc_rd_sub),
      .o_par_valid(par_valid),
      .i_par_ready(par_ready),
      .o_parity   (parity),
      .o_par_frame(par_frame)
  );

  // INFORMATION WORD QUEUE
  logic                    word_rd_en;
  logic [     GROUP_W-1:0] word_rd_data;
  logic [  WORD_PTR_W-1:0] word_wr_ptr_r;
  logic [  WORD_PTR_W-1:0] word_rd_ptr_r;
  logic [WORD_COUNT_W-1:0] word_count_r;

  assign word_space = (word_count_r < WORD_COUNT_W'(WORDS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_wr_ptr_r <= '0;
      word_rd_ptr_r <= '0;
      word_count_r  <= '0;
    end else begin
      word_wr_ptr_r <= word_wr_ptr_r + WORD_PTR_W'(word_wr_en);
      word_rd_ptr_r <= word_rd_ptr_r + WORD_PTR_W'(word_rd_en);
      word_count_r  <= word_count_r + WORD_COUNT_W'(word_wr_en) - WORD_COUNT_W'(word_rd_en);
    end
  end

  btn_ram_1r1w #(
      .WIDTH(GROUP_W),
      .DEPTH(WORDS)
  ) u_words (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (word_wr_en),
      .i_wr_addr(word_wr_ptr_r),
      .i_wr_data(word_wr_data),
      .i_rd_en  (word_rd_en),
      .i_rd_addr(word_rd_ptr_r),
      .o_rd_data(word_rd_data)
  );

  // OUTPUT
  btn_enc_out #(
      .Z(Z)
  ) u_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_par_valid   (par_valid),
      .o_par_ready   (par_ready),
      .i_parity      (parity),
      .i_par_frame   (par_frame),
      .o_word_rd_en  (word_rd_en),
      .i_word_rd_data(word_rd_data),
      .o_tvalid      (o_cw_tvalid),
      .i_tready      (i_cw_tready),
      .o_tdata       (o_cw_tdata),
      .o_tkeep       (o_cw_tkeep),
      .o_tlast       (o_cw_tlast),
      .o_tuser       (o_cw_tuser),
      .o_ref_dec     (o_ref_dec),
      .o_ref_dec_bank(o_ref_dec_bank),
      .o_frame_sent  (o_frame_sent),
      .o_frame_entry (o_frame_entry)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_word_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_wr_en |-> word_space);
  a_word_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_rd_en |-> (word_count_r != '0));
  a_read_known_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_enc_rd_en |-> (32'(o_enc_rd_code) < NUM_CODES));
  a_cw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cw_tvalid && !i_cw_tready |=> o_cw_tvalid && $stable(
      o_cw_tdata
  ) && $stable(
      o_cw_tlast
  ));
`endif

endmodule
