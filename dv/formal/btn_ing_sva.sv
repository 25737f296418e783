// Header, slot take and word write checks of an ingress port, bound in for simulation.
module btn_ing_sva
  import btn_pkg::*;
#(
    parameter int PORT_STREAM = 0,
    parameter bit HARQ = 1'b0,
    localparam int TUSER_W = HARQ ? TUSER_FH_IN_W : TUSER_IN_W
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input logic                                        i_tvalid,
    input logic                                        i_tready,
    input logic                                        i_tlast,
    input logic         [  TUSER_W-1:0]                i_tuser,
    input logic                                        i_abort,
    input mcs_map_t                                    i_map,
    input code_cfg_t    [NUM_BANKS-1:0][MAX_CODES-1:0] i_code_cfg,
    input logic                                        i_ref_inc,
    input logic                                        i_ref_bank,
    input logic                                        i_hdr_err,
    input logic                                        i_alloc_valid,
    input logic                                        i_alloc_take,
    input logic                                        i_wr_valid,
    input logic                                        i_wr_ready,
    input logic         [          2:0]                i_wr_word,
    input logic                                        i_wr_last,
    input frame_desc_t                                 i_wr_desc,
    input harq_status_t                                i_harq_status,
    input logic                                        i_harq_drop,
    input logic         [   PROC_W-1:0]                i_harq_drop_process
);

  localparam int SEQ_W = 8;

  // PORT RECORD
  logic [PROC_W-1:0] hdr_process;

  if (HARQ) begin : g_harq
    assign hdr_process = i_tuser[TUSER_PROC_LSB+:PROC_W];
  end else begin : g_no_harq
    assign hdr_process = '0;
  end

  logic closing;
  logic ref_ok;
  logic err_ok;
  logic take_ok;
  logic open_ok;
  logic desc_ok;
  logic drain_ok;
  logic drop_ok;
  logic drop_err_ok;

  btn_ing_record #(
      .PORT_STREAM(PORT_STREAM),
      .SEQ_W(SEQ_W),
      .HARQ(HARQ)
  ) u_record (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tvalid(i_tvalid),
      .i_tready(i_tready),
      .i_tlast(i_tlast),
      .i_tuser(i_tuser[TUSER_IN_W-1:0]),
      .i_process(hdr_process),
      .i_abort(i_abort),
      .i_map(i_map),
      .i_code_cfg(i_code_cfg),
      .i_ref_inc(i_ref_inc),
      .i_ref_bank(i_ref_bank),
      .i_hdr_err(i_hdr_err),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc_take(i_alloc_take),
      .i_wr_valid(i_wr_valid),
      .i_wr_ready(i_wr_ready),
      .i_wr_last(i_wr_last),
      .i_wr_desc(i_wr_desc),
      .i_harq_status(i_harq_status),
      .i_harq_drop(i_harq_drop),
      .i_harq_drop_process(i_harq_drop_process),
      .o_in_frame(),
      .o_header(),
      .o_good(),
      .o_closing(closing),
      .o_hdr_seq(),
      .o_take_seq(),
      .o_done_seq(),
      .o_drained(),
      .o_ref_ok(ref_ok),
      .o_err_ok(err_ok),
      .o_take_ok(take_ok),
      .o_open_ok(open_ok),
      .o_desc_ok(desc_ok),
      .o_drain_ok(drain_ok),
      .o_drop_ok(drop_ok),
      .o_drop_err_ok(drop_err_ok)
  );

  // ASSERTIONS
  a_ref_at_good_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_ok);

  a_err_at_bad_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_ok);

  a_take_per_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_ok);

  a_open_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_ok);

  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> 32'(i_wr_word) < WORDS_PER_FRAME);

  a_write_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_ok);

  a_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_ok);

  a_harq_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_ok);

  a_harq_drop_len_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_err_ok);

  a_abort_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) closing |-> !i_tready);

endmodule
