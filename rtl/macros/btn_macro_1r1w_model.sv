// Behaviour of a fakeregfile macro with one read and one masked write port.
module btn_macro_1r1w_model #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_rd_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ WIDTH-1:0] i_wr_mask   // set bits are written
);

  // STORAGE
  // A read of the address written in the same cycle returns the old word.
  logic [WIDTH-1:0] mem_r     [DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  always_ff @(posedge i_wr_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= (mem_r[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (i_rd_en) begin
      rd_data_r <= mem_r[i_rd_addr];
    end
  end

  assign o_rd_data = rd_data_r;

endmodule
