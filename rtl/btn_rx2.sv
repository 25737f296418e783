// RX2 build: two receive LLR ports sharing one core pool.
module btn_rx2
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

    // LLR INGRESS, STREAM 0
    input  logic                  i_llr0_tvalid,
    output logic                  o_llr0_tready,
    input  logic [ 4*Z*LLR_W-1:0] i_llr0_tdata,
    input  logic [     5*Z/2-1:0] i_llr0_tkeep,
    input  logic                  i_llr0_tlast,
    input  logic [TUSER_IN_W-1:0] i_llr0_tuser,

    // LLR INGRESS, STREAM 1
    input  logic                  i_llr1_tvalid,
    output logic                  o_llr1_tready,
    input  logic [ 4*Z*LLR_W-1:0] i_llr1_tdata,
    input  logic [     5*Z/2-1:0] i_llr1_tkeep,
    input  logic                  i_llr1_tlast,
    input  logic [TUSER_IN_W-1:0] i_llr1_tuser,

    // EGRESS
    output logic                   o_out_tvalid,
    input  logic                   i_out_tready,
    output logic [       16*Z-1:0] o_out_tdata,
    output logic [        2*Z-1:0] o_out_tkeep,
    output logic                   o_out_tlast,
    output logic [TUSER_OUT_W-1:0] o_out_tuser,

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

  // The encoder ports of the shared top are not part of this build.
  btn_top #(
      .BUILD(BUILD_RX2),
      .Z(Z),
      .NUM_CORES(NUM_CORES),
      .SLOTS(SLOTS),
      .NUM_CODES(NUM_CODES),
      .ROB_DEPTH(ROB_DEPTH)
  ) u_top (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_llr_tvalid({i_llr1_tvalid, i_llr0_tvalid}),
      .o_llr_tready({o_llr1_tready, o_llr0_tready}),
      .i_llr_tdata({i_llr1_tdata, i_llr0_tdata}),
      .i_llr_tkeep({i_llr1_tkeep, i_llr0_tkeep}),
      .i_llr_tlast({i_llr1_tlast, i_llr0_tlast}),
      .i_llr_tuser({i_llr1_tuser, i_llr0_tuser}),
      .o_out_tvalid(o_out_tvalid),
      .i_out_tready(i_out_tready),
      .o_out_tdata(o_out_tdata),
      .o_out_tkeep(o_out_tkeep),
      .o_out_tlast(o_out_tlast),
      .o_out_tuser(o_out_tuser),
      .i_enc_tvalid(1'b0),
      .o_enc_tready(),
      .i_enc_tdata('0),
      .i_enc_tkeep('0),
      .i_enc_tlast(1'b0),
      .i_enc_tuser('0),
      .o_cw_tvalid(),
      .i_cw_tready(1'b0),
      .o_cw_tdata(),
      .o_cw_tkeep(),
      .o_cw_tlast(),
      .o_cw_tuser(),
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
