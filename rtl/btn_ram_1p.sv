// One-port RAM wrapper with a registered read.
module btn_ram_1p #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 16,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // MACRO CHOICE
  // Arrays over 4,096 bits are tiled from fakeram7_64x256, which has no
  // write mask, so every tile is written whole.
  localparam int MAX_FLOP_BITS = 4096;
  localparam bit USE_MACRO = WIDTH * DEPTH > MAX_FLOP_BITS;
  localparam int MACRO_DEPTH = 64;
  localparam int MACRO_WIDTH = 256;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // RESET GATING
  // The enable is held low in reset, because the users' request state is
  // not yet defined in the first reset cycle.
  logic en;

  assign en = i_en && i_rst_n;

  if (!USE_MACRO) begin : g_flops
    // BEHAVIOURAL MODEL
    // The read word is held until the next read. A write leaves it unchanged.
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro
    // MACRO TILES
    // Rows of tiles split the depth and columns split the width.
    logic [    MACRO_ADDR_W-1:0]                       addr;
    logic [           ROW_W-1:0]                       row_sel;
    logic [COLS*MACRO_WIDTH-1:0]                       wdata;
    logic [            ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata;

    assign addr    = MACRO_ADDR_W'(i_addr);
    assign row_sel = ROW_W'(32'(i_addr) >> MACRO_ADDR_W);
    assign wdata   = (COLS * MACRO_WIDTH)'(i_wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (en && row_sel == ROW_W'(row)),
            .we_in  (i_we),
            .addr_in(addr),
            .wd_in  (wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // READ ROW
    // The row of the last read picks the output, so the word holds across
    // writes and idle cycles, as in the behavioural model. Padding bits of
    // the last column are left unread.
    logic [ROWS*COLS*MACRO_WIDTH-1:0] unused_rdata;

    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] row_r;

      always_ff @(posedge i_clk) begin
        if (en && !i_we) begin
          row_r <= row_sel;
        end
      end

      assign o_rdata = WIDTH'(rdata[row_r]);
    end else begin : g_one_row
      assign o_rdata = WIDTH'(rdata[0]);
    end

    assign unused_rdata = rdata;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) en |-> (32'(i_addr) < DEPTH));
`endif

endmodule
