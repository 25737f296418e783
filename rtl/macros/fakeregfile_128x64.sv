// Simulation model of the ASAP7 fakeregfile_128x64 macro, 128 words of 64 bits.
module fakeregfile_128x64 (
    input logic rclk,
    input logic ren_in,
    input logic [6:0] raddr_in,
    output logic [63:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);

  btn_macro_1r1w_model #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_model (
      .i_rd_clk (rclk),
      .i_rd_en  (ren_in),
      .i_rd_addr(raddr_in),
      .o_rd_data(rdata_out),
      .i_wr_clk (wclk),
      .i_wr_en  (wen_in),
      .i_wr_addr(waddr_in),
      .i_wr_data(wdata_in),
      .i_wr_mask(wmask_in)
  );

endmodule
