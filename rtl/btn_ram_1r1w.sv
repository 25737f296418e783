// One-read one-write RAM wrapper with a registered read.
module btn_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // BEHAVIOURAL MODEL
  // A read of the address written in the same cycle returns the old word.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
    if (i_rd_en) begin
      rd_data_r <= mem_r[i_rd_addr];
    end
  end

  assign o_rd_data = rd_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH));
  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH));
`endif

endmodule
