// One-port RAM wrapper with a registered read.
module btn_ram_1p #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // BEHAVIOURAL MODEL
  // The read word is held until the next read. A write leaves it unchanged.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
    if (i_en && !i_we) begin
      rdata_r <= mem_r[i_addr];
    end
  end

  assign o_rdata = rdata_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH));
`endif

endmodule
