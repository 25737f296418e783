// FH build: the TRX build with HARQ combining on the receive stream.
module btn_fh
  import btn_pkg::*;
#(
    parameter int Z = 64,
    parameter int NUM_CORES = 8,
    parameter int SLOTS = 4,
    parameter int NUM_CODES = 8,
    parameter int ROB_DEPTH = 72
) (
    input logic i_clk,
    input logic i_rst_n,

    // LLR INGRESS
    input  logic                     i_llr_tvalid,
    output logic                     o_llr_tready,
    input  logic [    8*Z*LLR_W-1:0] i_llr_tdata,
    input  logic [          5*Z-1:0] i_llr_tkeep,
    input  logic                     i_llr_tlast,
    input  logic [TUSER_FH_IN_W-1:0] i_llr_tuser,

    // EGRESS
    output logic                      o_out_tvalid,
    input  logic                      i_out_tready,
    output logic [          16*Z-1:0] o_out_tdata,
    output logic [           2*Z-1:0] o_out_tkeep,
    output logic                      o_out_tlast,
    output logic [TUSER_FH_OUT_W-1:0] o_out_tuser,

    // ENCODER
    input  logic                  i_enc_tvalid,
    output logic                  o_enc_tready,
    input  logic [      16*Z-1:0] i_enc_tdata,
    input  logic [       2*Z-1:0] i_enc_tkeep,
    input  logic                  i_enc_tlast,
    input  logic [TUSER_IN_W-1:0] i_enc_tuser,
    output logic                  o_cw_tvalid,
    input  logic                  i_cw_tready,
    output logic [       8*Z-1:0] o_cw_tdata,
    output logic [         Z-1:0] o_cw_tkeep,
    output logic                  o_cw_tlast,
    output logic [TUSER_CW_W-1:0] o_cw_tuser,

    // APB4 AND INTERRUPT
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [          31:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [          31:0] o_prdata,
    output logic                  o_pslverr,
    output logic                  o_irq
);

  btn_top #(
      .BUILD(BUILD_TRX),
      .HARQ(1'b1),
      .Z(Z),
      .NUM_CORES(NUM_CORES),
      .SLOTS(SLOTS),
      .NUM_CODES(NUM_CODES),
      .ROB_DEPTH(ROB_DEPTH)
  ) u_top (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_llr_tvalid(i_llr_tvalid),
      .o_llr_tready(o_llr_tready),
      .i_llr_tdata(i_llr_tdata),
      .i_llr_tkeep(i_llr_tkeep),
      .i_llr_tlast(i_llr_tlast),
      .i_llr_tuser(i_llr_tuser),
      .o_out_tvalid(o_out_tvalid),
      .i_out_tready(i_out_tready),
      .o_out_tdata(o_out_tdata),
      .o_out_tkeep(o_out_tkeep),
      .o_out_tlast(o_out_tlast),
      .o_out_tuser(o_out_tuser),
      .i_enc_tvalid(i_enc_tvalid),
      .o_enc_tready(o_enc_tready),
      .i_enc_tdata(i_enc_tdata),
      .i_enc_tkeep(i_enc_tkeep),
      .i_enc_tlast(i_enc_tlast),
      .i_enc_tuser(i_enc_tuser),
      .o_cw_tvalid(o_cw_tvalid),
      .i_cw_tready(i_cw_tready),
      .o_cw_tdata(o_cw_tdata),
      .o_cw_tkeep(o_cw_tkeep),
      .o_cw_tlast(o_cw_tlast),
      .o_cw_tuser(o_cw_tuser),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .i_pstrb(i_pstrb),
      .i_pprot(i_pprot),
      .o_pready(o_pready),
      .o_prdata(o_prdata),
      .o_pslverr(o_pslverr),
      .o_irq(o_irq)
  );

endmodule
