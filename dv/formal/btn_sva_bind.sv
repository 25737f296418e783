bind btn_top btn_top_sva #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_CORES(NUM_CORES),
    .SLOTS(SLOTS),
    .LATENCY(UNLOAD_LATENCY + UNLOAD_STAGES),
    .LBUF_SLOTS(LBUF_SLOTS),
    .TUSER_W(LLR_TUSER_W)
) u_top_sva (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_ref_inc(ref_inc),
    .i_ref_inc_bank(ref_inc_bank),
    .i_llr_tuser(i_llr_tuser),
    .i_rob_alloc(rob_alloc),
    .i_rob_alloc_info(rob_alloc_info),
    .i_rob_alloc_tag(rob_alloc_tag),
    .i_lbuf_read_en(u_lbuf.even_rd_en_r),
    .i_lbuf_read_addr(u_lbuf.even_rd_addr_r),
    .i_lbuf_free(u_lbuf.i_free),
    .i_lbuf_free_slot(u_lbuf.i_free_slot),
    .i_row_rd_en(row_rd_en),
    .i_row_rd_bank(row_rd_bank),
    .i_core_park(core_park),
    .i_stage_free(stage_free),
    .i_slot_free(slot_free),
    .i_core_wait(core_wait),
    .i_load_valid(load_valid),
    .i_load_beat(load_beat),
    .i_unload_start(unload_start),
    .i_unload_valid(unload_valid),
    .i_unload_beat(unload_beat),
    .i_unload_status(unload_status),
    .i_ref_dec(ref_dec),
    .i_ref_dec_bank(ref_dec_bank),
    .i_out_tvalid(o_out_tvalid),
    .i_out_tready(i_out_tready),
    .i_out_tlast(o_out_tlast),
    .i_out_tuser(out_status)
);

bind btn_ctab btn_ctab_sva u_ctab_sva (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_map_shadow(i_map_shadow),
    .i_map_active(o_map_active),
    .i_commit_pending(o_commit_pending),
    .i_commit_landed(o_commit_landed),
    .i_in_frame(i_in_frame),
    .i_frame_end(i_frame_end),
    .i_ref_inc(i_ref_inc),
    .i_ref_inc_bank(i_ref_inc_bank),
    .i_ref_dec(i_ref_dec),
    .i_ref_dec_bank(i_ref_dec_bank),
    .i_enc_ref_dec(i_enc_ref_dec),
    .i_enc_ref_dec_bank(i_enc_ref_dec_bank),
    .i_bank_write({g_bank[1].u_bank.i_reg_wr_en, g_bank[0].u_bank.i_reg_wr_en})
);

bind btn_core btn_core_sva #(
    .SLOTS(SLOTS),
    .NUM_CORES(NUM_CORES)
) u_core_sva (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_stage_full(stage_full),
    .i_stage_frame(stage_frame),
    .i_enter(enter),
    .i_enter_slot(enter_slot),
    .i_state(state_r),
    .i_left(u_turn.left_r),
    .i_done(o_done),
    .i_unload_start(i_unload_start)
);

bind btn_stat_rmw btn_stat_sva #(
    .COUNTERS(COUNTERS),
    .INC_W(INC_W),
    .DEPTH(DEPTH)
) u_stat_sva (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_live(i_live),
    .i_snapshot(i_snapshot),
    .i_valid(i_valid),
    .i_bank(i_bank),
    .i_addr(i_addr),
    .i_inc(i_inc),
    .i_rd_en(i_rd_en),
    .i_rd_addr(i_rd_addr),
    .i_rd_data(o_rd_data),
    .i_b_valid(b_valid_r),
    .i_b_bank(b_bank_r),
    .i_b_addr(b_addr_r),
    .i_b_inc(b_inc_r),
    .i_b_old(b_old)
);

bind btn_lbuf btn_lbuf_sva #(
    .NUM_PORTS(NUM_PORTS),
    .SLOTS(SLOTS)
) u_lbuf_sva (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_alloc_valid(o_alloc_valid),
    .i_alloc_slot(o_alloc_slot),
    .i_alloc_take(i_alloc_take),
    .i_alloc_stream(i_alloc_stream),
    .i_wr_valid(i_wr_valid),
    .i_wr_ready(o_wr_ready),
    .i_wr_slot(i_wr_slot),
    .i_wr_word(i_wr_word),
    .i_wr_last(i_wr_last),
    .i_wr_desc(i_wr_desc),
    .i_head_valid(o_head_valid),
    .i_head_slot(o_head_slot),
    .i_head_desc(o_head_desc),
    .i_head_pop(i_head_pop),
    .i_free(i_free),
    .i_free_slot(i_free_slot),
    .i_occupancy(o_occupancy)
);

bind btn_csr btn_csr_sva #(
    .Z(Z),
    .HARQ(HARQ),
    .NUM_CODES(NUM_CODES)
) u_csr_sva (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_psel(i_psel),
    .i_penable(i_penable),
    .i_pwrite(i_pwrite),
    .i_paddr(i_paddr),
    .i_pwdata(i_pwdata),
    .i_pstrb(i_pstrb),
    .i_pready(o_pready),
    .i_prdata(o_prdata),
    .i_pslverr(o_pslverr),
    .i_hdr_err(i_hdr_err),
    .i_len_err(i_len_err),
    .i_snapshot(o_stat_snapshot),
    .i_st_req(o_st_req),
    .i_st_stream(o_st_stream),
    .i_st_entry(o_st_entry),
    .i_st_counter(o_st_counter),
    .i_st_ack(i_st_ack),
    .i_st_rdata(i_st_rdata),
    .i_win_log2n(o_win_log2n),
    .i_win_restart(o_win_restart),
    .i_ct_req(o_ct_req),
    .i_ct_write(o_ct_write),
    .i_ct_addr(o_ct_addr),
    .i_ct_wdata(o_ct_wdata),
    .i_ct_ack(i_ct_ack),
    .i_ct_rdata(i_ct_rdata),
    .i_ct_err(i_ct_err),
    .i_commit_pending(i_commit_pending),
    .i_map_shadow(o_map_shadow),
    .i_abort(o_abort),
    .i_abort_next(o_abort_next)
);

bind btn_ing btn_ing_sva #(
    .PORT_STREAM(PORT_STREAM),
    .HARQ(HARQ)
) u_ing_sva (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_tvalid(i_llr_tvalid),
    .i_tready(o_llr_tready),
    .i_tlast(i_llr_tlast),
    .i_tuser(i_llr_tuser),
    .i_abort(i_abort),
    .i_map(i_map),
    .i_code_cfg(i_code_cfg),
    .i_ref_inc(o_ref_inc),
    .i_ref_bank(o_ref_bank),
    .i_hdr_err(o_hdr_err),
    .i_alloc_valid(i_alloc_valid),
    .i_alloc_take(o_alloc_take),
    .i_wr_valid(o_wr_valid),
    .i_wr_ready(i_wr_ready),
    .i_wr_word(o_wr_word),
    .i_wr_last(o_wr_last),
    .i_wr_desc(o_wr_desc),
    .i_harq_status(i_harq_status),
    .i_harq_drop(o_harq_drop),
    .i_harq_drop_process(o_harq_drop_process)
);

bind btn_gov btn_gov_sva u_gov_sva (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(i_cfg),
    .i_occupancy(i_occupancy),
    .i_core_wait(i_core_wait),
    .i_entered(entered_r),
    .i_entered_nxt(entered_nxt),
    .i_limit(o_limit)
);
