// One-read one-write RAM wrapper with a registered read.
module btn_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 16,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // MACRO CHOICE
  // Arrays over 4,096 bits go to fakeregfile macros. The shape with the
  // fewest tiles wins, and the smaller macro breaks a tie.
  localparam int MAX_FLOP_BITS = 4096;
  localparam int SHAPES = 2;
  localparam int SHAPE_DEPTH[SHAPES] = '{64, 128};  // fakeregfile_64x64, fakeregfile_128x64
  localparam int SHAPE_WIDTH[SHAPES] = '{64, 64};

  function automatic int tiles(input int macro_depth, input int macro_width);
    return ((DEPTH + macro_depth - 1) / macro_depth) * ((WIDTH + macro_width - 1) / macro_width);
  endfunction

  function automatic int pick_shape();
    int best;
    int best_tiles;
    int shape_tiles;
    best = 0;
    best_tiles = tiles(SHAPE_DEPTH[0], SHAPE_WIDTH[0]);
    for (int shape = 1; shape < SHAPES; shape++) begin
      shape_tiles = tiles(SHAPE_DEPTH[shape], SHAPE_WIDTH[shape]);
      if (shape_tiles < best_tiles || (shape_tiles == best_tiles
          && SHAPE_DEPTH[shape] * SHAPE_WIDTH[shape] < SHAPE_DEPTH[best] * SHAPE_WIDTH[best])) begin
        best = shape;
        best_tiles = shape_tiles;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACRO = WIDTH * DEPTH > MAX_FLOP_BITS;
  localparam int SHAPE = pick_shape();
  localparam int MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
  localparam int MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // RESET GATING
  // The enables are held low in reset, because the users' request state is
  // not yet defined in the first reset cycle.
  logic wr_en;
  logic rd_en;

  assign wr_en = i_wr_en && i_rst_n;
  assign rd_en = i_rd_en && i_rst_n;

  if (!USE_MACRO) begin : g_flops
    // BEHAVIOURAL MODEL
    // A read of the address written in the same cycle returns the old word.
    logic [WIDTH-1:0] mem_r     [DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
      if (rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macro
    // MACRO TILES
    // Rows of tiles split the depth and columns split the width. The macros
    // return the old word on a read of the address being written, as the
    // behavioural model does.
    logic [    MACRO_ADDR_W-1:0]                       wr_addr;
    logic [    MACRO_ADDR_W-1:0]                       rd_addr;
    logic [           ROW_W-1:0]                       wr_row;
    logic [           ROW_W-1:0]                       rd_row;
    logic [COLS*MACRO_WIDTH-1:0]                       wr_data;
    logic [            ROWS-1:0][COLS*MACRO_WIDTH-1:0] rd_data;

    assign wr_addr = MACRO_ADDR_W'(i_wr_addr);
    assign rd_addr = MACRO_ADDR_W'(i_rd_addr);
    assign wr_row  = ROW_W'(32'(i_wr_addr) >> MACRO_ADDR_W);
    assign rd_row  = ROW_W'(32'(i_rd_addr) >> MACRO_ADDR_W);
    assign wr_data = (COLS * MACRO_WIDTH)'(i_wr_data);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (SHAPE == 0) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (rd_en && rd_row == ROW_W'(row)),
              .raddr_in (rd_addr),
              .rdata_out(rd_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (wr_en && wr_row == ROW_W'(row)),
              .waddr_in (wr_addr),
              .wdata_in (wr_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (rd_en && rd_row == ROW_W'(row)),
              .raddr_in (rd_addr),
              .rdata_out(rd_data[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (wr_en && wr_row == ROW_W'(row)),
              .waddr_in (wr_addr),
              .wdata_in (wr_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1)
          );
        end
      end
    end

    // READ ROW
    // The row of the last read picks the output, so the word holds while
    // reads are off, as in the behavioural model. Padding bits of the last
    // column are left unread.
    logic [ROWS*COLS*MACRO_WIDTH-1:0] unused_rd_data;

    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] rd_row_r;

      always_ff @(posedge i_clk) begin
        if (rd_en) begin
          rd_row_r <= rd_row;
        end
      end

      assign o_rd_data = WIDTH'(rd_data[rd_row_r]);
    end else begin : g_one_row
      assign o_rd_data = WIDTH'(rd_data[0]);
    end

    assign unused_rd_data = rd_data;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_wr_addr_range :
  assert property (@(posedge i_clk) wr_en |-> (32'(i_wr_addr) < DEPTH));
  a_rd_addr_range :
  assert property (@(posedge i_clk) rd_en |-> (32'(i_rd_addr) < DEPTH));
`endif

endmodule
