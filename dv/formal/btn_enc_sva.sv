// Frame order, bank release, drain and abort checks of the encoder, bound in for simulation.
module btn_enc_sva
  import btn_pkg::*;
(
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_tvalid,
    input logic                                      i_tready,
    input logic                                      i_tlast,
    input logic      [TUSER_IN_W-1:0]                i_tuser,
    input logic                                      i_abort,
    input logic                                      i_abort_next,
    input mcs_map_t                                  i_map,
    input code_cfg_t [ NUM_BANKS-1:0][MAX_CODES-1:0] i_code_cfg,
    input logic                                      i_ref_inc,
    input logic                                      i_ref_bank,
    input logic                                      i_cw_tvalid,
    input logic                                      i_cw_tready,
    input logic                                      i_cw_tlast,
    input logic      [TUSER_CW_W-1:0]                i_cw_tuser,
    input logic                                      i_ref_dec,
    input logic                                      i_ref_dec_bank
);

  localparam int SEQ_W = 8;

  // FRAME RECORD
  logic in_frame;
  logic ref_ok;
  logic beat_ok;
  logic release_ok;
  logic drain_ok;

  btn_enc_record #(
      .SEQ_W(SEQ_W)
  ) u_record (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tvalid(i_tvalid),
      .i_tready(i_tready),
      .i_tlast(i_tlast),
      .i_tuser(i_tuser),
      .i_abort(i_abort),
      .i_map(i_map),
      .i_code_cfg(i_code_cfg),
      .i_ref_inc(i_ref_inc),
      .i_ref_bank(i_ref_bank),
      .i_cw_tvalid(i_cw_tvalid),
      .i_cw_tready(i_cw_tready),
      .i_cw_tlast(i_cw_tlast),
      .i_cw_tuser(i_cw_tuser),
      .i_ref_dec(i_ref_dec),
      .i_ref_dec_bank(i_ref_dec_bank),
      .o_in_frame(in_frame),
      .o_header(),
      .o_good(),
      .o_hdr_seq(),
      .o_out_seq(),
      .o_drained(),
      .o_ref_ok(ref_ok),
      .o_beat_ok(beat_ok),
      .o_release_ok(release_ok),
      .o_drain_ok(drain_ok)
  );

  // ASSERTIONS
  a_enc_ref_at_good_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_ok);

  a_coded_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_ok);

  a_release_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_ok);

  a_enc_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_ok);

  a_enc_abort_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort && $past(i_abort_next) && in_frame |-> !i_tready);

endmodule
