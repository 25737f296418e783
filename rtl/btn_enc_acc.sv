// Encoder row sums: one group of eight information columns a cycle into ten accumulators.
module btn_enc_acc
  import btn_pkg::*;
  import btn_enc_pkg::*;
#(
    parameter int Z = 64,
    localparam int GROUP_W = COLS_PER_WORD * Z
) (
    input logic i_clk,
    input logic i_rst_n,

    // GROUPS FROM THE INPUT
    input  logic                         i_grp_valid,
    output logic                         o_grp_ready,
    input  logic       [    GROUP_W-1:0] i_grp_data,
    input  logic       [ENC_GROUP_W-1:0] i_grp_index,
    input  logic                         i_grp_first,
    input  logic                         i_grp_last,
    input  enc_frame_t                   i_grp_frame,

    // CODE TABLE, encoder copy
    output logic                                                o_rd_en,
    output logic                                                o_rd_bank,
    output logic [  CODE_W-1:0]                                 o_rd_code,
    output logic [         2:0]                                 o_rd_group,
    input  logic [MAX_ROWS-1:0][COLS_PER_WORD-1:0]              i_rd_mask,
    input  logic [MAX_ROWS-1:0][COLS_PER_WORD-1:0][SHIFT_W-1:0] i_rd_shift,

    // ROW SUMS TO BACK-SUBSTITUTION
    output logic                             o_sum_valid,
    input  logic                             i_sum_ready,
    output logic       [MAX_ROWS-1:0][Z-1:0] o_sum,
    output enc_frame_t                       o_sum_frame,

    // TRANSMITTED INFORMATION WORDS
    output logic               o_word_wr_en,
    output logic [GROUP_W-1:0] o_word_wr_data,
    input  logic               i_word_space
);

  localparam int Z_SHIFT = $clog2(Z);
  localparam int PUNCT_W = PUNCT_COLS * Z;
  localparam int COL_W = $clog2(NUM_COLS + 1);

  function automatic logic [Z-1:0] rotate(input logic [Z-1:0] value,
                                          input logic [Z_SHIFT-1:0] shift);
    return Z'({value, value} >> shift);
  endfunction

  // GROUP STAGE
  // The group and its table word arrive together, because the table is read
  // exactly when a group enters this stage.
  logic                         x_valid_r;
  logic       [    GROUP_W-1:0] x_data_r;
  logic       [ENC_GROUP_W-1:0] x_index_r;
  logic                         x_first_r;
  logic                         x_last_r;
  enc_frame_t                   x_frame_r;
  logic                         x_go;
  logic                         x_load;

  assign x_go        = x_valid_r && i_word_space && (!x_last_r || i_sum_ready);
  assign o_grp_ready = !x_valid_r || x_go;
  assign x_load      = i_grp_valid && o_grp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_valid_r <= 1'b0;
    end else if (o_grp_ready) begin
      x_valid_r <= i_grp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (x_load) begin
      x_data_r  <= i_grp_data;
      x_index_r <= i_grp_index;
      x_first_r <= i_grp_first;
      x_last_r  <= i_grp_last;
      x_frame_r <= i_grp_frame;
    end
  end

  assign o_rd_en    = x_load;
  assign o_rd_bank  = i_grp_frame.bank;
  assign o_rd_code  = i_grp_frame.code;
  assign o_rd_group = 3'(i_grp_index);

  // ROTATE AND ACCUMULATE
  logic [COLS_PER_WORD-1:0]        info_col;
  logic [     MAX_ROWS-1:0][Z-1:0] acc_r;
  logic [     MAX_ROWS-1:0][Z-1:0] acc_nxt;
  logic [        COL_W-1:0]        info_cols;

  assign info_cols = COL_W'(NUM_COLS) - COL_W'(x_frame_r.rows);

  always_comb begin
    for (int lane = 0; lane < COLS_PER_WORD; lane++) begin
      info_col[lane] = (COL_W'(x_index_r) * COL_W'(COLS_PER_WORD) + COL_W'(lane)) < info_cols;
    end
  end

  always_comb begin
    for (int r = 0; r < MAX_ROWS; r++) begin
      acc_nxt[r] = x_first_r ? '0 : acc_r[r];
      for (int lane = 0; lane < COLS_PER_WORD; lane++) begin
        if (i_rd_mask[r][lane] && info_col[lane]) begin
          acc_nxt[r] = acc_nxt[r] ^ rotate(x_data_r[lane*Z+:Z], i_rd_shift[r][lane][Z_SHIFT-1:0]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (x_go) begin
      acc_r <= acc_nxt;
    end
  end

  assign o_sum_valid = x_go && x_last_r;
  assign o_sum       = acc_nxt;
  assign o_sum_frame = x_frame_r;

  // INFORMATION WORDS
  // Word w holds transmitted information bits 8Zw to 8Zw + 8Z - 1, which with
  // puncturing straddle groups w and w + 1. A word is written when the next
  // group passes, and a frame's last word in the cycle after its last group.
  logic [  GROUP_W-1:0] held_r;
  logic                 held_punct_r;
  logic                 flush_r;
  logic                 flush_go;
  logic                 final_word;
  logic [ENC_POS_W-1:0] last_group_bits;

  assign flush_go = flush_r && i_word_space;
  assign last_group_bits = x_frame_r.info_bits - (ENC_POS_W'(x_index_r) << $clog2(GROUP_W));
  assign final_word = !x_frame_r.punct || (last_group_bits > ENC_POS_W'(PUNCT_W));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
    end else if (x_go && x_last_r) begin
      flush_r <= final_word;
    end else if (flush_go) begin
      flush_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (x_go) begin
      held_r       <= x_data_r;
      held_punct_r <= x_frame_r.punct;
    end
  end

  always_comb begin
    o_word_wr_en = flush_go || (x_go && !x_first_r);
    if (flush_go) begin
      o_word_wr_data = held_punct_r ? {PUNCT_W'(0), held_r[GROUP_W-1:PUNCT_W]} : held_r;
    end else begin
      o_word_wr_data = x_frame_r.punct ? {x_data_r[PUNCT_W-1:0], held_r[GROUP_W-1:PUNCT_W]}
                                       : held_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_word_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(flush_r && x_go && !x_first_r));
  a_flush_next_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r && i_word_space |=> !flush_r);
  a_group_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_load && !i_grp_first |-> (i_grp_index != '0));
  a_sum_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sum_valid |-> i_sum_ready);
`endif

endmodule
