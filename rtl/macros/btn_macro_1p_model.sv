// Behaviour of a one-port fakeram7 macro, shared by the per-macro models.
module btn_macro_1p_model #(
    parameter  int WIDTH  = 256,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // STORAGE
  // A write leaves the output word as it was. The Liberty view does not say
  // what the macro drives after a write, and no user reads it there.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_ce && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
    if (i_ce && !i_we) begin
      rdata_r <= mem_r[i_addr];
    end
  end

  assign o_rdata = rdata_r;

endmodule
