// One code-table bank: the decoder and encoder copies of its shifts.
module btn_ctab_bank
  import btn_pkg::*;
#(
    parameter  int NUM_CODES  = 8,
    localparam int DEC_GROUPS = (MAX_ROWS + ROWS_PER_BEAT - 1) / ROWS_PER_BEAT,
    localparam int ENC_GROUPS = NUM_COLS / COLS_PER_WORD,
    localparam int DEC_DEPTH  = NUM_CODES * DEC_GROUPS,
    localparam int ENC_DEPTH  = NUM_CODES * ENC_GROUPS,
    localparam int DEC_ADDR_W = $clog2(DEC_DEPTH),
    localparam int ENC_ADDR_W = $clog2(ENC_DEPTH),
    localparam int ROW_W      = $clog2(MAX_ROWS),
    localparam int COL_W      = $clog2(NUM_COLS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // DECODER ROWS
    input  logic                           i_row_rd_en,
    input  logic       [       CODE_W-1:0] i_row_rd_code,
    input  logic       [              1:0] i_row_rd_group,
    output row_shift_t [ROWS_PER_BEAT-1:0] o_row_rd_shift,

    // ENCODER COLUMN GROUPS
    input  logic                                                i_enc_rd_en,
    input  logic [  CODE_W-1:0]                                 i_enc_rd_code,
    input  logic [         2:0]                                 i_enc_rd_group,
    output logic [MAX_ROWS-1:0][COLS_PER_WORD-1:0][SHIFT_W-1:0] o_enc_rd_shift,
    output logic [MAX_ROWS-1:0][      SHIFT_W-1:0]              o_enc_rd_diag,
    output logic [MAX_ROWS-1:0][      SHIFT_W-1:0]              o_enc_rd_sub,

    // REGISTER ACCESS TO ONE SHIFT
    input  logic               i_reg_rd_en,
    input  logic               i_reg_wr_en,
    input  logic [ CODE_W-1:0] i_reg_code,
    input  logic [  ROW_W-1:0] i_reg_row,
    input  logic [  COL_W-1:0] i_reg_col,
    input  logic [ ROWS_W-1:0] i_reg_rows,   // row count of the code written
    input  logic [SHIFT_W-1:0] i_reg_shift,
    output logic [SHIFT_W-1:0] o_reg_shift
);

  typedef row_shift_t [ROWS_PER_BEAT-1:0] dec_word_t;
  typedef logic [MAX_ROWS-1:0][COLS_PER_WORD-1:0][SHIFT_W-1:0] enc_word_t;

  localparam int DEC_W = $bits(dec_word_t);
  localparam int ENC_W = $bits(enc_word_t);
  localparam int LANE_W = $clog2(COLS_PER_WORD);
  localparam int BEAT_ROW_W = $clog2(ROWS_PER_BEAT);

  // REGISTER ADDRESSES
  logic [ROW_W-BEAT_ROW_W-1:0] reg_dec_group;
  logic [      BEAT_ROW_W-1:0] reg_dec_row;
  logic [    COL_W-LANE_W-1:0] reg_enc_group;
  logic [          LANE_W-1:0] reg_enc_lane;
  logic [      DEC_ADDR_W-1:0] reg_dec_addr;
  logic [      ENC_ADDR_W-1:0] reg_enc_addr;

  assign reg_dec_group = i_reg_row[ROW_W-1:BEAT_ROW_W];
  assign reg_dec_row = i_reg_row[BEAT_ROW_W-1:0];
  assign reg_enc_group = i_reg_col[COL_W-1:LANE_W];
  assign reg_enc_lane = i_reg_col[LANE_W-1:0];
  assign reg_dec_addr =
      DEC_ADDR_W'(i_reg_code) * DEC_ADDR_W'(DEC_GROUPS) + DEC_ADDR_W'(reg_dec_group);
  assign reg_enc_addr =
      ENC_ADDR_W'(i_reg_code) * ENC_ADDR_W'(ENC_GROUPS) + ENC_ADDR_W'(reg_enc_group);

  // DATA PATH ADDRESSES
  logic [DEC_ADDR_W-1:0] row_rd_addr;
  logic [ENC_ADDR_W-1:0] enc_rd_addr;

  assign row_rd_addr =
      DEC_ADDR_W'(i_row_rd_code) * DEC_ADDR_W'(DEC_GROUPS) + DEC_ADDR_W'(i_row_rd_group);
  assign enc_rd_addr =
      ENC_ADDR_W'(i_enc_rd_code) * ENC_ADDR_W'(ENC_GROUPS) + ENC_ADDR_W'(i_enc_rd_group);

  // READ-MODIFY-WRITE OF ONE SHIFT
  // The merge takes the word read by i_reg_rd_en, which the RAM holds because
  // the data path never reads a bank that is open for register access.
  dec_word_t dec_rdata;
  dec_word_t dec_wdata;
  enc_word_t enc_rdata;
  enc_word_t enc_wdata;

  always_comb begin
    dec_wdata = dec_rdata;
    dec_wdata[reg_dec_row][i_reg_col] = i_reg_shift;
    enc_wdata = enc_rdata;
    enc_wdata[i_reg_row][reg_enc_lane] = i_reg_shift;
  end

  assign o_reg_shift = dec_rdata[reg_dec_row][i_reg_col];

  // DECODER COPY
  logic                  dec_en;
  logic                  reg_access;
  logic [DEC_ADDR_W-1:0] dec_addr;

  assign reg_access = i_reg_rd_en || i_reg_wr_en;
  assign dec_en     = i_row_rd_en || reg_access;
  assign dec_addr   = reg_access ? reg_dec_addr : row_rd_addr;

  btn_ram_1p #(
      .WIDTH(DEC_W),
      .DEPTH(DEC_DEPTH)
  ) u_dec_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (dec_en),
      .i_we   (i_reg_wr_en),
      .i_addr (dec_addr),
      .i_wdata(dec_wdata),
      .o_rdata(dec_rdata)
  );

  assign o_row_rd_shift = dec_rdata;

  // ENCODER COPY
  logic                  enc_en;
  logic [ENC_ADDR_W-1:0] enc_addr;

  assign enc_en   = i_enc_rd_en || reg_access;
  assign enc_addr = reg_access ? reg_enc_addr : enc_rd_addr;

  btn_ram_1p #(
      .WIDTH(ENC_W),
      .DEPTH(ENC_DEPTH)
  ) u_enc_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (enc_en),
      .i_we   (i_reg_wr_en),
      .i_addr (enc_addr),
      .i_wdata(enc_wdata),
      .o_rdata(enc_rdata)
  );

  assign o_enc_rd_shift = enc_rdata;

  // STAIRCASE COPY
  // The encoder needs the two staircase shifts of every parity column with
  // each group it reads, so they are kept once more per code. Parity column
  // j = c + M - 40 holds h(j, j) as diag[j] and h(j + 1, j) as sub[j + 1].
  typedef struct packed {
    logic [MAX_ROWS-1:0][SHIFT_W-1:0] diag;
    logic [MAX_ROWS-1:0][SHIFT_W-1:0] sub;
  } par_word_t;

  localparam int PAR_W = $bits(par_word_t);
  localparam int PAR_ADDR_W = (NUM_CODES > 1) ? $clog2(NUM_CODES) : 1;

  par_word_t                  par_rdata;
  par_word_t                  par_wdata;
  logic                       par_en;
  logic      [PAR_ADDR_W-1:0] par_addr;
  logic      [       COL_W:0] col_plus_rows;
  logic      [       COL_W:0] row_on_col;

  assign col_plus_rows = (COL_W + 1)'(i_reg_col) + (COL_W + 1)'(i_reg_rows);
  assign row_on_col = (COL_W + 1)'(i_reg_row) + (COL_W + 1)'(NUM_COLS);

  always_comb begin
    par_wdata = par_rdata;
    if (col_plus_rows == row_on_col) begin
      par_wdata.diag[i_reg_row] = i_reg_shift;
    end
    if (col_plus_rows + 1'b1 == row_on_col) begin
      par_wdata.sub[i_reg_row] = i_reg_shift;
    end
  end

  assign par_en   = i_enc_rd_en || reg_access;
  assign par_addr = reg_access ? PAR_ADDR_W'(i_reg_code) : PAR_ADDR_W'(i_enc_rd_code);

  btn_ram_1p #(
      .WIDTH(PAR_W),
      .DEPTH(NUM_CODES)
  ) u_par_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (par_en),
      .i_we   (i_reg_wr_en),
      .i_addr (par_addr),
      .i_wdata(par_wdata),
      .o_rdata(par_rdata)
  );

  assign o_enc_rd_diag = par_rdata.diag;
  assign o_enc_rd_sub  = par_rdata.sub;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_port_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reg_access |-> !i_row_rd_en && !i_enc_rd_en);
  a_reg_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_reg_rd_en && i_reg_wr_en));
  a_reg_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reg_access |-> (32'(i_reg_row) < MAX_ROWS) && (32'(i_reg_col) < NUM_COLS)
                     && (32'(i_reg_code) < NUM_CODES));
  a_row_group_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_rd_en |-> (32'(i_row_rd_group) < DEC_GROUPS) && (32'(i_row_rd_code) < NUM_CODES));
  a_enc_group_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enc_rd_en |-> (32'(i_enc_rd_group) < ENC_GROUPS) && (32'(i_enc_rd_code) < NUM_CODES));
`endif

endmodule
