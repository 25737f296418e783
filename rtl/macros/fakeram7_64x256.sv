// Simulation model of the ASAP7 fakeram7_64x256 macro, 64 words of 256 bits.
module fakeram7_64x256 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  btn_macro_1p_model #(
      .WIDTH(256),
      .DEPTH(64)
  ) u_model (
      .i_clk  (clk),
      .i_ce   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule
