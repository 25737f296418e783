bind btn_top_tb btn_cov_file u_cov_file ();

bind btn_top btn_cov_top #(
    .NUM_PORTS(NUM_PORTS),
    .KEEP_W(COLS_PER_BEAT * Z / 8)
) u_cov_top (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_llr_tvalid(i_llr_tvalid),
    .i_llr_tready(o_llr_tready),
    .i_llr_tlast(i_llr_tlast),
    .i_out_tvalid(o_out_tvalid),
    .i_out_tready(i_out_tready),
    .i_out_tkeep(o_out_tkeep),
    .i_out_tlast(o_out_tlast),
    .i_out_tuser(out_status)
);
