// Reset of the TRX netlist from an unknown state, with every control output checked.
`timescale 1ns / 1ps
module btn_gl_reset_tb;
  parameter int Z = 16;
  parameter int RESET_CYCLES = 16;
  parameter int CHECK_CYCLES = 64;

  localparam int LLR_W = 5;
  localparam int TUSER_IN_W = 5;
  localparam int TUSER_CW_W = 6;
  localparam int TUSER_OUT_W = 24;
  localparam int APB_ADDR_W = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // INPUTS HELD IDLE
  logic [8*Z*LLR_W-1:0] llr_tdata = '0;
  logic [5*Z-1:0] llr_tkeep = '0;
  logic [TUSER_IN_W-1:0] tuser = '0;
  logic [16*Z-1:0] enc_tdata = '0;
  logic [2*Z-1:0] enc_tkeep = '0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [31:0] pwdata = '0;

  // CONTROL OUTPUTS
  logic llr_tready;
  logic out_tvalid;
  logic enc_tready;
  logic cw_tvalid;
  logic pready;
  logic pslverr;
  logic irq;

  logic [16*Z-1:0] out_tdata;
  logic [2*Z-1:0] out_tkeep;
  logic out_tlast;
  logic [TUSER_OUT_W-1:0] out_tuser;
  logic [8*Z-1:0] cw_tdata;
  logic [Z-1:0] cw_tkeep;
  logic cw_tlast;
  logic [TUSER_CW_W-1:0] cw_tuser;
  logic [31:0] prdata;

  btn_trx u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_llr_tvalid(1'b0),
      .o_llr_tready(llr_tready),
      .i_llr_tdata (llr_tdata),
      .i_llr_tkeep (llr_tkeep),
      .i_llr_tlast (1'b0),
      .i_llr_tuser (tuser),
      .o_out_tvalid(out_tvalid),
      .i_out_tready(1'b1),
      .o_out_tdata (out_tdata),
      .o_out_tkeep (out_tkeep),
      .o_out_tlast (out_tlast),
      .o_out_tuser (out_tuser),
      .i_enc_tvalid(1'b0),
      .o_enc_tready(enc_tready),
      .i_enc_tdata (enc_tdata),
      .i_enc_tkeep (enc_tkeep),
      .i_enc_tlast (1'b0),
      .i_enc_tuser (tuser),
      .o_cw_tvalid (cw_tvalid),
      .i_cw_tready (1'b1),
      .o_cw_tdata  (cw_tdata),
      .o_cw_tkeep  (cw_tkeep),
      .o_cw_tlast  (cw_tlast),
      .o_cw_tuser  (cw_tuser),
      .i_psel      (1'b0),
      .i_penable   (1'b0),
      .i_pwrite    (1'b0),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_pstrb     (4'b0000),
      .i_pprot     (3'b000),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr),
      .o_irq       (irq)
  );

  // RESET, THEN CHECK
  int errors = 0;
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #1.0;
      // Icarus returns 1 from $isunknown of a concatenation even when every bit is known
      if ((^{llr_tready, out_tvalid, enc_tready, cw_tvalid, pready, pslverr, irq}) === 1'bx) begin
        $display("ERROR cycle %0d after reset: llr_tready %b out_tvalid %b enc_tready %b", cycle,
                 llr_tready, out_tvalid, enc_tready);
        $display("ERROR   cw_tvalid %b pready %b pslverr %b irq %b", cw_tvalid, pready, pslverr,
                 irq);
        errors++;
      end
    end
    $display("after reset: llr_tready %b out_tvalid %b enc_tready %b cw_tvalid %b", llr_tready,
             out_tvalid, enc_tready, cw_tvalid);
    $display("after reset: pready %b pslverr %b irq %b", pready, pslverr, irq);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d unknown cycles", errors);
    $finish;
  end
endmodule
