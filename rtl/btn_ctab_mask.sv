// Block masks of one code-table bank, held in flops, with registered reads.
module btn_ctab_mask
  import btn_pkg::*;
#(
    parameter  int NUM_CODES  = 8,
    localparam int ROW_W      = $clog2(MAX_ROWS),
    localparam int COL_W      = $clog2(NUM_COLS),
    localparam int ENC_GROUPS = NUM_COLS / COLS_PER_WORD
) (
    input logic i_clk,
    input logic i_rst_n,

    // WRITES FROM THE REGISTER BLOCK
    input logic              i_clear,    // every row of i_wr_code
    input logic              i_write,    // one block of i_wr_code
    input logic [CODE_W-1:0] i_wr_code,
    input logic [ ROW_W-1:0] i_wr_row,
    input logic [ COL_W-1:0] i_wr_col,
    input logic              i_wr_block,

    // REGISTER READ OF ONE ROW
    input  logic                   i_reg_rd_en,
    input  logic      [CODE_W-1:0] i_reg_code,
    input  logic      [ ROW_W-1:0] i_reg_row,
    output col_mask_t              o_reg_mask,

    // DECODER ROWS
    input  logic                          i_row_rd_en,
    input  logic      [       CODE_W-1:0] i_row_rd_code,
    input  logic      [              1:0] i_row_rd_group,
    output col_mask_t [ROWS_PER_BEAT-1:0] o_row_rd_mask,

    // ENCODER COLUMN GROUPS
    input  logic                                   i_enc_rd_en,
    input  logic [  CODE_W-1:0]                    i_enc_rd_code,
    input  logic [         2:0]                    i_enc_rd_group,
    output logic [MAX_ROWS-1:0][COLS_PER_WORD-1:0] o_enc_rd_mask
);

  localparam int CODE_IDX_W = (NUM_CODES > 1) ? $clog2(NUM_CODES) : 1;

  // MASKS
  col_mask_t [NUM_CODES-1:0][MAX_ROWS-1:0] mask_r;
  col_mask_t [NUM_CODES-1:0][MAX_ROWS-1:0] mask_nxt;

  always_comb begin
    mask_nxt = mask_r;
    if (i_clear) begin
      mask_nxt[CODE_IDX_W'(i_wr_code)] = '0;
    end
    if (i_write) begin
      mask_nxt[CODE_IDX_W'(i_wr_code)][i_wr_row][i_wr_col] = i_wr_block;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
    end else begin
      mask_r <= mask_nxt;
    end
  end

  // REGISTER READ
  always_ff @(posedge i_clk) begin
    if (i_reg_rd_en) begin
      o_reg_mask <= mask_r[CODE_IDX_W'(i_reg_code)][i_reg_row];
    end
  end

  // DECODER READ
  // Rows past the last row of the table read as empty.
  always_ff @(posedge i_clk) begin
    if (i_row_rd_en) begin
      for (int k = 0; k < ROWS_PER_BEAT; k++) begin
        o_row_rd_mask[k] <= '0;
        if ((32'(i_row_rd_group) * ROWS_PER_BEAT + k < MAX_ROWS)
            && (32'(i_row_rd_code) < NUM_CODES)) begin
          o_row_rd_mask[k] <= mask_r[CODE_IDX_W'(i_row_rd_code)]
                                    [ROW_W'(32'(i_row_rd_group) * ROWS_PER_BEAT + k)];
        end
      end
    end
  end

  // ENCODER READ
  always_ff @(posedge i_clk) begin
    if (i_enc_rd_en) begin
      for (int r = 0; r < MAX_ROWS; r++) begin
        o_enc_rd_mask[r] <= '0;
        if ((32'(i_enc_rd_group) < ENC_GROUPS) && (32'(i_enc_rd_code) < NUM_CODES)) begin
          o_enc_rd_mask[r] <= mask_r[CODE_IDX_W'(i_enc_rd_code)][r]
                                    [COL_W'(32'(i_enc_rd_group) * COLS_PER_WORD)+:COLS_PER_WORD];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_clear && i_write));
  a_write_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear || i_write |-> (32'(i_wr_code) < NUM_CODES));
  a_block_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write |-> (32'(i_wr_row) < MAX_ROWS) && (32'(i_wr_col) < NUM_COLS));
  a_reg_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reg_rd_en |-> (32'(i_reg_code) < NUM_CODES) && (32'(i_reg_row) < MAX_ROWS));
`endif

endmodule
